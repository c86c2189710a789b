============
Known issues
============

Each line names a failing test, a missed target, a weakness or a feature not
yet built, with its reason. A test listed here still runs in ``make test`` and
is reported, but its failure does not fail the run.

Failing tests
=============

- ``top_zero_bands_ref80``: the same as ``top_zero_bands_ref50`` at 80%
  sparsity, where layer 0 is busy for 77.0% of its cycles.
- ``top_zero_bands_ref50``: layer 0 of the reference network on features
  whose tiles 2 to 5 read only zeros is busy for 89.6% of its cycles at 50%
  sparsity, against 92%. The four dead passes are not decoded, as the
  design review's D1 asks, but each leaves 64 bias-only tile-channels that tv_post writes in tile order
  (the first of each channel through the requantizer in two cycles, the
  later ones from the byte store in one). The column fills its two banks and
  two staging entries behind them and stops, about 310 cycles in all.
  Writing a dead pass's words in the cycles that live work leaves free would
  keep the column going, but it changes the order of a layer's writes, which
  the specification and the testbench's write check fix today. Outputs and
  dropped counts match the C model.
- ``top_zero_dw_half``: in the reference network at 80% sparsity with
  exactly half of each depthwise layer's channels dead, depthwise layer 1 is
  busy on live terms for 66.1% of its cycles, against 70% (layers 3 to 9:
  77.4% to 89.4%). Its producer, layer 0, also ends in wholly dead tiles,
  and layer 1's banks wait until tv_post has written layer 0's 448 bias-only
  words, because a layer's writes finish before the next layer's begin.
  Outputs and dropped counts match the C model.
- ``top_zero_stream_mixed50_85``: the reference streaming network at 50%
  sparsity with exactly half of every hidden layer dead, depthwise blocks 1
  to 4 sparse and block 5 dense (live outputs above zero on the largest
  2.7%, 4.5%, 4.7%, 2.6% and 49.7% of their sums), takes 7,241 cycles in
  stream hops 20, 22 and 24, 1.191 x max(6,058 live terms, 6,078 decode
  cycles) in hop 24, where the target allows 6,990. Pointwise layers 2 to 8
  are bound by their decode cycles and layer 10 by its 1,572 live terms.
  The decoder works without a break from layer 0's request to the end
  of layer 10's decode, apart from 12 to 13 cycles at each layer hand-over,
  so layer 9 leaves the column at about the time the decode of layers 0 to
  9 (5,045 cycles) has ended, 101 cycles after the hop start. Layer 10's
  terms can only follow it, and then pooling, the FC layer and the decision
  take about 290 cycles more. The hop is therefore the decode of layers 0
  to 9, the terms of layers 9 and 10, the layer barriers, the hop start and
  the tail, and no decoder lookahead shortens it. Reaching 6,990 cycles
  would take about 250 cycles off the hop start, the hand-overs and the
  tail. The other seven draws of dense and sparse blocks
  meet the target (the worst 1.140 x), as do the twelve draws of one
  density. Outputs, ``PERF_COL_BUSY`` and ``PERF_DROPPED`` match the C
  model, and the dead channels are exactly half of every hidden layer on
  the run.

Missed targets and open figures
===============================

- ``timing``: the 384 MHz clock is not signed off for the block as a whole.
  tv_act and the requantizer of tv_post are laid out only at reduced size,
  and no run holds the paths between units or the whole gated clock tree.
  ``make synth`` meets 2604 ps for setup at both corners, and the runs of
  ``make pnr`` keep at least 7 ps of hold slack (``tv_mel_ring``, fast
  corner), each on the RTL the layout table gives for it (``gru_layout``,
  ``handover_layout``).
