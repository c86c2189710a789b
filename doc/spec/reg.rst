tv_reg
======

tv_reg is the APB4 completer of the block. It holds the configuration
registers, the interrupt and error status, the performance counters and the
eight-entry descriptor queue, and it runs the queued descriptors one at a time
against tv_dma, tv_sched and tv_det. Everything in it runs on ``clk``. The
register map itself is given in `Registers`_ and is not repeated here. This
section adds the timing and the ordering rules that verification needs.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 8 10 48

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``paddr``, ``psel``, ``penable``, ``pwrite``, ``pwdata``, ``pstrb``,
       ``pprot``
     - in
     - 12, 1, 1, 1, 32, 4, 3
     - APB4 request. ``pprot`` is ignored.
   * - ``pready``, ``prdata``, ``pslverr``
     - out
     - 1, 32, 1
     - APB4 response.
   * - ``irq``
     - out
     - 1
     - Level interrupt.
   * - ``reg_run``, ``reg_preemph_en``, ``reg_preemph_coef``
     - out
     - 1, 1, 16
     - ``CTRL.RUN``, ``CTRL.PREEMPH_EN`` and ``PREEMPH``.
   * - ``reg_zero_skip``
     - out
     - 1
     - ``CTRL.ZERO_SKIP``, to tv_sched.
   * - ``reg_mel_floor``, ``reg_mel_ctrl``, ``reg_mel_scale``, ``reg_det_cfg``
     - out
     - 32 each
     - Raw register contents.
   * - ``reg_mtab_wr``, ``reg_mtab_rd``, ``reg_mtab_addr``, ``reg_mtab_wdata``
     - out
     - 1, 1, 9, 32
     - Mel table access, see `Mel table port`_.
   * - ``mel_mtab_rvalid``, ``mel_mtab_rdata``
     - in
     - 1, 32
     - Mel table read data.
   * - ``mel_hop``
     - in
     - 32
     - Shown in ``HOP``.
   * - ``reg_load_valid``, ``reg_load_slot``, ``reg_load_src``,
       ``reg_load_bytes``
     - out
     - 1, 2, 32, 16
     - Load request to tv_dma.
   * - ``dma_load_done``, ``dma_load_status``, ``dma_slot_valid``
     - in
     - 1, 4, 3
     - Load completion and slot flags.
   * - ``reg_slot_bytes``
     - out
     - 48
     - Loaded size of each slot, slot s in bits 16s+15 to 16s (see
       `Loaded sizes`_).
   * - ``reg_bind_valid``, ``reg_bind_model``, ``reg_bind_slot``,
       ``reg_bind_chan``, ``reg_bind_at_hop``
     - out
     - 1, 1, 2, 1, 32
     - Accepted bind to tv_sched.
   * - ``sched_bound``, ``sched_pending``, ``sched_model_slot``,
       ``sched_slot_busy``, ``sched_busy``
     - in
     - 2, 2, 4, 3, 1
     - Scheduler state for ``STATUS`` and the descriptor checks.
   * - ``sched_hop_done``, ``sched_hop_cycles``, ``col_retire``
     - in
     - 1, 32, 1
     - Performance counter inputs.
   * - ``wdec_drop_valid``, ``wdec_drop_count``
     - in
     - 1, 16
     - Weights dropped by one pass of tv_wdec, for ``PERF_DROPPED``.
   * - ``sched_err_overrun``, ``sched_err_model``, ``sched_err_bind``,
       ``sched_err_stream``, ``det_err_ovf``
     - in
     - 1 each
     - Error pulses for codes 7, 8, 5, 10 and 9.
   * - ``reg_thresh_valid``, ``reg_thresh_model``, ``reg_thresh_class``,
       ``reg_thresh_on``, ``reg_thresh_off``, ``reg_thresh_refr``
     - out
     - 1, 1, 4, 8, 8, 8
     - Threshold write to tv_det.
   * - ``det_busy``
     - in
     - 1
     - tv_det is deciding.
   * - ``reg_evt_pop``, ``det_evt_push``, ``det_evt_count``, ``det_evt_hop``,
       ``det_evt_model``, ``det_evt_class``, ``det_evt_score``
     - out, in
     - 1, 1, 5, 32, 1, 4, 8
     - Event FIFO pop, push notice and head event.

APB transfers
-------------

A transfer takes effect at the rising edge that ends its last access cycle, so
a write is visible to a read in the next transfer. A read returns the register
contents of that same cycle. ``pready`` is high in the access phase of every
transfer except a ``MEL_TAB_DATA`` read with ``CTRL.RUN`` = 0. ``pready`` is
low while ``rst_n`` is low and in the first cycle after it rises. That cycle
can only be a setup phase, so an access that starts in it still completes
without a wait state.

