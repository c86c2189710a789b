====================
Synthesis and timing
====================

Tarvisio-KWS runs on one clock, ``clk``, at 2604 ps (384 MHz), and every port
is synchronous to it. The engine runs on ``eclk``, which the integrated clock
gate ``u_eng_gate`` derives from ``clk``. We synthesize the block whole and
flat with the OpenROAD flow scripts for ASAP7 (RVT cells), time the netlist
with OpenSTA at the slow and the fast corner, and lay it out unit by unit.
With ``TV_ASAP7_MACROS`` defined, the RAM wrappers map every array above
4,096 bits to the platform's fakeram and fakeregfile macros, and the clock
gate becomes one ``ICGx1_ASAP7_75t_R`` cell.

Every synthesis figure below was measured on the present RTL. The layout
table gives for each run the RTL it was made on.

Clock and port constraints
==========================

Synthesis and every layout run use the constraints of ``syn/constraint.sdc``.

.. csv-table::
   :header: "Constraint", "Value", "Applies to"

   "clock period", "2604 ps", "``clk``"
   "input delay, maximum", "781 ps (30%)", "every input except ``clk``"
   "input delay, minimum", "130 ps (5%)", "every input except ``clk``"
   "output delay, maximum", "781 ps (30%)", "every output"
   "output delay, minimum", "-26 ps", "every output"
   "driving cell", "``BUFx2_ASAP7_75t_R``", "every input except ``clk``"
   "load", "3.9 fF", "every output"

The minimum input delay is the fastest launch we expect outside the block,
and the negative minimum output delay is the hold time of the capture flop
outside. The clock is ideal until clock tree synthesis, with no uncertainty,
and ``eclk`` needs no constraint because OpenSTA propagates ``clk`` through
the clock gate.

The port delays count from the clock at one of the design's own flops (the
first register clock pin in name order, given as ``-reference_pin``), not from
the clock port. The flops on the far side of a port sit at the end of a clock
tree as long as ours, so after clock tree synthesis the tree latency belongs
on both sides of a port path. Counted from the clock port, a unit laid out
alone sees its whole tree latency against the 130 ps minimum input delay, and
``tv_dma``, whose slot macros make its tree long, failed hold on 1,669
endpoints by up to 351 ps that way (``make pnr-tv_dma``). Before clock tree
synthesis the reference pin sees the clock at time 0, so synthesis timing is
the same either way.

Each corner is timed in its own OpenSTA session, because the slow and fast
libraries of the PDK differ in some arcs (XOR2, XNOR2, HAxp5) that a
two-corner session would leave unmatched at the fast corner.

.. csv-table::
   :header: "Corner", "Libraries", "Voltage", "Temperature"

   "``wc`` (slow)", "SS NLDM", "0.63 V", "100 C"
   "``bc`` (fast)", "FF NLDM", "0.77 V", "25 C"

Timing exceptions
=================

``syn/constraint.sdc`` has no timing exception. There is no false path,
multicycle path, or maximum or minimum delay, and layout adds none.

The scripts that time the synthesized netlist (``syn/timing.tcl`` and
``syn/pnr/gated_skew.tcl``) add ``set_false_path -from [get_ports rst_n]``.
Before placement the reset net has no buffer tree and drives the reset pins of
the 18,508 flops with asynchronous reset of the present netlist (`Synthesis
results`_) directly, so its slew means nothing. The exception stays out of the SDC,
so every layout run times the reset like any other input once it is buffered.

Synthesis
=========

``make synth`` synthesizes ``rtl/tv_top_syn.f`` with ``syn/config.mk`` on one
core in 22 to 78 minutes at a peak of up to 3.5 GB, then times the netlist at
each corner in about two minutes and 3 GB. It fails when the worst setup slack
is negative at either corner. Hold is reported but not checked, because it is
repaired after clock tree synthesis. The Hann window and the 512th-root twiddle
table are case tables of at most 4,096 bits each, so the flow reads them as
ROMs within its memory limit. slang runs with ``--no-proc`` so that Yosys
lowers the processes, and ``ADDER_MAP_FILE`` is empty so that adders keep the
flow's Kogge-Stone map. The reports, with the worst paths of each unit, are in
``build/syn/timing``.

Memory macros
-------------

.. csv-table::
   :header: "Memory", "Macro", "Count"

   "weight slots (``u_dma.u_slots``), 3 x 1024 x 256", "``fakeram7_256x256``", 12
   "activation buffers (``u_act``), 4 x 384 x 512", "``fakeram7_256x256``", 16
   "split buffers (``u_fft.u_split``), 2 x 256 x 40", "``fakeram7_256x256``", 2
   "sample ring (``u_pcm.u_ring``), 1024 x 34", "``fakeram7_256x34``", 4
   "mel table (``u_mel.u_walk.u_table``), 512 x 32", "``fakeram7_256x32``", 2
   "feature rings (``u_mel.u_ring``), 2 x 40 x 512", "``fakeram7_64x256``", 4
   "FFT stage 1 delay lines of 256 and 128 words", "``fakeregfile_128x64``", 3
   "step queue banks (``u_wdec.u_steps``), 2 x 128 x 54", "``fakeregfile_128x64``", 2

The other FFT delay lines and every array of 4,096 bits or less are flops.
Note that the split buffers use 40 of the 256 columns of their macros, because
the one-port wrapper picks the 256-bit macro for any width above 34.

Synthesis results
-----------------

``make synth`` gives 799,692 cells, of which 51 are memory macros and one is
the clock gate. There are 87,267 flops (18,508 with asynchronous reset), and
the area is 197,136 um2, of which 82,600 um2 is the thirty
``fakeram7_256x256`` macros. It took 40 minutes on two cores at a peak of
3.6 GB, beside ``.ci/run`` on the other six.

.. csv-table::
   :header: "Corner", "Worst setup slack", "Worst hold slack", "Failing endpoints"

   "``wc``", "452 ps", "48 ps", "none"
   "``bc``", "771 ps", "-2 ps", "46 (hold)"

The clock gate enable, straight from the ``u_sched.sched_eng_clk_en`` flop,
keeps 2451 ps of setup slack at ``wc`` and 48 ps of hold slack at ``bc``.

