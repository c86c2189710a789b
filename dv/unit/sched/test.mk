TESTS += test-sched
test-sched:
	@$(RUN_TEST) sched_unit bash dv/unit/sched/run.sh
