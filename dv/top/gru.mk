# GRU layers and INT8 dense mode: networks against the C model, onnxruntime and float64,
# restarts, skipping, layer rules and the speed figures

# Paced hops with short sample gaps, since these networks run a hop in a few thousand cycles
GRU_PACE := +pace_min=2 +pace_max=6
MODEL_BAD_GRU := bad_gru_full,bad_gru_h65,bad_gru_no_w8,bad_gru_clamp,bad_gru_plane,bad_gru_last
MODEL_BAD_GRU_RING := bad_gru_ring_r1,bad_gru_ring_buf,bad_gru_area
MODEL_BAD_W8 := bad_w8_conv,bad_gate_conv,bad_fc8_area

TESTS += test-top-gru-ref test-top-gru-step test-top-gru-g2 test-top-gru-shape-h1-h63 \
	test-top-gru-shape-i1-imax test-top-fc8-full test-top-fc8-full-extreme \
	test-top-fc8-stream-12-32 test-top-fc8-stream-33-64 test-top-gru-restart \
	test-top-gru-beside-full test-top-gru-two test-top-zero-onoff-gru-ref \
	test-top-zero-onoff-gru-g2 test-top-gru-sparse-x test-top-model-bad-gru \
	test-top-model-bad-w8 test-top-gru-perf-ref50 test-top-fc8-perf-stream

# The reference GRU network over 206 hops, every class on at its first decision, then the
# top class against the ONNX GRU from hop WARMUP on
test-top-gru-ref:
	@$(RUN_TEST) top_gru_ref bash dv/top/gru_onnx_test.sh gru_ref_0 +hops=206 +warmup=2 +on=0 \
		+first_decision $(GRU_PACE)
test-top-gru-step:
	@$(RUN_TEST) top_gru_step bash dv/top/gru_step_test.sh

# Stride-2 layer 0, an FC that runs only on new steps, then the GRU, over 206 hops
test-top-gru-g2:
	@$(RUN_TEST) top_gru_g2 bash dv/top/gru_onnx_test.sh gru_g2 +hops=206 +on=0 \
		+first_decision $(GRU_PACE)

# H of 1 and 63, I of 1 and 168 (the most that fits a slot with H = 8, behind an FC of
# three groups), two at a time
test-top-gru-shape-h1-h63:
	@$(RUN_TEST) top_gru_shape_h1_h63 bash dv/top/run.sh stream_run +model0=gru_h1 \
		+model1=gru_h63 +hops=12 +on=0 +on1=20 +first_decision +causal $(GRU_PACE)
test-top-gru-shape-i1-imax:
	@$(RUN_TEST) top_gru_shape_i1_imax bash dv/top/run.sh stream_run +model0=gru_i1 \
		+model1=gru_imax +hops=12 +on=0 +on1=20 +first_decision +causal $(GRU_PACE)

# INT8 FC layers: the full reference model with its FC in W8 (one measured hop, with the FC
# figure), one hop of the same with weights -128, 127 and four-digit values, and streaming
# FCs of 12, 32, 33 and 64 outputs with those weights
test-top-fc8-full:
	@$(RUN_TEST) top_fc8_full bash dv/top/gru_perf.sh fc8_full "--fc-budget --min-fc 1" perf \
		+model0=fc8_full
test-top-fc8-full-extreme:
	@$(RUN_TEST) top_fc8_full_extreme bash dv/top/run.sh stream_run +model0=fc8_full_extreme \
		+hops=1 +on=20
test-top-fc8-stream-12-32:
	@$(RUN_TEST) top_fc8_stream_12_32 bash dv/top/run.sh stream_run +model0=fc8_stream_12 \
		+model1=fc8_stream_32 +hops=12 +on=0 +on1=20 +first_decision +causal $(GRU_PACE)