All 46 hold failures at ``bc`` are write address and write data pins of the
``fakeregfile_128x64`` in the second delay line of FFT stage 1
(``u_fft.u_stage1.u_second.g_ram.u_line``). The macro asks for 50 ps of hold,
and a flop of that delay line's ``write_addr`` or ``write_data`` register,
with 48 ps of clock-to-output delay, drives each pin directly. The hold
repair of the layout run of that stage fixes them, and ``tv_fft_stage1``
keeps 14 ps of hold slack at ``bc`` after routing.

Critical paths
--------------

These are the worst setup paths at ``wc``, by the unit of the endpoint. Depth
counts the cells after the launching register or port, without the buffer
chains that the mapper builds for high-fanout nets, which are counted apart.

.. csv-table::
   :header: "Unit", "Slack (ps)", "Depth", "Buffers", "Startpoint", "Endpoint"

   "ports", 478, 7, 3, "``paddr[9]``", "``prdata[11]``"
   "``u_det``", 537, 37, 6, "``u_smooth.row_h2[0]``", "``u_smooth.sum_h3[10]``"
   "``u_post``", 570, 38, 5, "``u_requant.g_lane[14].v_s1[1]``", "``u_requant.g_lane[14].pp_s2[3][32]``"
   "``u_mel``", 596, 27, 12, "``u_power.u_queue.rd_ptr[1]``", "``u_walk.u_weigh0.low_m1[39]``"
   "``u_sched``", 661, 38, 3, "``u_bind.pend_foot0[16]``", "``u_bind.bound_foot0[14]``"
   "``u_wdec``", 693, 36, 6, "``u_steps.window_head[0]``", "``wdec_drop_count[14]``"
   "``u_fft``", 706, 37, 2, "``u_stage2.u_third.out_im[2]``", "``u_twiddle2.yc_s1[35]``"
   "``u_pcm``", 728, 38, 1, "``u_window0.shifted_s1[2]``", "``u_window0.product_s2[32]``"
   "``u_reg``", 882, 28, 1, "``u_col.u_queue.rd_ptr[0]``", "``perf_col_busy[31]``"

The APB read path (``paddr`` to ``prdata``, ``pslverr`` and ``pready``) is
combinational through ``u_reg`` in the access phase, so it uses both port
budgets. The smoothing sum, the requantizer, the mel weighting, the
twiddle multiplier and the window are multiplier and adder stages of 27 to 38
cells. In ``u_sched`` the worst path is the footprint update of a bind,
which adds footprints and selects the new binding in one cycle from flops.
In ``u_wdec`` it starts at the head of the step queue's window and runs
through the drop stage's two-step take and its count of dropped weights to
the drop report. Every other unit keeps at least 940 ps (``u_col``, from
its bank select into an accumulator), and ``u_loop``, ``u_dma`` and
``u_act`` keep more than 1,180 ps.
The worst path into ``u_reg`` starts at the read pointer of tv_col's
hand-off queue, which drives ``col_stall``.

Weight decoder after synthesis
------------------------------

tv_wdec decodes two run-length steps per cycle, and its loop from the window
pointer through the step lengths back to the pointer, and the digit stages
with their 64 multiples per radix, must each close in one cycle. We
synthesize it alone with its layout configuration (``make
pnr-synth-tv_wdec``) and time that netlist with the block's timing script
and the synthesis SDC (``make pnr-synth-timing-tv_wdec``).

.. csv-table::
   :header: "Corner", "Worst setup slack", "Worst hold slack", "Failing endpoints"

   "``wc``", "533 ps", "67 ps", "none"
   "``bc``", "1207 ps", "20 ps", "none"

The netlist has 78,507 cells and the eight RAM macros of the step queue,
19,533 of the cells in the INT8 dense walk (``tv_wdec_dense8``). The worst
setup path at ``wc`` runs from the ``loop_term_ready`` port into the walk
address of ``u_fetch``, the INT8 walk's worst path to the term port keeps
914 ps, and the drop stage with its four pass records, from the decoder's
last digit stage through the queue's direct path and the two-step take,
keeps 927 ps. Hold is not repaired before layout.

The cell count is past the 40,000 up to which a unit is laid out whole, so
``make pnr`` lays tv_wdec out as its run-length decoder ``tv_wdec_decode``,
its INT8 walk ``tv_wdec_dense8``, its step queue ``tv_wdec_steps`` and its
glue. The glue holds the fetch window, the drop stage with its pass records,
the weight FIFO, the digit recoder and the INT4 dense path.

tv_post alone (``make pnr-synth-tv_post`` and
``pnr-synth-timing-tv_post``) has 332,427 cells with its requantizer at full
width and the GRU gate stage. Its worst setup slack is 639 ps at ``wc`` and
1576 ps at ``bc``, on the requantizer's multiplier, and the gate stage keeps
694 ps. That run was made before a fully connected group learned to stop at
its last output, a change of one 9-bit compare and one 7-bit increment in the
dispatcher. ``make synth`` of the whole block includes that change, and its
worst path into ``u_post`` keeps 339 ps.

Layout
======

At 799,692 cells the block is far past what one layout run can take on a 24 GB
machine. ``tv_col`` (38,391 cells, no macro) peaks at 11.0 GB (``make
pnr-tv_col``), so we lay the block out unit by unit and run a unit whole only
up to about 40,000 cells. Every run uses the synthesis configuration
(``syn/config.mk``, with the unit as its top) and the synthesis SDC, so each
unit sees the block's clock and the 30% budgets on all of its own ports.

A unit past the limit is split, and each of its submodules has a run with the
parameters of its instance. One run of the mel walk's band accumulators and
one of its weight products stand for both channels. Two runs are reduced
through a parameter. The requantizer of tv_post runs at 4 of its 32 lanes
(``LANES=4``), because the lanes are identical and every shared operand has a
copy per four lanes. tv_act runs at 128 of its 768 words per buffer
(``WORDS=128``) with the same read funnel, write ports and pipeline, because
at its full size detailed routing peaked at 21.3 GB in its first iteration
(``make pnr-tv_act``).

