============
Known issues
============

Each line names a failing test, a missed target, a weakness or a feature not
yet built, with its reason. A test listed here still runs in ``make test`` and
is reported, but its failure does not fail the run.

Failing tests
=============

- ``gate_hop``: ``make gate-hop`` (outside ``make check``) fails on the
  netlist of the RTL in this repository (637,480 cells). ``irq`` goes to X
  at cycle 9,696, in the middle of the engine's work, and the hop had not
  finished at cycle 34,000, where the simulation was stopped; on the RTL it
  ends at cycle 15,152. ``make gate-reset`` and ``make gate-top`` pass on
  the same netlist, and ``make gate-rtl-hop`` passes on the RTL with the
  macro wrappers. The netlist before it (636,596 cells) passed the hop. The
  only RTL change between the two makes tv_post and its parameter reader
  load their part index, held bias and record pointers from the next-state
  wires that the bias lookahead reads, which changes no behaviour: every
  RTL test passes. A simulation of the hop with tv_post's top level and its
  parameter reader synthesized to gates on their own, and the rest of the
  block as RTL, also passes, so the unknown comes from the flat netlist,
  whose logic ABC maps anew when any part changes. A second netlist run
  dumped every net of the block for cycles 9,660 to 9,700, and a walk back
  from ``irq`` through the unknown nets of that dump ends at tv_det's logit
  registers (``logit_reg``, ``logit_max``), its softmax terms and its
  smoothing rows, all unknown already at cycle 9,660: the logits that tv_post
  handed to tv_det earlier in the hop were unknown in the netlist. The dump
  does not reach back to where they became unknown, so the cause has not been
  found. It is either X pessimism of the flat netlist (an unknown that the
  gates cannot mask but that could not reach an output in silicon) or
  state that relies on its initial value, which would be a design fault.

Missed targets and open figures
===============================

- ``timing``: the 384 MHz clock is not signed off for the block, because not
  every unit has been through layout. Twenty runs passed at both corners,
  with 7 ps of hold slack at the fast corner as the tightest figure
  (``tv_mel_ring``). ``make synth`` meets 2604 ps for setup at both corners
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
- ``pnr_requant4``: no run of ``tv_post_requant4`` has finished, and both
  runs were made from RTL before the bias copies. The first, from before the
  other operand copies, was killed by the kernel for lack of memory in
  detailed routing at 8.8 GB while three other runs shared the machine. The
  second was stopped in detailed routing at 6.9 GB to keep the machine from
  running out of memory when the detailed routing of ``tv_dma`` grew past
  14 GB. These are the two attempts that a run gets, so the requantizer has
  no layout figure.
- ``pnr_act``: the detailed routing of ``tv_act`` (32,332 cells, sixteen
  ``fakeram7_256x256`` macros in column pairs) has not been run. Its run
  has been through global routing (no overflow, at most 26% use of any layer,
  at most 1.9 GB in any step), and the routing needs the machine to itself.
  Whether it fits in 24 GB is not known. ``tv_mel_ring`` needed 11.5 GB with
  four smaller macros and ``tv_dma`` 14.9 GB with twelve of the same ones.
- ``pnr_runs``: no run of ``tv_det_smooth``, ``tv_mel_power``,
  ``tv_mel_acc``, ``tv_mel_band``, ``tv_post_stage`` and of the glue of
  ``tv_det``, the mel table walk and ``tv_post`` has been started. The one
  run of ``tv_sched`` (43,209 cells) went through global routing and was
  stopped by hand at 30% of the first detailed-routing iteration, at 10.3
  GB, because it could not finish in the time at hand and the machine was
  down to 3.2 GB free. Both
  runs of ``tv_det_softmax`` (8,187 cells) were
  stopped early in detailed routing, at 2.6 GB and 2.2 GB, when the machine
  fell to 4.2 GB and then 3.3 GB free beside the routing of ``tv_dma``; these
  are its two attempts.
- ``pnr_stale``: the passing run of ``tv_loop_gated`` was made from RTL
  before the weight stream check changed tv_loop, and the passing run of
  ``tv_post_param`` from RTL before its registers loaded from the same
  next-state wires as the bias lookahead of ``tv_post``. Neither has been
  made again, so their figures do not stand for the RTL that ships.
  ``tv_reg`` and ``tv_loop`` have been laid out again from the RTL with the
  stream check.
- ``gated_clock_skew``: the harness run ``tv_loop_gated`` shows clock tree
  synthesis balancing a free and a gated tree across the clock gate, with 30
  ps of hold slack from free to gated flops at the fast corner after routing.
  The block's gated tree (29,824 flops and macros) has never been built
  together with the free flops of tv_sched and tv_dma, where the flat netlist
  allows the gated tree to lag by at most 42 ps and lead by at most 51 ps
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
