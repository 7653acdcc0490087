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
