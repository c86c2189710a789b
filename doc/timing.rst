====================
Synthesis and timing
====================

Tarvisio-KWS is synthesized whole and flat with the stock OpenROAD flow
scripts for the ASAP7 PDK (RVT cells), and the synthesized netlist is timed
with OpenSTA at the slow and the fast corner. The clock is 2604 ps (384 MHz)
at both corners. Memory arrays above 4,096 bits are mapped to the platform's
fakeram and fakeregfile macros by the RAM wrappers when ``TV_ASAP7_MACROS`` is
defined, and the engine clock gate ``u_eng_gate`` becomes one
``ICGx1_ASAP7_75t_R`` cell. Placement and routing are not part of this run.
They run unit by unit (see `Layout`_), and the synthesized netlist is also
simulated at the gate level (see `Gate-level simulation`_).

Running it
==========

``make synth`` needs ``FLOW_HOME`` pointing at the flow's ``flow`` directory,
and ``yosys``, ``openroad`` and ``sta`` on the path. It runs the flow's
synthesis step on ``syn/config.mk`` and then times the netlist at both corners.
``make synth-timing`` repeats only the timing, and ``make synth-clean``
removes ``build/syn``. Synthesis runs on one core for about 45 minutes and
peaks at 2.5 GB, almost all of it in ABC. Each corner then takes about two
minutes and 3 GB, and the two corners run in parallel under ``make -j2``.
The target fails when the worst setup slack is negative at either corner.
Hold is reported but not checked, because it is repaired after clock tree
synthesis.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - File
     - Contents
   * - ``rtl/tv_top_syn.f``
     - synthesis file list: ``rtl/tv_top.f``, the two macro wrappers in
       ``rtl/asap7`` and ``+define+TV_ASAP7_MACROS``
   * - ``syn/config.mk``
     - flow configuration, including the macro LEF and Liberty files
   * - ``syn/constraint.sdc``
     - clock and port constraints, shared with placement and routing
   * - ``syn/timing.tcl``
     - OpenSTA script, one corner per run
   * - ``syn/synth.mk``
     - the ``synth``, ``synth-timing`` and ``synth-clean`` targets

The project's behavioural macro models in ``dv/gate`` are for netlist
simulation only and are never in the synthesis file list. The flow takes the macros as black boxes from
their Liberty views.

Every result lands in ``build/syn``. The netlist is
``results/asap7/tv_top/base/1_2_yosys.v`` and the cell statistics are in
``reports/asap7/tv_top/base/synth_stat.txt``. The timing reports are in
``build/syn/timing``:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Report
     - Contents
   * - ``summary_<corner>.txt``
     - cell count, worst slack and failing endpoints for setup and hold
   * - ``units_<check>_<corner>.txt``
     - the three worst paths of each unit, by endpoint, with logic depth
   * - ``paths_<check>_<corner>.txt``
     - the 20 worst paths in full
   * - ``failing_<check>_<corner>.txt``
     - every endpoint with negative slack
   * - ``paths_clock_gate_<corner>.txt``
     - setup and hold of the clock gate enable

Here ``<corner>`` is ``wc`` or ``bc`` and ``<check>`` is ``setup`` or
``hold``.

Constraints
===========

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Constraint
     - Value
     - Applies to
   * - clock period
     - 2604 ps
     - ``clk``
   * - input delay, maximum
     - 781 ps (30%)
     - every input except ``clk``
   * - input delay, minimum
     - 130 ps (5%)
     - every input except ``clk``
   * - output delay, maximum
     - 781 ps (30%)
     - every output
   * - output delay, minimum
     - -26 ps
     - every output
   * - driving cell
     - ``BUFx2_ASAP7_75t_R``
     - every input except ``clk``
   * - load
     - 3.9 fF
     - every output

The negative minimum output delay stands for the hold time of the external
capture flop, so an output must stay stable for 26 ps after the edge. The
clock is ideal, as is normal before clock tree synthesis, and there is no
clock uncertainty.

The port delays count from the clock at one flop of the design (the first
register clock pin in name order, ``-reference_pin`` in the SDC), not from the
clock port. Before clock tree synthesis that pin sees the clock at time 0, so
synthesis timing is the same either way. After clock tree synthesis the tree
latency then appears on both sides of a port path, as it does in the chip,
where the flops on the far side of a port sit behind a tree of their own. With
the delays counted from the clock port, a unit laid out alone would see its
whole tree latency against the 130 ps minimum input delay. ``tv_dma``, whose
twelve weight-slot macros make its tree long, failed hold on 1,669 endpoints
by up to 351 ps that way. What a unit run cannot check is the skew between
its own tree and its neighbour's. The gated clock ``eclk`` needs no constraint of its own,
because OpenSTA propagates ``clk`` through the integrated clock gate.

The corners are the flow's own:

.. list-table::
   :header-rows: 1

   * - Corner
     - Libraries
     - Voltage
     - Temperature
   * - ``wc`` (slow)
     - SS NLDM
     - 0.63 V
     - 100 C
   * - ``bc`` (fast)
     - FF NLDM
     - 0.77 V
     - 25 C

Each corner is timed in its own OpenSTA session. The slow and fast SIMPLE
libraries of the PDK differ in some arcs (XOR2, XNOR2, HAxp5), and a
two-corner session would leave those arcs unmatched at the fast corner.

Exceptions and flow settings
----------------------------

The design has no multicycle path and no false path in the SDC. The timing
script adds one exception of its own:

* ``set_false_path -from [get_ports rst_n]``. Before placement the reset net
  has no buffer tree. It drives 11,376 flop reset pins directly, and its slew
  means nothing. The exception is only in ``syn/timing.tcl``, so placement and
  routing time the reset once it is buffered.

Three flow settings are worth knowing:

* The Hann window and the 512th-root twiddle table are split into case
  tables of at most 4,096 bits each, so the flow reads them as ROMs within
  its memory limit, and slang runs with ``--no-proc`` so that Yosys lowers
  the processes. The synthesis figures on this page come from a run with
  the split tables.
* ``ADDER_MAP_FILE`` is empty, so adders keep the flow's Kogge-Stone map.
* ``NUM_CORES`` is ``nproc`` capped at 4.

Memory macros
=============

.. list-table::
   :header-rows: 1

   * - Memory
     - Macro
     - Count
   * - weight slots (``u_dma.u_slots``), 3 x 1024 x 256
     - ``fakeram7_256x256``
     - 12
   * - activation buffers (``u_act``), 4 x 384 x 512
     - ``fakeram7_256x256``
     - 16
   * - split buffers (``u_fft.u_split``), 2 x 256 x 40
     - ``fakeram7_256x256``
     - 2
   * - sample ring (``u_pcm.u_ring``), 1024 x 34
     - ``fakeram7_256x34``
     - 4
   * - mel table (``u_mel.u_walk.u_table``), 512 x 32
     - ``fakeram7_256x32``
     - 2
   * - feature rings (``u_mel.u_ring``), 2 x 40 x 512
     - ``fakeram7_64x256``
     - 4
   * - FFT stage 1 delay lines of 256 and 128 words (``u_fft.u_stage1``)
     - ``fakeregfile_128x64``
     - 3

