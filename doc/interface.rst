=====================================
Tarvisio-KWS interface specification
=====================================

Tarvisio-KWS turns two 16 kHz PCM channels into 40-band log-mel features and
runs up to two keyword models on every new feature frame. Firmware loads model
images over AXI4, binds each model to a weight slot and a feature channel, sets
per-class thresholds and reads detection events, all through APB4 registers and
a descriptor queue. This document gives everything that can be seen at the
ports and registers, and the bit-exact arithmetic that a reference model needs
to reproduce every feature, every layer output and every event.

The block runs on one clock (``clk``, 384 MHz) and one active-low asynchronous
reset (``rst_n``). Every port is synchronous to ``clk``. A hop is 256 samples,
and at 24,000 cycles per sample the block has 6,144,000 cycles per hop.

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 18 8 8 66

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock, 384 MHz.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low. Released synchronously to ``clk`` by
       the integrator.
   * - ``paddr``
     - in
     - 12
     - APB4 address (byte address, bits 1:0 ignored).
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control.
   * - ``pwdata``
     - in
     - 32
     - APB4 write data.
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes, honoured per byte on read-write registers.
   * - ``pprot``
     - in
     - 3
     - APB4 protection. Ignored.
   * - ``pready``
     - out
     - 1
     - APB4 ready. Low in reset.
   * - ``prdata``
     - out
     - 32
     - APB4 read data.
   * - ``pslverr``
     - out
     - 1
     - APB4 error, valid with ``pready``.
   * - ``arvalid``, ``arready``
     - out, in
     - 1 each
     - AXI4 read address handshake.
   * - ``arid``
     - out
     - 4
     - Always 0.
   * - ``araddr``
     - out
     - 32
     - Burst start byte address, 8-byte aligned.
   * - ``arlen``
     - out
     - 8
     - Beats minus one, at most 15.
   * - ``arsize``
     - out
     - 3
     - Always 3 (8 bytes).
   * - ``arburst``
     - out
     - 2
     - Always INCR (1).
   * - ``arlock``
     - out
     - 1
     - Always 0.
   * - ``arcache``
     - out
     - 4
     - Always 4'b0011.
   * - ``arprot``
     - out
     - 3
     - Always 0.
   * - ``rvalid``, ``rready``
     - in, out
     - 1 each
     - AXI4 read data handshake. ``rready`` is low in reset, high from the
       first rising edge of ``clk`` after ``rst_n`` rises.
   * - ``rid``
     - in
     - 4
     - Ignored (one ID is used).
   * - ``rdata``
     - in
     - 64
     - Read data. Byte ``i`` of the beat is ``rdata[8i+7:8i]``.
   * - ``rresp``
     - in
     - 2
     - OKAY, or SLVERR and DECERR, which fail the load.
   * - ``rlast``
     - in
     - 1
     - Last beat of a burst.
   * - ``tvalid``, ``tready``
     - in, out
     - 1 each
     - AXI4-Stream PCM handshake. ``tready`` is low in reset and while
       ``CTRL.RUN`` is 0.
   * - ``tdata``
     - in
     - 32
     - ``tdata[15:0]`` is the beamformer sample (channel 0) and
       ``tdata[31:16]`` the rear-microphone sample (channel 1), both signed.
   * - ``irq``
     - out
     - 1
     - Level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``. Low in reset.

Reset and clocking
==================

``rst_n`` resets every control flop in the block. While it is low, ``tready``,
``arvalid``, ``rready``, ``pready`` and ``irq`` are low, so no port accepts a
transfer. RAM contents survive a reset, but nothing reads them without a valid
flag, so after reset every weight slot is invalid, no model is bound, no bind
is pending, the descriptor queue and the event FIFO are empty, every register
holds its reset value, the hop counter is 0, and both the PCM sample ring and
the feature rings read as zero.

A reset can cut off AXI bursts in flight. The AXI interconnect must therefore be
reset together with ``rst_n``, and then no read data of a load started before
the reset can reach a later load. The first cycle after ``rst_n`` rises is an
ordinary cycle. An APB access or an AXI read of a new load may start in it. A
PCM beat offered in it waits, because ``CTRL.RUN`` resets to 0 and holds
``tready`` low until firmware sets it.

The engine datapath (tv_loop, tv_wdec, tv_act, tv_col and tv_post) runs on a
gated copy of ``clk``. tv_sched opens the gate at a frame-ready that starts a
hop and closes it a few cycles after the last model's last write. The gate is
invisible at the ports except in power.

Registers
=========

Registers are 32 bits wide at the byte offsets below. An access to any other
offset completes with ``pslverr`` high, reads 0 and changes nothing. Writes to
read-only registers are ignored without an error. Every access completes in its
access phase (``pready`` high) except a read of ``MEL_TAB_DATA``, which inserts
wait states until the table answers. The C header ``sw/tv_regs.h`` gives the
same map to software and to the testbench.

.. list-table::
   :header-rows: 1
   :widths: 8 20 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x54564B31.
   * - 0x004
     - ``CTRL``
     - RW
     - [0] ``RUN``: PCM is accepted and the front end runs. [1]
       ``PREEMPH_EN``: pre-emphasis on. [2] ``ZERO_SKIP``: activation
       zero-skipping on (see `Activation zero-skipping`_). ``CTRL`` resets
       to 0x4, so skipping is on after reset.
   * - 0x008
     - ``PREEMPH``
     - RW
     - [15:0] pre-emphasis coefficient ``a``, unsigned Q15.
   * - 0x00C
     - ``STATUS``
     - RO
     - [2:0] ``SLOT_VALID``, [3] ``ENGINE_BUSY`` (a hop runs), [7:4]
       ``QUEUE_LEVEL`` (0 to 8), [8] ``DESC_BUSY``, [10:9] ``BOUND`` per
       model, [12:11] ``PENDING`` per model, [14:13] ``MODEL0_SLOT``, [16:15]
       ``MODEL1_SLOT`` (3 when unbound).
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - [0] ``EVENT``, [1] ``DONE``, [2] ``ERROR``.
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - Same bits as ``IRQ_STATUS``.
   * - 0x018
     - ``ERR_STATUS``
     - W1C
     - Bit *n* is set by error code *n* (1 to 10) and stays set until cleared.
   * - 0x01C
     - ``ERR_FIRST``
     - RO
     - [3:0] code of the first error raised while ``ERR_STATUS`` was zero,
       [31] valid. Cleared when ``ERR_STATUS`` becomes zero.
   * - 0x020 to 0x02C
     - ``DESC0`` to ``DESC3``
     - RW
     - Staging of one 128-bit descriptor, ``DESC0`` holding bits 31:0.
   * - 0x030
     - ``DESC_PUSH``
     - WO
     - Any write pushes ``{DESC3, DESC2, DESC1, DESC0}`` into the queue. A
       push into a full queue completes with ``pslverr`` and stores nothing.
   * - 0x034
     - ``DESC_DONE``
     - RO
     - [15:0] descriptors completed since reset (wrapping), [19:16] status of
       the last one (0 for success, otherwise its error code).
   * - 0x040
     - ``EVENT_COUNT``
     - RO
     - [4:0] events in the FIFO (0 to 16).
   * - 0x044
     - ``EVENT_HOP``
     - RO
     - Hop of the head event, 0 when the FIFO is empty.
   * - 0x048
     - ``EVENT_INFO``
     - RO
     - [7:0] smoothed score, [11:8] class, [12] model, [31] valid (FIFO not
       empty). All zero when empty.
   * - 0x04C
     - ``EVENT_POP``
     - WO
     - Any write removes the head event. No effect on an empty FIFO.
   * - 0x050
     - ``HOP``
     - RO
     - Frames delivered to the feature rings since reset.
   * - 0x054
     - ``PERF_HOP_CYCLES``
     - RO
     - Cycles from the frame-ready that started the last completed hop to its
       last detection decision.
   * - 0x058
     - ``PERF_COL_BUSY``
     - RO
     - Cycles of the last completed hop in which the column retired a term.
   * - 0x05C
     - ``PERF_OVERRUNS``
     - RO
     - Overruns since reset.
   * - 0x060
     - ``MEL_FLOOR``
     - RW
     - Log floor, see `Mel bands and features`_.
   * - 0x064
     - ``MEL_CTRL``
     - RW
     - Mel table length and normalization, see `Mel bands and features`_.
   * - 0x068
     - ``MEL_SCALE``
     - RW
     - INT8 feature scaling, see `Mel bands and features`_.
   * - 0x070
     - ``MEL_TAB_ADDR``
     - RW
     - [8:0] mel table index. Increments after every ``MEL_TAB_DATA`` access.
   * - 0x074
     - ``MEL_TAB_DATA``
     - RW
     - Mel table entry at ``MEL_TAB_ADDR``. An access while ``CTRL.RUN`` is 1
       completes with ``pslverr`` and has no effect.
   * - 0x080
     - ``DET_CFG``
     - RW
     - [3:0] smoothing length minus one for model 0, [7:4] for model 1.
   * - 0x084
     - ``PERF_DROPPED``
     - RO
     - Weights dropped by zero-skipping in the last completed hop (see
       `Dropped count`_). 0 after reset.

Every read-write register resets to 0 unless its row or section says
otherwise.
``PREEMPH``, the ``MEL_*`` registers and ``DET_CFG`` should be written while
``CTRL.RUN`` is 0. A change while the front end runs takes effect at a sample
or frame boundary that is not specified.

Errors
======

Each error sets its bit in ``ERR_STATUS`` and ``IRQ_STATUS.ERROR``.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - Code
     - Name
     - Raised when
   * - 1
     - ``DESC_BAD``
     - A descriptor has an unknown opcode or a field out of range. It completes
       with this status and the queue goes on.
   * - 2
     - ``LOAD_BUSY``
     - A load names a slot that a model is bound to, that a pending bind
       names, or that a model of the running hop reads. It is rejected before
       any bus traffic and the slot keeps its contents and valid flag.
   * - 3
     - ``LOAD_AXI``
     - A load sees SLVERR or DECERR.
   * - 4
     - ``LOAD_CRC``
     - A load's CRC-32 does not match its trailer.
   * - 5
     - ``BIND_INVALID``
     - A bind names a slot that is invalid when the bind executes (nothing is
       recorded), or a pending bind falls due while its slot is invalid (it is
       dropped and the model keeps its old slot).
   * - 6
     - ``BIND_PENDING``
     - A bind without ``REPLACE`` names a model that already has a pending
       bind. Nothing is recorded.
   * - 7
     - ``OVERRUN``
     - A frame becomes ready while the previous hop still runs.
   * - 8
     - ``MODEL_BAD``
     - A model's header or one of its layer descriptors breaks a rule of
       `Layer rules`_. That model stops for this hop and the other model
       still runs.
   * - 9
     - ``EVENT_OVF``
     - An event arrives while the event FIFO holds 16. The new event is
       dropped.
   * - 10
     - ``STREAM_BAD``
     - A convolution's weight stream ends before its pass does, or places a
       weight past the last filter (see `Stream errors <stream error rule_>`_). The model stops
       after that layer for this hop and the other model still runs.

Descriptors
===========

