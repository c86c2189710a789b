TESTS += test-common
test-common:
	@$(RUN_TEST) common_wrappers bash dv/unit/common/run.sh
