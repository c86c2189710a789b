Drain (tv_post)
===============

tv_post turns finished accumulator banks into INT8 output words. It copies a
bank from tv_col into one of two staging entries in one cycle, which frees the
bank at once. A dispatcher then works through the staging entries in order and
issues jobs to a 32-lane requantizer, one job per cycle. The results are packed
into whole 64-byte words and written to buffer ``!in_buf`` of the layer, from
the word ``sched_lcfg_out_base`` on. In full mode that base is the model's
plane base (0 unless the other model position streams), and in a streaming
model it is the first word of the output slot.

Order of work
-------------

Within a tile pass every output channel is produced exactly once, in channel
order. A bank with tag (``oc``, ``empty``) first produces bias-only results for
channels ``oc - empty`` to ``oc - 1``, then channel ``oc`` from the bank. An
end-of-pass token with ``empty = e`` produces bias-only results for the last
``e`` channels and closes the pass. A bias-only result is the requantization of
an accumulator of 0 with the channel's own record, so a fully pruned filter
gives a plane filled with its requantized bias.

Because of this order, tv_post counts channels and tiles itself and does not
need the tags. The bound checker asserts that ``oc`` and ``tile`` of every bank
agree with the counts.

.. list-table:: Jobs per unit of work
   :header-rows: 1

   * - Layer kind
     - Unit
     - Jobs
   * - Plane (CONV, DWCONV, PWCONV, AVGPOOL)
     - tile-channel from a bank, or the first bias-only tile-channel of its
       channel in the layer
     - 2 (lanes 0 to 31, then 32 to 63), or 1 for a streaming line of at
       most 32 bytes
   * - Plane
     - later bias-only tile-channel of a channel
     - 1 (drain from the bias byte store)
   * - GAPOOL
     - channel
     - 1, from the sum queue
   * - FC
     - group of 64 outputs
     - one per four outputs of the group, or one per output in the last
       layer of a model
   * - TPOOL
     - group of 64 channels
     - 16 (four lanes each), or 64 (one lane each) in the last layer
   * - GRU
     - state bank
     - 1 (load of the gate stage, no requantizer job)
   * - GRU
     - gate bank (R, Z, NH or NX) of H units
     - ceil(H / 4) (four units each)
   * - any
     - end of pass
     - 1 (marker)
   * - streaming plane layer with ``sched_lcfg_out_bitmap``
     - end of the last pass
     - 1 (bitmap word), or 2 (flush, then bitmap word) when the step's last
       line ran into a new word

A plane layer therefore takes one tile-channel from a bank every two cycles.
The copy into staging overlaps the previous entry's jobs, so two banks and two
staging entries keep a stream of two-term filters going without a column
stall. Bias-only tile-channels cost the same two cycles the first time their
channel comes up in a layer and one cycle after that (see `Bias byte
store`_). A job waits only for its entry (or, for GAPOOL, its lane sum)
and its parameter record.

For example, a depthwise layer with 64 channels and ten tiles in which every
odd channel is dead takes 32 x 2 + 32 x 2 + 1 = 129 issue cycles in tile 0 and
32 x 2 + 32 x 1 + 1 = 97 in each later tile. Without the store every tile
would take 129.

