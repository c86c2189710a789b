TESTS += test-reg
test-reg:
	@$(RUN_TEST) reg_unit bash dv/unit/reg/run.sh