``pslverr`` is raised, with ``pready``, for these accesses only:

* an offset that is not in the register map, which includes every offset with
  ``paddr[1:0]`` not 0 (read data 0, nothing changes),
* a ``DESC_PUSH`` write while the queue holds eight descriptors (nothing is
  stored),
* a ``MEL_TAB_DATA`` read or write while ``CTRL.RUN`` = 1 (read data 0, no
  table access, ``MEL_TAB_ADDR`` unchanged).

``prdata`` is 0 outside the access phase of a read. Byte strobes apply as
follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register kind
     - Effect of ``pstrb``
   * - RW
     - Only the bytes with their strobe set are written.
   * - W1C (``IRQ_STATUS``, ``ERR_STATUS``)
     - Only ones in strobed bytes clear bits.
   * - ``DESC_PUSH``, ``EVENT_POP``
     - Ignored. Every write acts, even with ``pstrb`` = 0.
   * - ``MEL_TAB_DATA``
     - Ignored. The whole word is written to the table.
   * - RO
     - Writes are ignored, without an error.

Unimplemented bits read as 0 in ``CTRL`` (31:3), ``PREEMPH`` (31:16),
``IRQ_ENABLE`` (31:3), ``ERR_STATUS`` (0 and 31:11) and ``MEL_TAB_ADDR``
(31:9). ``MEL_FLOOR``, ``MEL_CTRL``, ``MEL_SCALE``, ``DET_CFG`` and
``DESC0`` to ``DESC3`` keep all 32 bits as written. Reads of ``DESC_PUSH`` and
``EVENT_POP`` return 0 and do nothing.

Mel table port
--------------

``reg_mtab_addr`` is ``MEL_TAB_ADDR``. A ``MEL_TAB_DATA`` write pulses
``reg_mtab_wr`` for one cycle, the cycle after the access, with ``pwdata`` on
``reg_mtab_wdata``. ``MEL_TAB_ADDR`` increments at the end of that cycle, so
tv_mel sees the address of the access. The next APB transfer cannot complete
before then, so a read of ``MEL_TAB_ADDR`` right after the write already sees
the new value. The index wraps from 511 to 0.

A ``MEL_TAB_DATA`` read holds ``pready`` low. If its first access cycle is a,
``reg_mtab_rd`` pulses in cycle a+1, tv_reg takes ``mel_mtab_rdata`` in the
cycle in which ``mel_mtab_rvalid`` is high, and ``pready`` rises in the cycle
after that. With tv_mel answering 2 cycles after ``reg_mtab_rd``, ``pready``
rises in cycle a+4, which makes four wait states. ``MEL_TAB_ADDR`` increments
when the read completes.

Descriptor execution
--------------------

The queue is a ``tv_fifo`` of eight 128-bit entries. ``DESC_PUSH`` writes
``{DESC3, DESC2, DESC1, DESC0}`` as they are in the cycle of the access. The
running descriptor stays at the head of the queue until it completes, so
``STATUS.QUEUE_LEVEL`` counts it and eight pushes fill the queue even while a
load runs. ``STATUS.DESC_BUSY`` is 1 from the check step through the settle
step below.

The dispatcher takes one descriptor through these steps.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Step
     - Action
   * - latch
     - The head's fields are copied into the request registers
       (``reg_load_*``, ``reg_bind_*``, ``reg_thresh_*``). They stay constant
       until the next descriptor is latched.
   * - check
     - One cycle later the checks run, in this order. A LOAD checks its fields
       (``DESC_BAD``), then ``sched_slot_busy[SLOT]`` (``LOAD_BUSY``). A BIND
       checks ``dma_slot_valid[SLOT]`` for SLOT 0 to 2 (``BIND_INVALID``),
       then ``sched_pending[MODEL]`` with ``REPLACE`` = 0 (``BIND_PENDING``).
       A THRESH checks OFF > ON (``DESC_BAD``). Any other OP is
       ``DESC_BAD``. The inputs are sampled in this cycle only.
   * - request
     - A LOAD pulses ``reg_load_valid`` in the next cycle and then waits for
       ``dma_load_done``, taking ``dma_load_status`` as its status. A BIND
       pulses ``reg_bind_valid`` in the next cycle. A THRESH raises
       ``reg_thresh_valid`` in the first cycle, from the next one on, in
       which ``det_busy`` is 0.
   * - complete
     - In the cycle after the request has finished (the strobe, or
       ``dma_load_done`` for a LOAD), or after the check for a rejected
       descriptor, the head is popped. In the following cycle the completion
       updates ``DESC_DONE``, ``IRQ_STATUS`` and ``ERR_STATUS``, so they read
       the new values from the cycle after that.
   * - settle
     - One idle cycle. The next head is latched in the cycle after it.