- ``pnr_act``: tv_act at its full size (768 words per buffer, sixteen
  ``fakeram7_256x256``) has no layout, so ``make pnr-tv_act`` does not pass
  and is not part of ``make pnr``. Its detailed routing peaked at 21.3 GB in
  its first iteration and did not finish, on the RTL before zero-skipping.
  The reduced run ``tv_act128`` (128 words per buffer, eight
  ``fakeram7_64x256``, the same read funnel, write ports, zero flags and
  pipeline) stands for it and passes on the present RTL, alone on the
  machine with four threads, at a peak of 22.9 GB, within 0.6 GB of the
  machine's memory. The full size, on a die twice as tall
  (430 x 216 um against 430 x 111 um) with 3.6 times the macro area, is not
  expected to fit on a 24 GB machine.
- ``pnr_sched_whole``: tv_sched (43,209 cells, past the 40,000-cell limit)
  did not route whole. Its detailed routing, with other jobs on the machine,
  stopped making progress at 30% of the first iteration at 15.0 GB, so
  ``make pnr-tv_sched`` does not pass. ``make pnr`` lays it out as its feature
  copy, its descriptor unit and its glue, and every part passes
  (``tv_sched_copy`` routed with eight threads at a peak of 15.1 GB).
- ``gated_clock_skew``: the block's gated tree (49,069 flops and macros) has
  never been built together with the free-clock units it meets (tv_sched,
  tv_dma and tv_det). The flat netlist allows the gated tree to lag by at
  most 46 ps and lead by at most 49 ps (``make pnr-gated-skew``). Only the
  harness run shows clock tree synthesis balancing the two trees, with 25 ps
  of hold slack from free to gated flops and 33 ps back at the fast corner
  after routing (``make pnr-gated-run``).

- ``gru_layout``: five runs of units that INT8 dense mode and GRU layers
  changed have not been laid out on the present RTL: ``tv_post_gate``, which
  has no layout yet, ``tv_post_requant4``, ``tv_col``, ``tv_sched_glue`` and
  ``tv_act128`` (because the term tag that tv_act carries grew from 290 to 354
  bits). The layout table gives their figures on the RTL before the feature.
  The first four passed synthesis, placement and global routing on the RTL
  with INT8 dense mode and GRU layers (``make pnr-grt-<run>``), and only their
  detailed routing was missing there. Each must route with no gate-level
  simulation or synthesis beside it, and together they take about two hours,
  with another three for ``tv_act128``. The first detailed routing of
  ``tv_post_gate`` was stopped at 8.2 GB because gate-level simulations shared
  the machine, so it does not count as an attempt. ``tv_col`` now has 40,627
  cells, 627 past the size up to which a unit runs whole.

- ``ci_time``: ``.ci/run`` misses the 120 minutes of CI on two cores, and it
  has not been shown within the README's 30 minutes on eight cores (57.8
  minutes on the tree before the mends below, with other jobs sharing the
  machine). On a clean clone pinned to two cores (``taskset -c 6,7``), with
  layout runs and ``make synth`` on the other six cores, it took 178 minutes:
  lint, elaboration and the 188 tests 140, and the mutants 37. The top-level
  tests alone take 13,637 s of simulation, about 114 minutes on two cores, and
  no test may be dropped to save time. That run also failed, because the
  unmutated ``test-wdec`` ran past the mutant run's old 600 s limit with two
  tests to a core. Since then the shared testbenches are built before any test
  starts (a test waiting on that build was put behind every later test, so the
  longest ran last), each mutant test has a core of its own, and the limits of
  the proofs and the mutant tests guard only against a hang. The present tree
  passed on six cores (``taskset -c 0-5``) in 45.1 minutes, with ``make
  synth`` on the other two, and was not measured on two or on eight. Simulation speed
  is the limit: about 6 to 13 us of simulated time per second, with about 15%
  of the time in Verilator's wide part-select writes and 13% in its check of
  whether assertions are on (``perf`` over 40 seconds of one top-level test).
