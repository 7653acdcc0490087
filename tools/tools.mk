# Team tool commands, included by the top Makefile.

SIM_BATCH := tools/sim_batch.sh
ELAB_ONE := tools/elab_one.sh

export SIM_BATCH

.PHONY: tool-versions
tool-versions:
	@poppy --version
	@gatesyn --version
	@laypnr -version
	@eqcheck --version

# SYNTHESIS
# Slow corner (SS, 0.63 V, 100 C) RVT cells, as the layout uses for its WC corner.
SYNTH_ONE := tools/synth_one.sh
SYNTH_REPORT := tools/synth_report.py
SYNTH_DIR ?= $(BUILD_DIR)/synth
SYNTH_LIST ?= syn/units.list
SYNTH_ONLY ?=
SYNTH_SDC ?= syn/hsl_top.sdc
SYNTH_THREADS ?= 8
SYNTH_EFFORT ?= 2
SYNTH_PATHS ?= 20
SYNTH_MEMORY_LIMIT ?=
# Run-time limit of one gatesyn run in seconds, and the limits of the runs
# that need more. On 3 threads of a shared machine top_small took up to
# 1,506 s and top_large up to 2,554 s.
SYNTH_TIMEOUT ?= 900
SYNTH_TIMEOUT_pea_large ?= 3600
SYNTH_TIMEOUT_top_small ?= 3600
SYNTH_TIMEOUT_top_large ?= 7200
SYNTH_CELL_LIBS ?= \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACRO_LIBS ?= $(notdir $(wildcard rtl/models/fake*.v))
SYNTH_MACRO_LIBS := $(SYNTH_MACRO_LIBS:.v=.lib)
SYNTH_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_TOP_UNITS ?= $(addprefix u_top.,u_cmd u_dma u_glb u_seq u_rmq u_pea u_spad u_gpf u_tbk u_flt u_prf)

export SYNTH_CELL_LIBS SYNTH_MACRO_LIBS SYNTH_DONT_USE SYNTH_TOP_UNITS SYNTH_SDC SYNTH_THREADS SYNTH_EFFORT SYNTH_PATHS SYNTH_MEMORY_LIMIT
export SYNTH_TIMEOUT_pea_large SYNTH_TIMEOUT_top_small SYNTH_TIMEOUT_top_large

