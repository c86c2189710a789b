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
   * - ``syn/canonicalize.tcl``
     - process lowering without ROM inference (see below)
   * - ``syn/timing.tcl``
     - OpenSTA script, one corner per run
   * - ``syn/synth.mk``
     - the ``synth``, ``synth-timing`` and ``synth-clean`` targets

The behavioural macro models (the platform's fakeram Verilog and
``rtl/asap7/fakeregfile_128x64.v``) are for netlist simulation only and are
never in the synthesis file list. The flow takes the macros as black boxes from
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
clock uncertainty. The gated clock ``eclk`` needs no constraint of its own,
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

* ``syn/canonicalize.tcl`` lowers processes with ``proc -norom``, and slang
  runs with ``--no-proc`` so that this lowering is the only one. Read as ROMs,
  the case tables of ``tv_hann_rom`` (512 x 17 = 8,704 bits) and
  ``tv_fft_twiddle_rom512`` (128 x 35 = 4,480 bits) exceed the flow's
  4,096-bit memory limit and stop synthesis, although they are constants.
  As plain logic they synthesize to the same function, and the limit still
  catches any RAM array that is not behind a macro.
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

The run reported here synthesized the full design, flat. It has 631,042
cells, of which 43 are memory macros and one is the clock gate. An earlier run
of the same design with 631,641 cells had 63,827 flops (11,376 with
asynchronous reset) and a total area of 172,578 um2, of which 82,600 um2 is
the thirty ``fakeram7_256x256`` macros. The per-unit paths further down come
from that earlier run and differ from the final one by a few picoseconds.

.. list-table::
   :header-rows: 1

   * - Corner
     - Worst setup slack
     - Worst hold slack
     - Failing endpoints
   * - ``wc``
     - 459 ps
     - 48 ps
     - none
   * - ``bc``
     - 766 ps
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
   * - ``u_post``
     - 449
     - 14
     - 29
     - ``u_requant.mult_s1[30]`` to ``u_requant.g_lane[31].pp_s2[3][31]``
   * - ``u_mel``
     - 467
     - 41
     - 3
     - ``u_reg.reg_mel_scale[13]`` to ``u_band.high_s8[34]``
   * - ports
     - 476
     - 9
     - 3
     - ``paddr[1]`` to ``prdata[9]``
   * - ``u_det``
     - 563
     - 40
     - 3
     - ``dec_depth[1]`` to ``u_smooth.sum_h3[11]``
   * - ``u_fft``
     - 714
     - 41
     - 2
     - ``u_twiddle2.table_im[1]`` to ``u_twiddle2.yd_s1[35]``
   * - ``u_pcm``
     - 788
     - 41
     - 1
     - ``u_window1.shifted_s1[2]`` to ``u_window1.product_s2[32]``
   * - ``u_sched``
     - 840
     - 39
     - 2
     - ``u_mel.mel_frame_hop[0]`` to ``sched_model_slot[2]``
   * - ``u_reg``
     - 863
     - 17
     - 4
     - ``paddr[1]`` to ``err_first_code[3]``
   * - ``u_col``
     - 1064
     - 27
     - 6
     - ``u_act.act_out_tag[33]`` to ``acc_bank0[431]``
   * - ``u_dma``
     - 1077
     - 9
     - 16
     - ``u_post.u_param.u_fifo.rd_ptr[1]`` to the address of a weight slot
       macro (``u_slots.g_slot[1]``)
   * - ``u_wdec``
     - 1159
     - 27
     - 3
     - ``u_decode.ic_digit[0]`` to ``u_decode.oc_ic[7]``
   * - ``u_loop``
     - 1474
     - 24
     - 0
     - ``u_sched.sched_rd_wm_tiles[0]`` to ``gen_word[8]``
   * - ``u_act``
     - 1630
     - 18
     - 2
     - ``u_sched.sched_rd_wm_tiles[0]`` to the chip enable of an activation
       macro

A few notes for the unit designers:

* ``u_post``: the worst path is the shared ``mult_s1`` operand, which fans
  out to all 32 lanes of the requantizer. Its logic is only 14 cells, and 29
  buffers carry the fanout. The next paths (``v_s1`` to ``pp_s2`` and
  ``round_s3`` to ``q_s4``, 467 ps and 491 ps) are real logic of 40 cells.
* ``u_mel``: ``u_band.high_s8``, ``u_walk.high0_m1`` and ``u_walk.low0_m1``
  are multiplier stages of about 41 cells. The worst one starts at the
  register field ``reg_mel_scale``.
* ``u_det``: the smoothing sum starts at ``dec_depth`` (the number of hops
  in the average), and the softmax Newton step from ``seed_r2`` to
  ``newton_t_r3`` keeps 623 ps.
* The paths into ``u_loop`` and ``u_act`` start at
  ``u_sched.sched_rd_wm_tiles`` on ``clk`` and end on ``eclk`` flops. With the
  ideal clock they see no gate delay, and clock tree synthesis must balance
  the two clocks.
* The APB read path (``paddr`` to ``prdata``, ``pslverr`` and ``pready``) is
  combinational through ``u_reg`` in the access phase, so it uses both port
  budgets of 781 ps and keeps 476 ps.

Hold at the fast corner
-----------------------

All 46 hold failures are the write address and write data pins of the
``fakeregfile_128x64`` macro in the second delay line of FFT stage 1
(``u_fft.u_stage1.u_second.g_ram.u_line``). The macro asks for 50 ps of hold
and a flop drives each pin directly with a clock-to-output delay of 48 ps, so
the slack is -2 ps. Some of these flops are the ``write_addr`` register of
stage 2, which synthesis merged with the identical counter of stage 1. Hold is
fixed by the flow's hold repair after clock tree synthesis, and no RTL change
is needed.

What was not run
================

Placement, clock tree synthesis and routing were not run, so there are no
wire parasitics, no clock skew and no buffered reset. The slacks above are
for the synthesized netlist with ideal clocks and no wire load. The
hierarchical run served only for the cell counts per unit. Its timing was
not examined.
