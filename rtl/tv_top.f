// Tarvisio-KWS RTL, simulation and lint build
+incdir+rtl/include
rtl/common/tv_clock_gate.v
rtl/common/tv_fifo.v
rtl/common/tv_fifo_2w.v
rtl/common/tv_ram_1r1w.v
rtl/common/tv_ram_1r1w_array.v
rtl/common/tv_ram_sp.v
rtl/common/tv_ram_sp_array.v
rtl/ctrl/tv_dma.v
rtl/ctrl/tv_dma_crc64.v
rtl/ctrl/tv_dma_issue.v
rtl/ctrl/tv_dma_slots.v
rtl/ctrl/tv_reg.v
rtl/ctrl/tv_reg_dispatch.v
rtl/eng/tv_act.v
rtl/eng/tv_col.v
rtl/eng/tv_det.v
rtl/eng/tv_det_avg_rom.v
rtl/eng/tv_det_exp_rom.v
rtl/eng/tv_det_fifo.v
rtl/eng/tv_det_recip_rom.v
rtl/eng/tv_det_smooth.v
rtl/eng/tv_det_softmax.v
rtl/eng/tv_gate_sigmoid_rom.v
rtl/eng/tv_gate_tanh_rom.v
rtl/eng/tv_loop.v
rtl/eng/tv_loop_addr.v
rtl/eng/tv_loop_mask.v
rtl/eng/tv_loop_report.v
rtl/eng/tv_loop_gru.v
rtl/eng/tv_post.v
rtl/eng/tv_post_stage.v
rtl/eng/tv_post_pool.v
rtl/eng/tv_post_param.v
rtl/eng/tv_post_requant.v
rtl/eng/tv_post_pack.v
rtl/eng/tv_post_combine.v
rtl/eng/tv_post_gate.v
rtl/eng/tv_post_gate_job.v
rtl/eng/tv_post_gate_unit.v
rtl/eng/tv_sched.v
rtl/eng/tv_sched_bind.v
rtl/eng/tv_sched_copy.v
rtl/eng/tv_sched_desc.v
rtl/eng/tv_sched_gru.v
rtl/eng/tv_sched_stream.v
rtl/eng/tv_sched_track.v
rtl/eng/tv_wdec.v
rtl/eng/tv_wdec_csd.v
rtl/eng/tv_wdec_decode.v
rtl/eng/tv_wdec_dense.v
rtl/eng/tv_wdec_dense8.v
rtl/eng/tv_wdec_digit.v
rtl/eng/tv_wdec_drop.v
rtl/eng/tv_wdec_fetch.v
rtl/eng/tv_wdec_find.v
rtl/eng/tv_wdec_radix.v
rtl/eng/tv_wdec_recode8.v
rtl/eng/tv_wdec_steps.v
rtl/eng/tv_wdec_walk.v
rtl/fe/tv_fft.v
rtl/fe/tv_fft_butterfly.v
rtl/fe/tv_fft_rotator.v
rtl/fe/tv_fft_split.v
rtl/fe/tv_fft_stage.v
rtl/fe/tv_fft_twiddle.v
rtl/fe/tv_fft_twiddle_rom512.v
rtl/fe/tv_fft_twiddle_rom64.v
rtl/fe/tv_hann_rom.v
rtl/fe/tv_log2_rom.v
rtl/fe/tv_mel.v
rtl/fe/tv_mel_acc.v
rtl/fe/tv_mel_band.v
rtl/fe/tv_mel_power.v
rtl/fe/tv_mel_ring.v
rtl/fe/tv_mel_walk.v
rtl/fe/tv_mel_weigh.v
rtl/fe/tv_pcm.v
rtl/fe/tv_pcm_peak.v
rtl/fe/tv_pcm_preemph.v
rtl/fe/tv_pcm_window.v
rtl/top/tv_top.v