What a split unit holds beside its children is laid out as its glue
(``<unit>_glue``). Glue synthesis (``syn/pnr/glue_synth.tcl``) takes the
children as black boxes and makes each of their pins except the clocks a port
named ``<instance>_<pin>``. A connection that the glue would only buffer
from one such port to another, from child to child or between a child and a
port of the unit, is a wire of the unit with no logic. The glue of tv_post
leaves those out with their output ports (``TV_GLUE_THROUGH=drop``), because
each would be two ports and a buffer on its die; the runs on either side
time their own ports. tv_top needs no glue, because with its units as
black boxes it is wires and one tie cell. The harness ``tv_loop_gated``
places tv_loop behind the clock gate with free-clock flops on the tv_sched
side, and it is the only run that holds both clock trees.

A hierarchical synthesis (the flow's ``SYNTH_HIERARCHICAL=1``, on RTL from
before the weight stream check) gives the size of each unit. It has 677,355
cells, because no logic is shared across module boundaries, so the counts are
a guide rather than exact shares of the flat netlist.

.. csv-table::
   :header: "Unit", "Cells", "Largest part", "Form"

   "``u_post``", "276,647", "``u_requant``, 231,331 (32 lanes)", "split, requantizer reduced"
   "``u_mel``", "101,892", "``u_walk``, 49,628", "split"
   "``u_fft``", "72,559", "``u_twiddle1``, ``u_twiddle2``, about 10,000 each", "split"
   "``u_det``", "43,744", "smoothing history, 21,820", "split"
   "``u_sched``", "40,942", "``u_copy``, 36,237 (an 8 x 512 staging array)", "split"
   "``u_col``", "37,472", "two banks of 64 accumulators", "whole"
   "``u_act``", "34,026", "", "reduced"
   "``u_wdec``", "27,226", "``u_decode``, 24,771 in its own run", "split"
   "``u_pcm``", "11,959", "", "whole"
   "``u_loop``", "10,934", "", "whole"
   "``u_dma``", "10,362", "", "whole"
   "``u_reg``", "9,142", "", "whole"

Flow settings
-------------

Hold repair aims 10 ps past zero (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``).
Repair works on global-route parasitics, and a path repaired to exactly zero
can end a fraction of a picosecond short after detailed routing. ``tv_dma``
aims 40 ps past zero, because the write data pins of its slot macros, whose
clock arrives about 50 ps after that of the flops driving them, ended up to
15.5 ps short at ``bc`` with 10 ps (``make pnr-tv_dma``).

The default core use is 45%. Runs with many ports take less, so that IO
placement finds slots for them (36%, 4% and 20% for the glue of tv_post,
tv_mel and tv_fft, and 6% for that of tv_sched).
``tv_mel_walk_glue`` uses 20% because its two 46 um tall table macros do not
fit the core at 45%. A run uses at most 4 threads by default (``NUM_CORES``),
and a run that routes alone on the machine may take six, or eight on a
machine with eight cores.

A fakeram has every signal pin on its left edge, on M4, and blocks M1 to M4
over its whole area, so routes reach its pins from that edge only. With the
twelve slot macros of ``tv_dma`` packed by the flow's placer, pin edges faced
the backs of other macros across the halo and the detailed router grew past 14
GB (``make pnr-tv_dma``). The runs with many macros therefore place them in
name order with ``syn/pnr/macro_place.tcl``, in column pairs with
``TV_MACRO_ROWS`` macros to a column. The left column of each pair is
mirrored, so both columns face one 36 um channel with their pins, and their
logic is placed in that channel. IO pins go on the top and bottom edges of the
die only, because the outer columns turn their backs to the sides. These runs
place without the placer's routability loop (``GPL_ROUTABILITY_DRIVEN=0``),
whose congestion estimate stays high along the fixed pin edges and which ran
for 50 minutes without converging in ``tv_dma``. Global routing still checks
the congestion.

.. csv-table::
   :header: "Run", "Macros", "Columns", "Die (um)"

   "``tv_dma``", "12 ``fakeram7_256x256``", "4 of 3", "217 x 304"
   "``tv_act``", "16 ``fakeram7_256x256``", "8 of 2", "430 x 216"
   "``tv_act128``", "8 ``fakeram7_64x256``", "8 of 1", "430 x 111"
   "``tv_mel_ring``", "4 ``fakeram7_64x256``", "4 of 1", "217 x 111"
   "``tv_fft_split``", "2 ``fakeram7_256x256``", "2 of 1", "111 x 128"

The core is the die less 2 um on every side, and the channel width has not
been tuned. The few small macros of ``tv_pcm``, ``tv_fft_stage1`` and
``tv_mel_walk_glue`` are left to the flow's placer.

Running it
----------

``make pnr`` runs every run in ``TV_UNITS`` in turn and fails at the end if
any of them failed, and ``make pnr-<run>`` runs one. Runs are defined in
``syn/pnr/pnr.mk`` by ``PNR_MODULE_<run>``, ``PNR_PARAMS_<run>`` and
``PNR_VARS_<run>``. ``make pnr-synth-<run>``, ``pnr-floorplan-<run>`` and
``pnr-grt-<run>`` stop the flow after synthesis, the floorplan and global
routing. ``make pnr-timing-<run>`` repeats the final timing and check, and
with ``PNR_SDC=syn/constraint.sdc`` it times a finished run against the SDC
of the tree. The checks, with the runtime and peak memory of each step, go to
``build/pnr/check``.

``syn/pnr/final_timing.tcl`` times the routed design with extracted
parasitics and propagated clocks, and ``syn/pnr/check_run.py`` passes the run
only if neither corner has negative slack or a failing endpoint, every signal
net has a wire, the detailed router left no violation and the flow reached its
final report. A missing file, key or value fails the run.

Layout results
--------------

Cells come from the run's own synthesis, slack (ps) is the worst after routing,
and peak memory is that of the largest flow step. A run that has not passed
names its entry in the known-issues list (Known issues, Missed targets and open
figures).