The other delay lines and every array of 4,096 bits or less are flops. Note
that the split buffers use 40 of the 256 columns of their macros, because the
one-port wrapper picks the 256-bit macro for any width above 34.

Results
=======

The run reported here synthesized the full design, flat, from the RTL as it
is in this repository. It has 637,480 cells, of which 43 are memory macros
and one is the clock gate, with 65,060 flops (11,646 with asynchronous reset)
and a total area of 173,579 um2, of which 82,600 um2 is the thirty
``fakeram7_256x256`` macros. Yosys took 42 minutes at a peak of 2.5 GB. The
run before it, on RTL whose tv_post bias lookahead rebuilt the next values of
its registers beside their own update logic, had 636,596 cells and 396 ps of
setup slack at the slow corner and 772 ps at the fast one. The RTL change
does not change what the block does, and the difference is in how ABC
mapped the logic. tv_act gained its ``WORDS`` parameter after this run. A
Yosys equivalence check of tv_act before and after that change, at the
default 768 words and with each RAM wrapper replaced in both by the same
registered function of its inputs (``equiv_make``, ``equiv_simple``,
``equiv_induct``), proved all 15,966 equivalence cells, and the same check
with ``WORDS=766`` left 2,895 unproven. The netlist therefore stands for the
RTL of this repository.

.. list-table::
   :header-rows: 1

   * - Corner
     - Worst setup slack
     - Worst hold slack
     - Failing endpoints
   * - ``wc``
     - 440 ps
     - 48 ps
     - none
   * - ``bc``
     - 756 ps
     - -2 ps
     - 46 (hold)

Every path meets 2604 ps at both corners for setup. The hold failures are
described below. The enable of the engine clock gate comes straight from the
``u_sched.sched_eng_clk_en`` flop and has 2451 ps of setup slack at the slow
corner and 48 ps of hold slack at the fast corner.

A second run kept the hierarchy (``SYNTH_HIERARCHICAL=1``, modules above
1,000 gate equivalents kept), which gives the cell count of each unit. It has
677,355 cells because no logic is shared across module boundaries, so the
counts are a guide to where the area goes, not exact shares of the flat
netlist.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Largest part
   * - ``u_post``
     - 276,647
     - ``u_requant``, 231,331 (32 lanes of 25 x 32 multipliers)
   * - ``u_mel``
     - 101,892
     - ``u_walk``, 49,628
   * - ``u_fft``
     - 72,559
     - ``u_twiddle1`` and ``u_twiddle2``, about 10,000 each
   * - ``u_det``
     - 43,744
     - smoothing history, a 32 x 128 flop array of 21,820 cells
   * - ``u_sched``
     - 40,942
     - ``u_copy``, 36,237 (an 8 x 512 staging array in flops)
   * - ``u_col``
     - 37,472
     - two banks of 64 accumulators
   * - ``u_act``
     - 34,026
     -
   * - ``u_wdec``
     - 27,226
     -
   * - ``u_pcm``
     - 11,959
     -
   * - ``u_loop``
     - 10,934
     -
   * - ``u_dma``
     - 10,362
     -
   * - ``u_reg``
     - 9,142
     -

Critical paths by unit
----------------------

The table gives the worst setup path of each unit at the slow corner. A path
belongs to the unit of its endpoint. Depth counts the cells between the
launching register (or port) and the endpoint without buffers, and the buffer
count is given apart. ABC buffers a high-fanout net as a chain of buffers
that each drive ten loads, so a long buffer count points at a wide net that
placement will rebuild as a tree, not at deep logic.

.. list-table::
   :header-rows: 1
   :widths: 9 8 7 8 68

   * - Unit
     - Slack (ps)
     - Depth
     - Buffers
     - Startpoint and endpoint
   * - ports
     - 440
     - 9
     - 3
     - ``paddr[1]`` to ``prdata[27]``
   * - ``u_post``
     - 543
     - 40
     - 2
     - ``u_requant.g_lane[5].v_s1[4]`` to ``u_requant.g_lane[5].pp_s2[0][32]``
   * - ``u_det``
     - 549
     - 39
     - 3
     - ``u_smooth.row_value_h2[0]`` to ``u_smooth.sum_h3[11]``
   * - ``u_mel``
     - 553
     - 40
     - 3
     - ``u_walk.u_entries.rd_ptr[1]`` to ``u_walk.u_weigh1.low_m1[35]``
   * - ``u_fft``
     - 674
     - 40
     - 2
     - ``u_twiddle2.table_im[1]`` to ``u_twiddle2.yd_s1[35]``
   * - ``u_reg``
     - 781
     - 32
     - 2
     - ``u_col.u_queue.rd_ptr[0]`` to ``perf_col_busy[31]``
   * - ``u_pcm``
     - 821
     - 39
     - 1
     - ``u_preemph1.previous[2]`` to ``u_preemph1.product_s1[30]``
   * - ``u_sched``
     - 877
     - 38
     - 3
     - ``u_mel.mel_frame_hop[0]`` to ``bound_chan[0]``
   * - ``u_col``
     - 1079
     - 28
     - 4
     - ``u_act.act_out_tag[33]`` to ``acc_bank0[1196]``
   * - ``u_wdec``
     - 1152
     - 25
     - 2
     - ``u_decode.ic_digit[0]`` to ``u_decode.ic_digit[7]``
   * - ``u_dma``
     - 1263
     - 10
     - 1
     - ``rvalid`` to ``beat_count[11]``
   * - ``u_loop``
     - 1397
     - 20
     - 6
     - ``u_col.u_queue.rd_ptr[0]`` to ``ahead_cfg[124]``
   * - ``u_act``
     - 1574
     - 16
     - 6
     - ``u_col.u_queue.rd_ptr[0]`` to the chip enable of an activation macro

A few notes for the unit designers:

* The APB read path (``paddr`` to ``prdata``, ``pslverr`` and ``pready``) is
  combinational through ``u_reg`` in the access phase, so it uses both port
  budgets of 781 ps and keeps 440 ps, the least of the block.
* ``u_post``: every shared requantizer operand has a copy per group of four
  lanes, so the worst paths are real logic of about 40 cells: ``v_s1`` to
  ``pp_s2`` with 543 ps, a ``mult_s1`` copy to ``pp_s2`` with 558 ps and
  ``round_s3`` to ``q_s4`` with 568 ps. The bias copies, which are loaded
  one job ahead, are not among the three worst paths of the unit.
* ``u_det``: the smoothing sum keeps 549 ps, and every softmax path 632 ps
  or more.
* ``u_mel``: the worst path runs from the table walk's entry queue into the
  weight product of the second channel, a multiplier stage of about 40
  cells, and the band accumulators follow at 555 ps.
* The worst paths into ``u_loop``, ``u_act`` and ``u_reg`` start at the read
  pointer of tv_col's hand-off queue, which drives ``col_stall``. The paths
  from ``u_sched`` on ``clk`` into ``eclk`` flops see no gate delay with the
  ideal clock, and clock tree synthesis must balance the two clocks.

Hold at the fast corner
-----------------------

