============
Known issues
============

Each line names a failing test, a missed target, a weakness or a feature not
yet built, with its reason. A test listed here still runs in ``make test`` and
is reported, but its failure does not fail the run.

Failing tests
=============

- ``top_zero_perf_ref25``: in the reference network with 25% of each hidden
  layer's channels dead, the column is busy on live terms for 88.2% of
  pointwise layer 2 and 78.6% of pointwise layer 4, against 92%. Those layers
  drop 42% and 49% of their weights, because zero regions of the features
  add to the dead channels, and past about a third of the weights dropped a
  layer is bound by decoding one weight per cycle, not by the column (18,095
  and 16,122 live terms against 20,480 weights decoded). The hop still meets
  its own target at 1.082 x max(live terms, decoded weights). A faster
  decoder is not part of zero-skipping.
- ``top_zero_stream_perf_ref25``: the reference streaming network with 25%
  of its hidden channels dead takes 19,223 cycles from frame-ready to
  decision, 1.323 x max(live terms, decoded weights) against 1.15 x, and its
  column is busy on live terms for 58.1% to 66.5% of its pointwise layers
  against 92%, because its convolution layers do not skip yet
  (``zero_stream_bitmaps``).
- ``top_zero_stream_perf_ref50``: the same network with 50% of its hidden
  channels dead takes 19,223 cycles, 1.598 x max(live terms, decoded
  weights) against 1.15 x, for the same reason.

Missed targets and open figures
===============================

- ``timing``: the 384 MHz clock is not signed off for the block as a whole.
  tv_act and the requantizer of tv_post are laid out only at reduced size,
  and no run holds the paths between units or the whole gated clock tree.
  ``make synth`` meets 2604 ps for setup at both corners, and the runs of
  ``make pnr`` keep at least 7 ps of hold slack (``tv_mel_ring``, fast
  corner).
- ``pnr_act``: tv_act at its full size (768 words per buffer, sixteen
  ``fakeram7_256x256``) has no layout, so ``make pnr-tv_act`` does not pass
  and is not part of ``make pnr``. Its detailed routing peaked at 21.3 GB in
  its first iteration and did not finish. The reduced run ``tv_act128`` (128
  words per buffer, eight ``fakeram7_64x256``, the same read funnel, write
  ports and pipeline) stands for it and passes, alone on the machine with
  four threads, at a peak of 20.7 GB. The full size, on a die twice as tall
  (430 x 216 um against 430 x 111 um) with 3.6 times the macro area, is not
  expected to fit on a 24 GB machine.
- ``pnr_sched_whole``: tv_sched (43,209 cells, past the 40,000-cell limit)
  did not route whole. Its detailed routing, with other jobs on the machine,
  stopped making progress at 30% of the first iteration at 15.0 GB, so
  ``make pnr-tv_sched`` does not pass. ``make pnr`` lays it out as its feature
  copy, its descriptor unit and its glue, and every part passes
  (``tv_sched_copy`` routed with six threads at a peak of 14.0 GB).
- ``gated_clock_skew``: the block's gated tree (31,340 flops and macros) has
  never been built together with the free-clock units it meets (tv_sched,
  tv_dma and tv_det). The flat netlist allows the gated tree to lag by at
  most 42 ps and lead by at most 45 ps (``make pnr-gated-skew``). Only the
  harness run shows clock tree synthesis balancing the two trees, with 17 ps
  of hold slack from free to gated flops at the fast corner after routing
  (``make pnr-gated-run``).

- ``zero_stream_bitmaps``: the convolution layers of a streaming model do
  not skip. The bitmap word per ring slot, written by tv_post and by the
  feature copy, which the streaming masks need because a slot word packs the
  lines of many channels, is not built, and neither are the descriptor flag,
  the larger footprints and the layer checks that go with it. Streaming FC
  layers skip. The cover point of a bitmap read does not exist yet.
- ``zero_signoff``: synthesis, layout and the gate-level tests have not been
  run on the RTL with zero-skipping. The synthesis, layout and gate-level
  figures in the README and in ``doc/timing.rst`` were measured on the RTL
  before it. The changed units are tv_act, tv_loop, tv_wdec, tv_sched (its
  hop tracking), tv_reg and the wiring of tv_top. The layout harness
  ``tv_loop_gated`` does not yet connect the mask builder's ports, and the
  gate-level hop runs with ``CTRL.ZERO_SKIP`` at 0.

Weaknesses
==========

- ``zero_word_set``: the word set of a full-mode pass counts every word of
  the channel's plane that a tap's run touches, including words that only
  masked lanes read (the last word of the sub-plane above a tile at the top
  of a sub-plane). Such a pass keeps a channel live that is zero wherever it
  is really read. In the C model's self-test this left 60 of 7,318 truly dead
  channels live, in 43 of 2,815 passes.