.. csv-table::
   :header: "Run", "Form", "Module and parameters", "Cells", "Macros", "Setup ``wc``", "Hold ``wc``", "Setup ``bc``", "Hold ``bc``", "DRC", "Unrouted", "Peak (GB)", "RTL of the run", "Make target"

   "``tv_reg``", "whole", "``tv_reg``", "6,614", "none", 247, 83, 658, 35, 0, 0, 3.4, "present", "``pnr-tv_reg``"
   "``tv_dma``", "whole", "``tv_dma``, hold margin 40 ps", "10,014", "12 ``fakeram7_256x256``", 648, 85, 867, 30, 0, 0, 15.9, "earlier, unchanged since", "``pnr-tv_dma``"
   "``tv_pcm``", "whole", "``tv_pcm``", "12,096", "4 ``fakeram7_256x34``", 284, 60, 949, 18, 0, 0, 4.7, "earlier, unchanged since", "``pnr-tv_pcm``"
   "``tv_fft_stage1``", "split", "``tv_fft_stage`` ``IN_W=18 ROT_W=18 DEPTH=256 LOG2_DEPTH=8``", "20,053", "3 ``fakeregfile_128x64``", 624, 84, 1208, 14, 0, 0, 6.4, "earlier, unchanged since", "``pnr-tv_fft_stage1``"
   "``tv_fft_twiddle1``", "split", "``tv_fft_twiddle`` ``IN_W=19 OUT_W=19 LOG2_SIZE=9``", "11,076", "none", 291, 100, 1077, 40, 0, 0, 3.8, "earlier, unchanged since", "``pnr-tv_fft_twiddle1``, timing by ``pnr-timing-tv_fft_twiddle1 PNR_SDC=syn/constraint.sdc``"
   "``tv_fft_stage2``", "split", "``tv_fft_stage`` ``IN_W=19 ROT_W=19 DEPTH=32 LOG2_DEPTH=5``", "19,410", "none", 835, 92, 1308, 28, 0, 0, 6.4, "earlier, unchanged since", "``pnr-tv_fft_stage2``"
   "``tv_fft_twiddle2``", "split", "``tv_fft_twiddle`` ``IN_W=20 OUT_W=19 LOG2_SIZE=6``", "10,373", "none", 267, 103, 1063, 35, 0, 0, 3.6, "earlier, unchanged since", "``pnr-tv_fft_twiddle2``"
   "``tv_fft_stage3``", "split", "``tv_fft_stage`` ``IN_W=19 ROT_W=19 DEPTH=4 LOG2_DEPTH=2``", "6,868", "none", 845, 102, 1356, 37, 0, 0, 2.5, "earlier, unchanged since", "``pnr-tv_fft_stage3``"
   "``tv_fft_split``", "split", "``tv_fft_split``", "4,668", "2 ``fakeram7_256x256``", 788, 82, 1250, 24, 0, 0, 3.7, "earlier, unchanged since", "``pnr-tv_fft_split``"
   "``tv_fft_glue``", "glue", "``tv_fft``, core use 20%", 874, "none", 876, 102, 964, 39, 0, 0, 1.4, "earlier, unchanged since", "``pnr-tv_fft_glue``"
   "``tv_mel_power``", "split", "``tv_mel_power``", "17,548", "none", 1002, 53, 1434, 24, 0, 0, 8.5, "earlier, unchanged since", "``pnr-tv_mel_power``"
   "``tv_mel_band``", "split", "``tv_mel_band``", "19,284", "none", 300, 58, 1090, 27, 0, 0, 6.8, "earlier, unchanged since", "``pnr-tv_mel_band``"
   "``tv_mel_ring``", "split", "``tv_mel_ring``", "15,483", "4 ``fakeram7_64x256``", 414, 67, 709, 7, 0, 0, 11.5, "earlier, unchanged since", "``pnr-tv_mel_ring``"
   "``tv_mel_acc``", "split", "``tv_mel_acc``, one channel", "19,004", "none", 214, 83, 595, 38, 0, 0, 7.1, "earlier, unchanged since", "``pnr-tv_mel_acc``"
   "``tv_mel_weigh``", "split", "``tv_mel_weigh``, one channel", "4,574", "none", 387, 64, 1132, 31, 0, 0, 1.9, "earlier, unchanged since", "``pnr-tv_mel_weigh``"
   "``tv_mel_walk_glue``", "glue", "``tv_mel_walk``, core use 20%", "1,942", "2 ``fakeram7_256x32``", 536, 64, 804, 30, 0, 0, 2.9, "earlier, unchanged since", "``pnr-tv_mel_walk_glue``"
   "``tv_mel_glue``", "glue", "``tv_mel``, core use 4%", "1,508", "none", 767, 81, 914, 34, 0, 0, 2.8, "earlier, unchanged since", "``pnr-tv_mel_glue``"
   "``tv_sched``", "whole", "``tv_sched``", "43,209", "none", "not passed (``pnr_sched_whole``)", "not passed", "not passed", "not passed", "not passed", "not passed", "not passed", "", "``pnr-tv_sched``"
   "``tv_sched_copy``", "split", "``tv_sched_copy``", "38,200", "none", 482, 82, 882, 35, 0, 0, 15.1, "present", "``pnr-tv_sched_copy``"
   "``tv_sched_desc``", "split", "``tv_sched_desc``", "7,024", "none", 835, 80, 1350, 35, 0, 0, 3.4, "present", "``pnr-tv_sched_desc``"
   "``tv_sched_glue``", "glue", "``tv_sched``, core use 6%", "15,365", "none", 290, 82, 727, 28, 0, 0, 17.1, "before INT8 and GRU, changed since", "``pnr-tv_sched_glue``"
   "``tv_loop``", "whole", "``tv_loop``", "27,943", "none", 311, 63, 628, 30, 0, 0, 10.8, "present", "``pnr-tv_loop``"
   "``tv_loop_gated``", "harness", "``tv_pnr_loop_gated``", "26,050", "none", 432, 59, 928, 25, 0, 0, 10.1, "present", "``pnr-tv_loop_gated``"
   "``tv_wdec_decode``", "split", "``tv_wdec_decode``", "22,508", "none", 28, 62, 560, 28, 0, 0, 9.6, "present", "``pnr-tv_wdec_decode``"
   "``tv_wdec_dense8``", "split", "``tv_wdec_dense8``", "19,533", "none", 574, 54, 971, 22, 0, 0, 6.6, "present", "``pnr-tv_wdec_dense8``"
   "``tv_wdec_steps``", "split", "``tv_wdec_steps``", "5,428", "8 ``fakeregfile_128x64``", 557, 105, 810, 30, 0, 0, 5.9, "present", "``pnr-tv_wdec_steps``"
   "``tv_wdec_glue``", "glue", "``tv_wdec`` with ``tv_wdec_decode``, ``tv_wdec_dense8`` and ``tv_wdec_steps`` as black boxes", "39,676", "none", 70, 62, 540, 29, 0, 0, 17.9, "present", "``pnr-tv_wdec_glue``"
   "``tv_act``", "whole", "``tv_act`` (768 words)", "32,332", "16 ``fakeram7_256x256``", "not passed (``pnr_act``)", "not passed", "not passed", "not passed", "not passed", "not passed", "not passed", "", "``pnr-tv_act``"
   "``tv_act128``", "reduced", "``tv_act`` ``WORDS=128``", "39,102", "8 ``fakeram7_64x256``", 382, 67, 787, 14, 0, 0, 22.9, "before INT8 and GRU, changed since", "``pnr-tv_act128``"
   "``tv_col``", "whole", "``tv_col``", "38,391", "none", 387, 102, 860, 48, 0, 0, 11.0, "before INT8 and GRU, changed since", "``pnr-tv_col``"
   "``tv_post_requant4``", "reduced", "``tv_post_requant`` ``LANES=4``", "30,408", "none", 369, 58, 1118, 28, 0, 0, 9.8, "before INT8 and GRU, changed since", "``pnr-tv_post_requant4``"
   "``tv_post_param``", "split", "``tv_post_param``", "8,585", "none", 228, 82, 654, 38, 0, 0, 4.0, "present", "``pnr-tv_post_param``"
   "``tv_post_gate``", "split", "``tv_post_gate``", "", "none", "not made", "not made", "not made", "not made", "not made", "not made", "not made", "", "``pnr-tv_post_gate``"
   "``tv_post_pack``", "split", "``tv_post_pack``", "33,246", "none", 459, 82, 1107, 36, 0, 0, 12.0, "present", "``pnr-tv_post_pack``"
   "``tv_post_glue``", "glue", "``tv_post`` with ``tv_post_requant``, ``tv_post_param``, ``tv_post_gate`` and ``tv_post_pack`` as black boxes, port-to-port connections left out, core use 36%", "40,175", "none", 45, 93, 517, 40, 0, 0, 15.0, "present", "``pnr-tv_post_glue``"
   "``tv_det_softmax``", "split", "``tv_det_softmax``", "8,187", "none", 950, 58, 1574, 25, 0, 0, 3.4, "earlier, unchanged since", "``pnr-tv_det_softmax``"
   "``tv_det_smooth``", "split", "``tv_det_smooth``", "24,727", "none", 347, 57, 1286, 24, 0, 0, 7.9, "earlier, unchanged since", "``pnr-tv_det_smooth``"
   "``tv_det_fifo``", "split", "``tv_det_fifo``", "3,921", "none", 942, 103, 1392, 36, 0, 0, 1.9, "earlier, unchanged since", "``pnr-tv_det_fifo``"
   "``tv_det_glue``", "glue", "``tv_det``", "7,364", "none", 459, 61, 955, 28, 0, 0, 6.7, "earlier, unchanged since", "``pnr-tv_det_glue``"