All 46 hold failures are the write address and write data pins of the
``fakeregfile_128x64`` macro in the second delay line of FFT stage 1
(``u_fft.u_stage1.u_second.g_ram.u_line``). The macro asks for 50 ps of hold
and a flop drives each pin directly with a clock-to-output delay of 48 ps, so
the slack is -2 ps. Some of these flops are the ``write_addr`` register of
stage 2, which synthesis merged with the identical counter of stage 1. We expect
the flow's hold repair after clock tree synthesis to fix them without an RTL
change. The run on the final RTL has the same 46 endpoints on the same
macro, after the split of the twiddle tables. The layout run that holds this
macro (``tv_fft_stage1``, see below) repairs them and keeps 14 ps of hold
slack at the fast corner after routing.

Layout
======

At 637,480 cells the block is far past what one layout run can take here
(about 30,000 cells route in an hour, and 60,000 cells need 18 GB), so we lay
it out unit by unit. Every run uses the synthesis flow configuration,
``syn/config.mk``, with the unit as its top, and the synthesis SDC, ``syn/constraint.sdc``, so each
unit sees the block's clock and the 30% budgets on all of its own ports. A
unit of up to about 40,000 cells runs whole. A larger unit runs split into
its submodules, and the requantizer runs at 4 of its 32 lanes through the
``LANES`` parameter of ``tv_post_requant``. The lanes are identical and every
shared operand has a copy per four lanes, so four of them stand for all 32
(see `Paths between units`_). ``tv_act`` runs at 128 of its 768 words per
buffer through its ``WORDS`` parameter, with eight macros instead of
sixteen, because its detailed routing at the full size reached 21.3 GB
alone on the machine and was stopped (see the layout results below). Its
read funnel, write ports and pipeline are the same at both sizes; only the
banks are smaller.

Plan
----

The hierarchy column repeats the hierarchical synthesis above. The run column
is the run's own synthesis (``make pnr-synth-<run>``), which is smaller for
most units because ABC sees the unit alone. A dash means that the count has
not been taken.

.. list-table::
   :header-rows: 1
   :widths: 22 34 12 12 20

   * - Run
     - Module and parameters
     - Cells (hierarchy)
     - Cells (run)
     - Kind
   * - ``tv_reg``
     - ``tv_reg``
     - 9,142
     - 6,177
     - whole
   * - ``tv_dma``
     - ``tv_dma``
     - 10,362
     - 10,057
     - whole
   * - ``tv_loop``
     - ``tv_loop``
     - 10,934
     - 10,555
     - whole
   * - ``tv_pcm``
     - ``tv_pcm``
     - 11,959
     - 12,096
     - whole
   * - ``tv_wdec``
     - ``tv_wdec``
     - 27,226
     - 25,625
     - whole
   * - ``tv_act128``
     - ``tv_act``, ``WORDS=128``
     - 34,026 at 768 words
     - 28,741 (32,332 at 768 words)
     - reduced
   * - ``tv_col``
     - ``tv_col``
     - 37,472
     - 38,391
     - whole
   * - ``tv_sched``
     - ``tv_sched``
     - 40,942
     - 43,209
     - whole, 8% past the limit
   * - ``tv_det_softmax``, ``tv_det_smooth``, ``tv_det_fifo``
     - the three submodules of ``tv_det``
     - 43,744 with the top level
     - 8,187, 24,258 and 3,921
     - split
   * - ``tv_fft_stage1``
     - ``tv_fft_stage``, ``IN_W=18 ROT_W=18 DEPTH=256 LOG2_DEPTH=8``
     - -
     - 20,674
     - split
   * - ``tv_fft_twiddle1``
     - ``tv_fft_twiddle``, ``IN_W=19 OUT_W=19 LOG2_SIZE=9``
     - about 10,000
     - 10,996
     - split
   * - ``tv_fft_stage2``
     - ``tv_fft_stage``, ``IN_W=19 ROT_W=19 DEPTH=32 LOG2_DEPTH=5``
     - -
     - 19,410
     - split
   * - ``tv_fft_twiddle2``
     - ``tv_fft_twiddle``, ``IN_W=20 OUT_W=19 LOG2_SIZE=6``
     - about 10,000
     - 10,373
     - split
   * - ``tv_fft_stage3``
     - ``tv_fft_stage``, ``IN_W=19 ROT_W=19 DEPTH=4 LOG2_DEPTH=2``
     - -
     - 6,868
     - split
   * - ``tv_fft_split``
     - ``tv_fft_split``
     - -
     - 4,668
     - split
   * - ``tv_mel_power``, ``tv_mel_band``, ``tv_mel_ring``
     - submodules of ``tv_mel``
     - 52,264 with the top level
     - 17,548, 19,284 and 15,483
     - split
   * - ``tv_mel_acc``
     - ``tv_mel_acc``, the band accumulators of one channel in ``tv_mel_walk``
     - -
     - 19,004
     - split
   * - ``tv_mel_weigh``
     - ``tv_mel_weigh``, the weight products of one channel in ``tv_mel_walk``
     - -
     - 4,574
     - split
   * - ``tv_post_requant4``
     - ``tv_post_requant``, ``LANES=4``
     - 231,331 at 32 lanes
     - 30,328 with the bias copies, 29,664 before them
     - reduced
   * - ``tv_post_param``
     - ``tv_post_param``
     - -
     - 7,229
     - split
   * - ``tv_post_stage``
     - ``tv_post_stage``, core use 35%
     - -
     - 13,755
     - split
   * - ``tv_post_pool``
     - ``tv_post_pool``
     - -
     - 8,141
     - split
   * - ``tv_post_pack``
     - ``tv_post_pack``
     - -
     - 6,874
     - split
   * - ``tv_loop_gated``
     - ``tv_pnr_loop_gated`` (``syn/pnr``), tv_loop behind the clock gate
     - -
     - 10,951
     - harness
   * - ``tv_det_glue``
     - ``tv_det`` without its three submodules
     - 7,041
     - 7,333
     - glue
   * - ``tv_fft_glue``
     - ``tv_fft`` without its six submodules, core use 20%
     - 273
     - 874
     - glue
   * - ``tv_mel_glue``
     - ``tv_mel`` without its four submodules, core use 4%
     - 264
     - 1,508
     - glue
   * - ``tv_mel_walk_glue``
     - ``tv_mel_walk`` without its four submodules, with the two table
       macros, core use 20%
     - 1,460
     - 1,942
     - glue
   * - ``tv_post_glue``
     - ``tv_post`` without its five submodules, core use 2%
     - 7,036
     - 14,126
     - glue

The parameters of the FFT runs are those of the instances in ``tv_fft``.
``tv_mel_walk`` was 49,628 cells, past the limit for one run, so each
channel's band accumulators and weight products are modules of their own,
and one run of each stands for both channels.