Firmware writes a 128-bit descriptor into ``DESC0`` to ``DESC3`` and pushes it
with ``DESC_PUSH``. The queue holds eight descriptors. The block executes them
in order and one at a time. A descriptor completes when it has taken effect or
has been rejected. Completion increments ``DESC_DONE``, records its status, and
sets ``IRQ_STATUS.DONE`` if the descriptor's ``IRQ`` bit is set, whether it
succeeded or not. Reserved bits are ignored.

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - Descriptor
     - Bits
     - Field
   * - every
     - [3:0]
     - ``OP``: 1 load, 2 bind, 3 threshold. Any other value is ``DESC_BAD``.
   * - every
     - [4]
     - ``IRQ``: raise ``IRQ_STATUS.DONE`` on completion.
   * - load
     - [9:8]
     - ``SLOT``, 0 to 2. 3 is ``DESC_BAD``.
   * - load
     - [63:32]
     - ``SRC``, byte address of the image. Bits 2:0 must be 0.
   * - load
     - [79:64]
     - ``BYTES``, image size including the trailer. A multiple of 8 from 72
       to 32768 (0x8000).
   * - bind
     - [8]
     - ``MODEL``, 0 or 1.
   * - bind
     - [10:9]
     - ``SLOT``, 0 to 2, or 3 to unbind the model.
   * - bind
     - [11]
     - ``CHAN``, the feature channel the model reads.
   * - bind
     - [12]
     - ``REPLACE``: replace a pending bind of the same model.
   * - bind
     - [63:32]
     - ``AT_HOP``, the first hop at which the bind may take effect.
   * - threshold
     - [8]
     - ``MODEL``.
   * - threshold
     - [15:12]
     - ``CLASS``, 0 to 15.
   * - threshold
     - [39:32]
     - ``ON``, the smoothed score at which the class turns on.
   * - threshold
     - [47:40]
     - ``OFF``, the score below which it turns off. ``OFF`` greater than
       ``ON`` is ``DESC_BAD``.
   * - threshold
     - [55:48]
     - ``REFRACTORY``, in hops.

Load
----

A load first checks its fields (``DESC_BAD``), then the slot's use
(``LOAD_BUSY``). It then marks the slot invalid, reads ``BYTES`` bytes from
``SRC`` in INCR bursts of at most 16 beats that never cross a 4 KB boundary,
with at most four bursts outstanding, and writes them into the slot. The CRC-32
of the image is computed on the fly and compared with the trailer after the last
beat. The slot becomes valid only when every beat has arrived with OKAY and the
CRC matches. After SLVERR or DECERR the block issues no further bursts, still
accepts every outstanding beat, leaves the slot invalid and completes the load
with ``LOAD_AXI``. A CRC mismatch completes it with ``LOAD_CRC`` and the slot
stays invalid. A load writes only its own slot, so models running from the
other slots are untouched.

Bind
----

A bind executes at once. It checks that its slot is valid (or 3), then the
model's pending bind. Firmware that binds right after a load gets the load's
outcome first, because descriptors execute in order, so a failed load followed
by its bind leaves no pending bind behind and a retried load is accepted. A
model has at most one pending bind. A second bind for the same model is
rejected with ``BIND_PENDING`` unless it sets ``REPLACE``, which discards the
old pending bind and with it the old slot's load protection.

A pending bind takes effect at the first frame-ready that starts a hop, whose
hop number is at least ``AT_HOP``, and that comes after the block has read the
header of the new image. The block reads it while no hop runs, five cycles
after the bind completed, or five cycles after the end of the hop that was
running then. An unbind needs no read and only has to complete at least one
cycle before the frame-ready. At that point slot 3 unbinds the model, and a
valid slot binds it to that slot and channel and clears the model's smoothing
history and its hysteresis and refractory state, unless the footprint check
refuses it (see `Bind footprint check`_). An overrun frame applies no bind.

Threshold
---------

A threshold descriptor writes ``ON``, ``OFF`` and ``REFRACTORY`` of one class.
It waits while a detection decision is in progress, so a decision never sees a
half-written threshold, and it applies from the next decision. After reset every
class has ``ON`` = 255, ``OFF`` = 0 and ``REFRACTORY`` = 0.

Events and interrupt
====================

An event records ``{hop, model, class, smoothed score}`` when a class turns on.
The FIFO holds 16 events. ``EVENT_HOP`` and ``EVENT_INFO`` show the head event
and a write to ``EVENT_POP`` removes it. When an event arrives in the cycle in
which a pop removes the head of a full FIFO, the pop takes effect first and the
event is stored. An event that finds the FIFO full otherwise is dropped with
``EVENT_OVF``.

``IRQ_STATUS.EVENT`` is set by every stored event, ``DONE`` by the completion of
a descriptor with ``IRQ`` set, and ``ERROR`` by every error. Each bit is cleared
by writing 1 to it. When hardware sets a bit in the cycle in which software
clears it, the bit stays set. ``irq`` is the OR of ``IRQ_STATUS`` bits whose
``IRQ_ENABLE`` bit is set.

Hops and scheduling
===================

tv_mel delivers a frame to the feature rings when both channels' 40 bands of it
have been written, increments ``HOP`` and raises frame-ready. If no hop is
running, the frame-ready starts one. tv_sched applies the pending binds that are
due, then runs model 0 and then model 1, each if it is bound. Each model starts
with a copy of its channel's feature map into the activation buffer, then runs
its layers in order, and ends with a detection decision. A model that breaks
a header or layer rule runs no layer, and a model with a stream error stops after the
failing layer (see `Stream errors <stream error rule_>`_). Neither makes a decision in that hop.
The hop ends when every bound model has finished or stopped.

A frame-ready that arrives while a hop runs is an overrun. It is counted in
``PERF_OVERRUNS``, raises ``OVERRUN``, applies no bind and runs no model. The
feature rings keep every frame. tv_mel holds its next ring write until every
model of the running hop has copied its features, so a model always sees the
features of the frame that started its hop.

Model image
===========

A model image is at most 32 KB and lives in one weight slot. It is byte
addressed and little-endian. Slot word *w* holds image bytes 32 *w* to 32 *w*
+ 31, byte 0 in bits 7:0. The Python packer (``dv/scripts/tv_pack.py``) builds
images from NumPy arrays.

Header
------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Bytes
     - Field
   * - 0 to 3
     - ``MAGIC`` = 0x4B575654.
   * - 4
     - ``N_LAYERS``, 1 to 32.
   * - 5
     - ``N_CLASSES``, 1 to 16.
   * - 6
     - [3:0] ``LY0``, [7:4] ``LX0``: the input level of the model, each 0 to 3.
   * - 7
     - [0] ``STREAM``: 1 for a streaming model (see `Streaming models <streaming model rule_>`_),
       0 for a full-recompute model.
   * - 8 to 9
     - ``IMAGE_BYTES``, the image size including the trailer (0x8000 for
       32768). It must equal the loaded size.
   * - 10 to 11
     - ``WARMUP``: hops at the start of a stream that make no decision. Only
       a streaming model uses it.
   * - 12 to 13, 14 to 15
     - ``FOOT0``, ``FOOT1``: the footprint of the model, the number of words
       it uses in activation buffer 0 and buffer 1, each 0 to 768.
   * - others
     - Reserved, 0.

Layer descriptors
-----------------

Layer *i* is described by slot word 1 + *i*.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Bits
     - Field
   * - [3:0]
     - ``KIND``: 0 standard convolution, 1 depthwise convolution, 2 pointwise
       convolution, 3 average pooling (k x k), 4 global average pooling, 5
       fully connected, 6 time pooling (``TPOOL``, streaming models only), 7
       GRU (streaming models only, see `INT8 dense mode and GRU layers`_).
   * - [6:4], [9:7]
     - ``KH``, ``KW``: kernel height and width, 1 to 5.
   * - [10], [11]
     - ``SY2``, ``SX2``: stride 2 on the y or x axis.
   * - [14:12], [17:15]
     - ``PAD_Y``, ``PAD_X``: leading padding, 0 to 4.
   * - [19:18]
     - ``CLAMP``: 0 none, 1 ReLU, 2 ReLU6, 3 ``GATE`` (GRU layers only).
   * - [27:20]
     - ``RELU6_MAX``: the INT8 code of 6.0, 0 to 127.
   * - [28]
     - ``W8``: INT8 dense weights. Fully connected and GRU layers only.
   * - [39:32]
     - ``IN_CH`` minus one. For a GRU this is I, its input size.
   * - [47:40]
     - ``OUT_CH`` minus one. For a GRU this is H, its number of hidden
       units.
   * - [79:64]
     - ``W_OFFSET``: byte offset of the weight stream, or of the dense
       weights of a fully connected layer (32-byte aligned).
   * - [95:80]
     - ``W_BYTES``: size of that area.
   * - [111:96]
     - ``P_OFFSET``: byte offset of the parameter records, 8-byte aligned.
   * - [137:128]
     - ``RING_BASE``: first word of the layer's input ring in its region.
       Streaming models only, like every field below.
   * - [140]
     - ``RING_BUF``: buffer of the input ring.
   * - [141]
     - ``RING_BITMAP``: every slot of the input ring carries a bitmap word
       behind its step (see `Slot layout`_). Only a convolution layer's ring
       may carry one.
   * - [150:144]
     - ``RING_DEPTH`` R: slots of the input ring, 1 to 64.
   * - [159:152]
     - ``RING_WORDS`` Ws: words per slot, 1 to 255.
   * - [166:160]
     - ``TPOOL_N`` N: steps averaged by a ``TPOOL`` layer, 1 to 64.
   * - [177:168]
     - ``OUT_BASE``: last layer only, the word in its region that receives
       the model's output vector.
   * - [180]
     - ``OUT_BUF``: last layer only, the buffer of that word.
   * - others
     - Reserved, 0.

Weight stream
-------------

A convolution's weights are a stream of one-byte entries, [3:0] ``VALUE`` (INT4)
and [7:4] ``RUN``. The stream visits the layer's dense weights in the order
output channel (slowest), input channel, tap (fastest), with tap = ``ky * KW +
kx``. A depthwise layer has no input-channel level. A position *p* starts at 0
for every tile pass. The three kinds of entry move it as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Entry
     - Effect
   * - ``VALUE`` != 0
     - *p* += ``RUN``, the weight ``VALUE`` sits at *p*, then *p* += 1.
   * - ``VALUE`` = 0, ``RUN`` != 0
     - Escape: *p* += ``RUN`` + 1.
   * - ``VALUE`` = 0, ``RUN`` = 0
     - End of filter: *p* moves to the start of the next filter. When *p* is
       already at a filter start, that whole filter is skipped, so a lone
       end-of-filter entry is a fully pruned filter.

The pass ends when *p* reaches or passes ``OUT_CH`` times the filter size
(T below). Runs and escapes may cross tap, channel and filter boundaries, and
an escape or end-of-filter entry may take *p* past T. Entries after the one
that ends the pass are never read. The packer writes each filter as the
escapes needed for gaps over 15, the weight entries, and one end-of-filter
entry when the filter has a zero tail or no weight at all.

The stream occupies bytes ``W_OFFSET`` to ``W_OFFSET + W_BYTES - 1``. The
block never decodes a byte outside that range and never reads a slot word
past the one that holds the stream's last byte.

