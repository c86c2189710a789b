# tv_wdec unit test
TESTS += test-wdec
test-wdec:
	@$(RUN_TEST) wdec_unit bash dv/unit/wdec/run.sh
