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
FILELISTS := rtl/tv_top.f rtl/tv_top_syn.f
VERIBLE_FORMAT ?= verible-verilog-format

.PHONY: all check lint test elab clean test-clean formal mutants
all: check

# The CI command: lint, elaboration, every test, then coverage of those
# tests, the formal proofs and the mutants
check:
	@$(MAKE) --no-print-directory lint
	@$(MAKE) --no-print-directory elab
	@$(MAKE) --no-print-directory test
	@$(MAKE) --no-print-directory coverage
	@$(MAKE) --no-print-directory formal
	@$(MAKE) --no-print-directory mutants

# Lint: Verilator -Wall and slang on every shipped file list, then Verible
# formatting of every RTL file. The synthesis build gets port stubs of the
# PDK macros, which the flow reads from their libraries.
lint:
	@mkdir -p $(BUILD)/lint
	@set -e; for f in $(FILELISTS); do \
	  stubs=""; \
	  if [ "$$f" = rtl/tv_top_syn.f ]; then stubs="-f rtl/asap7/lint/stubs.f"; fi; \
	  echo "verilator lint $$f"; \
	  $(VERILATOR) --lint-only -Wall -I$(RTL_INC) rtl/lint/waivers.vlt -f $$f $$stubs --top-module tv_top; \
	  echo "slang $$f"; \
	  $(SLANG) -q -I $(RTL_INC) -f $$f $$stubs --top tv_top; \
	done
	@echo "verible format rtl"
	@command -v $(VERIBLE_FORMAT) >/dev/null || { echo "lint: $(VERIBLE_FORMAT) not found"; exit 1; }
	@status=0; for f in $$(find rtl -name '*.v' -o -name '*.vh' | sort); do \
	  $(VERIBLE_FORMAT) --verify "$$f" >/dev/null 2>&1 || { echo "format differs: $$f"; status=1; }; \
	done; exit $$status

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

ifeq ($(wildcard dv/formal/formal.mk),)
formal:
	@echo "formal: dv/formal/formal.mk is missing, so no proof has run"; exit 1
endif
ifeq ($(wildcard dv/mutants/mutants.mk),)
mutants:
	@echo "mutants: dv/mutants/mutants.mk is missing, so no mutant has run"; exit 1
endif

# The shared testbenches are built before the tests that use them fan out
.PHONY: top-testbench fe-testbench
top-testbench:
	@bash dv/top/build.sh
fe-testbench:
	@bash dv/fe/run.sh testbench
$(filter-out test-top-model,$(filter test-top-%,$(TESTS))): top-testbench
$(FE_CASE_TESTS): fe-testbench

# Longest tests first, so that the short ones fill the last minutes
SLOW_TESTS := test-colpost test-top-onnx-stream test-top-stream-ref30 test-top-stream-ref50 \
	test-top-stream-perf-ref50 test-top-stream-long test-top-model-bad-stream test-top-stream-refused \
	test-top-stream-ref80 test-top-stream-restart test-top-stream-two test-top-stream-sx2 \
	test-top-net-random-106 test-top-net-random-107 test-top-net-random-108 \
	test-top-net-random-109-110 test-sched test-reg test-top-net-conv5-a test-act test-top-model \
	test-top-net-conv5-b test-det test-common test-mel test-fft test-top-net-pool test-top-onnx \
	test-dma test-wdec test-top-two-models test-pcm test-top-perf-ref30 test-top-overrun \
	test-top-gru-beside-full test-top-gru-g2 test-top-gru-ref test-top-model-bad-gru \
	test-top-fc8-full-extreme
TEST_ORDER := $(filter $(TESTS),$(SLOW_TESTS)) $(filter-out $(SLOW_TESTS),$(TESTS))

# Synthesis, static timing and layout on ASAP7, outside CI
include syn/synth.mk
include $(wildcard syn/pnr/pnr.mk dv/gate/gate.mk)

test-clean:
	@rm -rf $(BUILD)/results $(BUILD)/coverage/data

test: test-clean
	@$(MAKE) --no-print-directory -k top-testbench fe-testbench $(TEST_ORDER) || true
	@dv/scripts/summary.sh $(TESTS)

clean:
	rm -rf $(BUILD)
