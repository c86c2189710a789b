TESTS += test-mel
test-mel:
	@$(RUN_TEST) mel_unit bash dv/unit/mel/run.sh