Thirty-seven runs make up ``make pnr``. Every run that has been made has
passed, and the last column gives the RTL it was made on. ``tv_loop``,
``tv_loop_gated``, ``tv_wdec_decode``, ``tv_wdec_dense8``,
``tv_wdec_steps``, ``tv_sched_desc``, ``tv_post_param``, ``tv_post_pack``,
``tv_post_glue`` and ``tv_wdec_glue`` were made on the present RTL. ``tv_post_gate`` has not
been made, and ``tv_post_requant4``, ``tv_col``, ``tv_sched_glue`` and ``tv_act128``
stand on the RTL of release 1.2, which INT8 dense mode and GRU layers have
changed since (``gru_layout``). ``tv_reg`` and ``tv_sched_copy`` were made
on the RTL of release 1.2, which is still their present RTL, and the others
on earlier RTL of units that have not changed since. The worst setup slack
among the runs in the table is 28 ps (``tv_wdec_decode`` at ``wc``), the
next 45 ps (``tv_post_glue`` at ``wc``) and 70 ps (``tv_wdec_glue`` at
``wc``), all described below, and then 214 ps (``tv_mel_acc`` at ``wc``, on
the combinational read path from ``rd_band`` to ``rd_data``, which uses both
port budgets). The worst hold slack is 7 ps (``tv_mel_ring`` at ``bc``,
between two flop stages of the row pipeline), which is below the 10 ps that
repair aims at but not negative. The figures of ``tv_pcm``,
``tv_fft_twiddle1`` and ``tv_fft_twiddle2`` come from runs that repaired
hold with no margin. ``tv_fft_twiddle1`` was laid out with port delays
counted from the clock port, and its slack is that of the routed design
timed against the present SDC.

On the present RTL, ``tv_sched_desc`` and ``tv_post_param`` routed with
four threads in 13 and 21 minutes at 3.4 and 4.0 GB, and
``tv_wdec_dense8`` in 32 minutes at 6.6 GB, beside ``make synth`` and the
global routing of other runs. ``tv_loop`` (27,943 cells, with three layer
configs and the stream reports of all three in ``tv_loop_report``) took 43
minutes. Its stages up to global routing ran with four threads beside RTL
test runs, and detailed routing took 19 minutes with eight threads at
10.8 GB, alone on the machine. Its worst setup path runs from the
``sched_zero_skip`` input through the early request's choice to the
``loop_pass_dead`` outputs, port to port through both port budgets (311 ps
at ``wc``), and its worst hold path between two channel flops of the mask
builder's read stages (30 ps at ``bc``). ``tv_wdec_dense8`` holds the INT8 walk with its
element FIFO and 64
CSD recoders, and its worst setup path runs from the element FIFO's read
pointer to the ``term_lane_shift`` outputs (574 ps at ``wc``). In
``tv_post_param``, the worst path now runs from the ``cfg0_out_ch`` input to
the ``rec_bias_next`` outputs (228 ps at ``wc``), through both port budgets.

