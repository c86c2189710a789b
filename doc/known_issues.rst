============
Known issues
============

Each line names a failing test, a missed target, a weakness or a feature not
yet built, with its reason. A test listed here still runs in ``make test`` and
is reported, but its failure does not fail the run.

Failing tests
=============

None.

Missed targets and open figures
===============================

- ``timing``: the 384 MHz clock is not signed off for the block, because not
  every unit has been through layout. Eight runs passed at both corners, with
  18 ps of hold slack at the fast corner as the tightest figure (``tv_pcm``).
  ``make synth`` meets 2604 ps for setup at both corners before layout.
- ``pnr_fft_stage1``: ``make pnr-tv_fft_stage1`` ends with one endpoint
  failing hold at the fast corner by 0.3 ps, the write data bit 28 of the
  first delay line's ``fakeregfile_128x64`` (clock-to-output 51.8 ps against
  the macro's 50 ps hold time and 4.6 ps of skew). The other paths into the
  delay-line macros, which fail by 2 ps in the flat synthesis, were fixed by
  the hold repair. The flow repairs hold with no margin, so the next attempt
  should set a hold margin for the repair (the flow's ``HOLD_SLACK_MARGIN``).
  Setup, routing and DRC are clean. One attempt so far.
- ``pnr_dma``: two attempts at ``make pnr-tv_dma`` have failed. The first
  stopped in the hold repair after clock tree synthesis, with 1,669 endpoints
  failing hold by up to 351 ps, because the port delays counted from the
  clock port. With the port delays counted from a flop's clock, the second
  attempt left 8 endpoints after clock tree synthesis, which 7 hold buffers
  fixed. Its global router then still had overflow after 19 of its 30 extra
  iterations and 77 minutes, and the run was stopped before it wrote its
  congestion report. We expect that the twelve slot macros on a 281 um die
  leave too few tracks near their pins, but this was not confirmed. Placement and
  clock tree synthesis are the best result so far, with no routed timing. A
  larger macro halo or a placement of the macros by hand is the next step.
- ``pnr_col``: ``make pnr-tv_col`` was stopped by hand in the first
  iteration of detailed routing after 50 minutes at 9.9 GB, to free the
  machine's memory for the other runs. No attempt has finished.
- ``pnr_requant4``: the only run of ``tv_post_requant4`` so far (from before
  the operand copies) was killed by the kernel for lack of memory in detailed
  routing at 8.8 GB, while other runs shared the machine. It must run alone.
- ``pnr_runs``: the layout runs of ``tv_wdec``, ``tv_act``, ``tv_sched``,
  ``tv_det_softmax``, ``tv_det_smooth``, ``tv_det_fifo``, ``tv_fft_stage2``,
  ``tv_fft_stage3``, ``tv_fft_split``, ``tv_mel_power``, ``tv_mel_walk``,
  ``tv_mel_band``, ``tv_mel_ring`` and ``tv_post_stage`` have not been
  started, and ``tv_post_param`` was stopped by hand in detailed routing to
  free the machine. The glue at the top of each split unit (for example
  the 7,708 cells of tv_post's dispatcher) has no run.
- ``gated_clock_skew``: the harness run ``tv_loop_gated`` shows clock tree
  synthesis balancing a free and a gated tree across the clock gate, with 30
  ps of hold slack from free to gated flops at the fast corner after routing.
  The block's gated tree (29,253 flops and macros) has never been built
  together with the free flops of tv_sched, where the flat netlist allows the
  gated tree to lag by at most 44 ps and lead by at most 47 ps
  (``make pnr-gated-skew``).

Weaknesses
==========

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
- ``spec_relu6_max``: the specification gives ``RELU6_MAX`` a range of 0 to
  127, but no layer check rejects 128 to 255. The C model follows the
  requantization rule for those values (codes that read as negative), and
  no test loads one.
- ``spec_stream_overrun``: a weight stream that does not decode within
  ``W_BYTES``, or places a weight past the last filter, breaks no layer
  check, so the scheduler runs the model. The C model rejects such an image
  as a bad model, and what the block does with it is not specified. The
  packer never writes such a stream.
- ``unit_port_skew``: a unit run counts its port delays from the clock at
  one of its own flops, so it assumes that the neighbour's tree has the same
  latency. The skew between the trees of two units is not checked by any
  run.
- ``requant_bias_fanout``: the bias operand of the requantizer comes from one
  register in tv_post and reaches all 32 lanes. The 4-lane layout run holds
  only an eighth of that load, unlike the multiplier, shift, clamp and ReLU6
  operands, which have a copy per four lanes.
- ``gate_hop_features``: the gate-level hop sees the features only through
  the two networks, on one frame. A single feature of that frame off by one
  LSB changes no event, and one off by four changes an event in about half
  of the bands. The features are compared exactly only by the RTL tests.
- ``model_bad_header_top``: every image of ``test-top-model-bad`` breaks a
  layer rule. No image with a bad header runs at the top level, where only
  the tv_sched unit test checks the header rules.
