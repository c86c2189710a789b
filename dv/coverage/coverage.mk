# RTL line and branch coverage and the cover points, from the data of make test

# Every test build counts coverage unless COVERAGE=0
COVERAGE ?= 1
export TV_COVERAGE := $(COVERAGE)

# Tests that run no simulation and so leave no coverage data
COVERAGE_NO_SIM := top_model,fe_fft,fe_model_accuracy,top_gru_step

.PHONY: coverage
coverage:
	@$(PYTHON) dv/coverage/report.py --build $(BUILD) --no-sim $(COVERAGE_NO_SIM)