On the RTL of release 1.2, ``tv_reg`` took 11 minutes and routed beside
``make synth``. The harness ``tv_loop_gated`` connects every port of
tv_loop, so the mask builder and the streaming ports are laid out with it.
On the present RTL it has 26,050 cells and took 42 minutes. Its stages up
to global routing ran with four threads beside RTL test runs, and detailed
routing took 17 minutes with eight threads at 10.1 GB, alone on the machine.
Its worst hold path (25 ps at ``bc``) runs from a free-clock flop of the
harness that holds W_BYTES into one of tv_loop's layer configs, and its worst
setup path (432 ps at ``wc``) from the pass side's slot to the
``loop_pass_dead`` outputs.

On the present RTL ``tv_wdec_decode`` (22,508 cells, without the drop stage,
which sits in the glue behind the step queue) took 50 minutes. Synthesis,
placement, clock tree and global routing ran with four threads beside RTL
test runs, and detailed routing took 21 minutes with eight threads at
9.6 GB, alone on the machine. Its worst setup path (28 ps at ``wc``) runs from the ``win_word0`` input
through the step lengths to the ``win_pop`` output. In the run it is
combinational from port to port and so takes both 781 ps port budgets,
while in tv_wdec both ends sit in flops of the fetch window. The worst path
that starts at a flop, through the input channel digit stage, keeps 396 ps.

The step queue ``tv_wdec_steps`` (5,428 cells and its two RAM banks of four
macros each, in two rows of two column pairs on a 140 x 120 um die, each
bank's macros facing each other across one channel) took 32 minutes with
four threads at 5.9 GB. Its worst setup path (557 ps at ``wc``) is the
recovery check of the bank read pointer against the ``rst_n`` input, and
its worst hold path (30 ps at ``bc``) the removal check of the bank count.

On the present RTL ``tv_wdec_glue`` (39,676 cells, with the decoder, the
INT8 walk and the step queue as black boxes, and the drop stage with its four
pass records inside) took 58 minutes with eight threads, of which detailed
routing took 35, at 17.9 GB, alone on the machine during detailed routing. Its worst setup path (70 ps at
``wc``) runs from the ``u_steps_head0_data`` input, the head step of the
queue, through the drop stage's two-step take into the weight FIFO. In the
run the input takes a 781 ps port budget, while in tv_wdec the head step
comes from a flop of the queue's window or of the decoder's last stage. Its
worst hold path runs between two flops of the fetch's read pipeline (29 ps
at ``bc``).

tv_post is laid out as its requantizer at four lanes, its parameter reader,
its GRU gate stage, its word assembly with the write combiner
(``tv_post_pack``) and its glue. The glue keeps the staging entries, the
lane-sum tree, the job selection and the dispatcher, so the 1,536-bit banks
between them stay inside the run: with the staging entries and the tree as
black boxes, their pins made 9,536 ports, for which IO placement needed a die
that did not route in 24 GB. With the word assembly inside as well, the glue
had 75,275 cells on the present RTL, and its detailed routing held more than
24 GB in its first iteration. Now the glue has 40,175 cells after synthesis
(37,417 before its port buffers) and 4,731 ports, of which 1,536 carry the
bank from tv_col and 1,536 the state bank to the gate stage, after 2,029
connections that it would only buffer from port to port were left out. It
lies on a core at 36% use. It took 86 minutes. Up to global routing (19
minutes for that step) it ran with two threads beside the detailed routing
of ``tv_post_pack``, and its detailed routing ran alone on the machine with
eight threads (42 minutes, 10,916 violations after the first iteration and
none after the seventh), at a peak of 15.0 GB. Its worst setup path runs from
the ``u_param_gate_ready`` input to the ``u_requant_in_unit_bias_next``
outputs (45 ps at ``wc``), combinational from port to port through both
port budgets: in tv_post the gate records' ready comes from a register of
tv_post_param and the unit biases go into registers of the requantizer.
Its worst hold path runs from the layer configuration to the
``u_param_cfg0_record_base`` outputs (40 ps at ``bc``).

``tv_post_pack`` (33,246 cells) holds the 64-byte word, the byte merge of a
part, the bias byte store and the write combiner of streaming lines. It took
96 minutes with six threads, of which detailed routing took 68, at 12.0 GB,
beside a 4-core RTL test run for about its first 40 minutes. Its worst
setup path runs from the ``out_ctl`` input to the combiner's data register (459 ps at
``wc``), and its worst hold path is the ``post_tile_done`` output (36 ps at
``bc``).

tv_sched is now laid out as its feature copy, its descriptor unit and its
glue (with the other two as black boxes), and neither tv_sched whole nor
tv_act at its full size is in ``make pnr``. The copy holds the 4,096 flops of
the staging array and its byte permutations. On the present RTL it has
38,200 cells and routed alone on the machine with eight threads, in 30
minutes at a peak of 15.1 GB, and its worst setup path runs from the ``lx0``
input to the staging array (482 ps at ``wc``). The glue, which holds the
bind, stream-state and hop-tracking units beside the pins of the other two,
lies on a 184 um die whose 6% core use gives IO placement slots for those
pins. On the RTL of release 1.2 it had 15,365 cells and routed alone on the machine
with eight threads, in 28 minutes, of which detailed routing took 17, at a
peak of 17.1 GB. Its worst setup path runs from the ``mel_frame_valid``
input to the bound channel of a slot in the bind unit (290 ps at ``wc``), and
its worst hold path between two flops of the stream-state unit (28 ps at
``bc``). ``tv_dma``, with its 40 ps hold margin, routed alone with six
threads in 19 minutes at 15.9 GB and keeps 30 ps of hold slack at ``bc``.