``reg_thresh_valid`` is the only request that depends on an input in the same
cycle. We do that on purpose: a registered strobe would land one cycle after
``det_busy`` was seen low, and tv_det may have started a decision in between.
With the strobe in the same cycle, a write that meets ``sched_det_start``
applies to that decision, as tv_det expects.

Between ``reg_bind_valid`` and the check of the next descriptor there are four
cycles. tv_sched shows a new pending bind in ``sched_pending`` and
``sched_slot_busy`` within three, so a LOAD right behind a BIND to the same slot
is rejected with ``LOAD_BUSY`` and a second BIND for the same model with
``BIND_PENDING``.

For example, a rejected BIND that becomes the head in cycle h is latched in h,
checked in h+1, popped in h+2, and ``DESC_DONE`` shows it from h+4. The next
descriptor is latched in h+4.

Loaded sizes
------------

tv_reg keeps, for each slot, the ``BYTES`` field of the last load that it
started into that slot. The size is taken in the cycle of ``reg_load_valid``
and shows on ``reg_slot_bytes`` from the next cycle. A load rejected with
``DESC_BAD`` or ``LOAD_BUSY`` never starts, so it changes nothing. A load that
fails later still leaves its size behind, but tv_dma has marked the slot
invalid when the load started and keeps it invalid, so the size of a valid
slot is always that of the image it holds. tv_sched compares it with the
header's ``IMAGE_BYTES``. Reset sets every size to 0.

For example, a load of 14336 bytes into slot 2 shows 0x3800 in bits 47:32 from
the cycle after its request, whatever its outcome.

Status, errors and interrupt
----------------------------

An error code n is raised in a cycle by any of these sources, and several can be
raised in one cycle:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Source
     - Codes
   * - Completion of a descriptor with a non-zero status
     - 1 to 6, the status
   * - ``sched_err_bind``
     - 5
   * - ``sched_err_overrun``
     - 7 (also increments ``PERF_OVERRUNS``)
   * - ``sched_err_model``
     - 8
   * - ``det_err_ovf``
     - 9
   * - ``sched_err_stream``
     - 10

Each cycle, ``ERR_STATUS`` is first reduced by the bits an APB write clears and
then gets every raised bit, so a bit raised in the cycle of its clear stays
set. ``ERR_FIRST`` is then updated from the reduced value. If the reduced value
is zero, ``ERR_FIRST`` takes the lowest code raised in that cycle with [31]
set, or becomes 0 if none was raised. Otherwise it keeps its value.

``IRQ_STATUS`` follows the same clear-then-set rule. ``EVENT`` is set by
``det_evt_push``, ``DONE`` by a completion with ``IRQ`` = 1 (success or not),
and ``ERROR`` by any raised error, including one whose ``ERR_STATUS`` bit was
already set. ``irq`` is a flop loaded with the OR of the new ``IRQ_STATUS``
and ``IRQ_ENABLE`` values, so it always equals the OR of the two registers as
they read.

Events and counters
-------------------

``EVENT_COUNT``, ``EVENT_HOP`` and ``EVENT_INFO`` show tv_det's head event
directly. A write to ``EVENT_POP`` while ``det_evt_count`` is not 0 pulses
``reg_evt_pop`` in the next cycle. A write while it is 0 pulses nothing.
Only tv_reg pops, so the FIFO cannot have emptied in between.

``HOP`` shows ``mel_hop``. ``PERF_HOP_CYCLES`` takes ``sched_hop_cycles`` in a
cycle with ``sched_hop_done``. ``PERF_COL_BUSY`` counts the cycles with
``col_retire`` and ``sched_busy`` both high, from the cycle after one
``sched_hop_done`` up to and including the next, and takes the count at that
``sched_hop_done``. All three wrap at 2^32.

``PERF_DROPPED`` is made the same way from the weight drop reports. tv_wdec
gives one report per pass with ``wdec_drop_valid``, and we add its
``wdec_drop_count`` to a running sum when ``sched_busy`` is high in the same
cycle. The sum, including a report in the cycle of ``sched_hop_done``, is
taken into ``PERF_DROPPED`` at that pulse and starts again from 0. Reports
outside a hop are ignored, and the register wraps at 2^32 as well.