Splitting leaves the glue at the top of each split unit: handshakes and a few
registers in ``tv_fft`` and ``tv_mel``, the logit capture, decision launch and
per-class hysteresis and refractory state of
``tv_det``, the table port, entry queue and matching of ``tv_mel_walk`` with
its two table macros, and the dispatcher and job operand selection of
``tv_post``. The staging entries, the lane-sum tree and the word assembly of
``tv_post`` are modules of their own so that this glue stays small. Each
glue has a run of its own, ``<unit>_glue``. Its synthesis
(``syn/pnr/glue_synth.tcl``) is the flow's, with the unit's children as
black boxes (``SYNTH_BLACKBOXES``). It then removes the black boxes and makes
each of their pins a port of the unit, named ``<instance>_<pin>``, except
the children's clock pins, whose clock comes from the tree. The glue sees its
children only through ports with the 30% budget of the synthesis SDC, as
every unit run sees its neighbours. A pin that met another child's pin or a
unit port directly now joins two ports, and the flow puts a buffer between
them. These buffers are most of the difference between the hierarchy column
(the glue alone, ``glue_stat.txt`` in the run's reports) and the run column,
and the children's pins need a low core use so that IO placement finds slots
for them (9,536 port bits for ``tv_post_glue``). ``tv_top`` itself has no
glue: with its thirteen units as black boxes it is wires and one tie cell.
``tv_post_stage`` has about 3,100 ports, and IO placement needs a core use of
35% to find slots for them.

``tv_loop_gated`` is a layout harness, not a unit. It places tv_loop behind
the integrated clock gate, feeds its layer configuration and read window from
flops on the free clock as tv_sched does, and takes tv_loop's two answers to
tv_sched on free flops. It is the only run that holds both clock trees.

Running it
----------

``make pnr`` runs the flow for every run in ``TV_UNITS`` in turn, checks each
one and prints one line per run. It goes on after a failed run and fails at
the end if any run failed. ``make pnr TV_UNITS="tv_reg tv_loop"`` runs a
chosen list, and ``make pnr-tv_reg`` runs one. A split or reduced run is
defined in ``syn/pnr/pnr.mk`` by its module and parameters, for example

.. code-block:: make

   PNR_MODULE_tv_post_requant4 := tv_post_requant
   PNR_PARAMS_tv_post_requant4 := LANES=4

A run that needs a flow setting of its own gives it in ``PNR_VARS_<run>``.
``tv_post_stage`` takes a core use of 35% for its ports, and the runs with
many memory macros place them by script on a die of their own (see
`Macro placement`_). Every run repairs hold to 10 ps past zero
(``HOLD_SLACK_MARGIN`` in ``syn/config.mk``), so that a path repaired on the
global-route parasitics does not end a fraction of a picosecond short after
detailed routing.

``make pnr-floorplan-<run>`` runs the flow only up to the power grid and
prints where the macros went, which takes a minute or two. We use it to check
a floorplan before committing hours to a run.

``make pnr-grt-<run>`` runs the flow up to global routing. A run with many
memory macros goes that far beside other runs, and ``make pnr-<run>`` then
takes it on from there, so that its detailed routing has the machine to
itself.

``make pnr-gated-run`` times the paths between the two clock trees of the
harness run, and ``PNR_SDC=syn/constraint.sdc`` on ``make pnr-timing-<run>``
times a finished run against the present SDC instead of the one it was laid
out with.

Results go to ``build/pnr`` with the flow's ``logs``, ``reports`` and
``results`` folders per run. The flow log is ``build/pnr/<run>.log`` and the
checks are in ``build/pnr/check``, with the runtime and peak memory of each
flow step in ``check/<run>_steps.txt``. ``NUM_CORES`` sets the threads of
one run, by default the machine's cores up to 4. On a 24 GB machine we run
at most two layouts at once, with three or four threads each, and the
detailed routing of a run with many macros (``tv_dma``, ``tv_act``,
``tv_mel_ring`` and ``tv_fft_split``) with no other layout on the machine and
six threads.

Macro placement
---------------

A fakeram has every signal pin on its left edge, on M4, and its obstruction
covers M1 to M4 over the whole macro. Routes can cross a macro on M5 and above,
but they reach its pins only from that one edge. When the flow's macro placer
packed the twelve weight-slot macros of ``tv_dma``, pin edges faced the backs
of other macros across the halo, and the detailed router grew past 14 GB,
which we put down to those pins.

``syn/pnr/macro_place.tcl`` therefore places the macros of ``tv_dma``,
``tv_act``, ``tv_mel_ring`` and ``tv_fft_split`` itself, through the flow's
``MACRO_PLACEMENT_TCL``, and the flow's placer finds nothing left to do. The
script takes the macros in name order, so that the banks of one memory stay
together, and stacks them in columns of ``TV_MACRO_ROWS``. The left column of
each pair is mirrored (``MY``), so the two columns of a pair face one channel
of 36 um (``TV_MACRO_CHANNEL``) with their pins, and the logic that drives and
reads them is placed in that channel. The backs of neighbouring pairs sit two
halos (4 um) apart, and the block of columns is centred in the core. Each run
sets its die so that a strip of rows is left above and below the columns, and
its IO pins are placed on the top and bottom edges only (``PLACE_PINS_ARGS``),
because the outer columns turn their backs to the sides. The channel width
was chosen for two facing edges of 259 pins each and has not been tuned.
These runs also place their cells without the placer's routability loop
(``GPL_ROUTABILITY_DRIVEN=0``), for the reason given with the ``tv_dma``
results below, and global routing checks the congestion instead.

.. list-table::
   :header-rows: 1

   * - Run
     - Macros
     - Columns
     - Die (um)
   * - ``tv_dma``
     - 12 ``fakeram7_256x256``
     - 4 of 3
     - 217 x 304
   * - ``tv_act``
     - 16 ``fakeram7_256x256``
     - 8 of 2
     - 430 x 216
   * - ``tv_act128``
     - 8 ``fakeram7_64x256``
     - 8 of 1
     - 430 x 111
   * - ``tv_mel_ring``
     - 4 ``fakeram7_64x256``
     - 4 of 1
     - 217 x 111
   * - ``tv_fft_split``
     - 2 ``fakeram7_256x256``
     - 2 of 1
     - 111 x 128

The core is the die less 2 um on every side. ``tv_pcm`` and
``tv_fft_stage1`` keep the flow's macro placer for their few small macros.

Checks
------

After the flow, ``syn/pnr/final_timing.tcl`` times the routed design with
its extracted parasitics and propagated clocks, in one OpenROAD session per
corner as in synthesis, and counts the signal nets that have no wire.
``syn/pnr/check_run.py`` then reads these reports and the flow's metrics. A
run passes only if all of the following hold:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Check
     - Read from
   * - setup and hold slack of 0 ps or more and no failing endpoint, at
       ``wc`` and at ``bc``
     - ``check/<run>_<corner>.txt``
   * - no signal net without a wire
     - ``check/<run>_<corner>.txt``
   * - no violation left by the detailed router
     - ``detailedroute__route__drc_errors`` in ``5_2_route.json``
   * - the flow reached its final report
     - ``6_report.json``

A missing file, key or value fails the run too. The five worst setup and hold
paths of each corner are kept beside the summary
(``check/<run>_<corner>_setup.rpt`` and ``_hold.rpt``). Layout adds no timing
exception. The reset is timed like any other input once it is buffered.

Results
-------

Twenty-two runs passed at both corners, all of them from the RTL in this
repository (``tv_loop_gated``, ``tv_post_param``, ``tv_reg`` and ``tv_loop``
were laid out again after the last changes to their RTL).
``tv_fft_twiddle1`` was laid out before the port delays counted from a
flop's clock, and its figures below are those of
``make pnr-timing-tv_fft_twiddle1 PNR_SDC=syn/constraint.sdc``, which times
the routed design against the present SDC. The other runs ran under
``make pnr-<run>``, two to four at a time on an eight-core machine, so the
runtimes are long for their size. ``tv_mel_weigh`` ran with two threads and
``tv_fft_stage2`` with four, beside the ``tv_dma`` runs described below, and
``tv_post_param`` with four beside the detailed routing of ``tv_sched``. ``tv_pcm``,
``tv_fft_twiddle1``, ``tv_fft_twiddle2``, ``tv_post_pool``,
``tv_post_pack`` and ``tv_loop_gated`` repaired hold with no margin, and
every other run with the 10 ps margin. The runtime is the sum of the flow's
steps and the memory is the peak of any step.

.. list-table::
   :header-rows: 1
   :widths: 14 12 12 12 10 10 14 16

   * - Run
     - Cells (run)
     - Instances at the end
     - Area (um2)
     - Use
     - DRC
     - Runtime (min)
     - Peak memory (GB)
   * - ``tv_reg``
     - 6,177
     - 7,623
     - 980
     - 50%
     - 0
     - 24
     - 3.1
   * - ``tv_loop``
     - 10,934
     - 11,888
     - 1,716
     - 48%
     - 0
     - 46
     - 4.6
   * - ``tv_pcm``
     - 12,096
     - 12,880
     - 3,061
     - 46%
     - 0
     - 39
     - 4.7
   * - ``tv_col``
     - 38,391
     - 40,529
     - 4,837
     - 47%
     - 0
     - 129
     - 11.0
   * - ``tv_det_fifo``
     - 3,921
     - 4,141
     - 564
     - 47%
     - 0
     - 31
     - 1.9
   * - ``tv_fft_stage1``
     - 20,053
     - 20,555
     - 3,573
     - 46%
     - 0
     - 107
     - 6.4
   * - ``tv_fft_twiddle1``
     - 11,076
     - 11,369
     - 1,348
     - 46%
     - 0
     - 28
     - 3.8
   * - ``tv_fft_stage2``
     - 19,410
     - 19,482
     - 2,653
     - 46%
     - 0
     - 70
     - 6.4
   * - ``tv_fft_twiddle2``
     - 10,373
     - 10,730
     - 1,273
     - 46%
     - 0
     - 36
     - 3.6
   * - ``tv_fft_stage3``
     - 6,868
     - 6,959
     - 872
     - 46%
     - 0
     - 59
     - 2.5
   * - ``tv_mel_weigh``
     - 4,574
     - 4,912
     - 582
     - 47%
     - 0
     - 16
     - 1.9
   * - ``tv_post_param``
     - 7,229
     - 7,786
     - 1,060
     - 48%
     - 0
     - 26
     - 3.3
   * - ``tv_post_pool``
     - 8,141
     - 10,114
     - 1,266
     - 51%
     - 0
     - 27
     - 3.3
   * - ``tv_post_pack``
     - 6,874
     - 8,160
     - 1,043
     - 50%
     - 0
     - 51
     - 3.9
   * - ``tv_loop_gated``
     - 10,951
     - 12,084
     - 1,779
     - 49%
     - 0
     - 36
     - 4.6
   * - ``tv_fft_split``
     - 4,668
     - 6,483
     - 6,312
     - 48%
     - 0
     - 15
     - 3.7
   * - ``tv_fft_glue``
     - 874
     - 571
     - 57
     - 14%
     - 0
     - 4
     - 1.4
   * - ``tv_mel_glue``
     - 1,508
     - 1,068
     - 70
     - 2%
     - 0
     - 9
     - 2.8
   * - ``tv_mel_ring``
     - 15,483
     - 21,482
     - 8,717
     - 38%
     - 0
     - 81
     - 11.5
   * - ``tv_wdec``
     - 25,625
     - 26,704
     - 3,520
     - 47%
     - 0
     - 90
     - 8.5
   * - ``tv_mel_walk_glue``
     - 1,942
     - 2,613
     - 966
     - 21%
     - 0
     - 12
     - 2.9
   * - ``tv_det_glue``
     - 7,333
     - 8,618
     - 1,091
     - 49%
     - 0
     - 32
     - 3.2

Worst slack and total negative slack in ps, after routing with extracted
parasitics. No run has an unrouted net or a router violation.

.. list-table::
   :header-rows: 1

   * - Run
     - Setup ``wc``
     - Hold ``wc``
     - Setup ``bc``
     - Hold ``bc``
   * - ``tv_reg``
     - 263/0
     - 84/0
     - 664/0
     - 34/0
   * - ``tv_loop``
     - 344/0
     - 83/0
     - 714/0
     - 36/0
   * - ``tv_pcm``
     - 284/0
     - 60/0
     - 949/0
     - 18/0
   * - ``tv_col``
     - 387/0
     - 102/0
     - 860/0
     - 48/0
   * - ``tv_det_fifo``
     - 942/0
     - 103/0
     - 1392/0
     - 36/0
   * - ``tv_fft_stage1``
     - 624/0
     - 84/0
     - 1208/0
     - 14/0
   * - ``tv_fft_twiddle1``
     - 291/0
     - 100/0
     - 1077/0
     - 40/0
   * - ``tv_fft_stage2``
     - 835/0
     - 92/0
     - 1308/0
     - 28/0
   * - ``tv_fft_twiddle2``
     - 267/0
     - 103/0
     - 1063/0
     - 35/0
   * - ``tv_fft_stage3``
     - 845/0
     - 102/0
     - 1356/0
     - 37/0
   * - ``tv_mel_weigh``
     - 387/0
     - 64/0
     - 1132/0
     - 31/0
   * - ``tv_post_param``
     - 275/0
     - 83/0
     - 662/0
     - 39/0
   * - ``tv_post_pool``
     - 806/0
     - 104/0
     - 1334/0
     - 42/0
   * - ``tv_post_pack``
     - 983/0
     - 83/0
     - 1412/0
     - 35/0
   * - ``tv_loop_gated``
     - 655/0
     - 55/0
     - 855/0
     - 23/0
   * - ``tv_fft_split``
     - 788/0
     - 82/0
     - 1250/0
     - 24/0
   * - ``tv_fft_glue``
     - 876/0
     - 102/0
     - 964/0
     - 39/0
   * - ``tv_mel_glue``
     - 767/0
     - 81/0
     - 914/0
     - 34/0
   * - ``tv_mel_ring``
     - 414/0
     - 67/0
     - 709/0
     - 7/0
   * - ``tv_wdec``
     - 660/0
     - 50/0
     - 1294/0
     - 22/0
   * - ``tv_mel_walk_glue``
     - 536/0
     - 64/0
     - 804/0
     - 30/0
   * - ``tv_det_glue``
     - 521/0
     - 81/0
     - 956/0
     - 35/0

Counting the port delays from a flop's clock moved the figures of the three
runs laid out before it (``tv_reg`` and ``tv_loop``, since laid out again,
and ``tv_fft_twiddle1``) in both directions. Hold at the slow corner grew
(from 20 to 91 ps in the first ``tv_reg`` run), and the setup slack of paths from an input port fell by
the tree latency (from 413 to 291 ps in ``tv_fft_twiddle1``, whose worst
path runs from ``in_re`` into the first multiplier stage). The worst setup
path of ``tv_reg`` is still the APB read (``paddr`` to ``prdata``), which
uses both port budgets.

``tv_pcm`` is the first unit with macros to pass (its sample ring). The
first attempt at ``tv_fft_stage1``, with no hold margin, fixed 63 endpoints
with 130 buffers after clock tree synthesis and 8 more after global routing,
among them the paths into the delay-line macros that fail by 2 ps in the
flat synthesis. After detailed routing and extraction one endpoint was left
0.3 ps short, the write data bit 28 of the first delay line's
``fakeregfile_128x64``, whose flop has a clock-to-output delay of 51.8 ps
against the macro's 50 ps hold time and 4.6 ps of clock skew. With the 10 ps
margin the repair added 194 and 42 hold buffers, and the second attempt
keeps 14 ps of hold slack at the fast corner.

``tv_col`` is the largest run so far, at 38,391 cells with four threads. Its
detailed routing took 91 minutes and 11.0 GB. The first iteration left 9,585
violations, and six more iterations removed them.

In the first ``tv_dma`` run, 1,669 endpoints failed hold by up to 351 ps
after clock tree synthesis, because the whole latency of the tree to its
twelve slot macros counted against the 130 ps minimum input delay. With the
port delays counted from a flop's clock, 8 endpoints were left, and 7 hold
buffers fixed them, but global routing still had overflow after 19 of its 30
extra iterations and 77 minutes. Every pin of a ``fakeram7_256x256`` sits on
one 84 um edge, and the twelve macros had a 2 um halo on a 281 um die. The
third run, at 30% core use and with a 10 um halo on a die of about 340 um,
routed globally with no overflow and at most 15% use of any layer, and kept
127 ps of setup and 10.6 ps of hold slack on the global-route parasitics.
Its detailed routing then grew to 14.8 GB within 17 minutes, a tenth of the
way through its first iteration, and was stopped. ``tv_mel_ring`` (15,483
cells and four ``fakeram7_64x256`` macros) likewise reached 8.1 GB a tenth
of the way through its first iteration, where ``tv_col`` (38,391 cells, no
macro) needed 11.0 GB for its whole detailed routing. ``tv_act`` holds
sixteen of the macros of ``tv_dma``.

The fourth and fifth ``tv_dma`` runs placed the macros in column pairs on a
die of 217 x 304 um (see `Macro placement`_), with two threads. In the fourth,
the global placer's routability loop ran for 50 minutes and 32 rounds, in
which its congestion estimate fell only from 1.47 to 1.18, and the run was
stopped there at 0.8 GB. The estimate stays high in the tiles along the fixed
pin edges, where moving cells does not help, so the fifth run places without
that loop (``GPL_ROUTABILITY_DRIVEN=0``). Its placement took 3 minutes. Clock
tree synthesis added 1,521 hold buffers at 620 endpoints, and global routing
took 9 minutes, ended with no overflow and at most 29% use of any layer
(M3), and kept 659 ps of setup slack. The detailed router reached 6.0 GB a
tenth of the way into its first iteration, 10.7 GB at 30% and 13.4 GB at the
end of that iteration, which took 51 minutes and left 5,663 violations. The
third run had reached 14.8 GB at a tenth of its first iteration with four
threads, so the column placement and the smaller thread count together cut
the memory at that point by more than half. We cannot say how much of that
is due to the placement alone. The second iteration took 56 minutes and left
766 violations, and three more iterations of 13, 5 and under one minute
cleared them. Detailed routing took 2 hours 9 minutes in all, at a peak of
14.9 GB. At that size the routing leaves no room for a second layout run on a
24 GB machine shared with other builds. The routed run meets setup at both corners (674 ps and 864 ps)
and hold at the slow corner (63 ps), but 31 endpoints fail hold at the fast
corner by up to 15.5 ps (130 ps in total). The five worst are write data pins
of the first slot macro, driven from ``packed_word`` flops whose clock arrives
about 50 ps before the macro's, against the macro's 50 ps hold time. Hold
repair had put one buffer on each such path, which was not enough after
routing.

The second run of ``tv_mel_ring`` and the first of ``tv_fft_split`` placed
their macros by script (see `Macro placement`_) and routed in detail with no
other layout on the machine. ``tv_mel_ring`` went up to global routing
beside ``tv_act`` with three threads (``make pnr-grt-<run>``) and routed
with six. ``tv_fft_split`` ran with three threads, alone after its first
minutes. ``tv_mel_ring`` (15,483 cells, four ``fakeram7_64x256``)
added 2,728 hold buffers after clock tree synthesis and 70 after global
routing, which ended with no overflow and at most 24% use of any layer.
Its detailed routing took 63 minutes at a peak of 11.5 GB. The iterations
left 7,929, 1,349, 1,062, 36, 5, 5 and 0 violations. The routed run keeps
414 ps of setup slack at the slow corner and 7 ps of hold slack at the fast
corner, on a path between two flop stages of the row pipeline, below the
10 ps that repair aimed at but not negative. ``tv_fft_split`` (4,668 cells,
two ``fakeram7_256x256``) routed in 10 minutes at 3.7 GB. The peak memory of
every flow step of these runs is in ``check/<run>_steps.txt``. Outside
detailed routing no step of either run went past 1.3 GB.

``tv_act`` (32,332 cells, sixteen ``fakeram7_256x256``) went through
global routing with the column placement: 1,163 hold buffers after clock
tree synthesis, no overflow, at most 26% use of any layer (M6), and at most
1.9 GB in any step (global routing, 18 minutes). Its detailed routing ran
with six threads and no other layout on the machine. The first iteration
took 41 minutes, left 13,809 violations and peaked at 21.3 GB, which left
2.7 GB of the machine. Twenty-three minutes into the second iteration, at
40% of it with 10,005 violations, we stopped it by hand: at that pace it
needed hours more, and no other work fitted beside it. The unit is laid out
instead at 128 words per buffer (``tv_act128``), through the ``WORDS``
parameter of ``tv_act``, with eight ``fakeram7_64x256`` in one row of four
column pairs on the same 430 um width. Its first run (28,741 cells, 36% core
use) added 31 hold buffers after clock tree synthesis, and global routing
took 32 minutes and ten extra iterations to end with no overflow, at most
36% use of any layer (M4) and 1.7 GB. Detailed routing ran with four threads,
beside the end of ``tv_loop_gated``'s routing and then beside a gate-level
compile (4.7 GB) and a Yosys check. It was killed by the kernel for lack of
memory 38 minutes in, at 60% of its first iteration with 8,044 violations
and 17.9 GB. The detailed routing of ``tv_act128`` needs the machine to
itself; its second run has not been made.

``tv_reg`` and ``tv_loop`` were laid out again from the RTL with the weight
stream check, with three and four threads, in 24 and 46 minutes.
``tv_wdec`` (25,625 cells) went up to global routing with three threads
beside ``tv_sched`` and routed with four, beside the routing of
``tv_sched`` and then of ``tv_loop``. Its
detailed routing took 68 minutes at a peak of 8.5 GB. The glue runs
``tv_fft_glue`` and ``tv_mel_glue`` passed with 571 and 1,068 instances at
the end. The flow removed most of the buffers that glue synthesis had put
between ports. ``tv_mel_walk_glue`` failed in its first run at macro
placement, because the core at the default use (45%) was 45.4 um tall and
its two table macros need 46 um with their halos. At 20% core use its second
run passed in 12 minutes with three threads, at 2.9 GB. ``tv_det_glue``
(7,333 cells) passed in 32 minutes with three threads, at 3.2 GB.

The following runs have not passed:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Run
     - State
   * - ``tv_dma``
     - five runs, none finished. The first three are described above. The
       fourth, the first with the column placement, was stopped after 50
       minutes in the placer's routability loop at 0.8 GB. The fifth finished
       the flow in 151 minutes with every net routed and no router violation
       at a peak of 14.9 GB, but fails hold at the fast corner on 31 macro
       write data pins by up to 15.5 ps
   * - ``tv_post_requant4``
     - two runs, neither finished, both from before the bias copies. The
       first, from before the other operand copies, was killed by the kernel
       for lack of memory in detailed routing at 8.8 GB while three other
       runs shared the machine. The second was stopped
       in detailed routing at 6.9 GB when the routing of tv_dma grew past 14
       GB
   * - ``tv_det_softmax``
     - two runs, both stopped in the first iteration of detailed routing to
       keep the routing of ``tv_dma`` alive. The first was stopped at 60% of
       the iteration and 2.6 GB, when the machine was down to 4.2 GB free,
       and the second at 30% and 2.2 GB, when another build took the machine
       down to 3.3 GB free. Global routing had finished with no overflow
   * - ``tv_act``
     - one run at the full size, stopped by hand in the second iteration of
       detailed routing after a first iteration that peaked at 21.3 GB (see
       above); laid out at 128 words per buffer as ``tv_act128`` instead
   * - ``tv_act128``
     - one run, through global routing with no overflow, then killed by the
       kernel for lack of memory at 60% of the first detailed-routing
       iteration, at 17.9 GB, when a gate-level compile and a Yosys check
       shared the machine (see above)
   * - ``tv_sched``
     - two runs, both through global routing beside other runs (no
       overflow, at most 49% use of M2 and 46% of M3, 14 minutes, 1.5 GB at
       most) and both stopped by hand at 30% of the first detailed-routing
       iteration. The first was stopped after 26 minutes at 10.3 GB, when
       the machine had 3.2 GB left beside the routing of ``tv_wdec`` and a
       gate-level simulation. The second, with four threads, reached 30% in
       9 minutes at 9.9 GB with 4,554 violations, made no reported progress
       in the next 80 minutes while it grew to 15.0 GB, and was stopped after
       90 minutes
   * - ``tv_det_smooth``, ``tv_mel_power``, ``tv_mel_acc``, ``tv_mel_band``,
       ``tv_post_stage`` and ``tv_post_glue``
     - not started

Paths between units
-------------------

A unit run times each port against its 30% budget, so a path that crosses two
units is checked in two halves. A path whose two halves each take more than
half of the period passes both runs and would still fail in the block. The
flat synthesis timing covers these paths, with ideal clocks and no wires.
Four cases deserve a note.

* ``col_stall`` drives every enable of the tv_act and tv_loop read pipelines.
  Each unit buffers its own share of the load, and tv_col must deliver the
  net within its output budget. The whole load on the driver is seen only in
  the flat synthesis, where every path into tv_loop and tv_act keeps at least
  1474 ps.
* The paths from ``clk`` flops in tv_sched into ``eclk`` flops in tv_loop and
  tv_act cross from the free clock tree to the gated one, so their skew comes
  from clock tree synthesis of both trees. ``make pnr-gated-skew`` first
  measures how much skew the paths can take. It times the flat netlist of
  ``make synth`` with ideal clocks and reports the worst slack between the
  free and the gated flops in each direction
  (``build/syn/timing/gated_skew_<corner>.txt``). The hold slack from free to
  gated flops is the most the gated tree may lag the free one, and the hold
  slack the other way is the most it may lead. On the netlist of
  637,480 cells from the RTL of this repository, 29,824 flops and macros sit
  behind the gate. The gated tree may lag by at most 42 ps, set by the hold
  at ``bc`` from ``u_sched.u_desc.out_vector`` into ``u_post.cfg0``, and
  lead by at most 51 ps, set by the hold at ``bc`` from
  ``u_post.u_pack.post_logit_last`` into ``u_det.logits_ready``. The setup
  side leaves 781 ps or more in both directions. The netlist before it (636,596
  cells) allowed a lag of 42 ps and a lead of 43 ps.

  The harness run ``tv_loop_gated`` then shows what clock tree synthesis does
  with the two trees. It balances their latency across the gate by adding
  delay buffers ahead of the free flops: five in the run before the weight
  stream check, which left the free flops at 124 ps and the gated flops at
  138 ps at the fast corner on the worst path, and four in the run of the
  present RTL. After routing, ``make pnr-gated-run`` reports (``check/tv_loop_gated_trees_<corner>.txt``):

  .. list-table::
     :header-rows: 1

     * - Corner
       - Free to gated, setup
       - Free to gated, hold
       - Gated to free, setup
       - Gated to free, hold
     * - ``wc``
       - 1327 ps
       - 55 ps
       - 1472 ps
       - 70 ps
     * - ``bc``
       - 1952 ps
       - 31 ps
       - 2011 ps
       - 23 ps

  The harness holds 2,264 gated and 127 free flops. In tv_top the gated tree
  is more than ten times larger, and no run holds it together with tv_sched.
* The requantizer's bias, its multiplier operand and its stage-4 shift, clamp
  and ReLU6 limit have one copy per group of four lanes, so each copy drives
  the same load as in the 4-lane run ``tv_post_requant4``. The copies are
  marked keep so that synthesis does not merge them. The bias is added in the
  first stage, so its copies are loaded a cycle ahead with the bias of the
  next job (``in_bias_next``). tv_post forms that value from the next state of
  its dispatcher and of the parameter reader, which keeps its head word in a
  register in front of the word FIFO for this purpose.
* The 46 hold failures of the flat synthesis into the stage-1 FFT delay-line
  macro lie inside ``tv_fft_stage1``.

Gate-level simulation
=====================

The synthesized netlist is simulated in Icarus with the PDK's cell models
(the platform's ``*RVT*.v`` files and ``empty.v``) and with our own models of
the memory macros in ``dv/gate``. The platform's fakeram models cannot serve
here, because they drive X on the read data in every cycle in which the macro
is not enabled and OR the write data into the old word. Our models follow the
RAM wrapper contract of the interface specification instead:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cycle
     - Model
   * - read
     - the word appears on the read data in the next cycle
   * - write
     - the word is replaced (on ``fakeregfile_128x64``, the bits selected by
       the mask), and the read data becomes X
   * - write without a read on ``fakeregfile_128x64``
     - the read data becomes X
   * - read and write of one word on ``fakeregfile_128x64``
     - the read returns the old word
   * - idle
     - the read data holds
   * - unknown enable, write enable or address
     - the whole array and the read data become X

An X after a write catches logic that samples a RAM later than the cycle
after its read. The testbench ``dv/gate/tb_gate.v`` drives only the ports,
because the flat netlist keeps none of the internal signals that the
top-level testbench compares against the C model.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Target
     - Test
   * - ``make gate-reset``
     - Every flop and macro starts at X, and ``rst_n`` is X for three clock
       edges before it is asserted for eight cycles. In the last six cycles
       of reset ``tready``, ``arvalid``, ``rready``, ``pready`` and ``irq``
       must be 0, and these together with ``pslverr`` and every AXI address
       field (``arid``, ``araddr``, ``arlen``, ``arsize``, ``arburst``,
       ``arlock``, ``arcache``, ``arprot``) must be known. They must stay
       known through the release and for 100 idle cycles after two register
       reads (ID and STATUS).
   * - ``make gate-top``
     - The same reset, then ID, CTRL and STATUS after reset, byte strobes on
       PREEMPH, a write to a read-only register, PSLVERR on an unmapped
       address, a descriptor with a bad opcode and its error status, first
       error and interrupt, a load of the ``minimal`` model image into slot 0
       and a load of a copy with one flipped byte into slot 1, which must end
       with ``LOAD_CRC`` and leave the slot invalid.
   * - ``make gate-hop``
     - One hop of both models from PCM to events. The ``minimal`` and
       ``minimal_b`` images are loaded into slots 0 and 1 and bound to
       channels 0 and 1, and 256 PCM beats are streamed as fast as ``tready``
       allows. Every event, the status, error, performance and interrupt
       registers and ``irq`` must match the C models run on the same stimulus
       (``dv/gate/hop_script.c``), and every control output must stay known
       in every cycle. ``PERF_HOP_CYCLES`` has no C-model value and must lie
       between the term count and the cycles since the last beat.
       ``GATE_MODELS=1`` binds only model 0.
   * - ``make gate-rtl``, ``make gate-rtl-hop``
     - The same tests on the RTL built with ``TV_ASAP7_MACROS``, so with the
       same macro wrappers and models as the netlist.

The expected values come from ``sw/tv_regs.h`` and from the packer, which
writes the image's CRC. ``GATE_NETLIST`` names the netlist and defaults to
the one of ``make synth`` in the same ``BUILD``. Results go to
``build/gate`` and ``build/results``.

The testbench samples the outputs a quarter period before the rising edge,
because the netlist's flops have no delay and switch on the edge itself.
The results, with the netlist each was run on:

.. list-table::
   :header-rows: 1

   * - Target
     - Netlist
     - Result
     - RTL (``make gate-rtl``, ``gate-rtl-hop``)
     - Cycles
   * - ``make gate-reset``
     - 637,480 cells, the RTL of this repository
     - pass
     - pass
     - 118
   * - ``make gate-top``
     - 637,480 cells, the RTL of this repository
     - pass
     - pass
     - 1,290, with 58 bursts and 906 beats
   * - ``make gate-hop``
     - 637,480 cells, the RTL of this repository
     - fail: ``irq`` goes to X at cycle 9,696, and the hop had not finished
       at cycle 34,000, where it was stopped (see the known-issues list)
     - pass
     - 15,152 on the RTL
   * - ``make gate-hop``
     - 636,596 cells, the RTL before tv_post and its parameter reader loaded
       their registers from the lookahead's next-state wires
     - pass
     - pass
     - 15,152
   * - ``make gate-hop GATE_MODELS=1``
     - 630,073 cells, RTL from before the tv_post split and the requantizer
       operand copies
     - pass
     - pass
     - 9,768

The tv_post split changes the hierarchy only, and a Yosys equivalence check
(``equiv_make``, ``equiv_struct``, ``equiv_induct``) of the old and the new
tv_post with the requantizer and parameter reader cut out proved all 10,262
equivalence cells. The operand copies were compared against the single
registers in simulation (200,000 random cycles at 32 lanes, no difference,
and a forced fault on one copy was seen). The later move of the band
accumulators and then of the weight products out of tv_mel_walk also changes
the hierarchy only. The same kind of check (``equiv_make``,
``equiv_simple -seq 2``, ``equiv_induct -seq 2``) proved all 22,389 and then
all 22,699 equivalence cells of the walk before and after each move, and a
planted change in a copy of the new walk left cells unproven each time.

The bias copies of the requantizer came last. We compared the new
requantizer, fed each bias a cycle early, against the one that adds the bias
from its input (250,000 random cycles at 32 lanes, no difference, with about
947,000 lane results inside the clamp range), and a forced fault on one bias
copy was seen at the output. The bound checker of tv_post asserts in every
simulation that each copy holds the bias of the job that issues
(``a_bias_copies``). It failed in ``make test-colpost`` for each of two
planted faults in the lookahead, a stale ``sub`` in tv_post and a stale
``pass_fresh`` in the parameter reader. With the change, every case of
``make test-colpost`` reports the same cycles as before it.

The 636,596-cell netlist of the table above was synthesized after all of
these changes and after the weight stream check, and the 637,480-cell one
after tv_post and its parameter reader took their registers' next values
from the lookahead's wires. The hop of both models took 64 minutes on the
first in Icarus. On the second it reported ``irq`` as X from cycle 9,696
(the testbench prints ten such errors and counts on), ran past the end of
the hop and was stopped at cycle 34,000 after two hours beside two layout
runs. The simulator's output into the log is buffered, so the log was read by
flushing that buffer from a debugger attached to the running simulation. A
second run with every net of the netlist dumped for cycles 9,660 to 9,700
traced the unknown ``irq`` back to tv_det's logit registers, unknown already
at cycle 9,660, so tv_post's logits were unknown when they arrived. Later
dumps followed the unknown back to the first layer, where one bit of a tv_col
accumulator stays X through its first term because the netlist's adder forms
it as ``f AND NOT f`` of the old, still unknown bit (see the known-issues
list). A run in which a flop model of our own started every flop without
reset at a random value failed at the same cycle, and the model was not
kept. Icarus compiles the netlist in about 2 minutes at a peak of 4.7
GB and then runs at a few cycles per second during the hop, at 2.4 GB. The
one-model hop was not repeated on this netlist. Verilator had not
finished converting the netlist with the PDK cell models after 30 minutes at
6.3 GB, so the gate-level tests stay in Icarus. None of these targets is part
of ``make check``, because CI does not build the netlist.

To see that the tests can fail, we ran them with a fault on the RTL. The
reset test fails (13 errors) on a copy of the RTL in which ``arvalid`` in
``tv_dma_issue`` keeps its value in reset instead of clearing. The register
test fails when the descriptors ask for one 8-byte word less than the image,
because both loads then end with a CRC error. The hop test fails (1 error)
when one expected event's class is changed in a copy of its script, and
(3 errors) on a copy of the RTL in which one feature bit of ``tv_mel_ring``
is flipped.

What was not run
================

The layout runs listed above as unfinished or not started leave tv_wdec,
tv_act, tv_col, tv_sched, tv_dma and parts of tv_det, tv_fft, tv_mel and
tv_post without routed timing, so the block is not signed off at 384 MHz.
The full load of ``col_stall`` on tv_col's driver and the skew between the
trees of different units are not checked after layout.