For GAPOOL a bank leaves its staging entry for the lane-sum tree
(``tv_post_pool``) in the cycle it reaches the head, which frees the entry at
once. The tree sums the 64 lanes in two registered stages of four-input adds
and a final four-input add, which writes into a queue of four sums. The job
of a pooled channel issues from the head of that queue, three cycles after
its bank reached the head of staging at the earliest. A bank enters only
while the tree and the queue together hold fewer than four sums, so a sum
always finds room. The sum fits in 24 bits for every legal layer. Bias-only
channels and the marker of a GAPOOL layer wait at the head of staging until
every sum ahead of them has issued, so the jobs stay in channel order.
Pooled channels of one term each therefore leave the column one per cycle.
The layer's records are then needed one per cycle (see `Parameter
records`_).

For FC and TPOOL each lane of a group is its own output channel with its
own record. A TPOOL bank with tag ``oc = g`` holds channel ``64 g + l`` in
lane ``l``. Outside the last layer of a model, a job takes four lanes
through the requantizer's unit lanes with four records from the gate window
(see `Records of a GRU`_). Like a GRU gate job, it waits one cycle in the
job register of ``tv_post_gate_job`` while the unit lanes load their
biases, and only the next four-lane job may issue in that cycle. A group of
64 lanes is then 16 jobs, and a lane without a record (past ``OUT_CH``) is
written as 0. A full group takes 16 issue cycles, so its
``post_layer_done`` comes 24 cycles after the last term (2 to reach the
head, 16 jobs, the marker's wait behind the last job and its 5 cycles of
latency). When the layer's records do not start on a slot word, every
fourth job waits a cycle for the next slot word (see `Parameter records`_),
which makes it 29.

The last layer of a model drains one lane per job, because tv_det takes one
logit per cycle. Its last group stops at its last output, so an FC with 12
outputs takes 12 jobs per bank. Its first job issues two cycles after the
last term (column queue and staging), the last job 11 cycles later, and the
word is written five cycles after that, 18 cycles after the last term in
all.

Requantization
--------------

Each job carries up to 32 accumulators and one parameter record (``BIAS``,
``MULT``, ``SHIFT``) of channel ``c``:

.. code-block:: text

   v = acc + BIAS                                  25-bit signed
   p = v * MULT                                    57-bit signed, exact
   r = SHIFT == 0 ? p : (p + 2^(SHIFT-1)) >>> SHIFT
   out = clamp(r)                                  INT8

.. list-table:: Clamp
   :header-rows: 1

   * - CLAMP
     - Range
   * - 0 (none)
     - -128 to 127
   * - 1 (ReLU)
     - 0 to 127
   * - 2 (ReLU6)
     - 0 to RELU6_MAX
   * - 3 (GATE)
     - -2048 to 2047, a 12-bit gate value with 8 fraction bits

The product is formed from four byte-wide partial products of ``MULT`` over
three pipeline stages, and the rounding constant is added in the last of them.
Because ``|p| < 2^56``, every ``SHIFT`` from 57 to 63 gives ``r = 0`` (for
example ``SHIFT = 63`` with any record), and the datapath uses 58 bits. The
clamp for ReLU6 compares ``r`` with ``RELU6_MAX`` as an unsigned byte, so a
``RELU6_MAX`` above 127 (outside the descriptor's range) would produce codes
that read as negative INT8.

A job issued in cycle ``n`` is written in cycle ``n + 5``, except for a unit
job, which waits a cycle first, and in a streaming plane layer (see
`Streaming layers`_).

The first four lanes of the requantizer load their bias, multiplier and
shift from inputs of their own, with their own rounding constant. Normally
these inputs carry the shared record, so the lanes behave like the others.
A unit job (a GRU gate job, or a four-lane job of an FC or TPOOL group)
gives each of them the record of a different unit. For a gate job they also
deliver the result under the ``GATE`` clamp as 12 bits, which only the gate
stage reads.

Bias byte store
---------------

A bias-only result is the requantization of a zero accumulator with the
channel's own record, so all of its lanes hold the same byte and that byte is
the same in every tile of the layer. We keep it. tv_post holds one byte per
output channel (256 bytes in flops) and a known bit for each. The known bits
are cleared by reset and when the marker of a layer's last pass issues, so
every layer starts with an empty store.

The first bias-only tile-channel of channel ``c`` in a layer takes its normal
jobs through the requantizer, and known bit ``c`` is set when its first
job issues. When that job leaves the requantizer, byte 0 of its result is
written into the store. Every later bias-only tile-channel of ``c`` in the
layer is a single drain job. It pops the channel's record like any other
tile-channel, so the record stream stays in channel order, and it passes
through the requantizer pipeline in one issue cycle without using the
result. At the output the stored byte is repeated over the 64 lanes and the
tile's keep mask is applied, exactly as for a word from the requantizer, so a
sub-plane's tail bytes and the bytes of a streaming line past R0 stay 0. The
written word or line is therefore identical to the one the requantizer would
have produced.

Jobs leave the pipeline in issue order, so a byte is always in the store
before the first drain that reads it, even when the layer has a single
channel. A drain is written in the cycle its own job slot reaches the
writeback, so it never competes with another write and it keeps the
latencies of a normal tile-channel (written in ``n + 5``, a streaming line
in ``n + 6``).

Output words
------------

.. list-table::
   :header-rows: 1

   * - Layer kind
     - Word written
     - Contents
   * - Plane
     - ``base + c * out_plane_words + t`` for tile ``t``
     - lane ``j`` = output pixel ``j`` of the tile
   * - Streaming plane
     - ``base`` to ``base + ceil(passes * OUT_CH * R0 / 64) - 1``
     - lines packed back to back, tail bytes 0
   * - GAPOOL
     - ``base + (c >> 6)``
     - byte ``c & 63`` = channel ``c``, unused bytes 0
   * - FC, TPOOL
     - ``base + g`` for group ``g``
     - byte ``l`` = output ``64 g + l``, bytes past ``OUT_CH`` 0
   * - GRU
     - ``base`` in ``in_buf``
     - byte ``u`` = h'_u, bytes from H up 0

Plane words are written in tile-major, channel order, and the address is kept
as a running sum, so no multiplier is needed. The last word of every
sub-plane keeps only its used bytes (R x P minus 64 (Wsp - 1) of them) and
writes the rest as 0. Those lanes read zero input, but requantization would
otherwise give them the channel's bias. A counter of the word within the
sub-plane follows the tiles, so no modulo is needed. A GAPOOL word is written once
its 64th channel or the layer's last channel is done. An FC word is written
with its 64th lane or the layer's last output, whichever comes first, and
its keep count is the number of lanes up to that one, so the bytes past
``OUT_CH`` are written as 0. A TPOOL word is written with its 64th lane.
With four-lane jobs the word is written with the job that holds its last
lane, and every lane without a record is written as 0.

``post_tile_done`` pulses once per tile pass, at least one cycle after the
last word of that pass was written (a streaming pass differs, see `Streaming
layers`_). A vector layer has one pass.
``post_layer_done`` pulses together with the ``post_tile_done`` of the layer's
last pass. For the last layer of a model (GAPOOL or FC) the first
``N_CLASSES = OUT_CH`` outputs are also sent to tv_det as logits, one per
cycle in class order, with ``post_logit_last`` on the last class.

Streaming layers
----------------

A streaming convolution or average pooling layer (``sched_lcfg_stream`` = 1)
produces one step of its output. Each pass is one output segment, each
tile-channel is one line of R0 = ``sched_lcfg_sub_rows`` bytes (40, 20, 10 or
5), and lane ``l`` of the line is row ``l``. A line of 20 bytes or fewer
fits in lanes 0 to 31, so the drain issues a single job for it and takes one
line per cycle. A line of 40 bytes takes the two jobs of full mode. Lanes R0
to 63 are dropped after requantization, and bias-only tile-channels of empty
filters are lines like any other.

The lines arrive in slot order, segment (slowest) and then channel, so line
``k`` of the layer belongs at byte ``k * R0`` of the slot. The dispatcher
keeps that byte offset as a running sum. A write combiner in
``tv_post_combine`` holds the open word, merges each line in at its offset
and writes the word as soon as its last byte is filled. Because R0 is at most
40, a line completes at most one word, and the bytes that spill over start
the next one. The step's last line (the last channel of the last pass)
writes its word at once, whether it is full or not, with its tail bytes 0.
Only when that line ran past the end of a word are bytes left open, and
then the marker of the layer's last pass writes them, with the tail bytes
0. Every slot word is therefore written exactly once. A line at byte 0 of a
word starts it afresh, so nothing from an earlier layer or from before a
reset can leak into a slot.

For example, take R0 = 20, three output channels and two segments (output
level 1). The step has six lines and 120 bytes in two words at ``base`` and
``base + 1``.

.. list-table:: Packing at R0 = 20
   :header-rows: 1

   * - Line
     - Segment, channel
     - Slot bytes
     - Placed in
     - Write
   * - 0
     - 0, 0
     - 0 to 19
     - word 0, bytes 0 to 19
     -
   * - 1
     - 0, 1
     - 20 to 39
     - word 0, bytes 20 to 39
     -
   * - 2
     - 0, 2
     - 40 to 59
     - word 0, bytes 40 to 59
     -
   * - 3
     - 1, 0
     - 60 to 79
     - word 0, bytes 60 to 63, and word 1, bytes 0 to 15
     - word 0
   * - 4
     - 1, 1
     - 80 to 99
     - word 1, bytes 16 to 35
     -
   * - 5
     - 1, 2
     - 100 to 119
     - word 1, bytes 36 to 55
     - word 1, bytes 56 to 63 as 0

With R0 = 40 and five lines instead, the last line covers slot bytes 160 to
199. It completes word 2 and leaves bytes 0 to 7 of word 3 open, which the
marker writes with bytes 8 to 63 as 0.

The combiner adds a register stage in front of its byte shifter, so a line
whose job issues in cycle ``n`` is written in cycle ``n + 6``. A marker
issued in cycle ``m`` that writes a word (open bytes or a bitmap word)
writes it in cycle ``m + 6`` and pulses ``post_tile_done`` and
``post_layer_done`` in cycle ``m + 7``. A marker that writes nothing pulses
in cycle ``m + 6``, which is still at least one cycle after the pass's last
write. After the marker of a streaming plane layer's last pass, the
dispatcher issues nothing for one cycle. The next layer's first line then
reaches the combiner after the done pulse, so the zero bits hold until
that pulse (see `Zero bits and bitmap words`_). A word shared by two passes
is written with the second, so ``post_tile_done`` of a streaming pass does
not mean that the pass's last bytes are in the buffer. Only ``post_layer_done`` does, which
suits the full barrier that tv_sched keeps between streaming layers.

Zero bits and bitmap words
~~~~~~~~~~~~~~~~~~~~~~~~~~

While a streaming plane layer writes its step, the combiner also builds one
zero bit per output channel. A line is zero when all of its R0 bytes are 0.
In the step's first segment bit ``c`` takes the zero flag of channel ``c``'s
line, and in every later segment it is ANDed with the flag of that segment's
line. After the last line, bit ``c`` is therefore set exactly when every
segment line of channel ``c`` in the step is zero. The first line of a step
(segment 0, channel 0) also clears every other bit, so the bits from
``OUT_CH`` up are 0. Lines drained from the bias byte store count like any
other line.

The bits are driven on ``post_step_zero``. They are updated as each line
enters the combiner, so they are complete before the layer's
``post_layer_done``, and they hold from there until the first line of the
next streaming plane step enters the combiner. Reset clears them. They are
built for every streaming plane layer, whether its ring carries bitmaps or
not, and full-mode and vector layers leave them alone.

When ``sched_lcfg_out_bitmap`` is set, the marker of the layer's last pass
writes the bitmap word at ``base + W_step``, the word right after the step's
last word, where W_step = ceil(passes x ``OUT_CH`` x R0 / 64). Bit ``c`` of
that word (bit ``c & 7`` of byte ``c >> 3``) is bit ``c`` of
``post_step_zero``, and bytes 32 to 63 are 0. The bitmap word is written
once per step, after every word of the step. The marker is normally one
job, so with the last line issued in cycle ``n`` and the marker in ``n +
1``, the last step word is written in ``n + 6``, the bitmap word in ``n +
7`` and the done pulses come in ``n + 8``. When the last line has left bytes
open, the marker issues twice, first to write those bytes and then for the
bitmap word, which with the pulses is one cycle later. The dispatcher tells
the two cases apart by the step's byte count: bytes are open when the count
modulo 64 is nonzero and smaller than R0. In either case the next layer's
first job issues at least two cycles after the marker's last job, so its
first write comes after the bitmap word.

In the example of the packing table above, suppose channel 1 is zero in both
segments and channel 2 only in segment 1. The bitmap word is then written at
``base + 2`` with byte 0 equal to 0x02 and every other byte 0.

Streaming GAPOOL, TPOOL and FC layers use the vector path of full mode at
their output base. For GAPOOL tv_loop accumulates the step's segment lines of
a channel into one bank and masks lanes R0 to 63, so the lane sum of full
mode is the sum of the step. The last layer of a streaming model (GAPOOL,
TPOOL or FC) sends its logits to tv_det as in full mode.

GRU steps in tv_post
--------------------

A GRU step arrives as five banks in a fixed order, each followed by its
end-of-pass token: state, R, Z, NH and NX. Lane ``u`` of every bank is unit
``u``, and the tile field of the bank's tag holds the pass number
(``TV_GRU_PASS_*``). tv_post follows the order with a pass counter that
advances at each marker, and the bound checker compares it with the tag. The
layer config has kind GRU, clamp ``GATE``, ``out_ch`` = H, ``stream`` and
``out_vector`` set and ``last`` clear. A GRU writes into the buffer it reads,
so its word goes to ``in_buf``, not to ``!in_buf`` as for every other kind.

.. list-table:: Work of one GRU step
   :header-rows: 1

   * - Bank
     - Lane ``u`` holds
     - tv_post
   * - state
     - h_u, 0 before the stream start
     - copies the low byte of every lane into the gate stage's h, in one cycle
   * - R, Z
     - the unit's gate sum
     - requantizes with the pass's records, stores r = sigmoid(tidx(g_r)) or z
   * - NH
     - (W_nh h)_u
     - requantizes, stores b
   * - NX
     - (W_nx x)_u
     - requantizes, then computes n and h' for four units per cycle

The state bank bypasses the requantizer, because its lanes already hold the
INT8 state. It also clears the h' word, so the bytes from H up are written
as 0.

Records of a GRU
~~~~~~~~~~~~~~~~

A unit has four records, the one of pass ``k`` (0 R, 1 Z, 2 NH, 3 NX) at
``P_OFFSET + 8 (k H + u)``. The four blocks follow each other, so the
prefetch treats the layer as a single pass of 4 H records and fetches each
slot word once. A gate job takes the records of four consecutive units from
a window over the head word and the next word of the FIFO. The window may
start at any record, because ``P_OFFSET`` is only 8-byte aligned and H need
not be a multiple of four, so a job needs the FIFO's next word only when its
records run into it. When the layer's last job ends inside that next word,
the word is dropped with the head, because the next layer fetches its own
words.

The pass counter, the cutting of gate banks into jobs and the job register
are in ``tv_post_gate_job``. A gate job waits one cycle in that register
before it enters the requantizer, and the unit lanes load their biases in
that cycle from the window, the way the shared lanes take theirs from the
bias lookahead. A marker never issues in the cycle after a gate job, so
nothing else enters the requantizer then.

A gate bank of 64 units is requantized in 16 jobs. The fetcher runs ahead,
so the first four words are in the FIFO when the bank arrives, and with the
slot port granted on every cycle it delivers about one word per cycle, which
keeps the jobs back to back. A gate pass of the reference GRU network takes
the column 256 or 512 cycles, so the drain of a bank is hidden behind the
next pass. Only passes of fewer than four live elements can make the column
wait.

Gate stage
~~~~~~~~~~

The gate stage (``tv_post_gate``, with four ``tv_post_gate_unit``) keeps one
entry per unit of h (8 bits), r and z (8 bits, unsigned fractions of 256) and
b (12 bits). It computes exactly the arithmetic of the interface
specification's section Gate arithmetic. Shifts are arithmetic.

.. code-block:: text

   tidx(v) = (v + 2) >> 2
   r       = sigmoid(tidx(g_r))             TS[min(|i|, 511)], or 256 - it for i < 0
   z       = sigmoid(tidx(g_z))
   s       = 256 a + r b                    exact, 21 bits signed
   n       = tanh((s + 512) >> 10)          TT[min(|i|, 511)], negated for i < 0
   h'      = n + ((z (h - n) + 128) >> 8)

The tables are the generated ROMs ``tv_gate_sigmoid_rom`` (TS) and
``tv_gate_tanh_rom`` (TT) of 512 entries over the non-negative indices. Each
unit pipeline has one of each. A sigmoid index lies in -512 to 512 and a tanh
index in -1022 to 1022, so both saturate at entry 511. For example, g_r =
2046 and 2047 give index 512 and r = TS[511] = 255, and g_r = -2048 gives r =
1. 256 - TS fits in 8 bits, because TS is at least 128.

.. list-table:: Gate stage pipeline, from the requantizer's result
   :header-rows: 1

   * - Stage
     - R and Z
     - NX
   * - g0
     - gate values registered (NH stores b here)
     - a registered
   * - g1
     - table address and sign
     - r, b, z and h of the four units, read in g0
   * - g2
     - r or z stored
     - r b
   * - g3
     -
     - s, tanh address and sign
   * - g4
     -
     - n
   * - g5
     -
     - h' merged into the word

The stages keep the longest path to a 21-bit three-input add, or an 8 x 12
multiply, or an 8 x 9 multiply with two adds, each well inside 2604 ps.

The stores are written only by the passes that own them. The NX bank
follows the NH marker, so its first job reads b two cycles after the last NH
value is stored, and r and z even later. No bypass is needed.

The word is written after the last NX job, one word per step, at
``out_base`` (the new slot of the output ring) in ``in_buf``. When the last
NX job issues in cycle ``n``, the word is written in cycle ``n + 13``. The
marker of the NX pass waits until the word has left the gate stage, so the
layer's ``post_tile_done`` and ``post_layer_done`` come after the write, as
for any layer (in cycle ``n + 18`` at the earliest). The config is retired
when that marker issues, so the next layer's jobs start only after the gate
stage is empty.

Parameter records
-----------------

The records of a layer (``OUT_CH`` records of 8 bytes at ``P_OFFSET``) are read
through the slot port in channel order, once per tile pass. A fetcher requests
the slot words that hold them and pushes the returned words into a FIFO of
four words. It requests only while the words in the FIFO plus the words in
flight are fewer than four, so returning data is always accepted. An extractor
hands out one record per cycle and starts each pass at record
``P_OFFSET >> 3``, which need not be the first record of a slot word. The
fetcher runs up to one layer ahead of the dispatcher, so a plane layer, which
uses one record every two cycles, never waits on the slot arbiter unless that
arbiter is busy for several cycles in a row. A run of drains, of one-job
streaming lines or of pooled GAPOOL channels uses one record per cycle, one
slot word every four cycles. The four words in the FIFO cover 16 such jobs,
and a run waits only when the arbiter falls behind that rate for longer.
Four-lane group jobs and GRU gate jobs use a slot word per job. A freed
FIFO place is requested in the next cycle and its word arrives two cycles
after the grant, so with the port granted at once the fetcher keeps up
except when a job's records span two slot words. Such a job needs the
FIFO's next word as well, and it then waits one cycle in four.

Note that the fetcher reads whatever slot ``sched_slot_sel`` selects at the
time of the request. tv_sched must therefore hand over the first layer of a
model only after the previous model's last layer is done, which it does
because models are separated by a full barrier.

Layer configs
-------------

tv_post holds the config of the layer being drained and of the next one. It
takes a config in a cycle where ``sched_lcfg_valid`` and ``post_lcfg_ready``
are both 1, and then keeps ``post_lcfg_ready`` at 0 until ``sched_lcfg_valid``
has dropped. tv_sched holds a config on the bus until tv_loop has taken it as
well, so this is what keeps tv_post from taking it twice. ``post_lcfg_ready``
is also 0 while both places are in use. A config is retired when the marker of
the layer's last pass issues.

Reduced size
------------

The parameter ``REQUANT_LANES`` of tv_post sets the requantizer width. The
product uses 32, and the requantizer is then most of tv_post's area. Layout can
run tv_post alone with 4, 8 or 16 lanes. A plane tile-channel then takes
``64 / REQUANT_LANES`` jobs and a streaming line ``ceil(R0 /
REQUANT_LANES)``, each later job reusing the record of the first, and the
word or line is written with the last one. The config keeps the index of
that last job, so no division is needed. A drain from the bias byte store
is still one job. The ports and the GAPOOL and FC
jobs do not change, but the drain no longer keeps up with the column, so only
the product width meets the column-busy targets.

Reset
-----

``rst_n`` clears the configs, both staging entries, the dispatcher, the
valid bits of the lane-sum tree and its sum queue, the prefetch FIFO and its
in-flight count, the requantizer's valid bits, the
combiner's fill count, the known bits of the bias byte store, the zero
bits on ``post_step_zero``, the GRU pass counter, the waiting unit job and
the gate stage's valid bits. Words
already returned by the slot port before the reset are dropped. tv_dma is
reset by the same ``rst_n``, so no slot data of an old request arrives after
it. A bank or token offered by tv_col in the first cycle after reset is taken
normally.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``sched_lcfg_valid``, ``post_lcfg_ready``
     - in, out
     - 1
     - Layer config handshake
   * - ``sched_lcfg_kind``, ``_clamp``, ``_relu6_max``, ``_out_ch``
     - in
     - 4, 2, 8, 9
     - Layer kind, clamp mode, ReLU6 limit, output channels (1 to 256)
   * - ``sched_lcfg_p_offset``
     - in
     - 16
     - Byte offset of the records in the image
   * - ``sched_lcfg_in_buf``, ``_out_plane_words``, ``_out_vector``, ``_last``
     - in
     - 1, 10, 1, 1
     - Input buffer, words per output plane (tiles), vector output, last layer
   * - ``sched_lcfg_sub_rows``, ``_pitch_log2``, ``_sub_words``
     - in
     - 6, 3, 6
     - Sub-plane geometry, for the tail bytes of each sub-plane's last word.
       In a streaming layer ``sub_rows`` is R0 and the others are unused.
   * - ``sched_lcfg_stream``, ``_out_base``
     - in
     - 1, 10
     - Layer of a streaming model, first output word in ``!in_buf`` (in
       ``in_buf`` for a GRU)
   * - ``sched_lcfg_out_bitmap``
     - in
     - 1
     - The output ring carries a bitmap word per slot
   * - ``post_step_zero``
     - out
     - 256
     - Zero bits of the last streaming plane step, bit ``c`` for channel ``c``
   * - ``col_out_*``, ``post_in_ready``
     - in, out
     -
     - Finished banks and end-of-pass tokens, see tv_col
   * - ``post_slot_req``, ``post_slot_addr``
     - out
     - 1, 10
     - Slot word request, held until granted
   * - ``dma_slot_gnt``, ``dma_slot_rvalid``, ``dma_slot_rdata``
     - in
     - 1, 1, 256
     - Grant, and the word two cycles later
   * - ``post_wr_valid``, ``post_wr_buf``, ``post_wr_word``, ``post_wr_data``
     - out
     - 1, 1, 10, 512
     - Output word
   * - ``post_tile_done``, ``post_layer_done``
     - out
     - 1, 1
     - End of a tile pass and of the layer
   * - ``post_logit_valid``, ``_class``, ``_value``, ``_last``
     - out
     - 1, 4, 8, 1
     - Logits of the last layer

Verification
------------

``make test-colpost`` drives tv_col and tv_post together, with term streams
built from random dense INT4 weights and INT8 activations and a slot-port model
that grants at random and returns data two cycles later. The testbench
computes every output word from the dense weights (``sum w * a`` per lane, not
from the terms), so a wrong CSD term in the stream would also show. For a
streaming layer it lays the lines out in slot order and cuts the bytes into
words, with the tail of the last word 0. It compares every write (buffer,
word, data) in order, every ``post_tile_done`` and ``post_layer_done``
against the write count, and every logit. For a streaming step it computes
the zero bit of every channel from its own lines, expects the bitmap word
after the step's last word when the layer asks for one, and compares
``post_step_zero`` at every ``post_layer_done`` of a streaming plane layer. Like tv_sched, the testbench leaves a taken config on the bus for up to
three more cycles and checks that it is not taken again, and it hands some
configs over only after the previous layer is done, so banks wait in staging
for their config. The weights include -8, and the records include shifts of
0, 56 to 58 and 63, a multiplier of ``0xFFFFFFFF``, the extreme biases and
negative biases, so rounding and saturation are exercised in every clamp
mode.

.. list-table:: Layers of the colpost test
   :header-rows: 1

   * - Layer
     - What it covers
   * - conv pruned ends
     - pruned first, middle and last filters, bias-only words
   * - conv all pruned, pruned many tiles
     - passes that are a lone end-of-pass token, queued tokens stalling the column
   * - one-term filters
     - column faster than the drain, stall on a full bank
   * - avgpool, dwconv, conv 80% sparse
     - synthetic terms, dense and sparse filters, ReLU and ReLU6
   * - two-term stream, two-term wide
     - column busy on every term cycle (measured)
   * - L0 80% sparse, four draws
     - column busy with random sparse filters (measured, not checked)
   * - tail 32 pruned, tail 40
     - sub-planes that end inside a word (10 x 16 and 13 x 8 bytes), tail bytes
       written as 0, and pruned filters whose records (``MULT`` 1, ``SHIFT`` 0)
       make the bias-only word equal to the bias
   * - gapool 70 channels, gapool logits
     - lane sum, two vector words, partial word, logits
   * - fc 100, fc 130, fc logits
     - dense mode, lanes past ``OUT_CH``, several groups, logits
   * - conv base 100, gapool base 700, fc base 5
     - output bases in full mode
   * - stream R0 40, 20, 10 and 5
     - lines packed into slot words at 1, 2, 4 and 8 segments, lines that
       straddle two words, pruned first and last filters, the tail of the
       last word written as 0
   * - stream R0 40 exact, R0 20 exact, all pruned, avgpool
     - steps that end on a word boundary (no final write), bias-only lines
   * - stream two-term
     - the streaming drain rate (column busy measured, no stall allowed)
   * - stream gapool, tpool 100 and 256, stream fc logits, tpool logits
     - vector steps at their bases, TPOOL groups past ``OUT_CH``, logits from
       FC and TPOOL
   * - dw half dead, four draws
     - depthwise at 80% sparsity with every other channel dead, bias-only
       tile-channels drained from the store (column busy measured)
   * - drain all pruned, drain tail 32
     - passes of bias-only tile-channels only, the cycles between
       ``post_tile_done`` pulses checked, drained tail words
   * - stream bitmap R0 40, 20, 10 and 5, stream bitmap exact
     - bitmap words after the step, zero and nonzero lines, channels zero in
       one segment only, drained lines, a step that ends on a word boundary,
       last lines that leave bytes open (R0 40 and 20) and that do not
   * - gapool one-term, stream gapool one-term
     - one bank per cycle into the lane-sum tree, 64 and 200 channels
       (column busy at least 95%)
   * - gapool one-term, slow port
     - the slot port granted one cycle in ten, so the records fall behind
       and the sum queue fills
   * - tpool 64 ch fast, fc 64 out fast
     - full groups in four-lane jobs, records off and on a slot word
       boundary, ``post_layer_done`` at most 29 cycles after the last term
       (checked)

The INT8 dense layers and the GRU steps run after a second reset, with an
image of their own, because a GRU takes four records per unit. Their terms
carry the non-adjacent form of INT8 weights, computed in the testbench from
its definition, in four cycles per element with 3-bit lane shifts, and dead
elements are skipped as tv_wdec skips them. The expected h' word of a GRU
step comes from the C model's ``tvm_eng_gru_step`` on the same weights,
inputs and records. In a directed step each unit takes a gate case, and its
records (``MULT`` 1, ``SHIFT`` 0, the bias chosen against the sum) place the
four gate values exactly. The testbench checks that the C model reached
them, so the edge cases cannot silently move.

.. list-table:: INT8 and GRU layers of the colpost test
   :header-rows: 1

   * - Layer
     - What it covers
   * - fc8 130 out, fc8 logits
     - INT8 dense terms with shifts up to 7, -128 and 127, three groups,
       skipped zero inputs
   * - fc8 192 out fast
     - three full groups in four-lane jobs, the last write at most 4 x
       elements x groups + 60 cycles after the first term (252 for 16
       elements, measured 219)
   * - gru edges I64 H64, I10 H20, I3 H5, I7 H63
     - gate values -2048 and 2047 from large sums, table indices 0, 511 and
       the clamped 512 (and their negatives), symmetric units (v and -v, h
       and -h), h = 127 with n = -127 and the reverse, record windows across
       slot words and pass boundaries inside a word
   * - gru pre-start I32 H16
     - first step of a stream, state bank and every h element zero
   * - gru I1 H1, I256 H64
     - the smallest step, and 320 elements per pass at INT8 extremes
   * - gru ref I64 H64
     - the reference GRU, column busy at least 95% (measured 99.7%)
   * - gru restart, x sparse
     - passes of one or two live elements behind the gate stage
   * - stream fc after gru, gru random (eight draws)
     - a layer right after a GRU, random sizes, records, skipping and
       pre-start steps

Before the checked run the testbench starts other traffic and resets both
units in the middle of it, with banks, staging entries, slot reads and known
bias bytes in flight and the zero bits of a finished streaming step on
``post_step_zero``. The checked run expects those bits to read 0. The checked run then starts in the first cycle after the reset.

.. list-table:: Column busy in ``make test-colpost``, no bubbles from tv_act, slot port always granted
   :header-rows: 1

   * - Layer
     - Terms
     - Column stalls
     - Busy
   * - two-term stream (64 channels, 4 tiles)
     - 512
     - 0
     - 99.2%
   * - two-term wide (200 channels, 2 tiles)
     - 800
     - 0
     - 99.8%
   * - L0 at 80% sparsity (3x3, 64 channels, 10 tiles), draw 1
     - 1720
     - 0
     - 99.4%
   * - same, draw 2
     - 1660
     - 22
     - 98.1%
   * - same, draw 3
     - 1560
     - 25
     - 97.8%
   * - same, draw 4
     - 1760
     - 1
     - 99.4%
   * - stream two-term (64 channels, R0 = 20, 2 segments)
     - 256
     - 0
     - 99.2%
   * - depthwise at 80% sparsity, odd channels dead (64 channels, 10 tiles), draw 1
     - 860
     - 100
     - 88.7%
   * - same, draw 2
     - 990
     - 54
     - 93.9%
   * - same, draw 3
     - 830
     - 150
     - 83.8%
   * - same, draw 4
     - 850
     - 141
     - 84.9%
   * - GAPOOL, one term per channel (64 channels)
     - 64
     - 0
     - 98.5%
   * - streaming GAPOOL, one term per channel (200 channels, R0 = 20)
     - 200
     - 0
     - 99.5%

Busy counts the cycles in which a term retired over the cycles from the
layer's first term to its last end-of-pass token. In the two-term layers the
only idle cycles are the one cycle per pass that the end-of-pass token takes.
The testbench fails a depthwise layer with half its channels dead below 70%,
and a GAPOOL layer of one-term channels below 95%.

The testbench also prints, for these layers, the cycles from the last term
to ``post_layer_done``. They follow from the latencies above.

.. list-table:: Cycles from the last term to ``post_layer_done``, slot port always granted
   :header-rows: 1

   * - Layer
     - Cycles
   * - two-term stream, two-term wide (full mode)
     - 9
   * - stream two-term (R0 = 20, no bitmap, step ends on a word boundary)
     - 9
   * - GAPOOL, one term per channel
     - 11
   * - TPOOL of 64 channels, FC of 64 outputs, INT8 FC of 192 outputs (not
       the last layer)
     - 29 (records off a slot word boundary, 24 on one)

The drain cycles are measured between consecutive ``post_tile_done``
pulses, with the slot port always granted, so pass 0 has no figure.

.. list-table:: Drain cycles per pass in ``make test-colpost``
   :header-rows: 1

   * - Layer
     - Passes 1 and later
     - Checked
   * - drain all pruned (16 channels, 6 tiles)
     - 17
     - ``OUT_CH`` + 1
   * - drain one channel (1 channel, 8 tiles)
     - 2
     - ``OUT_CH`` + 1
   * - depthwise, odd channels dead, draws 1 to 4
     - 94, 103, 96, 97 (draw 2 starts at 102)
     - column busy at least 70%

In the depthwise layers about four of the even channels are also empty at
80% sparsity, so a drain-bound pass takes 2 x 28 + 36 + 1 = 93 cycles, and
the column sets the pace wherever its terms need more.

The bound checker asserts that
staging entries are never overrun, the channel and tile order, the lane sum
and channel of every pooled GAPOOL job, that nothing else of a GAPOOL layer
issues while a sum is pending and that the sum queue always has room, the
prefetch FIFO room, and that every output word of a layer is written
exactly once, inside the layer's area from its output base, and all of them
before ``post_layer_done``. For streaming plane layers it also asserts that
the last slot word ends in zero bytes, that each line starts where the
previous one ended, that a combined write never meets a direct one, that
the step's last line writes its word and leaves no bytes open unless it
crossed into a new word, and that a marker never flushes and writes a bitmap
word in the same cycle.
It rebuilds the zero bit of every channel from the step's written words, and
checks the bitmap word and ``post_step_zero`` against them, and that the
bitmap word comes after every word of the step. For the byte store it asserts
that the lanes of a requantized bias-only result are equal and that every
drain writes the byte of the channel's first bias-only result in the layer
under the tile's keep mask. The cover points ``c_post_bias_byte_drain`` and
``c_post_bitmap_write`` count drains and nonzero bitmap words.

The GRU checker (``tv_post_gate_sva``) asserts that the tile field of each
GRU bank holds the pass the counter expects, that the gate stage sees a
state bank and then R, Z, NH and NX jobs, each pass whole before the next,
that exactly one h' word is written per state bank and one step per GRU
layer run, before the layer's end, and that the word goes to ``out_base`` in
``in_buf`` with no byte of -128 and every byte from H up 0. It also asserts
that a waiting gate job has the requantizer to itself.