A fully connected layer has dense weights instead. For output group *g* (64
outputs) and input *i*, the 32-byte word at ``W_OFFSET + 32 * (g * IN_CH + i)``
holds in nibble *l* the weight of output 64 *g* + *l*. Outputs past ``OUT_CH``
have weight 0. With ``W8`` set the dense area holds INT8 weights instead (see
`INT8 dense weights`_).

.. _stream error rule:

Stream errors
~~~~~~~~~~~~~

A pass has a stream error when either of the following happens before it
ends:

* it needs entry *k* (so *p* < T) and *k* >= ``W_BYTES``, which includes a
  ``W_BYTES`` of 0;
* a weight entry would place its weight at *p* + ``RUN`` >= T.

The pass then closes as if every later filter were empty. Its terms are
exactly those of the weights placed before the failing entry, the filter of
the last such weight is closed by it, and the end-of-pass count of empty
filters covers every filter after it. The failing entry places nothing.
Because every tile pass of a layer decodes the same stream from its start,
every pass of the layer fails at the same entry and delivers the same terms.

For example, take a 3 x 3 convolution from 2 to 2 channels, so T = 36, with
the stream ``0x05 0xF0 0xF3`` and ``W_BYTES`` = 3. The weight 5 sits at
*p* = 0, the escape takes *p* from 1 to 17, and the weight 3 after a run of
15 sits at 32 (filter 1, input channel 1, tap 5). The pass then needs a
fourth entry at *p* = 33 and fails. It delivers the terms of those two
weights, and its end-of-pass token counts no empty filter. With the
stream ``0x05 0xF0 0xF0 0x33`` instead (``W_BYTES`` = 4), the second escape
takes *p* to 33 and the weight 3 after a run of 3 would sit at 36 = T. The
pass fails at that entry with the weight 5 alone, and its end-of-pass token
counts filter 1 as empty.

A stream error stops the model after the failing layer:

* The failing layer runs to its end through tv_col and tv_post as usual and
  writes its whole output plane set with the truncated terms.
* The model runs no further layer, gives no logits and no detection decision
  in this hop, so its smoothing history, hysteresis, refractory counts and
  events are unchanged. ``STREAM_BAD`` is raised once for the model in this
  hop.
* The other model of the hop runs as it would have otherwise. It starts after
  the failing layer has been written, as after any last layer.
* Nothing is written outside the activation buffers that the failing model
  uses in this hop.
* The next hop runs the model again from its first layer, and it fails in the
  same way until firmware loads a corrected image and binds it. We keep no
  state of a failed stream between hops, as for ``MODEL_BAD``, so that a
  bind never has to clear one and every hop reports the fault.

A fully connected or GRU layer cannot have a stream error. Its dense area has
a fixed size, which the layer rules check.

Parameter records and trailer
-----------------------------

Output channel *c* of a layer has an 8-byte record at ``P_OFFSET + 8c``: [23:0]
``BIAS`` (signed), [55:24] ``MULT`` (unsigned), [61:56] ``SHIFT`` (0 to 63).
Every layer kind has them, pooling layers included. A GRU has four records per
hidden unit (see `GRU layers`_).

The last 8 bytes of the image are the trailer, ``CRC32`` in bytes
``IMAGE_BYTES - 8`` to ``IMAGE_BYTES - 5`` and zero in the four bytes after.
The loader compares only the ``CRC32`` field, so those four bytes are not
checked.
``CRC32`` is the IEEE 802.3 CRC (reflected, polynomial 0xEDB88320, initial value
0xFFFFFFFF, final inversion) of bytes 0 to ``IMAGE_BYTES - 9``, the same value
as Python's ``zlib.crc32``.

Activation layout
=================

Each model starts from its channel's 40 x 64 feature map, where y is the band
(0 to 39) and x the frame (0 oldest to 63 newest). Planes are stored so that
every kernel tap of a 64-pixel tile is one contiguous 64-byte run of one stored
sub-plane, at stride 1 and at stride 2 alike.

The level of a plane on an axis is the number of stride-2 layers still ahead
on that axis. The model input has level (``LY0``, ``LX0``), and every layer
with ``SY2`` or ``SX2`` lowers the level on that axis by one. All sub-planes of
a model share one geometry, R = 40 >> ``LY0`` rows by a pitch of P = 64 >>
``LX0`` bytes. A sub-plane holds S = R x P bytes in Wsp = ceil(S / 64) words,
and the unused tail bytes of its last word are written as 0. Byte *b* of a
sub-plane is row *b* >> log2(P), column *b* & (P - 1).

A plane at level (ly, lx) has (R << ly) x (P << lx) pixels in 2^(ly + lx)
sub-planes. Sub-plane (py, px) has index (py << lx) + px and holds the pixels
with y = (row << ly) + py and x = (col << lx) + px. A plane takes 2^(ly + lx)
x Wsp words, and channel *c* of a layer's output starts at word *c* times that
in its buffer. Tile *t* of an output channel is word *t* of its plane, and lane
*j* computes byte *j* of that word.

For example, the reference model has (``LY0``, ``LX0``) = (1, 1), so R = 20, P
= 32 and Wsp = 10. The input map is four sub-planes of 10 words, and after the
stride-2 first layer each 20 x 32 plane is one sub-plane of ten tiles.

For an output sub-plane phase *p* on an axis, a tap offset *k* = kernel index
minus padding, and a stride *s*, the input phase is (*s p* + *k*) mod
2^l_in and the run shifts by floor((*s p* + *k*) / 2^l_in) rows or columns,
where l_in is the output level plus 1 for a stride-2 axis. A lane whose input
row or column falls outside its sub-plane reads zero (padding), and so does a
lane whose output byte is a tail byte.

Global average pooling and fully connected layers write the vector layout, in
which channel *c* is byte *c* & 63 of word *c* >> 6. A fully connected layer
reads its input in the vector layout.

There are two activation buffers of 768 words of 64 bytes. The copy writes the
model input into buffer 0, layer 0 reads buffer 0 and writes buffer 1, and the
layers alternate from there. Each layer's output starts at the model's plane
base in its buffer, which is word 0 unless the other model position streams
(see `Regions`_).

Layer rules
===========

tv_sched checks the header when a model starts and each layer descriptor before
the layer starts. A violation raises ``MODEL_BAD`` and stops that model for this
hop. The rules are:

* ``MAGIC``, ``N_LAYERS`` 1 to 32, ``N_CLASSES`` 1 to 16, ``LY0`` and ``LX0``
  at most 3, and ``IMAGE_BYTES`` equal to the loaded size (the ``BYTES`` of
  the load that made the slot valid).
* ``KH`` and ``KW`` 1 to 5, ``PAD_Y`` and ``PAD_X`` at most 4, and
  ``RELU6_MAX`` at most 127 in every layer, whatever its ``CLAMP``.
* ``CLAMP`` 3 (``GATE``) in a GRU layer and in no other. ``W8`` only in a
  fully connected or GRU layer.
* A pointwise layer has a 1 x 1 kernel and no padding. Depthwise, average
  pooling and global average pooling layers have ``IN_CH`` = ``OUT_CH``.
* A fully connected layer has a vector input, a 1 x 1 kernel and no stride.
  Every other layer has a plane input.
* A stride-2 axis needs a level of at least 1 on that axis.
* ``FOOT0`` and ``FOOT1`` are each at most 768.
* Input and output must each fit in the model's footprint in their buffer
  (channels times plane words for planes, ceil(channels / 64) for vectors,
  at most ``FOOT0`` in buffer 0 and ``FOOT1`` in buffer 1).
* ``KIND`` 6 (``TPOOL``) and 7 (GRU) are allowed in streaming models only.
  A GRU follows the rules of `GRU layer rules`_.
* The weight area and the parameter records lie inside the image, before the
  trailer. A fully connected layer's ``W_OFFSET`` is a multiple of 32 and
  its ``W_BYTES`` is at least 32 ceil(``OUT_CH`` / 64) ``IN_CH``, or with
  ``W8`` at least the size of its INT8 dense area (see `INT8 dense
  weights`_).
* The last layer is a global average pooling or fully connected layer with
  ``OUT_CH`` = ``N_CLASSES``. Its first ``N_CLASSES`` outputs are the logits.

The limits that follow are therefore: kernels up to 5 x 5, strides 1 and 2 on
either axis, padding up to 4, 1 to 256 channels, and up to three stride-2
layers on each axis.

A streaming model follows these rules with the changes given in `Streaming
layer rules`_.

.. _streaming model rule:

Streaming models
================

A streaming model computes only the newest time step of every layer in each
hop and keeps the older steps that its kernels still need in per-layer
history rings in the activation buffers. The rings survive from one hop to
the next. A full-recompute model (``STREAM`` = 0) works exactly as described
above, and the two kinds can be bound side by side.

Steps
-----

In a streaming model the x axis is time and has no fixed width. Input step
*i* of layer 0 is the frame of the *i*-th hop of the stream, counted from 0
at the stream start, and every step before 0 reads as zero at every layer.
A layer with kernel width KW and time stride *s* (2 with ``SX2``, else 1)
produces output step *j* from its input steps *s j* + *kx* - (KW - 1), *kx*
= 0 to KW - 1. This is the full-mode formula with a leading padding of KW -
1, so a streaming convolution or average pooling layer must have ``PAD_X`` =
KW - 1. Output step *j* is produced in the hop in which input step *s j*
arrives, so a stride-2 layer produces on its input steps 0, 2, 4 and so on
and only counts the odd ones. In every case tap *kx* reads the input step
that lies KW - 1 - *kx* steps before the newest one.

In a streaming model ``SX2`` is this time decimation and not a polyphase
split. The x level is 0 throughout (``LX0`` = 0), and ``SX2`` neither needs
an x level nor counts towards the three stride-2 layers, which then count
the y axis alone. The y axis works exactly as in full mode, with its
padding, stride and levels.

``GAPOOL`` averages the rows of one step and produces one vector step.
``TPOOL`` (``KIND`` 6) averages the newest N vector steps of its input (N =
``TPOOL_N``), where steps before the start count as zero, and produces one
vector step. It works on every 64-channel word of the vector, so every
channel up to 256 is pooled. Both scale their sums with the channel's
parameter record, like average pooling. A fully connected layer reads the
newest vector step of its input. A GRU (``KIND`` 7) takes one vector step
and its own previous output step and produces one vector step (see `GRU
layers`_).

The C reference model defines these semantics bit-exactly. Its streaming
results equal its own full-mode computation of the causal network over every
frame since the stream start, that is, the same layers run on a plane as wide
as the stream with left padding KW - 1, per-step ``GAPOOL`` and ``TPOOL``,
an FC that is not the last layer on each of its input steps, and the last
layer, when it is an FC, on the newest step of its input in every hop. A
network with a GRU is computed in full mode up to the GRU's input and then
by a sequential GRU scan over the vector steps from the stream start, with
h = 0 before the first step.

.. _run rule:

Which layers run
----------------

A streaming model runs in every hop. Its feature copy writes the newest
frame of its channel, and nothing else, as one step into layer 0's input
ring. Then, in layer order:

* A convolution, average pooling, ``GAPOOL``, ``TPOOL`` or GRU layer, or a
  fully connected layer that is not the model's last, whose input ring
  received a step in this hop takes it: the ring's write pointer and step
  count advance. A stride-1 layer then runs and writes one output step into
  the next layer's input ring. A stride-2 layer toggles its phase flop and
  runs only when the phase was 0, so on its odd steps it only advances its
  state.
* Such a layer whose input ring received no step in this hop does not run.
* A fully connected layer that is the model's last runs in every hop in
  which its input ring holds at least one step of the current stream, on the
  newest step, whether or not that step arrived in this hop.

A fully connected layer that is not the last therefore writes one output
step for each input step, as a convolution does. If it ran in every hop,
behind a stride-2 layer it would write the same step twice, and a GRU behind
it would advance its state twice for one real step.

Layers that do not run are not handed to the engine at all. The model's
logits are the output of its last layer, so the model makes a decision in
every hop in which its last layer runs, except during warm-up.

The reference streaming network is the reference model made causal: a 3 x 3
convolution with ``SY2`` and ``SX2`` to 64 channels (``LY0`` = 1, ``LX0`` =
0), five depthwise-separable blocks whose depthwise layers have ``PAD_X`` =
2, ``GAPOOL``, ``TPOOL`` with N = 32 and a fully connected layer to 12
classes, 14 layers in all. Its first hops run as follows.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Hop of the stream
     - Layers that run
     - Result
   * - 0
     - copy, layer 0 (phase 0), the ten block layers, ``GAPOOL``,
       ``TPOOL``, FC
     - Vector step 0. ``TPOOL`` averages it with 31 zero steps.
   * - 1
     - copy, FC (layer 0 takes step 1 with phase 1 and does not run)
     - The FC reads vector step 0 again, so the logits repeat those of hop 0.
   * - 2
     - every layer, as in hop 0
     - Vector step 1. Layer 0 reads input steps 0 to 2, the depthwise layers
       read their steps 0 and 1 and one zero step.
   * - 3
     - copy, FC
     - Logits of hop 2 again.

Every layer therefore runs on even hops, and odd hops run the copy and the FC
layer only. The model makes a decision in every hop from hop ``WARMUP`` on.

Time pooling behind a fully connected layer
-------------------------------------------

A ``TPOOL`` may also take its input from an FC layer, as in a head of
``GAPOOL``, FC, ``TPOOL`` and FC. The first FC is not the last layer, so it
runs only in hops in which ``GAPOOL`` wrote a step, and each of its runs
writes one step into the ``TPOOL`` ring. The ``TPOOL`` runs in the same hops,
and the last FC runs in every hop on the newest ``TPOOL`` step. A ``TPOOL``
of N therefore averages the FC outputs of the newest N ``GAPOOL`` steps.
While the ring holds fewer than N steps, the missing steps count as zero
like every step before the start. Note that they are zero vectors and not
the FC output of a zero input, which carries the bias. The sum is scaled by
the channel's parameter record in every run, and is not rescaled to the
number of steps that exist.

For example, take the reference streaming network with its head changed to
``GAPOOL``, an FC to 64 channels, a ``TPOOL`` with N = 4 and an FC to 12
classes. With *g0*, *g1* and *g2* for the first ``GAPOOL`` steps and
F(*g0*) for the requantized output of the first FC on *g0*, the hops run as
follows.

.. list-table::
   :header-rows: 1
   :widths: 10 20 20 50

   * - Hop of the stream
     - New ``GAPOOL`` step
     - First FC output
     - ``TPOOL`` sum read by the last FC
   * - 0
     - *g0*
     - F(*g0*)
     - F(*g0*) and three zero steps
   * - 1
     - none
     - none, the FC does not run
     - the sum of hop 0
   * - 2
     - *g1*
     - F(*g1*)
     - F(*g0*) + F(*g1*) and two zero steps
   * - 3
     - none
     - none
     - the sum of hop 2
   * - 4
     - *g2*
     - F(*g2*)
     - F(*g0*) + F(*g1*) + F(*g2*) and one zero step

Odd hops run the copy and the last FC only, and the model gives logits in
every hop.

Slot layout
-----------

A ring of depth R holds R slots of Ws words, slot *k* at ring word *k* Ws.
A slot holds one step. With R0 = 40 >> ``LY0`` rows per segment, a plane
step at y level ly with C channels holds 2^ly segment lines of R0 bytes per
channel, in the order segment (slowest), channel, row, with no gaps:
row *r* of channel *c* of segment *sg* is byte (*sg* C + *c*) R0 + *r* of the
slot. Segment *sg* holds the pixels y = *r* 2^ly + *sg*, so the segments are
the y phases of full mode. The step takes ceil(2^ly C R0 / 64) words, and the
tail bytes of its last word are 0. Ws must be at least that. Words of a slot
past the step are never written or read. A vector step is stored in the
vector layout from the slot's first word.

The copy writes layer 0's step with C = 1 at level ``LY0``, so band *y* of
the newest frame goes to byte (*y* mod 2^``LY0``) R0 + (*y* >> ``LY0``) of
the slot, 40 bytes in all, and bytes 40 to 63 of that word are 0.

A ring whose consumer has ``RING_BITMAP`` set carries one bitmap word in
every slot, at slot word W_step, the word right after the step, where W_step
is the number of words the step takes. Bit *c* of the bitmap word (bit *c*
& 7 of byte *c* >> 3) is 1 when every segment line of channel *c* in that
step is zero. Bits from C up, and every bit from 256 up, are 0. The writer
of the step writes the bitmap word after the step's last word: tv_post for a
layer's output step, and the copy for layer 0's step, whose bitmap word is
slot word 1 with bit 0 set when all 40 bands of the frame are zero. Ws must
then be at least W_step + 1. A slot's bitmap word is written only together
with its step, so a slot of the current stream always holds the bitmap of the
step it holds.