- ``zero_busy_rule``: the column-busy targets of the full computation (92%
  and 70%) assume that no weight is dropped. In a test with skipping on, a
  layer that drops weights and misses its busy target passes when its window
  is at most 1.15 x max(live terms, weights decoded), the bound of
  zero-skipping. The full-computation figures are measured with skipping off
  by the ``test-top-perf-*-off`` targets.
- ``zero_plane_bound``: the mask builder keeps the word set of a pass in 64
  bits, because the layer rules keep every full-mode plane at 64 words or
  fewer. A later rule that allowed larger planes would need a wider set; a
  bound assertion catches such a plane in simulation only.

- ``fft_rotator_margin``: the first FFT stage's rotator residue lies only
  1.5 dB below that stage's rounding (rms over the test frames). The choice
  was made on rms error at the output with windowed signals. Judged by peak
  error against a full-scale stage LSB, neither candidate rotator would pass
  at the present stage widths.
- ``coverage_asap7``: ``make coverage`` does not cover the ASAP7 macro
  wrappers in ``rtl/asap7``, because they are built only with
  ``TV_ASAP7_MACROS`` for synthesis. The gate-level tests (``make gate``)
  run them in the synthesized netlist, outside CI.
- ``dma_proof_bounded``: the tv_dma proof of ``make formal`` is bounded at
  18 cycles, which holds a reset and one complete 9-beat load, clean or
  failed. Induction and abc pdr did not converge within 5 to 7 minutes. The
  rest of a long image and back-to-back loads are checked only by the bound
  checker in simulation.
- ``crc_proof``: no proof shows that the flat CRC-32 update of tv_dma equals
  the serial definition (a SAT run did not finish in 200 s). The CRC is
  checked against the C reference in the tv_dma unit test and against a
  serial CRC in the bound checker.
- ``unit_port_skew``: a unit run counts its port delays from the clock at
  one of its own flops, so it assumes that the neighbour's tree has the same
  latency. The skew between the trees of two units is not checked by any
  run.
- ``gate_hop_x``: from X the gate-level hop fails (on the netlist of an
  earlier RTL ``irq`` went to X at cycle 9,696; the present netlist was not
  run from X) on X pessimism in tv_col's accumulator adder, which computes
  one bit of the first term of a tile as ``f AND NOT f`` of a net that carries
  the old accumulator bit. ``make gate-hop`` therefore starts from a seeded
  random state, as silicon and the RTL tests do. Its flop model covers the
  eight flops without reset of the library, and the netlist has no latch.
  The planted faults of the gate-level tests were last run against the hop
  from X, not with the random start.
- ``stream_events_classes``: the streaming event tests turn only 6 of the 12
  classes of ``stream_ref_t4`` and 6 of the 15 of ``stream_random_351`` on
  and off. Under the tone and chirp of the testbench's PCM the other classes
  keep a score that hardly moves, mostly 0. In 7 of the 12 classes that turn
  on, OFF lies at most 1 below ON, because the thresholds are chosen first
  for a class that turns on again and meets its refractory count, and only
  then for a hysteresis band.
- ``stream_self_check``: the check that streaming results equal the full-mode
  computation of the causal network compares the C model with itself. Only
  the logits have an independent reference (the packer's NumPy forward pass,
  ``tv_pack.py stream-expect`` in ``test-top-model`` and
  ``stream-dump-check`` in the ``test-top-stream-fc-tpool`` tests), and the
  float network in ``test-top-onnx-stream``.
- ``checker_shared_slot``: with both positions bound to one slot the engine
  checker cannot tell them apart at the ports of tv_sched, so it counts off
  the copies and MODEL_BAD pulses of the hop in model order. No test binds
  both positions to one slot, so that path has never run.
- ``literal_pads``: the streaming lines write their pads and compare widths
  from the localparams, but some lines from before streaming still pad with
  literal widths that hold only for today's values (for example
  ``{5'd0, d_out_ch, 3'd0}`` and ``in_words_s2[6:0]`` in tv_sched_desc and
  ``{4'd0, s3_j}`` in tv_loop_addr). A change of those localparams must be
  checked there by hand.
- ``gate_hop_features``: the gate-level hop sees the features only through
  the two networks, on one frame. A single feature of that frame off by one
  LSB changes no event, and one off by four changes an event in about half
  of the bands. The features are compared exactly only by the RTL tests.
- ``gate_stream_warmup``: ``make gate-hop-stream`` runs a hop inside the
  warm-up, in which no output of a layer reaches the ports. It checks the
  term count, the registers and that no decision is made, and an FC bias
  raised by 64 still passes it. The scores are compared by
  ``gate-hop-stream-decide``, whose image differs only in ``WARMUP``.