.PHONY: synth-runs
synth-runs:
	@mkdir -p $(SYNTH_DIR)
	@failed=(); runs=(); \
	while read -r name top parameters sources; do \
	  if [[ -n "$(SYNTH_ONLY)" && " $(SYNTH_ONLY) " != *" $$name "* ]]; then continue; fi; \
	  runs+=("$(SYNTH_DIR)/$$name"); \
	  limit=SYNTH_TIMEOUT_$$name; limit=$${!limit:-$(SYNTH_TIMEOUT)}; \
	  SYNTH_TIMEOUT=$$limit $(SYNTH_ONE) $$name $$top $$parameters $(SYNTH_DIR)/$$name $$sources || failed+=("$$name"); \
	done < <(grep -v '^#' $(SYNTH_LIST) | grep .); \
	[[ $${#runs[@]} -gt 0 ]] || { echo "synth: no run matches '$(SYNTH_ONLY)'"; exit 1; }; \
	python3 $(SYNTH_REPORT) table $(SYNTH_DIR)/summary.rst "$${runs[@]}" || failed+=("table or slack"); \
	if [[ $${#failed[@]} -gt 0 ]]; then echo "synth: failed: $${failed[*]}"; exit 1; fi; \
	echo "synth: $${#runs[@]} runs, table in $(SYNTH_DIR)/summary.rst"

# LAYOUT
# Synthesis with the layout SDC, the stock flow on the router, the report check
# and the equivalence check of the routed netlist, one run per line of PNR_LIST.
# PNR_KEEP_SYNTH=1 lays out the netlist that an earlier run left, if there is one.
# A run named in the blocks column of another line is laid out as a block and
# leaves its abstract, which that line places as a macro.
PNR_DIR ?= $(BUILD_DIR)/pnr
PNR_LIST ?= syn/layout/runs.list
PNR_ONLY ?=
PNR_KEEP_SYNTH ?=
PNR_CONFIG ?= syn/layout/config.mk
PNR_SDC ?= syn/layout/hsl_layout.sdc
PNR_REPORT ?= syn/layout/check_layout.py
PNR_CORES ?= 4
PNR_THREADS ?= 4
# Run-time limit of the flow in seconds (PNR_TIMEOUT), and of the runs that need more.
PNR_TIMEOUT ?= 7200
PNR_TIMEOUT_top_small ?= 14400
PNR_SYNTH := tools/pnr_synth.sh
PNR_RUN := tools/pnr_run.sh

export PNR_DIR PNR_LIST PNR_KEEP_SYNTH PNR_CONFIG PNR_SDC PNR_REPORT PNR_CORES PNR_THREADS PNR_TIMEOUT_top_small

.PHONY: pnr-runs
pnr-runs:
	@mkdir -p $(PNR_DIR)
	@failed=(); runs=(); \
	block_runs=" $$(grep -v '^#' $(PNR_LIST) | awk 'NF >= 6 && $$6 != "-" {gsub(",", " ", $$6); print $$6}' | tr '\n' ' ') "; \
	while read -r name top parameters file_list utilization blocks; do \
	  if [[ -n "$(PNR_ONLY)" && " $(PNR_ONLY) " != *" $$name "* ]]; then continue; fi; \
	  runs+=("$(PNR_DIR)/$$name"); dir=$(PNR_DIR)/$$name; \
	  start=$$(date +%s); \
	  limit=PNR_TIMEOUT_$$name; limit=$${!limit:-$(PNR_TIMEOUT)}; \
	  block=0; [[ $$block_runs == *" $$name "* ]] && block=1; \
	  PNR_TIMEOUT=$$limit PNR_BLOCK=$$block $(PNR_RUN) $$name $$top $$parameters $$file_list $$utilization $${blocks:--} $$dir \
	    || failed+=("$$(cat $$dir/failed 2>/dev/null || echo $$name)"); \
	  echo "$$(( $$(date +%s) - start ))" > $$dir/elapsed_s; \
	done < <(grep -v '^#' $(PNR_LIST) | grep .); \
	[[ $${#runs[@]} -gt 0 ]] || { echo "pnr: no run matches '$(PNR_ONLY)'"; exit 1; }; \
	python3 $(PNR_REPORT) table $(PNR_DIR)/summary.rst "$${runs[@]}" || failed+=(table); \
	if [[ $${#failed[@]} -gt 0 ]]; then echo "pnr: failed: $${failed[*]}"; exit 1; fi; \
	echo "pnr: $${#runs[@]} runs, table in $(PNR_DIR)/summary.rst"

# The runs of PNR_ONLY, each after the runs that it places as blocks, such as
# make pnr-blocks PNR_ONLY=top_blocks_small for the small build from its units.
.PHONY: pnr-blocks
pnr-blocks:
	@runs=""; \
	for run in $(PNR_ONLY); do \
	  blocks=$$(awk -v run=$$run '$$1 == run && NF >= 6 && $$6 != "-" {gsub(",", " ", $$6); print $$6}' $(PNR_LIST)); \
	  runs="$$runs $$blocks $$run"; \
	done; \
	$(MAKE) --no-print-directory pnr-runs PNR_ONLY="$$runs"

# Table of every run that build/pnr holds, from any number of make calls.
.PHONY: pnr-table
pnr-table:
	@python3 $(PNR_REPORT) table $(PNR_DIR)/summary.rst $(patsubst %/layout.json,%,$(wildcard $(PNR_DIR)/*/layout.json))

# GATE-LEVEL SIMULATION
# The small build's netlist from layout synthesis, built here if no layout run made it.
GLS_DIR ?= $(BUILD_DIR)/gls
GLS_NETLIST ?= $(PNR_DIR)/top_small/synth/netlist.v
GLS_ONE := tools/gls_one.sh

.PHONY: gls-runs
gls-runs:
	@if [[ ! -f $(GLS_NETLIST) ]]; then \
	  $(PNR_SYNTH) hsl_top_small - rtl/hsl_small.f $(dir $(GLS_NETLIST)); \
	fi
	@mkdir -p $(GLS_DIR)
	@failed=(); \
	$(GLS_ONE) top_smoke_small $(GLS_NETLIST) dv/gls/top_smoke_small.f top_tests LARGE=0,+TEST=top_smoke $(GLS_DIR) || failed+=(top_smoke_small); \
	$(GLS_ONE) reset_x_small $(GLS_NETLIST) dv/gls/reset_x_small.f gls_reset_x - $(GLS_DIR) || failed+=(reset_x_small); \
	if [[ $${#failed[@]} -gt 0 ]]; then echo "gls: failed: $${failed[*]}"; exit 1; fi; \
	echo "gls: netlist passed top_smoke_small and the reset check"
