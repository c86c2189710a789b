# Front-end tests: C model self test, model accuracy, and one top-level run per case

FE_CASES := $(sort $(basename $(notdir $(wildcard dv/tests/cases/*.cfg))))
FE_CASE_TESTS := $(addprefix test-fe-,$(FE_CASES))

TESTS += test-fe-fft test-fe-model-accuracy $(FE_CASE_TESTS)

.PHONY: test-fe-fft test-fe-model-accuracy $(FE_CASE_TESTS) fe-accuracy fe-cases

test-fe-fft:
	@$(RUN_TEST) fe_fft bash dv/fe/run.sh fft

test-fe-model-accuracy:
	@$(RUN_TEST) fe_model_accuracy bash dv/fe/run.sh model-accuracy

$(FE_CASE_TESTS): test-fe-%:
	@$(RUN_TEST) fe_$* bash dv/fe/run.sh case $*

# Longer cases through the RTL, then the accuracy figure over their features
fe-accuracy:
	bash dv/fe/run.sh accuracy

# Regenerate the committed cases
fe-cases:
	$(PYTHON) dv/scripts/gen_cases.py --out dv/tests/cases
