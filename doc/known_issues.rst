============
Known issues
============

Each line names a failing test, a missed target, a weakness or a feature not
yet built, with its reason. A test listed here still runs in ``make test`` and
is reported, but its failure does not fail the run.

Failing tests
=============

- ``gate_hop``: ``make gate-hop`` (outside ``make check``) fails on the
  netlist of this RTL (637,480 cells): ``irq`` goes to X at cycle 9,696 and
  the hop had not finished at cycle 34,000, where the simulation was stopped.
  ``make gate-reset`` and ``make gate-top`` pass on the same netlist, and
  ``make gate-rtl-hop`` passes on the RTL with the macro wrappers. Dumps of
  the hop and a walk back through the flat netlist found where the unknown
  that reaches the written activations starts, and there it is X pessimism of
  the simulation, not a fault of the design. In the first layer (cycle 4,434)
  tv_col's first term loads each accumulator with the term alone, and the RTL
  forces the old value to 0. In the netlist, bit 22 of lane 11 of the first
  accumulator bank comes out of the adder as ``f AND NOT f`` of a net that
  carries the old bit of that accumulator, which is 0 whatever the old bit is,
  but X in simulation while the old bit is still the X it started with. Bits
  21 and 23 of the same lane load 0. The X then passes tv_post's staging and
  lane 11 of the requantizer into byte 11 of word 0 of buffer 1 (cycle 4,448),
  the later layers and both models' logits (cycles 9,653 to 9,664), and from
  tv_det to ``irq``. The netlist before this one (636,596 cells), whose logic
  ABC mapped anew, passed the hop; whether its adder lacked the reconvergent
  net was not checked. A run of the hop with a flop model of our own that
  started every flop without reset at a random value failed the same way at
  the same cycle. We expect that the three clock edges with an unknown
  ``rst_n`` at the start of the test, which leave the clock gate's enable
  unknown, made those flops X again, but this was not checked, so whether the
  trace found the only source of the unknown is open. The model was not kept.
  The dumps and the walk are not part of the repository.

Missed targets and open figures
===============================

- ``timing``: the 384 MHz clock is not signed off for the block, because not
  every unit has been through layout. Twenty-two runs passed at both corners,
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
- ``pnr_act``: no layout of ``tv_act`` at its full size (32,332 cells,
  sixteen ``fakeram7_256x256`` macros in column pairs). Its one attempt went
  through global routing with no overflow and then routed in detail with no
  other layout on the machine and six threads. The first iteration took 41
  minutes, left 13,809 violations and peaked at 21.3 GB, which left 2.7 GB of
  the machine; 23 minutes into the second iteration, at 40% of it with 10,005
  violations, it was stopped by hand, because at that pace it needed hours
  more with no memory left for any other work. The unit is laid out instead
  at 128 words per buffer (``tv_act128``, parameter ``WORDS``, eight
  ``fakeram7_64x256``), which is the least number of macros its four 512-bit
  banks allow; ``make pnr-tv_act`` does not pass. The first run of
  ``tv_act128`` went through global routing with no overflow and was killed
  by the kernel for lack of memory at 60% of its first detailed-routing
  iteration, at 17.9 GB with four threads, when a gate-level compile and a
  Yosys check shared the machine. It has no layout figure yet, and its
  second run needs the machine to itself.
- ``pnr_runs``: no run of ``tv_det_smooth``, ``tv_mel_power``,
  ``tv_mel_acc``, ``tv_mel_band``, ``tv_post_stage`` and of the glue of
  ``tv_post`` has been started. Both
  attempts at ``tv_sched`` (43,209 cells) went through global routing (no
  overflow) and were stopped by hand at 30% of the first iteration of
  detailed routing. The first was stopped after 26 minutes at 10.3 GB, when
  the machine was down to 3.2 GB free. The second, with four threads,
  reached 30% in 9 minutes, made no reported progress in the next 80 while
  it grew to 15.0 GB, and was stopped after 90 minutes. We suspect the
  staging array of the feature copy (eight 512-bit words in 4,096 flops,
  filled and read through a byte permutation per level), which packs many
  crossing wires into one region; this has not been checked. A run of the
  copy unit (``tv_sched_copy``) on its own would show it. ``make
  pnr-tv_sched`` does not pass. Both
  runs of ``tv_det_softmax`` (8,187 cells) were
  stopped early in detailed routing, at 2.6 GB and 2.2 GB, when the machine
  fell to 4.2 GB and then 3.3 GB free beside the routing of ``tv_dma``; these
  are its two attempts.
- ``gated_clock_skew``: the harness run ``tv_loop_gated`` shows clock tree
  synthesis balancing a free and a gated tree across the clock gate, with 31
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
