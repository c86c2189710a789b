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
  every unit has been through layout. Fifteen runs passed at both corners,
  with 14 ps of hold slack at the fast corner as the tightest figure
  (``tv_fft_stage1``). ``make synth`` meets 2604 ps for setup at both corners
  before layout.
- ``pnr_dma``: no run of ``tv_dma`` has passed. The first three failed in
  the hold repair (port delays counted from the clock port), in global
  routing (overflow around twelve slot macros packed with a 2 um halo) and in
  detailed routing, which grew to 14.8 GB in the first tenth of its first
  iteration with four threads and was stopped. The macros are now placed in
  column pairs whose pin edges face 36 um channels. The fourth run was
  stopped after 50 minutes in the placer's routability loop, which the run
  now skips. The fifth finished with every net routed and no router
  violation, at a peak of 14.9 GB with two threads, and meets setup at both
  corners. It fails hold at the fast corner on 31 endpoints by up to 15.5 ps,
  write data pins of the slot macros whose clock arrives about 50 ps after
  that of the ``packed_word`` flops driving them. At that size the routing
  leaves no room for another layout run beside it.
- ``pnr_requant4``: no run of ``tv_post_requant4`` has finished. The first,
  from before the operand copies, was killed by the kernel for lack of memory
  in detailed routing at 8.8 GB while three other runs shared the machine.
  The second was stopped in detailed routing at 6.9 GB to keep the machine
  from running out of memory when the detailed routing of ``tv_dma`` grew past
  14 GB.
- ``pnr_mel_ring``: the first run of ``tv_mel_ring`` (15,483 cells) was
  stopped by hand a tenth of the way into detailed routing at 8.1 GB, when
  four detailed routings at once had left the machine with 0.2 GB.
  ``tv_col`` needed 11.0 GB for all of its routing at 38,391 cells, so the
  four ``fakeram7_64x256`` macros are the likely cause, as in ``tv_dma``.
  This was not confirmed. The run now places its macros in columns facing
  shared pin channels, as ``tv_dma`` does, and that floorplan was checked up
  to the power grid but not routed.
- ``pnr_runs``: no run of ``tv_wdec``, ``tv_act``, ``tv_sched``,
  ``tv_det_softmax``, ``tv_det_smooth``, ``tv_fft_split``, ``tv_mel_power``,
  ``tv_mel_acc``, ``tv_mel_band`` and ``tv_post_stage`` has finished. Both
  runs of ``tv_det_softmax`` (8,187 cells) were stopped early in detailed
  routing, at 2.6 GB and 2.2 GB, when the machine fell to 4.2 GB and then
  3.3 GB free beside the routing of ``tv_dma``. The glue at the top of each
  split unit (for example the 7,708 cells of tv_post's dispatcher and the
  1,458 of the mel table walk) has no run.
- ``pnr_stale``: the passing runs of ``tv_reg``, ``tv_loop`` and
  ``tv_loop_gated`` were made from RTL before the weight stream check.
  tv_reg has since gained the per-slot load sizes and the ``STREAM_BAD``
  input, and tv_loop the ``W_BYTES`` field of its layer queue and the
  per-layer stream report. These three runs have not been made again, so
  their figures do not stand for the RTL that ships.
- ``gated_clock_skew``: the harness run ``tv_loop_gated`` shows clock tree
  synthesis balancing a free and a gated tree across the clock gate, with 30
  ps of hold slack from free to gated flops at the fast corner after routing.
  The block's gated tree (29,824 flops and macros) has never been built
  together with the free flops of tv_sched and tv_dma, where the flat netlist
  allows the gated tree to lag by at most 42 ps and lead by at most 43 ps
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
- ``unit_port_skew``: a unit run counts its port delays from the clock at
  one of its own flops, so it assumes that the neighbour's tree has the same
  latency. The skew between the trees of two units is not checked by any
  run.
- ``gate_hop_features``: the gate-level hop sees the features only through
  the two networks, on one frame. A single feature of that frame off by one
  LSB changes no event, and one off by four changes an event in about half
  of the bands. The features are compared exactly only by the RTL tests.