``tv_act128`` on the RTL of release 1.2, with a zero flag for every word, has 39,102
cells against 28,741 before zero-skipping and takes 41% of its die. It routed
alone on the machine with four threads in 181 minutes. Global routing took 36
minutes, and detailed routing 128 minutes at a peak of 22.9 GB, the largest of
any run in ``make pnr`` and within 0.6 GB of the machine's memory; it left
16,904 violations after its first iteration and none after its sixth. Its
worst setup path runs from the ``sched_copy_wr_valid`` input to a zero flag of
buffer 0 (382 ps at ``wc``), and its worst hold path between two stages of the
read pipeline (``s1_even_hold`` to ``s2_even_word``, 14 ps at ``bc``).

``tv_post_requant4``, with a copy of the shared operands for each group of
four lanes, routed with eight threads in 11 minutes at 9.8 GB on the present
RTL, whose control word through the pipeline is 56 bits wide against 43
before, beside the global routing of ``tv_act128`` with two threads for its
first eight minutes. Its worst setup path runs from the stage-4 shift of a
lane group to the ``out_bytes`` outputs (369 ps at ``wc``).

``tv_det_smooth`` registers its row mask and the average factor, both
functions of its ``depth`` input. Its smoothing sum and average multiply
therefore start from flops, and it keeps 403 ps of setup slack at ``wc``. With
``depth`` feeding the mask and the sum tree in the same cycle, the sum missed
setup against the 781 ps input budget.

Gated clock tree
================

The paths from ``clk`` flops in tv_sched into ``eclk`` flops in the engine,
and back from the engine into tv_det, cross between the free and the gated
clock tree, so their hold margin depends on how the two trees are balanced.

``make pnr-gated-skew`` times the flat netlist of ``make synth`` with ideal
clocks. The hold slack from free to gated flops is the most the gated tree may
lag the free one, and the hold slack the other way is the most it may lead. In
the present netlist 49,069 flops and macros sit behind the gate. The gated
tree may lag by at most 46 ps, set by the hold at ``bc`` from
``u_sched.u_stream.next_bitmap`` into the layer configuration of tv_post
(``u_post.cfg0``), and lead by at most 49 ps, set by the hold at ``bc``
from ``u_post.u_pack.post_logit_last`` into ``u_det.logits_ready``. Setup
leaves 787 ps or more in both directions.

In the harness run (3,957 gated and 261 free flops and macros, with every port
of tv_loop connected), clock tree synthesis balances the two trees. After
routing, ``make pnr-gated-run`` reports:

.. csv-table::
   :header: "Corner", "Free to gated, setup", "Free to gated, hold", "Gated to free, setup", "Gated to free, hold"

   "``wc``", "1285 ps", "59 ps", "1993 ps", "72 ps"
   "``bc``", "1937 ps", "25 ps", "2315 ps", "33 ps"

In tv_top the gated tree is thirteen times larger, and no run holds it
together with tv_sched.

Paths between units
===================

A path that crosses two units is checked in two halves against the 30%
budgets, and only the flat synthesis timing sees it whole, with ideal clocks
and no wires. No run checks the skew between the clock trees of two units or
the block's whole gated tree. Two cases deserve a note:

* ``col_stall`` drives every enable of the tv_act and tv_loop read pipelines.
  Each unit buffers its own share, and the whole load on the driver is seen
  only in the flat synthesis, where every path into tv_loop and tv_act keeps
  at least 1485 ps.
* The requantizer's bias, multiplier operand, and stage-4 shift, clamp and
  ReLU6 limit have one copy per four lanes (marked keep), and each copy
  drives the same load as in ``tv_post_requant4``. The bias is added in the
  first stage, and its copies are loaded a cycle ahead with the bias of the
  next job (``in_bias_next``).

Gate-level simulation
=====================

The netlist is simulated in Icarus with the PDK's cell models and our own
macro models in ``dv/gate``, which follow the RAM wrapper contract of the
interface specification (the platform's models drive X on the read data of an
idle macro). A write makes the read data X, which catches logic that samples
a RAM late. The testbench drives only the ports and samples the outputs a
quarter period before the edge, because the netlist's flops have no delay.

Every test runs with ``CTRL.ZERO_SKIP`` on, as firmware finds it after reset.
The netlist column gives the result on the netlist of ``make synth`` of the
RTL before the shorter streaming hand-over and the one-cycle GAPOOL channel
(784,721 cells), which changed tv_post, tv_loop and tv_wdec. The netlist of
the present RTL (`Synthesis results`_) has not been simulated
(``handover_layout`` in the known-issues list).

.. csv-table::
   :header: "Target", "Test", "Netlist (784,721 cells)", "RTL (``gate-rtl``)", "Cycles"

   "``make gate-reset``", "Reset from X, with ``rst_n`` unknown for three edges. Control outputs low in reset, and they, ``pslverr`` and every AXI address field known through the release and 100 idle cycles.", "pass", "pass", 118
   "``make gate-top``", "Registers, byte strobes, PSLVERR, a bad descriptor, a load of the ``minimal`` image into slot 0 and of a corrupted copy into slot 1, which must end with ``LOAD_CRC``.", "pass", "pass", "1,290"
   "``make gate-hop``", "One hop of both models from 256 PCM beats, once per seed (``GATE_SEEDS``, 1 and 2 by default). Events, registers and ``irq`` against the C models (``dv/gate/hop_script.c``), with ``PERF_COL_BUSY`` equal to the 10,269 terms of the hop and ``PERF_DROPPED`` equal to the 42 weights the model drops, every control output known.", "pass with seeds 1 and 2", "pass", "15,090"
   "``make gate-hop-zero``", "One hop of ``zero_dw_pw`` and ``random_dead_144``, two full-recompute networks with dead channels, once per seed (``GATE_ZERO_SEEDS``, 1 by default). Checked as ``gate-hop``, with the 6,835 terms and the 1,880 dropped weights of the hop.", "pass with seed 1", "pass", "11,448"
   "``make gate-hop-stream``", "One hop of the reference streaming network (``stream_ref_0``) from 256 PCM beats, the first after its bind, which runs all 14 layers in warm-up, once per seed (``GATE_STREAM_SEEDS``, 1 by default). Registers and ``irq`` against the C models, with ``PERF_COL_BUSY`` equal to the 12,946 terms of the hop, ``PERF_DROPPED`` equal to its 3,700 dropped weights and no event, every control output known.", "pass with seed 1", "pass", "20,996"
   "``make gate-hop-stream-decide``", "The same with ``WARMUP`` = 0 (``stream_ref_0_warmup0``), so the hop decides. Every class turns on, and the twelve events carry every smoothed score of the model.", "pass with seed 1", "pass", "21,102"
   "``make gate-hop-gru``", "The reference GRU network (``gru_ref_0``) from its bind at hop 1 to its first decision in hop 3, from 768 PCM beats, once per seed (``GATE_GRU_SEEDS``, 1 by default). The GRU steps in hops 1 and 3. Registers of every hop against the C models, with ``PERF_COL_BUSY`` of 1,250, 244 and 2,034 terms and ``PERF_DROPPED`` of 263, 3 and 67 weights, the twelve events of the decision and ``irq``, every control output known.", "pass with seed 1", "pass", "17,106"