A streaming tile is one segment line of one output channel, so a pass (one
request for the layer's weights) covers one output segment for all output
channels, and a layer makes 2^ly' passes, where ly' is its output level.
Lane *l* computes row *l* of the line. Lanes R0 to 63 are masked and never
written. The engine writes the lines in the order of the slot, so
consecutive tiles fill consecutive bytes, and packs them into whole words
before writing, because the buffers have no write mask.

For a tap (*ky*, *kx*) of a tile of output segment *sg'* and input channel
*c*, the y axis works as in full mode. With *k* = *ky* - ``PAD_Y``, stride
*s* on y and input level l_in, the input segment is (*s sg'* + *k*) mod
2^l_in and the row shift is floor((*s sg'* + *k*) / 2^l_in). Lane *l* reads
row *l* + shift of that segment and channel in the slot of tap *kx*, and
is masked when that row lies outside 0 to R0 - 1. Every lane of a tap whose
step lies before the stream start is masked, so the column adds zero and
the stale contents of the ring never reach an output.

Regions
-------

Every image declares its footprint in each buffer (``FOOT0``, ``FOOT1``).
For a full-recompute model it covers every plane the model reads or writes
in that buffer. For a streaming model it covers its rings and its output
word. Addresses in a streaming image (``RING_BASE``, ``OUT_BASE``) are
relative to the model's region.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Model
     - First word in buffer *b*
   * - Streaming, position 0
     - 0
   * - Streaming, position 1
     - 768 - ``FOOT``\ *b* of its own image
   * - Full, position 0
     - 0
   * - Full, position 1
     - ``FOOT``\ *b* of model 0's image when model 0 streams, 0 otherwise

So position 0's rings grow up from word 0, position 1's rings grow down from
the last word, and neither moves when the other position is rebound. A full
model's planes lie between them. Full models keep nothing between hops, so
their planes may move from one hop to the next.

Bind footprint check
--------------------

When a bind to a valid slot falls due, the block checks that the footprint of
the new image, read from its header while the bind was pending (see `Bind`_),
and the footprint of the other position's binding fit together. The pair fits unless either of them streams and ``FOOT0`` of the
two exceeds 768 or ``FOOT1`` of the two exceeds 768. An unbound position has
no footprint. Two full models always fit, because they never run at the same
time. A bind that does not fit is dropped with ``BIND_INVALID``, the model
keeps its old binding and stream, and the other model is untouched. When both
positions have a bind due at the same frame, model 0's bind is checked first
against model 1's current binding, and then model 1's against model 0's
result. An unbind always applies.

For example, the reference full model (640 words in each buffer) and the
reference streaming network (144 words in buffer 0 and 336 in buffer 1,
bitmap words included) do not fit together. Whichever of them is bound
second is refused, and the one already bound runs on unchanged. Two
reference streaming networks fit, with 96 words to spare in buffer 1.

The footprint check reads only ``STREAM``, ``FOOT0`` and ``FOOT1``. The rest
of the header and the layers are checked when the model runs, as in full mode.

Stream state and restart
------------------------

For each model position and each layer the block keeps the write pointer of
the layer's input ring, the number of steps the ring holds (saturating at R)
and the phase flop, and for each position the number of hops since the stream
start (saturating at 65,535). These are flops, so a restart costs no RAM
traffic. The stream of a position restarts, with every count at zero, on:

* a bind or an unbind of the position;
* reset;
* ``MODEL_BAD`` or ``STREAM_BAD`` of a streaming model, from the next hop;
* an overrun, for every bound streaming model, from the next hop, because
  the skipped frame leaves a gap that cannot be filled.

A restart also clears the model's smoothing history, hysteresis and
refractory state in the detector, as a bind does. A restart from the next
hop clears them at the start of that hop, before any decision of it, so no
decision after warm-up mixes in posteriors from before the restart. A
full-recompute model keeps no stream, so ``MODEL_BAD``, ``STREAM_BAD`` and
overruns clear nothing for it, as before.

.. _warm-up rule:

Warm-up
-------

The hops of a stream are counted from 0. A hop whose count is below
``WARMUP`` runs every layer as usual but makes no decision: the detector's
history, hysteresis, refractory counts and events are untouched. The packer
sets ``WARMUP`` to the first hop count from which the last layer's output
depends on no step before the start. For the reference streaming network
that is 84: the FC output at hop *n* reads ``TPOOL`` step floor(*n* / 2),
which reaches back 31 vector steps, the five depthwise layers ten more, and
layer 0 two input steps, so its earliest input step is 2 floor(*n* / 2) -
84. A network with a 5-wide stride-2 first layer, 16 depthwise layers of
width 5 and a ``TPOOL`` of 64 needs 258 hops, which is why ``WARMUP`` has 16
bits.

A ``TPOOL`` behind an FC reaches back N - 1 steps of the FC's input, like
a ``TPOOL`` behind ``GAPOOL``. In the example of `Time pooling behind a fully
connected layer`_ the last FC at hop *n* reads ``TPOOL`` step *m* =
floor(*n* / 2), which sums the FC outputs of ``GAPOOL`` steps *m* - 3 to
*m*. ``GAPOOL`` step *m* - 3 has the earliest input step 2 (*m* - 3) - 22,
so the output is free of the start from *m* = 14 and ``WARMUP`` is 28.

A GRU reaches back to the stream start through its state, so no finite
count would free its output of the start. The zero initial state is its
defined start, as ``initial_h`` = 0 is for the float network, and the GRU
adds nothing to ``WARMUP``: the packer counts the receptive field of the
layers that are not recurrent and takes a GRU as reading its newest input
step only. For the reference GRU network (see `Reference GRU network`_)
``WARMUP`` is therefore 2, the two older input steps of layer 0.

Streaming layer rules
---------------------

A streaming model is checked by the rules of `Layer rules`_ with the
following changes. A violation raises ``MODEL_BAD`` as before.

* ``LX0`` is 0.
* ``SX2`` needs no x level. ``SY2`` needs a y level of at least 1, as before.
* A convolution or average pooling layer has ``PAD_X`` = KW - 1 and R at
  least KW.
* ``TPOOL`` takes a vector and gives a vector, has ``IN_CH`` = ``OUT_CH``, a
  1 x 1 kernel, no stride and no padding, N of 1 to 64 and R at least N.
* Every other layer has R at least 1, and R is at most 64.
* Ws is at least the words of the layer's input step: ceil(2^ly ``IN_CH``
  R0 / 64) for a plane at level ly, ceil(``IN_CH`` / 64) for a vector. With
  ``RING_BITMAP`` set, Ws is at least one more than that.
* ``RING_BITMAP`` is 0 except in a convolution layer (CONV, DWCONV or
  PWCONV). In a full-recompute model the field is not looked at, like the
  other ring fields.
* Layer 0's input ring lies in buffer 0, where the copy writes.
* Layer *k*'s output lands in the input ring of layer *k* + 1, or in the
  output word (``OUT_BUF``, ``OUT_BASE``) for the last layer, and that must
  lie in the other buffer than layer *k*'s input ring. A GRU is the
  exception: its output ring lies in the same buffer as its input ring.
* Rings are allocated in layer order. The check keeps a running end per
  buffer, which starts at 0. Layer *k*'s input ring needs ``RING_BASE`` at or
  above the end of its buffer and ``RING_BASE`` + R Ws at most the model's
  footprint there, and the end then moves to ``RING_BASE`` + R Ws. The output
  word follows after the last ring in the same way, with ceil(``OUT_CH`` /
  64) words.
* The last layer is ``GAPOOL``, ``TPOOL`` or FC with ``OUT_CH`` =
  ``N_CLASSES``.
* The plane capacity rule of full mode does not apply. The ring rules above
  take its place.

Streaming performance figures
-----------------------------

The terms of a streaming hop count the layers that run in it: 2^ly' passes
times the CSD terms of the nonzero weights for a convolution, one term per
tap, channel and pass for average pooling, one per segment and channel for
``GAPOOL``, N per 64-channel word for ``TPOOL``, and the fully connected
terms of full mode. Column busy and the frame-ready-to-decision window are
measured as in full mode.

Engine arithmetic
=================

Canonical-signed-digit terms
----------------------------

Every nonzero INT4 weight is recoded into one or two terms of the form
+-2^s with s from 0 to 3, in this order:

.. list-table::
   :header-rows: 1

   * - Weight
     - Terms
     - Weight
     - Terms
   * - 1
     - +1
     - -1
     - -1
   * - 2
     - +2
     - -2
     - -2
   * - 3
     - +4, -1
     - -3
     - -4, +1
   * - 4
     - +4
     - -4
     - -4
   * - 5
     - +4, +1
     - -5
     - -4, -1
   * - 6
     - +8, -2
     - -6
     - -8, +2
   * - 7
     - +8, -1
     - -7
     - -8, +1
   * -
     -
     - -8
     - -8

Accumulation
------------

Each of the 64 lanes keeps a 24-bit two's-complement accumulator. The first
term of a filter sets it to +-(a << s) and every later term adds +-(a << s),
where a is the lane's INT8 activation (0 when the lane is masked). Pooling
layers use synthetic +1 terms. No legal layer can overflow the accumulator,
because an activation has a magnitude of at most 128 and a weight at most 8,
so a 5 x 5 kernel over 256 channels sums at
most 6,400 x 1,024 = 6,553,600 < 2^23. A global pooling sum covers at most 2,560
pixels of magnitude 128, and a fully connected output at most 256 inputs.
An INT8 dense pass (see `INT8 dense weights`_) sums at most 320 products of
magnitude at most 128 x 128 = 2^14, which is 5,242,880 < 2^23.

.. _requantization rule:

Requantization
--------------

Output channel *c* with record (``BIAS``, ``MULT``, ``SHIFT``) turns its
accumulator into INT8 as follows:

1. v = acc + ``BIAS`` (25-bit signed).
2. p = v x ``MULT``, the exact 57-bit signed product with ``MULT`` unsigned.
3. r = p when ``SHIFT`` is 0, otherwise (p + 2^(``SHIFT`` - 1)) >> ``SHIFT``
   with an arithmetic shift (round half up).
4. r is clamped to [-128, 127] with no clamp, to [0, 127] with ReLU, and to
   [0, ``RELU6_MAX``] with ReLU6. With ``GATE`` it is clamped to [-2048,
   2047], a 12-bit gate value with 8 fraction bits (-8 to 8 - 1/256), which
   only the gate stage of a GRU reads.

A fully pruned filter has no terms, so its channel's tiles are bias-only (acc =
0). Average pooling sums the window with padding as zero, and the channel's
record scales the sum. Global average pooling sums every real pixel of the
plane and requantizes that sum. A fully connected output is the sum over inputs
of weight times input.

.. _Activation zero-skipping:

Activation zero-skipping
========================

After ReLU many activations are zero, and where a channel is dead or a
region of the map is silent, whole input words are zero. The column
broadcasts one weight term to 64 lanes that hold 64 different pixels, so a
single zero pixel saves nothing. A weight whose input is zero in every lane
of the tile, however, adds exactly zero to every accumulator. We drop such
weights before they become terms. For every pass tv_loop builds a dead-input
mask with one bit per input channel (per input element of a fully connected
layer), and tv_wdec drops every nonzero weight whose input the mask marks
dead. A dropped weight costs at most one decode cycle and no column cycle.

Results are bit-identical with skipping on and off. A dropped weight's input
is zero or masked in every lane, so every accumulator ends with the same
sum. A filter that loses all its weights becomes an empty filter, and its
bias-only output is the requantization of that same zero sum. Every layer
output, logit and event is therefore unchanged, and only the hop's cycles,
``PERF_COL_BUSY`` and ``PERF_DROPPED`` differ.

Convolutions (CONV, DWCONV and PWCONV) and fully connected layers skip, in
full-recompute and in streaming models. A streaming convolution skips when
its input ring carries bitmap words (see `Dead inputs of a streaming pass`_).
Average pooling, ``GAPOOL`` and ``TPOOL`` never skip.

Enable
------

``CTRL.ZERO_SKIP`` turns skipping on. tv_sched takes the bit when a
frame-ready starts a hop, and the whole hop, both models included, runs with
that value. A write of ``CTRL`` while a hop runs therefore takes effect at the
next hop. Firmware that writes ``CTRL`` must keep bit 2 set to keep skipping
on, for example 0x5 rather than 0x1 to start the front end.

With skipping off every mask bit is 0, no mask is built, no pass waits for
one and nothing is dropped.

Zero flags
----------

tv_act keeps one zero flag per 64-byte word of each activation buffer (2 x
768 flags, held in flops). Every write into a buffer is a whole word, from tv_post
or from the feature copy. The write sets the word's flag when all 64 bytes
are 0 and clears it otherwise, at the same clock edge as the RAM write. Tail
bytes of a sub-plane are written as 0 (see `Activation layout`_), so a word
with tail bytes is flagged when its real bytes are zero.

Reset clears every flag. A clear flag means "not known to be zero", so the
buffer contents that survive a reset never cause a skip. The flags follow
every write whether skipping is on or off, ring writes of streaming models
included, but in this release only the masks of full-mode convolutions read
them.

Dead inputs of a convolution pass
---------------------------------

The mask of a full-mode convolution pass covers tile *t* of the layer, with
output sub-plane (*py*, *px*) and word *j* of that sub-plane as in the tile
numbering of `Loop sequencer (tv_loop)`_. For each tap (*ky*, *kx*) we take
the start of the tap's 64-byte run relative to the start of a channel's
input plane:

    B_rel = 64 * (sp_in * Wsp + j) + shift_y * P + shift_x

Here sp_in, shift_y and shift_x are exactly as for the tap's read (see
Full-mode taps in the loop sequencer section), with floors taken on the
two's complement value. The run covers word w0 = floor(B_rel / 64) of the
channel's plane, and also word w0 + 1 when B_rel mod 64 is not 0. The word
set S of the pass is the union of these words over every tap, keeping only
words from 0 to in_plane_words - 1. A word outside that range belongs to no
real input of the channel, and only masked lanes read it.

Input channel *c* (0 to ``IN_CH`` - 1) is dead for the pass when the flag of
word in_base + *c* x in_plane_words + *w* of the layer's input buffer is set
for every *w* in S. When S is empty, every channel is dead. Mask bits from
``IN_CH`` up are 0. In terms of data, channel *c* is dead when every word of
S in its input plane, as written by the producing layer or by the feature
copy, holds 64 zero bytes. S depends only on the layer and the tile, so one
set serves every channel of the pass.

.. list-table:: Dead-input mask per layer kind
   :header-rows: 1
   :widths: 20 22 30 28

   * - Layer
     - Bit *c* of the mask
     - Test
     - A dead bit drops
   * - CONV
     - input channel *c*
     - flags of S, rule above
     - the weights of input channel *c* in every filter
   * - DWCONV
     - channel *c*
     - flags of S, rule above
     - every weight of filter *c*, which becomes an empty filter
   * - PWCONV
     - input channel *c*
     - flag of the one word of S, word *j* of sub-plane sp_in
     - the weights of input channel *c* in every filter
   * - FC, both modes
     - input element *c*
     - input byte *c* is 0 (see `Masks of fully connected layers`_)
     - the dense word of element *c* in every group
   * - Streaming CONV, DWCONV, PWCONV
     - channel *c* (DWCONV: filter *c*)
     - bitmaps of the live taps, see `Dead inputs of a streaming pass`_
     - as in full mode
   * - AVGPOOL, ``GAPOOL``, ``TPOOL``
     - no mask
     - none
     - nothing

S is empty when the run of every tap lies outside the channel's plane, so
that the tile reads padding only. For example, a 1 x 1 convolution with
``PAD_Y`` = 1 at level (0, 0) has R = 40, P = 64 and Wsp = 40. Tile 0 is
row 0, and its tap reads row -1 from B_rel = -64, which is word -1, outside
the plane. Every channel is dead, the pass has no term, and tile 0 is
bias-only in every output channel, as the padding gives.

Masks of fully connected layers
-------------------------------

A fully connected layer reads its input vector as data, so its mask comes
from the input bytes. Element *i* (0 to ``IN_CH`` - 1) is dead when byte *i*
of the vector is 0, the byte that the term of element *i* reads (byte *i* &
63 of word in_base + (*i* >> 6)). tv_loop reads the zero bits of those
ceil(``IN_CH`` / 64) words from tv_act before the pass. The rule is the same
in full-recompute and streaming models. In a streaming model the vector is
the newest step of the layer's input ring.

A dead element's dense word is not fetched and gives no term, in every
group. tv_wdec sends the live elements of each group in rising order, with
``first`` on the first term of the lowest live element and ``last`` on the
final term of the highest.

A dense pass is never empty, because each lane must still add its own
output's bias and tv_post needs a bank to do that. When every element is
dead, each group still fetches and sends element 0, with ``first`` and
``last``. Its input is zero, so the outputs are the bias-only results that
the layer gives without skipping, and the group costs one or two column
cycles. The pass ends with one end-of-pass token with an empty count of 0
after the last group, as before.

Dropped weights and tags
------------------------

tv_wdec decodes every position exactly as with skipping off, so a stream
error happens at the same entry whatever the mask. A nonzero weight at
(*oc*, *ic*, tap) of a convolution pass is dropped when mask bit *ic* is set
(for DWCONV, bit *oc*). It never enters the weight FIFO and gives no term. The
tags and empty-filter counts then follow the live weights:

* ``first`` goes on the first term of the first live weight of a filter and
  ``last`` on the last term of its last live weight.
* A filter whose weights are all dropped is an empty filter. It is counted
  in the empty count of the next first term, or of the end-of-pass token,
  exactly like a fully pruned filter, and tv_post writes its bias-only tile.
  A pass in which every weight is dropped is a lone end-of-pass token with
  an empty count of ``OUT_CH``.
* A failed pass delivers the live terms of the weights placed before the
  failing entry, with ``last`` on the last of them. Its end-of-pass token
  counts every filter after the last filter that had a live term, or
  ``OUT_CH`` when none had one. The layer's output and ``STREAM_BAD`` are
  the same as with skipping off.

Mask timing
-----------

A pass request goes to tv_wdec together with its mask, so a pass waits for
its mask. tv_loop builds the mask of the next pass while earlier passes
run. The one exception is the first pass of a streaming convolution whose
input ring carries bitmap words. It goes to tv_wdec before its mask is
final, and tv_wdec holds back every weight whose channel may still be dead
until the final mask follows, while it goes on decoding into its step queue.
Such a first pass may go out while the final mask of the layer before is
still owed, so tv_wdec can decode up to two layers ahead of the column.
The builder's timing is given in `Loop
sequencer (tv_loop)`_. Its cost shows in the cost figure of `Performance
figures`_.

The mask never depends on timing. Before it reads any flag of a full-mode
pass, the builder waits until the producing layer, or the feature copy for
layer 0, has written every word of S, as shown by the same watermark that
holds the reads. An FC mask waits until the producer has finished. A flag
is therefore always read after the producer's write of this hop, and the C
reference model computes every mask from the layer outputs alone.

.. _Dropped count:

Dropped count
-------------

Each pass has a dropped count, and ``PERF_DROPPED`` holds the sum over every
pass of the last completed hop, both models included. It is 0 for a hop
run with skipping off, and it wraps at 2^32. The C reference model predicts
it exactly for every hop.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Pass
     - Dropped count
   * - Convolution
     - Nonzero weights dropped, that is, the nonzero weights placed before
       the pass ends (before the failing entry of a failed pass) whose mask
       bit is set.
   * - Fully connected
     - Over every group, ``IN_CH`` minus the live elements, or ``IN_CH`` - 1
       for a group in which every element is dead.

Dead inputs of a streaming pass
-------------------------------

A streaming convolution reads one slot per kernel column, and a slot packs
the segment lines of many channels into each word, so word flags would seldom
show a dead channel. Its mask comes from the bitmap words instead (see
`Slot layout`_). Kernel column *kx* is live when ``tap_live`` shows that its
step belongs to the current stream. A column that is not live is masked in
every lane and is left out. Input channel *c* (for DWCONV, filter *c*) is
dead for the pass when bit *c* is set in the bitmap of every live column's
step. Every pass of the layer (one per output segment) has the same mask.

The newest step, which kernel column KW - 1 reads, was written in the same
hop just before the layer runs. Its bits come straight from their writer:
from tv_post, which keeps the bits of the last step it wrote, and from the
copy for layer 0 (bit 0, the whole frame zero). The bitmap words of the
older live columns are read from the ring, at most KW - 1 reads. When the
layer's ring has ``RING_BITMAP`` at 0, or skipping is off, every bit is 0.

The bits are the same as the words would give, so the mask depends only on
the data. It is final once the layer's barrier has opened (the producer, or
the copy for layer 0, has finished). The layer's first pass is decoded
before that. A weight goes on early only when an older live column already
shows its channel live, and every other weight waits for the final mask, so
no weight is dropped or kept on bits that are not final. Its cost shows in
the cost figure of `Performance figures`_.

Examples
--------

The examples use the reference network at model position 0, so in_base is
0. Its input has level (1, 1), so R = 20, P = 32 and Wsp = 10. After the
stride-2 first layer every plane is one 20 x 32 sub-plane of ten words,
in_plane_words is 10, and each word holds two rows.

*A pointwise tile with three dead input channels.* Layer 2, the first
pointwise layer, reads buffer 0. In tile 4 the only tap has B_rel = 256, so
S = {4}, which holds rows 8 and 9 of each channel. Suppose channels 3, 17
and 40 of layer 1's output are zero in rows 8 and 9. The flags of words 34,
174 and 404 of buffer 0 are set and the mask has bits 3, 17 and 40. Every
nonzero weight of input channels 3, 17 and 40 is dropped from the 64
filters, about 96 weights and 147 terms at 50% sparsity, and the pass's
dropped count is their exact number. A filter whose first nonzero weight
sits at input channel 3 gets ``first`` on its next live weight. Every tile
has its own mask, so channel 3 is live in tile 5 unless rows 10 and 11 are
zero as well.

*A depthwise layer with a dead filter.* Layer 1, the first depthwise layer
(3 x 3, pad 1, stride 1), reads buffer 1. Its taps shift by -1, 0 and 1 row
(32 bytes) and column, so B_rel runs from 64 *j* - 33 to 64 *j* + 33. The
word set is {0, 1} for tile 0, {*j* - 1, *j*, *j* + 1} for tiles 1 to 8 and
{8, 9} for tile 9. When channel 5 of layer 0's output is zero everywhere,
bit 5 is set in all ten passes. Every weight of filter 5 is dropped in
every pass, and filter 5 becomes an empty filter, counted on the first term
of filter 6 (or on the end-of-pass token when filters 6 to 63 have no live
term). tv_post writes bias-only tiles for channel 5, which is what the full
computation gives from a zero input. With four nonzero weights in filter 5
the layer drops 40 weights. A channel 9 that is zero only in rows 0 to 5
(words 0 to 2) is dead in tiles 0 and 1 and live in tile 2, whose set {1,
2, 3} includes rows 6 and 7.

*A stride-2 layer on a level-(1, 1) plane.* Layer 0 is a 3 x 3 convolution
with pad 1 and stride 2 on both axes, from the one-channel feature map in
buffer 0.
Its input plane is four sub-planes of ten words (in_plane_words = 40), and
output tile *t* is word *j* = *t* of the only output sub-plane. On each
axis the tap offsets -1, 0 and 1 give input phases 1, 0 and 1 and shifts
-1, 0 and 0. Tile 0 gets the following words.

.. list-table:: Word set of tile 0 of the reference network's first layer
   :header-rows: 1

   * - Tap (*ky*, *kx*)
     - sp_in
     - B_rel
     - Words
   * - (0, 0)
     - 3
     - 1887
     - 29, 30
   * - (0, 1)
     - 2
     - 1248
     - 19, 20
   * - (0, 2)
     - 3
     - 1888
     - 29, 30
   * - (1, 0)
     - 1
     - 639
     - 9, 10
   * - (1, 1)
     - 0
     - 0
     - 0
   * - (1, 2)
     - 1
     - 640
     - 10
   * - (2, 0)
     - 3
     - 1919
     - 29, 30
   * - (2, 1)
     - 2
     - 1280
     - 20
   * - (2, 2)
     - 3
     - 1920
     - 30

So S = {0, 9, 10, 19, 20, 29, 30}, and in general S = {*j*, *j* + 9, *j* +
10, *j* + 19, *j* + 20, *j* + 29, *j* + 30}, for example {3, 12, 13, 22,
23, 32, 33} for tile 3. Words 9, 19 and 29 are the last words of sub-planes
0, 1 and 2 (bands 36 to 39), and in tile 0 only lanes masked as padding
read them. The rule does not look at lane masks, so these words count
because they lie inside the channel's plane, and tile 0 is dead only when
they are zero too. The layer has a single input channel, so
a dead mask drops every weight of the pass. The pass is then a lone
end-of-pass token with an empty count of 64, and the tile is bias-only in
all 64 channels.

*A streaming depthwise layer with two live taps.* Layer 1 of the reference
streaming network is a 3 x 3 depthwise layer on 64 channels whose input ring
has R = 3 and Ws = 21 (20 words of step and the bitmap word at slot word
20). Layer 0 has time stride 2, so in hop 2 of a stream the ring holds
step 0 and receives step 1. Output step 1 reads steps -1, 0 and 1, so kernel
column 0 (step -1, before the start) is not live and columns 1 and 2 are.
Column 2 reads the newest step, and its bits come from tv_post as layer 0
finishes. Column 1 costs one read
of word 20 of its slot. If bit 5 is set in both, channel 5 is dead in
every pass of the layer, every weight of filter 5 is dropped and its output
lines are bias-only. A channel that is zero in the newest step only stays
live, because column 1 still reads nonzero data from it.

*A fully connected layer with every input zero.* Layer 12, the FC layer
from 64 inputs to 12 classes, reads the ``GAPOOL`` vector in word 0 of
buffer 0. When every input is zero, one read of word 0 returns 64 zero bits
and every element is dead. The only group (``OUT_CH`` = 12) fetches and
sends element 0 alone, one or two terms with ``first`` and ``last``, and
the logits are the requantized biases, as without skipping. The dropped
count is 63, and the pass takes one or two column cycles instead of 64 to
128. The FC of the reference streaming network works the same way on the
newest ``TPOOL`` step. In hop 0 of a stream ``TPOOL`` averages one step
with 31 zero steps, so that vector can be all zero. With only elements
0 and 63 dead, ``first`` goes on element 1, ``last`` on the final term of
element 62, and the dropped count is 2.

INT8 dense mode and GRU layers
==============================

A GRU layer lets a streaming model carry context in a small recurrent state
instead of a deep stack of convolutions. Recurrent weights lose too much at
4 bits and are rarely sparse, so a GRU's weights are dense INT8, and tv_post
applies its sigmoid and tanh from fixed tables. The same INT8 dense mode
serves fully connected layers, in full-recompute and in streaming models.

INT8 dense weights
------------------

A fully connected or GRU layer with ``W8`` set has INT8 dense weights. For
each output group *g* (outputs 64 *g* to 64 *g* + 63) and each input element
*i*, the dense area holds one block of the group's weights as bytes, byte
*l* being the weight of output 64 *g* + *l*. A block is one slot word (E =
32 bytes) when the group has at most 32 outputs and two slot words (E = 64)
otherwise. Bytes of outputs past ``OUT_CH`` are 0, and every INT8 value,
-128 included, is a legal weight.

A fully connected layer keeps its blocks in the order group, element. With
G = ceil(``OUT_CH`` / 64) groups, block (*g*, *i*) starts at ``W_OFFSET`` +
64 ``IN_CH`` *g* + E_g *i*, because every group before the last has 64
outputs. The area takes 64 ``IN_CH`` (G - 1) + E_(G-1) ``IN_CH`` bytes. An
FC from 64 inputs to 12 classes therefore takes 2,048 bytes, and one from
48 inputs to 130 outputs takes 48 x (64 + 64 + 32) = 7,680 bytes.

A GRU has one group (H is at most 64), and its blocks follow in the order
pass, element, as `GRU passes`_ gives them: the I + H elements of R, the I +
H elements of Z, the H elements of NH and the I elements of NX. Block *k* of
that order starts at ``W_OFFSET`` + E *k*, and the area takes 3 (I + H) E
bytes, 24,576 for I = H = 64.

Every weight is sent as its canonical-signed-digit form, the non-adjacent
form w = sum of d_k 2^k with every d_k in {-1, 0, +1} and no two adjacent
nonzero digits. The INT4 table of `Canonical-signed-digit terms`_ is the same
form. Every INT8 value has its digits in bits 0 to 7 (127 = 2^7 - 2^0, -128
= -2^7), and each bit pair (2 *k*, 2 *k* + 1) holds at most one digit. An
element is therefore sent as exactly four term cycles, pair 0 first. In cycle
*k* every lane gets the digit of its own weight in pair *k*: ``lane_nz``
when it has one, ``lane_neg`` for -1, and a ``lane_shift`` of 2 *k* or 2 *k*
+ 1. Each lane adds its digit times the broadcast input byte. The lane shift
field is 3 bits wide in both dense modes. For example, lane weights 9, -128
and 107 give the following digits.

.. list-table::
   :header-rows: 1

   * - Weight
     - Cycle 0
     - Cycle 1
     - Cycle 2
     - Cycle 3
   * - 9 = 2^3 + 2^0
     - +, shift 0
     - +, shift 3
     - none
     - none
   * - -128 = -2^7
     - none
     - none
     - none
     - -, shift 7
   * - 107 = 2^7 - 2^4 - 2^2 - 2^0
     - -, shift 0
     - -, shift 2
     - -, shift 4
     - +, shift 7

``first`` goes on cycle 0 of a group's lowest live element and ``last`` on
cycle 3 of its highest, and ``oc`` is the group. Skipping works as in the
INT4 dense mode (see `Masks of fully connected layers`_): a dead element's
blocks are not fetched and cost no cycle, and a group whose elements are
all dead runs element 0, which costs four cycles. The dropped count of a
group is its elements less its live ones, or its elements less 1 when none
is live.

GRU layers
----------

A GRU layer (``KIND`` 7) with I inputs (``IN_CH``, 1 to 256) and H hidden
units (``OUT_CH``, 1 to 64) computes, for each input step x with the
previous state h,

.. code-block:: text

   r  = sigmoid(W_r [x; h] + b_r)
   z  = sigmoid(W_z [x; h] + b_z)
   n  = tanh(W_nx x + b_nx + r * (W_nh h + b_nh))
   h' = n + z * (h - n)

which is the ONNX GRU with ``linear_before_reset`` = 1 and the PyTorch GRU.
b_r and b_z are the sums of the input and recurrent biases of those gates.
The input x is the newest step of the layer's input ring, I bytes in the
vector layout, at the scale of the layer that wrote it. The state h and the
output h' are INT8 with 7 fraction bits (code / 128). h' is the layer's
output step and the state of its next step.

A GRU runs only in streaming models, by the rule of `Which layers run <run rule_>`_, so
it takes one step each time its input ring receives one. Its state is the
previous slot of its output ring, which is the input ring of the next layer,
and it writes h' into the new slot of that ring. The ring therefore carries
the state from one step to the next like any ring history, and the GRU
needs no storage of its own. The output ring has R of at least 2 and lies
in the same buffer as the GRU's input ring, so the GRU reads the buffer it
writes but never a word that it writes in the same hop.

While the output ring holds no step of the current stream (in the first
step after a stream start), the previous slot lies before the start and h
reads as zero, as every pre-start step does. A stream restart (see `Stream
state and restart`_) therefore starts the GRU from h = 0.

GRU passes
----------

The engine runs a GRU step as five passes in a fixed order. Each pass fills
one bank, lane *u* holding unit *u*, and lanes from H up are masked.

.. list-table::
   :header-rows: 1
   :widths: 12 48 40

   * - Pass
     - Terms
     - Bank, lane *u*
   * - state
     - one synthetic +1 term that reads word 0 of the previous slot of the
       output ring, lanes as units (all lanes masked before the start)
     - h_u
   * - R
     - elements x_0 to x_(I-1), then h_0 to h_(H-1), four cycles each
     - (W_r [x; h])_u
   * - Z
     - as R
     - (W_z [x; h])_u
   * - NH
     - elements h_0 to h_(H-1)
     - (W_nh h)_u
   * - NX
     - elements x_0 to x_(I-1)
     - (W_nx x)_u

An element reads its input byte as a fully connected input does (x_i is byte
*i* & 63 of word *i* >> 6 of the newest input step, h_u is byte *u* of word
0 of the previous output slot) and broadcasts it to every lane. Before the
start every h element reads zero.

Each unit has four parameter records, one in each of four blocks of H
records: the record of pass *k* (0 R, 1 Z, 2 NH, 3 NX) and unit *u* lies at
``P_OFFSET`` + 8 (*k* H + *u*). Each gate pass's bank is requantized with
its pass's record and the ``GATE`` clamp (see `Requantization <requantization rule_>`_), which
gives the 12-bit gate values g_r, g_z, b (from NH) and a (from NX) with 8
fraction bits. The packer puts b_r, b_z, b_nh and b_nx into the ``BIAS``
fields. The state bank skips the requantizer, because its lanes already
hold the INT8 state.

Gate arithmetic
---------------

A table index is a gate value rounded to a step of 1/64:

.. code-block:: text

   tidx(v)    = (v + 2) >> 2                       -512 to 512
   sigmoid(i) = TS[min(i, 511)]         i >= 0
              = 256 - TS[min(-i, 511)]  i < 0
   tanh(i)    = TT[min(i, 511)]         i >= 0
              = -TT[min(-i, 511)]       i < 0

   TS[k] = min(255, floor(256 sigmoid(k / 64) + 1/2))   k = 0 to 511
   TT[k] = min(127, floor(128 tanh(k / 64) + 1/2))

Shifts are arithmetic. Each table is a 512-entry constant ROM over the
non-negative inputs. TS runs from 128 to 255 (255 from *k* = 329 on), and TT
from 0 to 127 (127 from *k* = 165 on). For each unit the gate stage then
forms

.. code-block:: text

   r  = sigmoid(tidx(g_r))                          1 to 255, r / 256
   z  = sigmoid(tidx(g_z))                          1 to 255, z / 256
   s  = 256 a + r b                                 exact, 21 bits signed
   n  = tanh((s + 512) >> 10)                       -127 to 127, n / 128
   h' = n + ((z (h - n) + 128) >> 8)                -127 to 127

s holds a + r b / 256 with 16 fraction bits and is rounded once, to the
table step. h' lies between n and h, so it stays within -127 to 127. For
example, with g_r = 256 (1.0), g_z = -512 (-2.0), b = 384, a = -100 and h
= 50, the stage gives r = 187, z = 31, s = 46,208, a table index of 45, n
= 78 and h' = 75. The float computation gives 74.52.

The gate stage takes at least four units per cycle, so a bank passes it in
at most 16 cycles. It packs h' into one vector word, byte *u* = h'_u for
*u* below H and 0 above, and writes it to word 0 of the new slot of the
output ring. A GRU step writes exactly that one word.

Skipping in GRU layers
----------------------

The gate passes skip like INT8 fully connected passes. x_i is dead when
byte *i* of the input step is 0, and h_u is dead when byte *u* of the
previous output slot is 0 or when that slot lies before the start, so in
the first step after a start every h element is dead. tv_loop reads the
zero bits of the x words and of the h word once per GRU step. An element
dead for one pass is dead for every pass that reads it. A gate pass whose
elements are all dead runs its first element (x_0, or h_0 for NH), whose
input is zero or dead, and costs four cycles. The dropped count of a gate
pass is its elements less its live ones, or its elements less 1 when none
is live. The state pass never skips and drops nothing.

GRU layer rules
---------------

A GRU layer must also meet the following rules, and a violation raises
``MODEL_BAD``.

* The model streams (``STREAM`` = 1).
* ``W8`` and ``CLAMP`` = 3 (``GATE``) are set.
* H (``OUT_CH``) is 1 to 64, and I (``IN_CH``) is 1 to 256.
* The kernel is 1 x 1 with no stride and no padding.
* The input is a vector step, so the GRU is not layer 0.
* The GRU is not the last layer.
* Its output ring, the input ring of the next layer, has R of at least 2
  and lies in the buffer of the GRU's own input ring. These fields belong
  to the next layer's descriptor, so this rule is checked with that layer,
  like the buffer rule of `Streaming layer rules`_, and the model then runs
  no layer.
* ``W_OFFSET`` is a multiple of 32 and ``W_BYTES`` is at least 3 (I + H) E.
  The dense area and the 4 H parameter records lie inside the image, before
  the trailer.

Reference GRU network
---------------------

The reference GRU network is layer 0 of the reference streaming network (the
causal 3 x 3 convolution with ``SY2`` and ``SX2`` to 64 channels, INT4), a
``GAPOOL`` to a 64-element vector step, a GRU with I = H = 64, and an INT8
fully connected layer from 64 inputs to 12 classes. Its image takes about 30
KB, 24,576 bytes of it GRU weights. Its rings take 9 words in buffer 0 and
21 in buffer 1, so it can be bound beside the reference full model or
beside a second copy of itself. Layer 0 has time stride 2, so the
``GAPOOL`` and the GRU run in even hops, and the FC runs in every hop on the
newest state. ``WARMUP`` is 2.

INT8 and GRU performance figures
--------------------------------

Each cycle of an INT8 dense element counts as one term, so an element gives
four terms per group, and the state pass gives one. Live terms count the
live elements, and an all-dead group or gate pass keeps the four terms of
its first element. The cycles of a GRU layer run from its first retired
term to the write of its h' word.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Target
   * - GRU layer of the reference GRU network, first term to h' write
     - at most 1.10 x 4 x its elements + 100 cycles (1,790)
   * - Column busy in that layer, first term to last
     - at least 92%
   * - INT8 fully connected layer, first term to last write
     - at most 4 x elements x groups + 60 cycles
   * - Reference GRU network at 50% sparsity, a hop that runs every layer,
       frame-ready to decision
     - at most 3,200 cycles
   * - One GRU step of the C reference model against float64 with the same
       INT8 inputs and dequantized weights
     - at least 99% of h' values within 2 LSB (2/128)
   * - Top class against onnxruntime (the float network with the ONNX GRU,
       ``initial_h`` = 0) after warm-up
     - at least 97% of decisions over at least 200 hops
   * - Reference full model beside the reference GRU network, and two
       reference GRU networks
     - within 450,000 cycles of frame ready, PCM never stalled
   * - Layer outputs, logits and events with skipping on and off
     - identical

Detection
=========

For each model, tv_det takes the ``N_CLASSES`` INT8 logits of the last layer
(one logit LSB is 1/8 nat), forms 8-bit posteriors with a fixed-point softmax,
averages each class over the last N hops (N = ``DET_CFG`` field + 1), and then
applies each class's hysteresis and refractory count, in class order:

1. If ``refr`` > 0, it is decremented. The class may turn off (score below
   ``OFF``) but does not turn on in this decision.
2. Otherwise, a class that is off turns on when the score is at least ``ON``.
   That pushes an event and sets ``refr`` to ``REFRACTORY``.
3. Otherwise, a class that is on turns off when the score is below ``OFF``.

After an event at hop h with ``REFRACTORY`` = R, the class can therefore turn on
again at hop h + R + 1 at the earliest. For example, with ``ON`` = 180, ``OFF``
= 120 and R = 20, an event at hop 100, a score of 100 at hop 106 and 200 from
hop 112 on give the next event at hop 121.

The exact softmax, reciprocal and smoothing arithmetic is given in
`Detection (tv_det)`_.

Where requests meet
===================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - A bind falls due at the hop in which a load into its slot completes.
     - Cannot happen. A load into a slot with a pending bind is rejected, and
       a bind to a slot that is not valid is rejected when it executes.
   * - A load into a bound, pending or running slot.
     - Rejected with ``LOAD_BUSY`` before any bus traffic.
   * - A descriptor push into a full queue.
     - ``pslverr``, nothing stored.
   * - An event arrives in the cycle of a pop.
     - The pop takes effect first, then the event is stored.
   * - A threshold descriptor while tv_det decides.
     - The descriptor waits for the decision to finish.
   * - A frame-ready during an overrun.
     - Counted and reported, no bind applied, no inference.
   * - A bind completes in the cycle of a frame-ready, or fewer than five
       cycles before it.
     - The bind waits for the next frame-ready, because its header has not
       been read. An unbind waits only when it completes in the cycle of the
       frame-ready.
   * - Software clears an ``IRQ_STATUS`` or ``ERR_STATUS`` bit in the cycle in
       which hardware sets it.
     - The bit stays set.
   * - An APB access in the first cycle after reset.
     - Completes normally with reset values.
   * - A stream error in layer L while tv_post still drains layer L-1.
     - Layer L-1 and layer L both finish. Layer L+1 is never started.
   * - A stream error in a layer of model 0 while model 1 waits.
     - Model 1 starts after the failing layer's last write, as it would after
       model 0's last layer.
   * - Binds for both positions fall due at one frame.
     - Model 0's bind is checked against model 1's current binding, then
       model 1's against model 0's result. Either can be refused alone.
   * - A bind that does not fit beside the other position's binding.
     - Dropped with ``BIND_INVALID``. The model keeps its old binding and its
       stream goes on.
   * - An overrun during a hop in which a streaming model runs.
     - The running hop finishes normally, its decisions included. Every
       bound streaming model restarts at the next hop, which clears its
       detector state before that hop's decision.
   * - ``MODEL_BAD`` or ``STREAM_BAD`` of a streaming model.
     - No decision in this hop. The stream restarts at the next hop.
   * - A restart falls due while the model's decision of the running hop is
       still in progress.
     - The decision finishes first. The clear takes effect at the next hop
       start.
   * - A streaming hop during warm-up.
     - Every layer that is due runs and the logits reach the detector, which
       takes them and makes no decision.
   * - A write of ``CTRL.ZERO_SKIP`` while a hop runs.
     - The running hop keeps the value it started with. The new value
       applies from the next hop.
   * - A write of ``CTRL`` in the cycle of the frame-ready that starts a
       hop.
     - The order is free. The hop runs with the old or the new
       ``ZERO_SKIP``, and its results are the same with both.
   * - A GRU reads its state and writes its new step in one buffer.
     - The state is the previous slot of the output ring and h' goes to the
       new slot. R is at least 2, so the two never share a word, and the
       read comes first.
   * - A bind, an overrun, ``MODEL_BAD``, ``STREAM_BAD`` or a reset while a
       streaming model with a GRU runs.
     - The stream restarts as for any streaming model, and the first GRU
       step after the restart reads h = 0.

Performance figures
===================

The figures below are measured by the top-level tests and are the ones the
targets refer to.

* Terms of a model: the sum over convolution layers of tiles x the CSD terms of
  its nonzero weights, plus one term per tap per channel per tile of an average
  pooling layer, one per word per channel of a global pooling layer, one or
  two per input per group of a fully connected layer, four per input element
  per group of an INT8 dense pass, and one for the state pass of a GRU.
* Column-busy figure of a layer: the cycles in which the column retires a term
  of that layer, divided by the cycles from its first retired term to its last.
* Frame-ready-to-decision window: from the frame-ready that starts a hop to the
  last detection decision of that hop (``PERF_HOP_CYCLES``).
* Minimum PCM sample spacing: see `PCM ingress and window`_.
* Live terms of a hop: the terms of the hop less the terms of every weight
  whose input is dead. In a full-mode convolution pass and in an FC pass the
  input is dead where the pass's mask with skipping on says so (see
  `Activation zero-skipping`_), and an FC group with no live element keeps the
  terms of element 0. In a streaming convolution pass, for this figure, input
  channel *c* (for DWCONV, filter *c*) is dead when every segment line of
  channel *c* is zero in each step that a live kernel column of the pass
  reads, which is the mask of `Dead inputs of a streaming pass`_ when the
  input ring carries bitmaps. With skipping on, the live terms are exactly
  the terms that the column retires, except in a streaming convolution whose
  input ring has no bitmap words, where the column retires every term.
* Decode cycles of a hop: the sum over the sparse convolution passes of the
  hop of the cycles that the two-step rule gives. The steps of a pass are
  those of the weight decoder (an optional escape, one main entry and an
  optional end-of-filter), from the first entry to the step that ends the
  pass or fails. They are grouped in order from the first: a step starts a
  pair with the step after it unless it holds an end-of-filter entry, it is
  the pass's last step, or it needs a byte past the stream's end, in which
  cases it goes alone. Each pair and each lone step is one cycle. A pass that
  is not decoded, because skipping is on, its mask marks every input channel
  dead and it is not its layer's first pass, has no decode cycle. Dense
  passes, pooling and the cycles between passes are not counted.
* Dropped weights of a hop: the sum of the dropped counts of its passes
  (see `Dropped count`_), which ``PERF_DROPPED`` shows.
* Column busy on live terms of a layer: the layer's live terms divided by the
  cycles from its first retired term to its last. Where the column retires
  exactly the live terms, this equals the column-busy figure.
* Cost of skipping: for a hop with no dead input, ``PERF_HOP_CYCLES`` with
  ``CTRL.ZERO_SKIP`` at 1 less ``PERF_HOP_CYCLES`` of the same hop with it at
  0, with the same images, bindings and input. A hop has no dead input when
  its live terms equal its terms, and then ``PERF_DROPPED`` is 0.

Zero-skipping targets
---------------------

The dead-channel networks are the reference network and the reference
streaming network at 50% sparsity in which 25% or 50% of the output channels
of each hidden layer are dead. A dead channel is 0 at every output pixel in
every hop, and the hidden layers are the convolution layers, from layer 0 to
the last pointwise layer.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Target
   * - Layer outputs, logits and events of every network of the tests
     - identical with skipping on and off
   * - ``PERF_DROPPED`` in every hop
     - equal to the dropped count of the C reference model
   * - Every other performance target of the block, column busy at 30%,
       50% and 80% sparsity included, counted on the terms that the column
       retires
     - met with skipping on
   * - Cost of skipping in a hop that runs a convolution
     - at most 2% of the hop's cycles with skipping off
   * - Cost of skipping in a hop of copy and FC only
     - at most 16 cycles
   * - Dead-channel networks at 25% and 50%, frame-ready to decision
     - at most 1.15 x max(live terms, decode cycles)
   * - Dead-channel networks at 25%, column busy on live terms in standard
       and pointwise convolution layers
     - at least 92%

For example, the reference network places 11,968 nonzero weights per tile
at 50% sparsity (288 in layer 0, 288 in each depthwise and 2,048 in each
pointwise layer), 119,680 in a hop. Paired, they take a little more than
half as many decode cycles, because a step that holds an end-of-filter goes
alone, and wholly dead passes take none. The C reference model gives the
live terms and the decode cycles of every hop.

RAM wrappers
============

Every RAM in the block is an instance of one of two wrappers, ``tv_ram_sp``
(one port) and ``tv_ram_1r1w`` (one read port and one write port). Both are
synchronous on ``clk`` and have no reset. Their contents survive ``rst_n`` and
are unknown after power-up, so a unit either reads only words it has written
or keeps a valid flag of its own. A synthesis build with
``TV_ASAP7_MACROS`` maps every wrapper over 4,096 bits onto the PDK's fakeram
macros (one port) or fakeregfile macros (one read, one write), and smaller
ones onto flops. The simulation build always uses the flop array.

.. list-table::
   :header-rows: 1
   :widths: 18 10 10 62

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``en``, ``we``
     - in
     - 1 each
     - ``tv_ram_sp``. A cycle with ``en`` high is a write when ``we`` is
       high and a read when it is low.
   * - ``addr``, ``wdata``
     - in
     - ``ADDR_W``, ``WIDTH``
     - ``tv_ram_sp`` word address and write data. A write replaces the whole
       word, since there is no write mask.
   * - ``rdata``
     - out
     - ``WIDTH``
     - ``tv_ram_sp`` read data.
   * - ``rd_en``, ``rd_addr``
     - in
     - 1, ``ADDR_W``
     - ``tv_ram_1r1w`` read.
   * - ``rd_data``
     - out
     - ``WIDTH``
     - ``tv_ram_1r1w`` read data.
   * - ``wr_en``, ``wr_addr``, ``wr_data``
     - in
     - 1, ``ADDR_W``, ``WIDTH``
     - ``tv_ram_1r1w`` whole-word write.

Read data is valid in the cycle after the read and in no other cycle. Once
that cycle is over, the output is undefined. A later enabled cycle can put the
written word or a corrupt word on it, as the macros do, and nothing is
promised while the RAM is not enabled. A unit that needs the word for longer
must register it in the cycle after the read, whatever the RAM does in that
cycle. For example, tv_dma reads a slot word for the engine in cycle n and
registers it at the end of cycle n + 1, even when a load writes the same slot
in cycle n + 1.

A read and a write of the same address of ``tv_ram_1r1w`` in one cycle return
the old word. Anything the address or data inputs do in a cycle in which the
RAM is not enabled has no effect.

Unit behaviour
==============

The sections that follow give each unit's own rules and timing as far as the
reference model and the tests need them. The front end comes first, then
control, then the engine in the order a term flows through it.

.. include:: spec/pcm.rst
.. include:: spec/fft.rst
.. include:: spec/mel.rst
.. include:: spec/reg.rst
.. include:: spec/dma.rst
.. include:: spec/sched.rst
.. include:: spec/loop.rst
.. include:: spec/wdec.rst
.. include:: spec/act.rst
.. include:: spec/col.rst
.. include:: spec/post.rst
.. include:: spec/det.rst
