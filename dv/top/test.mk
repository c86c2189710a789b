# Top-level tests: engine model self-test, then the testbench on tv_top

TESTS += test-top-model test-top-registers test-top-minimal test-top-corner test-top-mixed \
	test-top-slow-bus test-top-reset-apb test-top-reset-axi test-top-reset-pcm \
	test-top-reset-engine test-top-load-errors test-top-overrun test-top-perf-ref50 test-top-perf-ref30 \
	test-top-perf-ref80 test-top-perf-ref50-off test-top-perf-ref30-off test-top-perf-ref80-off \
	test-top-perf-l0 test-top-two-models test-top-onnx \
	test-top-binds test-top-tail-layout test-top-event-overflow test-top-model-bad \
	test-top-model-bad-header test-top-model-bad-size test-top-model-bad-relu6 \
	test-top-apb-back-to-back test-top-reset-layer test-top-event-pop-full

test-top-model:
	@$(RUN_TEST) top_model bash dv/top/model_test.sh
test-top-registers:
	@$(RUN_TEST) top_registers bash dv/top/run.sh registers
test-top-minimal:
	@$(RUN_TEST) top_minimal bash dv/top/run.sh minimal +fe_check
test-top-corner:
	@$(RUN_TEST) top_corner bash dv/top/run.sh corner
test-top-mixed:
	@$(RUN_TEST) top_mixed bash dv/top/run.sh mixed
test-top-slow-bus:
	@$(RUN_TEST) top_slow_bus env TV_SEED=7 bash dv/top/run.sh minimal +slow_bus
test-top-reset-apb:
	@$(RUN_TEST) top_reset_apb bash dv/top/run.sh reset_apb
test-top-reset-axi:
	@$(RUN_TEST) top_reset_axi bash dv/top/run.sh reset_axi
test-top-reset-pcm:
	@$(RUN_TEST) top_reset_pcm bash dv/top/run.sh reset_pcm
test-top-reset-engine:
	@$(RUN_TEST) top_reset_engine bash dv/top/run.sh reset_engine
test-top-reset-layer:
	@$(RUN_TEST) top_reset_layer bash dv/top/run.sh reset_layer
test-top-load-errors:
	@$(RUN_TEST) top_load_errors bash dv/top/run.sh load_errors
test-top-binds:
	@$(RUN_TEST) top_binds bash dv/top/run.sh binds
test-top-tail-layout:
	@$(RUN_TEST) top_tail_layout bash dv/top/run.sh tail_layout
test-top-overrun:
	@$(RUN_TEST) top_overrun bash dv/top/run.sh overrun +apb_gap_max=1
test-top-event-overflow:
	@$(RUN_TEST) top_event_overflow bash dv/top/run.sh event_overflow
test-top-event-pop-full:
	@$(RUN_TEST) top_event_pop_full bash dv/top/run.sh event_pop_full
test-top-model-bad:
	@$(RUN_TEST) top_model_bad bash dv/top/run.sh model_bad
MODEL_BAD_HEADER := bad_magic,bad_layers_0,bad_layers_33,bad_classes_0,bad_classes_17,bad_ly0,bad_lx0
MODEL_BAD_LAST := bad_last_kind,bad_last_classes
test-top-model-bad-header:
	@$(RUN_TEST) top_model_bad_header bash dv/top/run.sh model_bad \
	  +bad=$(MODEL_BAD_HEADER),$(MODEL_BAD_LAST) +bad_first=bad_magic,bad_lx0,bad_last_kind
test-top-model-bad-size:
	@$(RUN_TEST) top_model_bad_size bash dv/top/run.sh model_bad \
	  +bad=bad_image_bytes_low,bad_image_bytes_high +bad_first=bad_image_bytes_high,bad_image_bytes_low
test-top-model-bad-relu6:
	@$(RUN_TEST) top_model_bad_relu6 bash dv/top/run.sh model_bad \
	  +bad=bad_relu6_128,bad_relu6_255 +control=relu6_127 +bad_first=bad_relu6_255
test-top-apb-back-to-back:
	@$(RUN_TEST) top_apb_back_to_back bash dv/top/run.sh apb_back_to_back
test-top-perf-ref50:
	@$(RUN_TEST) top_perf_ref50 bash dv/top/run.sh perf +model0=reference_0 +ratio
test-top-perf-ref30:
	@$(RUN_TEST) top_perf_ref30 bash dv/top/run.sh perf +model0=reference_30
test-top-perf-ref80:
	@$(RUN_TEST) top_perf_ref80 bash dv/top/run.sh perf +model0=reference_80
# The same figures of the full computation, with skipping off
test-top-perf-ref50-off:
	@$(RUN_TEST) top_perf_ref50_off bash dv/top/run.sh perf +model0=reference_0 +ratio +zero_skip=0
test-top-perf-ref30-off:
	@$(RUN_TEST) top_perf_ref30_off bash dv/top/run.sh perf +model0=reference_30 +zero_skip=0