The reset test starts the netlist from X as after power-up. The hop starts
it the way silicon and the RTL tests start, with ``rst_n`` low from time zero
and every flop without reset (``DFFHQx4_ASAP7_75t_R``) and every macro model
at a random value drawn from the seed (``+seed``). The flop model in
``dv/gate/asap7_dff_init.v`` replaces the library's model for that run only.
Started from X, the hop fails because of X pessimism in tv_col (on the
netlist of an earlier RTL ``irq`` went to X at cycle 9,696; the present
netlist was not run from X). On the first term of a tile each accumulator
loads the term alone, and the netlist builds one bit of that sum as ``f AND
NOT f`` of a net that carries the old accumulator bit, which is 0 in silicon
but X in simulation while the old bit is still X.

Compiling the present netlist takes about 6 minutes. Its six hops ran side
by side at about 3.4 GB each, beside RTL tests and proofs that kept the load
near 10 on the machine's eight cores: ``gate-hop`` took 85 minutes with each
seed, ``gate-hop-zero`` 64, ``gate-hop-gru`` 61, and the two streaming hops
99 and 100. ``gate-reset`` and ``gate-top`` took 2 and 4 minutes after
them, and the compile from X peaked at 8.4 GB.

The script reads ``CTRL`` back and compares ``PERF_COL_BUSY`` and
``PERF_DROPPED`` with the C model, so the netlist must build the zero flags
and masks and drop the weights of dead inputs. The ``minimal`` networks of
``gate-hop`` drop only 42 weights, all in their FC layers, so
``gate-hop-zero`` binds two networks whose dead channels are built in. In
``zero_dw_pw`` three dead CONV channels empty their depthwise filters, two of
which keep a bias, and two dead depthwise channels feed the pointwise layer.
In ``random_dead_144`` every CONV channel is dead, so every pass of the
pointwise layer behind it is all dead and only its first pass is decoded,
and in this hop none of the 24 FC inputs is live. The hop drops 192 weights
in the depthwise layer, 1,665 in the pointwise layers and 23 in the FC
layer, and the script refuses a hop that drops none. It takes fewer cycles
than ``gate-hop``, because the two networks retire 6,835 terms against
10,269.

The streaming hops bind the reference streaming network alone at position 0,
because the ``minimal`` images (640 words in buffer 1) do not fit beside it,
and leave ``minimal_b`` unbound in slot 1. The hop after the bind is hop 0 of
the stream and runs every layer, and its ring slots carry bitmap words, so
the streaming masks drop 3,700 weights. In ``gate-hop-stream`` that hop lies
inside the warm-up of 84 hops, so the ports show its work only through the
counters and the missing events, and a wrong layer output goes unseen. No
header rule limits ``WARMUP``, so ``stream_ref_0_warmup0`` is a legal image
of the same network whose first hop decides. Its thresholds (``ON`` and
``OFF`` of 0) turn every class on, and the events then show all twelve
smoothed scores that the C model predicts. Each streaming hop takes 20 to 30
seconds on the RTL in Icarus.

``gate-hop-gru`` binds the reference GRU network alone at hop 1 and leaves
``minimal_b`` unbound in slot 1, as the streaming hops do. Layer 0 has a time
stride of 2, so the GRU steps in hops 1 and 3 (hops 0 and 2 of the stream),
and hop 2 runs only the last FC on the newest vector. The first step reads a
zero state, so the step of hop 3 is the first to read a state word that the
design wrote. With a ``WARMUP`` of 2 the network first decides in hop 3, so
three hops are the fewest that reach a decision through a state read back.
The script refuses a run whose first decision comes from a step that read a
zero state. The PCM of each hop is sent only after the hop before it has
ended and its counters have been read, because ``PERF_COL_BUSY`` and
``PERF_DROPPED`` hold the last completed hop alone. The test takes 1.13
times the cycles of ``gate-hop``, about 20 seconds on the RTL and 61 minutes
on the netlist.

The planted faults were run against the tests from X on earlier netlists, and
each test failed on its fault (``arvalid`` of ``tv_dma_issue`` held in reset,
descriptors one 8-byte word short of the image, one expected event changed,
one feature bit of ``tv_mel_ring`` flipped). They were not run again with the
random start. The streaming hops were checked on the RTL only, and with
``CTRL.ZERO_SKIP`` off. A changed
expected score and an FC bias raised by 64 each fail
``gate-hop-stream-decide``, and the ``WARMUP`` = 0 image fails
``gate-hop-stream`` with twelve events. The same bias change passes
``gate-hop-stream``. On the RTL an expected ``PERF_DROPPED`` one higher
fails ``gate-hop`` and ``gate-hop-zero``, and so does a ``CTRL`` write that
clears ``ZERO_SKIP``, after which ``PERF_DROPPED`` reads 0 and
``PERF_COL_BUSY`` reads more than the model's terms. On the RTL
``gate-hop-gru`` fails with one expected smoothed score one lower. It also
fails with the expected values of a C model whose GRU reads a zero state in
every step, which changes both counters of hop 3 and four of the twelve
scores, and with those four scores alone.
