TESTS += test-det
test-det:
	@$(RUN_TEST) det_unit bash dv/unit/det/run.sh