test-top-perf-ref80-off:
	@$(RUN_TEST) top_perf_ref80_off bash dv/top/run.sh perf +model0=reference_80 +zero_skip=0
test-top-perf-l0:
	@$(RUN_TEST) top_perf_l0 bash dv/top/perf_l0.sh
test-top-two-models:
	@$(RUN_TEST) top_two_models bash dv/top/run.sh two_models
test-top-onnx:
	@$(RUN_TEST) top_onnx bash dv/top/onnx_test.sh

# Weight stream errors, each image beside a good model in the same hops
TESTS += test-top-stream-short test-top-stream-mid test-top-stream-past test-top-stream-zero \
	test-top-stream-overlap test-top-stream-repeat test-top-stream-random-118-119 \
	test-top-stream-random-121-124

test-top-stream-short:
	@$(RUN_TEST) top_stream_short bash dv/top/run.sh stream_bad +model0=stream_short +model1=minimal_b
test-top-stream-mid:
	@$(RUN_TEST) top_stream_mid bash dv/top/run.sh stream_bad +model0=minimal +model1=stream_mid
test-top-stream-past:
	@$(RUN_TEST) top_stream_past bash dv/top/run.sh stream_bad +model0=stream_past +model1=minimal_b
test-top-stream-zero:
	@$(RUN_TEST) top_stream_zero bash dv/top/run.sh stream_bad +model0=stream_zero +model1=minimal_b
test-top-stream-overlap:
	@$(RUN_TEST) top_stream_overlap bash dv/top/run.sh stream_bad +model0=stream_overlap \
		+model1=minimal_b +overlap
test-top-stream-repeat:
	@$(RUN_TEST) top_stream_repeat bash dv/top/run.sh stream_bad +model0=minimal +model1=stream_short \
		+hops=2
test-top-stream-random-118-119:
	@$(RUN_TEST) top_stream_random_118_119 bash dv/top/run.sh stream_bad +model0=stream_random_118 \
		+model1=random_119
test-top-stream-random-121-124:
	@$(RUN_TEST) top_stream_random_121_124 bash dv/top/run.sh stream_bad +model0=random_121 \
		+model1=stream_random_124

# Streaming models, every write, term, logit and decision against the C model
STREAM_RANDOM := 201 202 204
# FOOT0 of 769 comes first, since a streaming image bound beside it would be refused
MODEL_BAD_STREAM := bad_foot0_769,bad_stream_lx0,bad_stream_pad,bad_stream_depth,bad_tpool_depth
MODEL_BAD_RINGS := bad_ring_overlap,bad_ring_buffer,bad_out_buffer,bad_ring_words,bad_ring_foot

TESTS += test-top-stream-ref30 test-top-stream-ref50 test-top-stream-ref80 test-top-stream-perf-ref50 test-top-stream-perf-ref50-off \
	test-top-stream-two test-top-stream-two-perf test-top-stream-beside-full test-top-stream-refused \
	test-top-stream-s2r3 test-top-stream-sx2 test-top-stream-sy4 test-top-stream-long \
	test-top-stream-c128 test-top-stream-c256 test-top-stream-restart test-top-stream-binds \
	test-top-stream-reset test-top-model-bad-stream test-top-model-bad-bitmap \
	$(STREAM_RANDOM:%=test-top-stream-random-%) \
	test-top-stream-random-207 test-top-onnx-stream test-top-stream-events-ref \
	test-top-stream-events-random

test-top-stream-ref30:
	@$(RUN_TEST) top_stream_ref30 bash dv/top/run.sh stream_run +model0=stream_ref_30 +perf
test-top-stream-ref50:
	@$(RUN_TEST) top_stream_ref50 bash dv/top/run.sh stream_run +model0=stream_ref_0 +perf
test-top-stream-ref80:
	@$(RUN_TEST) top_stream_ref80 bash dv/top/run.sh stream_run +model0=stream_ref_80 +perf
test-top-stream-perf-ref50:
	@$(RUN_TEST) top_stream_perf_ref50 bash dv/top/run.sh stream_run +model0=stream_ref_1 +perf +ratio
test-top-stream-perf-ref50-off:
	@$(RUN_TEST) top_stream_perf_ref50_off bash dv/top/run.sh stream_run +model0=stream_ref_1 +perf +ratio \
		+zero_skip=0
test-top-stream-two:
	@$(RUN_TEST) top_stream_two bash dv/top/run.sh stream_run +model0=stream_ref_0 \
		+model1=stream_ref_1 +hops=6 +on=0 +swap
test-top-stream-two-perf:
	@$(RUN_TEST) top_stream_two_perf bash dv/top/run.sh stream_run +model0=stream_ref_0 \
		+model1=stream_ref_1 +hops=1 +on=-1 +perf