- ``handover_layout``: the shorter streaming hand-over, the one-cycle
  GAPOOL channel, the step queue with the early stream reports, and then
  the two layers ahead of tv_loop with the deeper step queue changed
  tv_post, tv_loop and tv_wdec. ``tv_loop``, ``tv_loop_gated``,
  ``tv_wdec_decode``, ``tv_wdec_steps``, ``tv_wdec_glue``, ``tv_post_pack``
  and ``tv_post_glue`` are laid out on the present RTL and pass
  (``tv_post_pack`` is the word assembly, which left the glue of tv_post after
  that glue's detailed routing held more than 24 GB in its first iteration).
  ``make synth`` was run on the present RTL and meets 2604 ps for setup at
  both corners, but the gate-level tests (``make gate``) were not run on its
  netlist: their figures come from the netlist of the RTL before the shorter
  hand-over.
  Each gate-level hop takes one to two hours at about 3.4 GB and may not run
  beside a detailed routing past 8 GB.

Weaknesses
==========

- ``zero_word_set``: the word set of a full-mode pass counts every word of
  the channel's plane that a tap's run touches, including words that only
  masked lanes read (the last word of the sub-plane above a tile at the top
  of a sub-plane). Such a pass keeps a channel live that is zero wherever it
  is really read. In the C model's self-test this left 60 of 7,318 truly dead
  channels live, in 43 of 2,815 passes.
- ``zero_plane_bound``: the mask builder keeps the word set of a pass in 64
  bits, because the layer rules keep every full-mode plane at 64 words or
  fewer. A later rule that allowed larger planes would need a wider set; a
  bound assertion catches such a plane in simulation only.

- ``wdec_pass_time``: the pass-time table of the tv_wdec specification bounds
  a pass with dead channels by its terms plus its decode cycles plus 6, as
  if decoding and the column never overlapped, because the step queue, which
  lets them overlap, can fill up. Measured passes come much closer to the larger of the two, and the
  top-level busy targets are met, but the unit test can only catch a large
  regression there. The row for passes without dead channels, the larger of
  terms and decode cycles plus 6, is not a bound for every stream (the
  specification gives a layer that exceeds it), and the unit test has no
  such stream.
- ``wdec_single_steps``: tv_wdec also sends a step alone when its window
  does not hold the five bytes a pair may need, so the hardware's decode
  cycles can exceed the count of the two-step rule that the C model gives.
- ``post_record_supply``: a run of byte-store drains, one-job streaming
  lines or pooled GAPOOL channels in tv_post takes one parameter record per
  cycle, that is one slot word every four cycles, and four-lane FC and TPOOL
  jobs take a slot word each. Such runs wait whenever the slot arbiter falls
  behind, and four-lane jobs whose records start off a slot word wait one
  cycle in four even when it does not. The unit test grants the slot port at
  once.
- ``stream_mask_reads``: the bitmap reads of a streaming mask use the
  byte-zero read port of tv_act, where term reads and writes of the same
  buffer come first. They are normally issued before the layer's barrier,
  but a busy buffer can push them past it, and that wait has not been
  measured at the top level.
- ``mutant_m45_rule``: m45 is proved equivalent on the drop stage of tv_wdec
  under three record rules of tv_wdec. Two of them (records only with room,
  and a dead pass's record only behind a first pass's record) are proved on
  the whole of tv_wdec by ``dv/mutants/equiv/m45_order.sby``, which
  ``make mutants`` does not run. The third (no head step without a record)
  depends on the end-of-pass steps in the step queue's banks and is only
  asserted in simulation by ``tv_wdec_drop_sva``.
- ``mutant_zero_units``: the ten mutant rows drawn from the zero-skipping
  lines fell in tv_act, tv_loop and tv_wdec. None lies on the zero-skipping
  lines of tv_post or tv_sched.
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
- ``post_gate_proof_size``: the gate stage's proof (``formal_post_gate``)
  is complete only for GRU layers of one to four hidden units, in which
  every gate pass is one job. For 5 to 64 units ``formal_post_gate_full``
  is bounded at 32 cycles, which holds the first GRU step only, because
  induction did not close and a bound of 64 was too slow. At four units or
  fewer every NX job is the last of its step, so a state word written after
  every NX job passes the complete proof. The bounded check and the gate
  stage's checker in simulation catch that fault.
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
