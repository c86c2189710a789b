# Zero-skipping: runs with skipping on against the same runs with it off

ZERO_ONOFF := ref stream-ref random-142 stream-random-241

TESTS += $(ZERO_ONOFF:%=test-top-zero-onoff-%)

# Every layer output, logit and event alike with skipping on and off
.PHONY: test-top-zero-onoff
test-top-zero-onoff: $(ZERO_ONOFF:%=test-top-zero-onoff-%)

test-top-zero-onoff-ref:
	@$(RUN_TEST) top_zero_onoff_ref bash dv/top/zero_onoff.sh onoff_ref stream_run \
		+model0=reference_0 +hops=3
test-top-zero-onoff-stream-ref:
	@$(RUN_TEST) top_zero_onoff_stream_ref bash dv/top/zero_onoff.sh onoff_stream_ref stream_run \
		+model0=stream_ref_0 +hops=12
test-top-zero-onoff-random-142:
	@$(RUN_TEST) top_zero_onoff_random_142 bash dv/top/zero_onoff.sh onoff_random_142 --drops \
		stream_run +model0=random_dead_142 +hops=3 +on=0
test-top-zero-onoff-stream-random-241:
	@$(RUN_TEST) top_zero_onoff_stream_random_241 bash dv/top/zero_onoff.sh \
		onoff_stream_random_241 --drops stream_run +model0=stream_random_dead_241 +hops=12 +on=0
