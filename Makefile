# Tarvisio-KWS build and check targets

SHELL := /bin/bash
BUILD ?= build
export TV_BUILD := $(BUILD)
RTL_INC := rtl/include
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
RUN_TEST = TV_TARGET=$@ dv/scripts/run_test.sh

# Shipped file lists
FILELISTS := rtl/tv_top.f

.PHONY: all check lint test elab clean test-clean
all: check

# The CI command: lint, elaboration, then every test
check:
	@$(MAKE) --no-print-directory lint
	@$(MAKE) --no-print-directory elab
	@$(MAKE) --no-print-directory test

# Lint: Verilator -Wall and slang on every shipped file list
lint:
	@mkdir -p $(BUILD)/lint
	@set -e; for f in $(FILELISTS); do \
	  echo "verilator lint $$f"; \
	  $(VERILATOR) --lint-only -Wall -I$(RTL_INC) rtl/lint/waivers.vlt -f $$f --top-module tv_top; \
	  echo "slang $$f"; \
	  $(SLANG) -q -I $(RTL_INC) -f $$f --top tv_top; \
	done

# Elaboration: Yosys reads the whole design and rejects latches, loops,
# undriven and multiply driven nets
elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# Unit and top-level tests; each test.mk adds its test-* targets to TESTS
TESTS :=
include $(sort $(wildcard dv/unit/*/test.mk))
include $(sort $(wildcard dv/fe/test.mk))
include $(sort $(wildcard dv/top/*.mk))

# Closure targets: coverage, formal proofs and mutants
include $(sort $(wildcard dv/coverage/*.mk dv/formal/*.mk dv/mutants/*.mk))

# Synthesis, static timing and layout on ASAP7, outside CI
include syn/synth.mk
include $(sort $(wildcard syn/pnr/*.mk dv/gate/*.mk))

test-clean:
	@rm -rf $(BUILD)/results

test: test-clean
	@$(MAKE) --no-print-directory -k $(TESTS) || true
	@dv/scripts/summary.sh $(TESTS)

clean:
	rm -rf $(BUILD)
