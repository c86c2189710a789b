# Zero-skipping: runs with skipping on against the same runs with it off, directed cases
# against the C model, and the cost and speed targets

ZERO_ONOFF := ref stream-ref random-142 stream-random-241
ZERO_RANDOM := 141 142 143 144
ZERO_STREAM_RANDOM := 241 242 243
ZERO_STREAM_DEAD50 := 61 62 63 64 65 66
ZERO_STREAM_EXACT50 := 71 72 73 74 75 76
ZERO_STREAM_MIXED50 := 81 82 83 84 85 86 87 88

TESTS += $(ZERO_ONOFF:%=test-top-zero-onoff-%) test-top-zero-fc-silence test-top-zero-fc-stream \
	test-top-zero-fc-first test-top-zero-fc-last test-top-zero-dw-pw test-top-zero-silence \
	test-top-zero-stride2 test-top-zero-watermark test-top-zero-toggle test-top-zero-reset \
	test-top-zero-stream-bad $(ZERO_RANDOM:%=test-top-zero-random-%) \
	$(ZERO_STREAM_RANDOM:%=test-top-zero-stream-random-%) test-top-zero-cost \
	test-top-zero-perf-ref25 test-top-zero-perf-ref50 test-top-zero-stream-perf-ref25 \
	test-top-zero-stream-perf-ref50 $(ZERO_STREAM_DEAD50:%=test-top-zero-stream-dead50-%) \
	$(ZERO_STREAM_EXACT50:%=test-top-zero-stream-exact50-%) \
	$(ZERO_STREAM_MIXED50:%=test-top-zero-stream-mixed50-%) \
	test-top-zero-stream-two test-top-zero-stream-plain \
	test-top-zero-bands-ref50 test-top-zero-bands-ref80 test-top-zero-dw-half \
	test-top-zero-stream-bands test-top-zero-stream-silence test-top-zero-stream-bad-bands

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

# FC inputs all zero: silence through ReLU, and the first hop of a stream, where the TPOOL
# scales one step to 0. Then only the first or only the last element dead.
test-top-zero-fc-silence:
	@$(RUN_TEST) top_zero_fc_silence bash dv/top/zero_run.sh zero_fc_silence \
		"bound --exact --silence" "fc --dead all" -- +pcm=silence +mel_offset=20 +hops=2 +on=-1
test-top-zero-fc-stream:
	@$(RUN_TEST) top_zero_fc_stream bash dv/top/zero_run.sh zero_stream_tpool \
		"fc --dead all --at-binds --dropped 63" "bound" -- +rebind_at=11 +hops=4 +on=-1
test-top-zero-fc-first:
	@$(RUN_TEST) top_zero_fc_first bash dv/top/zero_run.sh zero_fc_first "fc --dead first" \
		"bound --drops" -- +hops=2 +on=0
test-top-zero-fc-last:
	@$(RUN_TEST) top_zero_fc_last bash dv/top/zero_run.sh zero_fc_last "fc --dead last" \
		"bound --drops" -- +hops=2 +on=0

# Empty depthwise filters and pointwise passes with dead channels, layer 0 on silence and on a
# tone whose far bands are silent, and passes whose mask waits for a plane of one or two tiles
test-top-zero-dw-pw:
	@$(RUN_TEST) top_zero_dw_pw bash dv/top/zero_run.sh zero_dw_pw "bound --drops --partial" -- \
		+pcm=tone +mel_offset=20 +hops=2 +on=0
test-top-zero-silence:
	@$(RUN_TEST) top_zero_silence bash dv/top/zero_run.sh reference_0 "bound --silence --drops" -- \
		+pcm=silence +mel_offset=20 +hops=2 +on=-1
test-top-zero-stride2:
	@$(RUN_TEST) top_zero_stride2 bash dv/top/zero_run.sh minimal "bound --partial" -- \
		+pcm=tone +mel_offset=20 +hops=2 +on=0
test-top-zero-watermark:
	@$(RUN_TEST) top_zero_watermark bash dv/top/zero_run.sh zero_watermark "bound --drops" -- \
		+hops=2 +on=0

# CTRL.ZERO_SKIP between and inside hops, a reset inside a hop, and a weight stream error
# behind dead channels, with skipping on and off
test-top-zero-toggle:
	@$(RUN_TEST) top_zero_toggle bash dv/top/run.sh zero_toggle +model0=zero_dw_pw
test-top-zero-reset:
	@$(RUN_TEST) top_zero_reset bash dv/top/run.sh zero_reset +model0=reference_dead50 \
		+model1=reference_0
test-top-zero-stream-bad:
	@$(RUN_TEST) top_zero_stream_bad bash dv/top/zero_onoff.sh stream_bad --drops stream_bad \
		+model0=zero_stream_bad +model1=minimal_b

# Random legal networks with a dead fraction of their own
$(ZERO_RANDOM:%=test-top-zero-random-%): test-top-zero-random-%:
	@$(RUN_TEST) top_zero_random_$* bash dv/top/zero_run.sh random_dead_$* "bound --drops" -- \
		+hops=2 +on=0
$(ZERO_STREAM_RANDOM:%=test-top-zero-stream-random-%): test-top-zero-stream-random-%:
	@$(RUN_TEST) top_zero_stream_random_$* bash dv/top/zero_run.sh stream_random_dead_$* \
		"bound --drops" -- +hops=12 +on=0 +causal

