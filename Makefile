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

# The CI command: lint, elaboration, every test with the formal proofs beside
# it, then coverage of those tests and the mutants. The proofs use the cores
# that the last long tests leave idle, and their report is printed after
# coverage. A failed proof or test stops the run once both have ended.
check:
	@$(MAKE) --no-print-directory lint
	@$(MAKE) --no-print-directory elab
	@mkdir -p $(BUILD)
	@$(MAKE) --no-print-directory formal > $(BUILD)/formal.log 2>&1 & proofs=$$!; \
	tested=0; $(MAKE) --no-print-directory test || tested=1; \
	proved=0; wait $$proofs || proved=1; \
	if [ $$proved -ne 0 ]; then cat $(BUILD)/formal.log; echo "formal: failed"; fi; \
	[ $$tested -eq 0 ] && [ $$proved -eq 0 ]
	@$(MAKE) --no-print-directory coverage
	@cat $(BUILD)/formal.log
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

# Longest tests first, by their run time in make check on two cores, so that
# the short ones fill the last minutes
SLOW_TESTS := test-top-model test-top-zero-cost test-top-stream-events-ref test-top-onnx-stream \
	test-top-stream-events-random test-wdec test-top-stream-ref30 test-top-stream-perf-ref50-off \
	test-top-zero-onoff-ref test-top-gru-beside-full test-top-stream-ref50 \
	test-top-stream-perf-ref50 test-top-zero-stream-perf-ref25 test-sched test-top-stream-long \
	test-top-stream-fc-tpool-random-224 test-top-onnx test-top-stream-refused \
	test-top-zero-stream-perf-ref50 test-top-model-bad-stream test-top-gru-g2 \
	test-top-stream-ref80 test-top-gru-ref test-top-model-bad-header test-top-zero-reset \
	test-top-two-models test-top-stream-restart test-top-zero-silence \
	test-top-zero-onoff-random-142 test-top-model-bad-bitmap test-top-zero-onoff-stream-ref \
	test-reg test-top-perf-ref30-off $(ZERO_STREAM_DEAD50:%=test-top-zero-stream-dead50-%) \
	$(ZERO_STREAM_EXACT50:%=test-top-zero-stream-exact50-%) \
	$(ZERO_STREAM_MIXED50:%=test-top-zero-stream-mixed50-%) \
	test-colpost test-top-model-bad-gru test-top-perf-ref50-off test-top-stream-two \
	test-top-perf-ref30 test-top-gru-two test-top-model-bad test-top-stream-beside-full \
	test-top-overrun test-top-net-acc test-top-zero-bands-ref50 test-top-corner \
	test-top-zero-perf-ref25 test-top-fc8-full-extreme test-top-model-bad-relu6 \
	test-top-stream-sx2 test-top-perf-ref50
TEST_ORDER := $(filter $(TESTS),$(SLOW_TESTS)) $(filter-out $(SLOW_TESTS),$(TESTS))

# Synthesis, static timing and layout on ASAP7, outside CI
include syn/synth.mk
include $(wildcard syn/pnr/pnr.mk dv/gate/gate.mk)

test-clean:
	@rm -rf $(BUILD)/results $(BUILD)/coverage/data

# The shared testbenches are built before any test starts. A test that waits
# on a build still in progress is put back behind every later test in the
# list, so with both in one make the longest tests would run last.
test: test-clean
	@$(MAKE) --no-print-directory -k top-testbench fe-testbench || true
	@$(MAKE) --no-print-directory -k $(TEST_ORDER) || true
	@dv/scripts/summary.sh $(TESTS)

clean:
	rm -rf $(BUILD)
