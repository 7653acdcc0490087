# Top-level flow of the mapping block. Tool commands sit in tools/.

SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c

BUILD_DIR ?= build
JOBS ?= $(shell nproc)
BUILDS := large small
TEST_FILTER ?= .
FORMAL_FILTER ?= .

include tools/tools.mk

export JOBS

.PHONY: all lint lint-rtl lint-dv test test-long test-seeds elab mutants-ci coverage formal synth pnr gls

all: lint test elab

# LINT
lint: lint-rtl lint-dv

lint-rtl:
	@for build in $(BUILDS); do \
	  for top in $$(scripts/list_tops.sh rtl/hsl_$$build.f hsl_top_$$build); do \
	    echo "+ verilator --lint-only -Wall rtl/lint_waivers.vlt -f rtl/hsl_$$build.f -f rtl/models.f --top-module $$top"; \
	    verilator --lint-only -Wall rtl/lint_waivers.vlt -f rtl/hsl_$$build.f -f rtl/models.f --top-module $$top; \
	    echo "+ slang -q -Werror -f rtl/hsl_$$build.f -f rtl/models.f --top $$top"; \
	    slang -q -Werror -f rtl/hsl_$$build.f -f rtl/models.f --top $$top; \
	  done; \
	done
	@echo "lint-rtl: clean on $(BUILDS)"

lint-dv:
	@for build in $(BUILDS); do \
	  tops=$$(scripts/list_tops.sh rtl/hsl_$$build.f hsl_top_$$build | sed 's/^/--top /'); \
	  echo "+ slang -q -Werror -f rtl/hsl_$$build.f -f rtl/models.f -f dv/checkers.f $$(echo $$tops)"; \
	  slang -q -Werror -f rtl/hsl_$$build.f -f rtl/models.f -f dv/checkers.f $$tops; \
	done
	@awk '!/^#/ && NF { print $$3, $$4 }' dv/tests.list dv/tests_long.list | sort -u \
	  | awk '{ tops[$$1] = tops[$$1] " --top " $$2 } END { for (list in tops) print list tops[list] }' \
	  | sort | while read -r list tops; do \
	  echo "+ slang -q -Werror --timescale 1ns/1ps -f $$list $$tops"; \
	  slang -q -Werror --timescale 1ns/1ps -f $$list $$tops; \
	done
	@echo "lint-dv: clean"

# SIMULATION
# Verilator builds are kept in $(BUILD_DIR)/verilator and shared with coverage.
export VERILATOR_BUILDS := $(BUILD_DIR)/verilator

test:
	@echo "+ scripts/run_tests.sh $(BUILD_DIR)/tests '$(TEST_FILTER)'"
	@scripts/run_tests.sh $(BUILD_DIR)/tests '$(TEST_FILTER)'

# Rows whose figure or check make test also takes on another build or a
# shorter workload run outside the per-landing CI.
test-long:
	@echo "+ TEST_LIST=dv/tests_long.list scripts/run_tests.sh $(BUILD_DIR)/tests-long '$(TEST_FILTER)'"
	@TEST_LIST=dv/tests_long.list scripts/run_tests.sh $(BUILD_DIR)/tests-long '$(TEST_FILTER)'

# Every row of both lists on further seeds, outside CI. The Verilator builds
# of make test are shared.
SEEDS ?= 20
SEEDS_LARGE ?= 10

test-seeds:
	@echo "+ TEST_SEEDS=$(SEEDS) TEST_SEEDS_LARGE=$(SEEDS_LARGE) TEST_LIST='dv/tests.list dv/tests_long.list' scripts/run_tests.sh $(BUILD_DIR)/tests-seeds '$(TEST_FILTER)'"
	@TEST_SEEDS=$(SEEDS) TEST_SEEDS_LARGE=$(SEEDS_LARGE) TEST_LIST='dv/tests.list dv/tests_long.list' \
	  scripts/run_tests.sh $(BUILD_DIR)/tests-seeds '$(TEST_FILTER)'

# ELABORATION FOR SYNTHESIS
elab:
	@for build in $(BUILDS); do \
	  $(ELAB_ONE) rtl/hsl_$$build.f rtl/models.f $$(scripts/list_tops.sh rtl/hsl_$$build.f hsl_top_$$build); \
	done
	@echo "elab: clean on $(BUILDS)"

# MUTANTS
mutants-ci:
	@echo "+ scripts/mutants_ci.sh $(BUILD_DIR)/mutants"
	@scripts/mutants_ci.sh $(BUILD_DIR)/mutants

# FORMAL
formal:
	@echo "+ scripts/formal.sh $(BUILD_DIR)/formal '$(FORMAL_FILTER)'"
	@scripts/formal.sh $(BUILD_DIR)/formal '$(FORMAL_FILTER)'

# SYNTHESIS
synth: synth-runs

# COVERAGE
# The Verilator rows of the test list, unit and top-level, on the builds that
# make test keeps, merged. A row that passed in make test on the same binary
# is taken from its run there. Both shipped builds are also translated to C++
# without a compile, beside the runs, so that every line and branch point of
# their file lists joins the figures, counted as missed where no run reaches it.
COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_POINTS := $(BUILD_DIR)/coverage-points
COVERAGE_LISTS := rtl/hsl_small.f rtl/hsl_large.f

coverage:
	@status=0; \
	rm -rf $(COVERAGE_POINTS); mkdir -p $(COVERAGE_POINTS); \
	for build in $(BUILDS); do \
	  echo "+ verilator --cc --coverage-line -f rtl/hsl_$$build.f -f rtl/models.f --top-module hsl_top_$$build -Mdir $(COVERAGE_POINTS)/$$build"; \
	  { verilator --cc --coverage-line -Wno-fatal -Wno-lint -Wno-style -f rtl/hsl_$$build.f -f rtl/models.f \
	      --top-module hsl_top_$$build -Mdir $(COVERAGE_POINTS)/$$build \
	      >$(COVERAGE_POINTS)/$$build.log 2>&1 || { cat $(COVERAGE_POINTS)/$$build.log; exit 1; }; } & \
	done; \
	echo "+ scripts/run_tests.sh $(COVERAGE_DIR) '$(TEST_FILTER)' (Verilator rows)"; \
	TEST_SIMULATOR=verilator VERILATOR_REUSE=$(BUILD_DIR)/tests scripts/run_tests.sh $(COVERAGE_DIR) '$(TEST_FILTER)' || status=1; \
	for job in $$(jobs -p); do wait $$job || status=1; done; \
	echo "+ verilator_coverage --write $(COVERAGE_DIR)/merged.dat"; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat \
	  $$(find $(COVERAGE_DIR)/work -name coverage.dat | sort) || status=1; \
	echo "+ scripts/coverage_report.py $(COVERAGE_DIR)/merged.dat dv/coverage_exclusions --lists $(COVERAGE_LISTS)"; \
	scripts/coverage_report.py $(COVERAGE_DIR)/merged.dat dv/coverage_exclusions \
	  --lists $(COVERAGE_LISTS) --points $(addprefix $(COVERAGE_POINTS)/,$(BUILDS)) \
	  | tee $(COVERAGE_DIR)/report.txt || status=1; \
	exit $$status

# LAYOUT
# Outside the per-landing CI. PNR_ONLY="cmd_large top_small" picks runs of syn/layout/runs.list.
pnr: pnr-runs gls

# Gate-level checks of the small build's synthesized netlist.
gls: gls-runs