For example, a hop whose passes report 12, 0 and 40 dropped weights reads 52
in ``PERF_DROPPED`` from the cycle after its ``sched_hop_done`` until the next
hop ends, whatever the reports of that next hop.

Zero-skipping
-------------

``CTRL.ZERO_SKIP`` (bit 2) turns activation zero-skipping on, and it is the
only ``CTRL`` bit that resets to 1, so ``CTRL`` reads 0x4 after reset. The bit
goes straight out on ``reg_zero_skip``. tv_sched samples it when a hop starts,
so a write during a hop takes effect from the next hop. Note that software
which writes ``CTRL`` as a whole must keep bit 2 set to keep skipping on. A
plain write of ``TV_CTRL_RUN_MASK`` turns it off.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - An APB clear and a hardware set of the same ``IRQ_STATUS`` or
       ``ERR_STATUS`` bit in one cycle.
     - The bit is set.
   * - ``ERR_STATUS`` is cleared to zero in the cycle in which another error
       is raised.
     - ``ERR_STATUS`` holds the new error and ``ERR_FIRST`` shows it.
   * - Two errors raised in one cycle into an all-zero ``ERR_STATUS``.
     - Both bits set, ``ERR_FIRST`` shows the lower code.
   * - A ``DESC_PUSH`` into a full queue in the cycle in which the dispatcher
       pops.
     - Refused with ``pslverr``. Fullness is judged before the pop.
   * - A write to ``IRQ_ENABLE`` in the cycle in which a status bit is set.
     - ``irq`` follows both new values in the next cycle.
   * - ``col_retire`` in the cycle of ``sched_hop_done``.
     - Counted in the value taken into ``PERF_COL_BUSY``.
   * - ``wdec_drop_valid`` in the cycle of ``sched_hop_done``.
     - Counted in the value taken into ``PERF_DROPPED`` if ``sched_busy`` is
       high in that cycle. tv_sched lowers ``sched_busy`` in that very cycle,
       so in the block such a report would be lost. None comes that late,
       because every pass has reported before its layer is written.
   * - ``EVENT_POP`` on an empty FIFO.
     - No pop reaches tv_det.
   * - A THRESH whose wait ends in the cycle of ``sched_det_start``.
     - Written in that cycle, so it applies to the decision that starts.

Reset
-----

``rst_n`` clears every register to its reset value (0, apart from ``ID`` and
``CTRL``, which resets to 0x4),
empties the queue and abandons the running descriptor without a completion.
``irq`` and ``pready`` are 0 in reset. The ``MEL_*`` and ``DET_CFG`` reset
values are the localparams ``TV_MEL_*_RESET`` and ``TV_DET_CFG_RESET``, all
0.

Verification
------------

The unit testbench (``make test-reg``) drives APB transfers against stand-ins
for tv_mel (table with a programmable read latency), tv_dma (load completion
with a chosen status), tv_sched (a bind becomes pending one cycle after
``reg_bind_valid`` and makes its slot busy) and tv_det (an event queue and
``det_busy``). Expected values come from the register table and the rules
above. It covers reset values, byte strobes on every RW register, writes to RO
registers, unmapped and unaligned offsets, 400 random back-to-back transfers, W1C with set against clear,
``ERR_FIRST`` ordering, every descriptor rejection and its status, IRQ on
completion, ``STREAM_BAD`` in ``ERR_STATUS``, ``ERR_FIRST`` and ``irq``, a full queue with the ninth push refused and the eight executed in
order, the threshold wait on ``det_busy``, event reads and pops, the
performance counters, mel table wait states and locking,
``CTRL.ZERO_SKIP`` with its reset value and a ``CTRL`` write that clears it,
``PERF_DROPPED`` against the testbench's own sum of random reports (a report
in the cycle of ``sched_hop_done`` with ``sched_busy`` high and low, reports
between hops, reads during a hop and a hop whose sum wraps past 2^32), and a reset with a
load running followed by an access in the first cycle after reset. The same
run compiles ``sw/tv_regs.h`` and compares its values with ``tv_defs.vh``.
A monitor compares ``reg_slot_bytes`` in every cycle with the sizes of the
loads the testbench has seen requested, and explicit checks follow rejected,
failed and successful loads and a reset. The bound checker ``tv_reg_sva``
checks the APB rules, single-cycle strobes, the queue level, the slot
sizes, the ``CTRL`` outputs in reset, and that ``PERF_DROPPED`` changes only
after ``sched_hop_done`` and then holds the sum of that hop's reports.
