TESTS += test-act
test-act:
	@$(RUN_TEST) act_unit bash dv/unit/act/run.sh