# Cost where nothing is dead, and speed with 25% and 50% of the hidden channels dead
test-top-zero-cost:
	@$(RUN_TEST) top_zero_cost bash dv/top/zero_cost.sh
test-top-zero-perf-ref25:
	@$(RUN_TEST) top_zero_perf_ref25 bash dv/top/zero_perf.sh reference_dead25 "--busy 92" perf \
		+busy=0
test-top-zero-perf-ref50:
	@$(RUN_TEST) top_zero_perf_ref50 bash dv/top/zero_perf.sh reference_dead50 "" perf +busy=0
test-top-zero-stream-perf-ref25:
	@$(RUN_TEST) top_zero_stream_perf_ref25 bash dv/top/zero_perf.sh stream_ref_dead25 \
		"--busy 92 --second-max 2000" stream_run +perf +busy=0 +on=0
test-top-zero-stream-perf-ref50:
	@$(RUN_TEST) top_zero_stream_perf_ref50 bash dv/top/zero_perf.sh stream_ref_dead50 \
		"--second-max 2000" stream_run +perf +busy=0 +on=0

# The same figure with half of every hidden convolution layer dead, in each draw of weights
# and dead channels, in the hops that run all layers once the rings hold only stream steps
$(ZERO_STREAM_DEAD50:%=test-top-zero-stream-dead50-%): test-top-zero-stream-dead50-%:
	@$(RUN_TEST) top_zero_stream_dead50_$* bash dv/top/zero_hops.sh stream_dead50_$* \
		"--first 20 --hops 3" +hops=23 +on=0

# The same with exactly half of every hidden layer dead in the run, each depthwise layer dead
# where its input is, and the live depthwise outputs 0 in most steps
$(ZERO_STREAM_EXACT50:%=test-top-zero-stream-exact50-%): test-top-zero-stream-exact50-%:
	@$(RUN_TEST) top_zero_stream_exact50_$* bash dv/top/zero_hops.sh stream_exact50_$* \
		"--first 20 --hops 3 --dead-fraction 0.5" +hops=23 +on=0 +steady

# The same with some depthwise blocks dense and some sparse, so the pointwise layers behind
# them change between being bound by their live terms and by their decode cycles
$(ZERO_STREAM_MIXED50:%=test-top-zero-stream-mixed50-%): test-top-zero-stream-mixed50-%:
	@$(RUN_TEST) top_zero_stream_mixed50_$* bash dv/top/zero_hops.sh stream_mixed50_$* \
		"--first 20 --hops 3 --dead-fraction 0.5" +hops=23 +on=0 +steady

# Streaming masks: two dead-channel networks side by side, and the same network without
# bitmaps, whose convolutions must run every weight
test-top-zero-stream-two:
	@$(RUN_TEST) top_zero_stream_two bash dv/top/zero_run.sh stream_ref_dead25 \
		"bound --drops --with stream_ref_dead50" -- +model1=stream_ref_dead50 +hops=6 +on=0
test-top-zero-stream-plain:
	@$(RUN_TEST) top_zero_stream_plain bash dv/top/zero_run.sh stream_ref_plain25 \
		"bound --unskipped" -- +hops=6 +on=0

# Layer 0 on features with silent bands, whose wholly dead tiles are not decoded, and
# depthwise layers with half their inputs dead, drained from the bias bytes
test-top-zero-bands-ref50:
	@$(RUN_TEST) top_zero_bands_ref50 bash dv/top/zero_perf.sh reference_0 \
		"--busy 92 --busy-dw 70 --dead-tiles 2" perf +pcm=bands +mel_offset=20 +busy=0
test-top-zero-bands-ref80:
	@$(RUN_TEST) top_zero_bands_ref80 bash dv/top/zero_perf.sh reference_80 \
		"--ratio 0 --busy 92 --busy-dw 70 --dead-tiles 2" perf +pcm=bands +mel_offset=20 +busy=0
# A stream error in layer 0 on the same features: the passes that are not decoded must still
# report it, with the same output with skipping on and off
test-top-zero-stream-bad-bands:
	@$(RUN_TEST) top_zero_stream_bad_bands bash dv/top/zero_onoff.sh stream_bad_bands --drops \
		stream_bad +model0=reference_past_l0 +model1=minimal_b +pcm=bands +mel_offset=20
test-top-zero-dw-half:
	@$(RUN_TEST) top_zero_dw_half bash dv/top/zero_perf.sh zero_dw_half "--ratio 0 --busy-dw 70" perf \
		+pcm=tone +mel_offset=20 +busy=0

# Layer 0 of a streaming network takes its newest bits from the copy: a tone that never
# gives a zero frame while the last pointwise step before it has channel 0 dead, and silence
test-top-zero-stream-bands:
	@$(RUN_TEST) top_zero_stream_bands bash dv/top/zero_run.sh zero_stream_bands \
		"bound --drops" -- +pcm=tone +mel_offset=20 +hops=12 +on=0
test-top-zero-stream-silence:
	@$(RUN_TEST) top_zero_stream_silence bash dv/top/zero_run.sh stream_ref_0 \
		"bound --drops --silence" -- +pcm=silence +mel_offset=20 +hops=6 +on=-1
