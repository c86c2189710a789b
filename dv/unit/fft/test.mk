TESTS += test-fft
test-fft:
	@$(RUN_TEST) fft_unit bash dv/unit/fft/run.sh
