TESTS += test-colpost
test-colpost:
	@$(RUN_TEST) colpost_unit bash dv/unit/colpost/run.sh
