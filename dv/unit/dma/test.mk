TESTS += test-dma
test-dma:
	@$(RUN_TEST) dma_unit bash dv/unit/dma/run.sh
