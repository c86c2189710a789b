# tv_loop unit test
TESTS += test-loop
test-loop:
	@$(RUN_TEST) loop_unit bash dv/unit/loop/run.sh
