TESTS += test-pcm
test-pcm:
	@$(RUN_TEST) pcm_unit bash dv/unit/pcm/run.sh