test-top-fc8-stream-33-64:
	@$(RUN_TEST) top_fc8_stream_33_64 bash dv/top/run.sh stream_run +model0=fc8_stream_33 \
		+model1=fc8_stream_64 +hops=12 +on=0 +on1=20 +first_decision +causal $(GRU_PACE)

# A bind, an overrun and a reset inside the GRU layer, each followed by a new stream
test-top-gru-restart:
	@$(RUN_TEST) top_gru_restart bash dv/top/run.sh gru_restart +model0=gru_ref_0 $(GRU_PACE)

# Two models, every hop measured with PCM at the minimum spacing: the full reference model
# beside the reference GRU network, then two GRU networks, each pair in both positions
test-top-gru-beside-full:
	@$(RUN_TEST) top_gru_beside_full bash dv/top/run.sh stream_run +model0=reference_0 \
		+model1=gru_ref_0 +hops=3 +swap +measured +on=0 +on1=-1
test-top-gru-two:
	@$(RUN_TEST) top_gru_two bash dv/top/run.sh stream_run +model0=gru_ref_0 +model1=gru_ref_1 \
		+hops=12 +swap +measured +on=0 +on1=-1 +causal

# Skipping on and off alike, and short gate passes right after a restart with x mostly zero
test-top-zero-onoff-gru-ref:
	@$(RUN_TEST) top_zero_onoff_gru_ref bash dv/top/zero_onoff.sh onoff_gru_ref --drops \
		stream_run +model0=gru_ref_0 +hops=12 +on=0 $(GRU_PACE)
test-top-zero-onoff-gru-g2:
	@$(RUN_TEST) top_zero_onoff_gru_g2 bash dv/top/zero_onoff.sh onoff_gru_g2 --drops \
		stream_run +model0=gru_g2 +hops=12 +on=0 $(GRU_PACE)
test-top-gru-sparse-x:
	@$(RUN_TEST) top_gru_sparse_x bash dv/top/gru_perf.sh gru_sparse_x \
		"--gru-budget live --gru-sparse 200 --min-gru 6" stream_run +model0=gru_ref_dead90 \
		+rebind_at=5 +hops=8 +on=-1 +causal $(GRU_PACE)

# Layer rules of the GRU and of W8, each image beside minimal
test-top-model-bad-gru:
	@$(RUN_TEST) top_model_bad_gru bash dv/top/run.sh model_bad +bad=$(MODEL_BAD_GRU) \
		+bad_first=$(MODEL_BAD_GRU_RING) +control=gru_ref_0 +run_gap_min=2 +run_gap_max=6
test-top-model-bad-w8:
	@$(RUN_TEST) top_model_bad_w8 bash dv/top/run.sh model_bad +bad=$(MODEL_BAD_W8) \
		+bad_first=bad_w8_conv +control=fc8_stream_12 +run_gap_min=2 +run_gap_max=6

# The GRU layer and the hop of the reference GRU network at 50% sparsity, over paced hops and
# then a measured hop of every layer and one of copy and FC
test-top-gru-perf-ref50:
	@$(RUN_TEST) top_gru_perf_ref50 bash dv/top/gru_perf.sh gru_perf_ref50 \
		"--gru-budget elements --gru-busy 92 --hop-max 3200 --min-gru 4" \
		stream_run +model0=gru_ref_0 +hops=6 +on=0 +perf $(GRU_PACE)

# INT8 FC layers of one, two and three groups: the FC of 64 to 168 in front of the GRU of
# gru_imax and its FC of 8 to 12, whose input h' is seldom zero, and the FCs of 64 to 64 and
# of 64 to 12 of fc8_stream_64
test-top-fc8-perf-stream:
	@$(RUN_TEST) top_fc8_perf_stream bash dv/top/gru_perf.sh fc8_perf_stream \
		"--fc-budget --min-fc 36" stream_run +model0=gru_imax +model1=fc8_stream_64 +hops=12 \
		+on=-1 $(GRU_PACE)