test-top-stream-beside-full:
	@$(RUN_TEST) top_stream_beside_full bash dv/top/run.sh stream_run +model0=stream_ref_0 \
		+model1=mixed +hops=6 +swap
test-top-stream-refused:
	@$(RUN_TEST) top_stream_refused bash dv/top/run.sh stream_refused
test-top-stream-s2r3:
	@$(RUN_TEST) top_stream_s2r3 bash dv/top/run.sh stream_run +model0=stream_s2r3 +rebind_at=5
test-top-stream-sx2:
	@$(RUN_TEST) top_stream_sx2 bash dv/top/run.sh stream_run +model0=stream_sx2
test-top-stream-sy4:
	@$(RUN_TEST) top_stream_sy4 bash dv/top/run.sh model_bad +bad=stream_sy4 +control=stream_sx2 \
		+bad_first=stream_sy4
test-top-stream-long:
	@$(RUN_TEST) top_stream_long bash dv/top/run.sh stream_run +model0=stream_long +warmup=258
test-top-stream-c128:
	@$(RUN_TEST) top_stream_c128 bash dv/top/run.sh stream_run +model0=stream_c128
test-top-stream-c256:
	@$(RUN_TEST) top_stream_c256 bash dv/top/run.sh stream_run +model0=stream_c256
test-top-stream-restart:
	@$(RUN_TEST) top_stream_restart bash dv/top/run.sh stream_restart
test-top-stream-binds:
	@$(RUN_TEST) top_stream_binds bash dv/top/run.sh stream_binds
test-top-stream-reset:
	@$(RUN_TEST) top_stream_reset bash dv/top/run.sh stream_reset
test-top-model-bad-stream:
	@$(RUN_TEST) top_model_bad_stream bash dv/top/run.sh model_bad \
		+bad=$(MODEL_BAD_STREAM),$(MODEL_BAD_RINGS),bad_tpool_full \
		+bad_first=bad_stream_lx0,bad_ring_buffer,bad_tpool_full
# RING_BITMAP outside a streaming convolution, or without room for the bitmap word, and a full
# model that has the flag everywhere, where it is not looked at
test-top-model-bad-bitmap:
	@$(RUN_TEST) top_model_bad_bitmap bash dv/top/run.sh model_bad \
		+bad=bad_bitmap_gapool,bad_bitmap_tpool,bad_bitmap_fc,bad_bitmap_words,bad_bitmap_words_dw \
		+control=bitmap_full +bad_first=bad_bitmap_words

$(STREAM_RANDOM:%=test-top-stream-random-%): test-top-stream-random-%:
	@$(RUN_TEST) top_stream_random_$* bash dv/top/run.sh stream_run +model0=stream_random_$* +hops=8 \
		+on=0 +causal

# A random network with a short warm-up, run past it with events
test-top-stream-random-207:
	@$(RUN_TEST) top_stream_random_207 bash dv/top/run.sh stream_run +model0=stream_random_207 +causal

# Thresholds chosen from the C model's scores of a first run, so that classes turn on, off
# and on again, with an overrun or a bind between two streams
test-top-stream-events-ref:
	@$(RUN_TEST) top_stream_events_ref bash dv/top/stream_events_test.sh stream_ref_t4 +chan=0 \
		+smooth=2 +hops=40 +restart=overrun
test-top-stream-events-random:
	@$(RUN_TEST) top_stream_events_random bash dv/top/stream_events_test.sh stream_random_351 \
		+chan=1 +smooth=3 +hops=48 +restart=bind

# Float agreement of the streaming reference network after its warm-up
test-top-onnx-stream:
	@$(RUN_TEST) top_onnx_stream bash dv/top/onnx_stream_test.sh

# A streaming model that hands over no layer in its odd hops, with a bad header after it
TESTS += test-top-stream-bad-header

test-top-stream-bad-header:
	@$(RUN_TEST) top_stream_bad_header bash dv/top/run.sh stream_bad_header \
		+model0=stream_decimate +model1=bad_magic

# Layers that retire no term, whose EOP tokens and padding taps go out without waiting for the
# watermark: a streaming layer 0 whose token is still in tv_act at the copy's first write, the
# same layer failing at its first entry, and a convolution ahead of an AVGPOOL
TESTS += test-top-pruned-stream test-top-pruned-stream-bad test-top-pruned-pool

test-top-pruned-stream:
	@$(RUN_TEST) top_pruned_stream bash dv/top/run.sh stream_run +model0=stream_pruned +on=0 \
		+perf +busy=0
test-top-pruned-stream-bad:
	@$(RUN_TEST) top_pruned_stream_bad bash dv/top/run.sh stream_bad +model0=stream_pruned_past \
		+model1=minimal_b +hops=2
test-top-pruned-pool:
	@$(RUN_TEST) top_pruned_pool bash dv/top/run.sh stream_run +model0=pruned_pool +hops=2 +on=0 \
		+perf +busy=0
