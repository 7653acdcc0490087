# Top-level flow of the mapping block. Tool commands sit in tools/.

SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c

BUILD_DIR ?= build
JOBS ?= $(shell nproc)
BUILDS := large small
TEST_FILTER ?= .

include tools/tools.mk

export JOBS

.PHONY: all lint lint-rtl lint-dv lint-review test elab mutants-ci coverage formal synth pnr gls model

all: lint test elab

# LINT
lint: lint-rtl lint-dv lint-review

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
	@awk '!/^#/ && NF { print $$3, $$4 }' dv/tests.list | sort -u | while read -r list top; do \
	  echo "+ slang -q -Werror --timescale 1ns/1ps -f $$list --top $$top"; \
	  slang -q -Werror --timescale 1ns/1ps -f $$list --top $$top; \
	done
	@echo "lint-dv: clean"

# Every review row and test plan entry must name tests that the test list holds.
lint-review:
	@echo "+ scripts/check_review.py"
	@scripts/check_review.py

# SIMULATION
test:
	@echo "+ scripts/run_tests.sh $(BUILD_DIR)/tests '$(TEST_FILTER)'"
	@scripts/run_tests.sh $(BUILD_DIR)/tests '$(TEST_FILTER)'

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

# SYNTHESIS
synth: synth-runs

# LAYOUT
# Outside the per-landing CI. PNR_ONLY="cmd_large top_small" picks runs of syn/layout/runs.list.
pnr: pnr-runs gls

# Gate-level checks of the small build's synthesized netlist.
gls: gls-runs

# NOT BUILT YET
coverage formal model:
	@echo "make $@: not built yet"
	@exit 1
