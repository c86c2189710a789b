# Streaming networks with a TPOOL behind an FC, restarted past the warm-up, against the C
# model and the NumPy pass

TESTS += test-top-stream-fc-tpool test-top-stream-fc-tpool-s2 test-top-stream-fc-tpool-random-224

test-top-stream-fc-tpool:
	@$(RUN_TEST) top_stream_fc_tpool bash dv/top/stream_numpy_test.sh stream_fc_tpool \
		+warmup=8 +rebind_at=21 +hops=40 +causal
test-top-stream-fc-tpool-s2:
	@$(RUN_TEST) top_stream_fc_tpool_s2 bash dv/top/stream_numpy_test.sh stream_fc_tpool_s2 \
		+warmup=24 +rebind_at=31 +hops=48 +causal
test-top-stream-fc-tpool-random-224:
	@$(RUN_TEST) top_stream_fc_tpool_random_224 bash dv/top/stream_numpy_test.sh \
		stream_fc_tpool_random_224 +rebind_at=41 +hops=60 +causal
