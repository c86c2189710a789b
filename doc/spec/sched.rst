Scheduler (tv_sched)
====================

tv_sched starts a hop on every frame from tv_mel, applies pending binds, and
runs model 0 and then model 1, each if it is bound. For each model it reads
and checks the header and the layer descriptors from the model's slot, copies
the feature map of the model's channel into activation buffer 0, hands the
layers to tv_loop and tv_post as fast as they take them and as the weight
stream checks allow, and asks tv_det for a decision once the last layer has
been handed over. It also owns the enable of
the engine clock gate, the read watermark that keeps a layer's reads behind
the previous layer's writes, the builder watermark that does the same for the
zero flags read by tv_loop's mask builder, and the zero-skip enable of the
hop. For streaming models it keeps the stream state of
every layer between hops, copies only the newest frame and hands over only the
layers that have a new input step (see `Streaming models <streaming model rule_>`_). tv_sched runs on
``clk``.

.. list-table:: Interfaces
   :header-rows: 1

   * - Signals
     - Peer
     - Use
   * - ``mel_frame_*``, ``sched_frame_ack``, ``sched_copy_hold``
     - tv_mel
     - Frame handshake and ring write hold
   * - ``sched_ring_rd_*``, ``mel_ring_*``
     - tv_mel
     - Ring row reads (valid and ready, data a fixed latency later)
   * - ``reg_bind_*``, ``sched_bound`` to ``sched_err_stream``
     - tv_reg
     - Binds, status, hop results and error pulses
   * - ``reg_slot_bytes``
     - tv_reg
     - Loaded size of each slot, 16 bits per slot
   * - ``sched_slot_*``, ``dma_slot_*``
     - tv_dma
     - Descriptor reads from the model's slot
   * - ``sched_copy_wr_*``
     - tv_act
     - Feature copy writes into buffer 0
   * - ``sched_copy_zero``
     - tv_loop
     - The newest frame of the last streaming copy is all zero
   * - ``sched_lcfg_*``, ``loop_lcfg_ready``, ``post_lcfg_ready``
     - tv_loop, tv_post
     - Layer configuration, with the ring fields of streaming layers and the
       state slot of a GRU
   * - ``loop_layer_next``, ``post_tile_done``, ``post_layer_done``,
       ``sched_rd_wm_*``
     - tv_loop, tv_post
     - Layer progress and read watermark
   * - ``loop_stream_done``, ``loop_stream_err``
     - tv_loop
     - Result of each layer's weight stream check
   * - ``loop_mb_layer_next``, ``sched_mb_wm_*``
     - tv_loop
     - Mask builder progress and builder watermark
   * - ``reg_zero_skip``, ``sched_zero_skip``
     - tv_reg, tv_loop and tv_wdec
     - ``CTRL.ZERO_SKIP`` and the enable held for the hop
   * - ``sched_det_*``, ``det_done``
     - tv_det
     - Decision requests with the warm-up flag, and model clears
   * - ``sched_eng_clk_en``
     - tv_clock_gate
     - Engine clock enable

Structure
---------

tv_sched itself holds the model sequencer and everything that works layer by
layer: the slot reads, the stream reports of tv_loop, the layer hand-off and
the multiplexing of the layer configuration. The rest sits in six
submodules, connected by name.

.. list-table:: Submodules
   :header-rows: 1

   * - Module
     - Contents
     - tv_sched outputs it drives
   * - ``tv_sched_bind``
     - Pending binds and their header reads, the footprint check, the
       bindings and the stream restarts they owe, the region bases
     - ``sched_bound``, ``sched_pending``, ``sched_model_slot``,
       ``sched_err_bind``, ``sched_det_clear``
   * - ``tv_sched_desc``
     - Header and layer descriptor checks and the derived layer fields
     - the ``sched_lcfg_*`` fields of the descriptor
   * - ``tv_sched_gru``
     - Inside ``tv_sched_desc``: the INT8 dense and GRU rules, and the
       previous slot of every streaming input ring
     - none
   * - ``tv_sched_copy``
     - Feature copy from a tv_mel ring into buffer 0, and the zero bit of
       a streaming copy
     - ``sched_ring_rd_*``, ``sched_copy_wr_*``, ``sched_copy_zero``
   * - ``tv_sched_stream``
     - Stream state of every position and layer, the write slot, previous
       slot, step presence and bitmap flag of every ring, and the ring fields
       of a streaming layer
     - none
   * - ``tv_sched_track``
     - Frame handshake, hop timing, engine clock enable, zero-skip enable,
       read and builder watermarks and decision requests to tv_det
     - ``sched_frame_ack``, ``sched_err_overrun``, ``sched_busy``,
       ``sched_hop_done``, ``sched_hop_cycles``, ``sched_eng_clk_en``,
       ``sched_zero_skip``, ``sched_rd_wm_*``, ``sched_mb_wm_*``, and
       ``sched_det_*`` except ``sched_det_clear``

The sequencer tells ``tv_sched_track`` when a model is selected, when the
hop has reached its end state and when a model's last layer has been handed
over. It gets back the hop start, the overrun and the hop completion, and the
count of layers tv_post has finished, which ends the drain of a model.

Hop start and overrun
---------------------

tv_mel raises ``mel_frame_valid`` and holds it until it sees
``sched_frame_ack``. Let v be the first cycle in which tv_sched sees the
frame. The ack is a one-cycle pulse in cycle v+1, and tv_mel must drop
``mel_frame_valid`` in cycle v+2, because a frame still offered then counts as
a new one. What happens depends on ``sched_busy`` in cycle v.

* ``sched_busy`` = 0. The frame starts a hop. In cycle v+1 ``sched_copy_hold``
  and ``sched_busy`` rise, the due binds are taken over (see `Binds`_) and the
  hop number ``mel_frame_hop`` of cycle v is kept for the decisions of this
  hop.
* ``sched_busy`` = 1. The frame is an overrun. ``sched_err_overrun`` pulses
  in cycle v+1, no bind is applied and nothing runs.

``sched_copy_hold`` stays high until the last ring row of the last feature
copy of the hop has been returned, or until it is clear that no further copy
will be made (the remaining models are unbound or fail their header check).

The hop ends in cycle c, the first cycle in which every bound model has been
finished or skipped and no decision is outstanding. If no model is bound and
no bind is due, c is at most 8 cycles after v+1. In cycle c+1
``sched_hop_done`` pulses and ``sched_busy`` falls. ``sched_hop_cycles`` then takes the value d - (v+1),
where d is the cycle of the last ``det_done`` of the hop, or c when the hop
made no decision. It holds that value until the next hop ends. Note that d
can come before c, because tv_post may finish its last layer after the
logits have gone to tv_det.

Binds
-----

tv_reg sends ``reg_bind_valid`` only for a bind it has accepted. The bind
becomes the model's pending bind in the next cycle and replaces any older
pending bind of that model.

The footprint check needs ``STREAM``, ``FOOT0`` and ``FOOT1`` of the new
image, so we read word 0 of a pending bind's slot once, while no hop runs
(``sched_busy`` low), and keep the three fields in flops beside the pending
bind. The read goes through the slot read port like a header read and takes a
few cycles. A bind that arrives during a hop is read after that hop has ended.
The slot stays in ``sched_slot_busy`` while it is pending, so no load can
change the header between the read and the bind. A bind that replaces the
pending one while its header is being read discards that read and is read
again. A hop start that finds a header read in flight lets it finish before
the first model's header read, and applies no bind that is still unread.

A pending bind is due at a hop start (cycle v) if it arrived in cycle v-1 or
earlier, ``mel_frame_hop`` >= AT_HOP (32-bit unsigned), and its header has
been read (an unbind needs none). A bind that arrives in cycle v itself, or
whose header is still unread, waits for a later hop. Every due bind leaves the
pending set and takes effect in cycle v+1, model 0 first:

* Slot 3 unbinds the model and restarts its stream. ``sched_det_clear`` does
  not pulse, because the next bind will.
* A slot that ``dma_slot_valid`` shows invalid in cycle v drops the bind, and
  the model keeps its binding.
* Otherwise the footprint check decides. The pair fits unless either model
  streams and the two ``FOOT0`` or the two ``FOOT1`` add up to more than 768.
  An unbound position has no footprint. Model 0's bind is checked against
  model 1's binding from before this hop, and model 1's bind against model
  0's result. A bind that fits binds the model to the slot and channel,
  restarts its stream and pulses ``sched_det_clear`` for it. A bind that does
  not fit is dropped, and the model keeps its old binding and stream.

Every dropped bind of the hop start is reported by one ``sched_err_bind``
pulse in cycle v+1. ``sched_bound`` and ``sched_model_slot`` change only in
cycle v+1 of a hop start, as in full mode, so a model selected in that cycle
already sees its new binding.

For example, with the reference full model bound at position 0 and a bind of
the reference streaming network pending at position 1, the header read finds
144 and 336 words. At the hop start 640 + 144 > 768, so the bind is dropped,
and model 0 runs as before in the same hop.

.. list-table:: Status outputs to tv_reg
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``sched_bound[m]``
     - Model m is bound.
   * - ``sched_pending[m]``
     - Model m has a pending bind.
   * - ``sched_model_slot[2m+1:2m]``
     - Slot of model m, 3 when it is not bound.
   * - ``sched_slot_busy[s]``
     - Slot s is bound, is the slot of a pending bind, or is used by a model
       of the running hop.
   * - ``sched_busy``
     - A hop is running.
   * - ``sched_err_overrun``, ``sched_err_model``, ``sched_err_bind``,
       ``sched_err_stream``
     - One-cycle error pulses (OVERRUN, MODEL_BAD, BIND_INVALID,
       STREAM_BAD).

Model processing
----------------

A model is processed in four steps.

1. The header (slot word 0) is read and checked. A bad header aborts the
   model at once.
2. The feature copy starts, and in parallel every layer descriptor (slot
   words 1 to N_LAYERS) is read once and checked in layer order. The copy of
   a streaming model starts only when layer 0 has passed its check, because
   its target is a slot of layer 0's ring.
3. If any check failed, tv_sched waits for the copy to finish (if one was
   started), pulses ``sched_err_model`` once and moves on to the next model.
   No layer of that model is handed off and tv_det gets no start.
4. Otherwise each descriptor is read again, turned into a layer
   configuration and handed to tv_loop and tv_post. In a streaming model a
   layer without a new input step is skipped instead.

A model is finished after the ``post_layer_done`` of the last layer handed
over, or of the layer whose weight stream failed (see `Stream errors <stream error rule_>`_), and
after its copy. In a full-recompute model that is always its last layer.

``sched_slot_sel`` holds the slot of the model being processed and changes
only between models, except during the header read of a pending bind, where
it shows that bind's slot. Slot reads use the request and grant protocol with one
read in flight. The request is held with its address until
``dma_slot_gnt``, and the data is taken with ``dma_slot_rvalid``.

Header checks
~~~~~~~~~~~~~

The header is bad unless all of the following hold:

* MAGIC (bytes 0 to 3) is 0x4B575654.
* N_LAYERS is 1 to 32 and N_CLASSES is 1 to 16.
* LY0 and LX0 (byte 6) are each at most 3.
* IMAGE_BYTES is a multiple of 8 between 72 and 32768, and
  32 (N_LAYERS + 1) <= IMAGE_BYTES - 8.
* IMAGE_BYTES equals the loaded size of the model's slot, which tv_reg shows
  on ``reg_slot_bytes``. tv_sched registers the size of the slot that
  ``sched_slot_sel`` selects, so the header compare starts from a flop.
* FOOT0 and FOOT1 are each at most 768.
* A streaming model (STREAM = 1) has LX0 = 0.

Layer checks
~~~~~~~~~~~~

The checks walk the layers with a running level (ly, lx), which starts at
(LY0, LX0), and a running input shape, which starts as a plane with one
channel. Layer k is bad unless all of the following hold, where IN_CH and
OUT_CH are the descriptor fields plus one and B = IMAGE_BYTES - 8:

* KIND <= 5 in a full-recompute model and KIND <= 7 in a streaming model, KH
  and KW are 1 to 5, PAD_Y and PAD_X are at most 4, RELU6_MAX is at most 127
  (whatever CLAMP is).
* CLAMP is 3 (GATE) in a GRU and in no other layer. W8 (bit 28) is set only
  in an FC or a GRU.
* IN_CH equals the channel count of the running input shape.
* PWCONV has KH = KW = 1 and both pads 0.
* DWCONV, AVGPOOL, GAPOOL and TPOOL have IN_CH = OUT_CH.
* CONV, DWCONV, PWCONV, AVGPOOL and GAPOOL take a plane. FC, TPOOL and GRU
  take a vector and have KH = KW = 1.
* GAPOOL, FC, TPOOL and GRU have SY2 = SX2 = 0. SY2 needs ly >= 1. SX2 needs
  lx >= 1 in a full-recompute model only.
* Full-recompute models only: the input fits in the model's footprint in its
  buffer, IN_CH * Wsp * 2^(ly+lx) words for a plane and ceil(IN_CH / 64) for
  a vector, at most FOOT0 in buffer 0 and FOOT1 in buffer 1. The output fits
  in the other buffer in the same way, with (ly', lx') the level after the
  layer's strides.
* Streaming models only: the ring rules of `Streaming checks`_.
* P_OFFSET is a multiple of 8 and P_OFFSET + 8 OUT_CH <= B.
* CONV, DWCONV, PWCONV, FC and GRU have W_OFFSET + W_BYTES <= B. FC has
  W_OFFSET a multiple of 32 and W_BYTES >= 32 ceil(OUT_CH / 64) IN_CH, or
  with W8 W_BYTES >= 32 ceil(OUT_CH / 32) IN_CH, the size of its INT8 dense
  area.
* The last layer (k = N_LAYERS - 1) is a GAPOOL or an FC with
  OUT_CH = N_CLASSES, or in a streaming model also a TPOOL.
* A GRU meets the rules of `GRU checks`_.

After the layer, the level becomes (ly', lx') and the input shape becomes
OUT_CH channels, a vector after GAPOOL, FC, TPOOL and GRU and a plane
otherwise.
In a streaming model SX2 leaves lx at 0. Note that the number of stride-2
layers is limited only by the levels, so a fourth stride-2 layer is legal when
LY0 + LX0 >= 4 and the planes fit.

GRU checks
~~~~~~~~~~

A GRU (KIND 7) has I = IN_CH inputs and H = OUT_CH hidden units. It is bad
unless all of the following hold:

* The model streams, W8 is set and CLAMP is 3.
* H is at most 64, and PAD_Y = PAD_X = 0. The common rules already give a
  1 x 1 kernel, no stride and a vector input, so a GRU is never layer 0.
* The GRU is not the last layer.
* W_OFFSET is a multiple of 32, W_BYTES >= 3 (I + H) E with E = 32 for
  H <= 32 and E = 64 otherwise, and the four records of every unit fit,
  P_OFFSET + 32 H <= B.
* The next layer's ring, the GRU's output ring, has R >= 2 and lies in the
  GRU's own RING_BUF (see `Streaming checks`_).

The rules of the GRU's output ring are checked with the next layer, because
that ring is the next layer's input ring. The walk keeps a flag that the
previous layer was a GRU, cleared with the other running state at the start
of each pass.

The dense area sizes are counted in 32-byte words, ceil(OUT_CH / 32) IN_CH
for an FC and 3 (I + H) or 6 (I + H) for a GRU, and shifted to bytes for
the compare with W_BYTES. For example, a GRU with I = H = 64 needs W_BYTES of
at least 24,576, and one with I = 16 and H = 33 at least 9,408. An FC from 16
inputs to 12 classes with W8 needs 512 bytes, exactly as without W8, and one
with 33 outputs needs 1,024 where the INT4 dense area takes 512.

These rules sit in ``tv_sched_gru`` beside the decoder. Its first stage
registers the field rules and the sizes with the other decoder results, and
its second stage makes the two compares, so a layer result still follows its
slot word by three cycles.

Geometry
--------

All sub-planes of a model share one geometry, set by the input level.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - sub-plane rows R (``sub_rows``)
     - 40 >> LY0
   * - pitch P
     - 64 >> LX0 bytes (``pitch_log2`` = 6 - LX0)
   * - sub-plane words Wsp (``sub_words``)
     - ceil(R P / 64)
   * - plane words at level (ly, lx)
     - Wsp << (ly + lx)
   * - vector words for C channels
     - ceil(C / 64)

For example, LY0 = LX0 = 2 gives R = 10, P = 16, 160 bytes per sub-plane,
Wsp = 3 with the last 32 bytes of every third word unused, and 48 words for
the input plane.

Feature copy
------------

The copy reads the 40 rows of the model's channel ring through
``sched_ring_rd_*`` and writes the model input as channel 0 of buffer 0 at
level (LY0, LX0), from the model's plane base in buffer 0 (word 0 unless
position 0 streams, see `Region bases`_). Ring row y holds band y, byte x
being frame x (oldest first). Pixel (y, x) goes to sub-plane (py, px) =
(y mod 2^LY0, x mod 2^LX0), row y >> LY0, column x >> LX0. Sub-plane
sp = (py << LX0) + px starts at word sp * Wsp above the plane base.

The rows are read in groups. A group is the set of rows of one py that fill
one word index j of the sub-planes, that is sub-plane rows j 2^LX0 to
j 2^LX0 + 2^LX0 - 1 (fewer in the last group when R is not a multiple of
2^LX0). Once a group is in, the words j of the 2^LX0 sub-planes with that py
are written, px in increasing order, one word per cycle. Bytes that belong to
no row are written as 0. Groups run with j fastest and py slowest. For
example, at LY0 = LX0 = 1 (Wsp = 10) the first group reads bands 0 and 2 and
writes words 0 (px = 0) and 10 (px = 1).

Every word of the input plane is written exactly once per copy, and
``sched_copy_wr_*`` is not written otherwise. Ring reads are issued one per
cycle while ``mel_ring_rd_ready`` is 1, except that a group with fewer rows
than 2^LX0 delays the first read of the next group by the missing rows. The
next group reuses the staging flops of the previous one, and this delay
keeps its rows from arriving before those flops have been written out,
whatever the ring latency. With a ring latency of 2 cycles and no ring
stalls a copy takes between 44 and 75 cycles from the first ring read to the
last write. The streaming copy is described in `Streaming copy`_.

Layer handoff
-------------

A layer configuration is presented with ``sched_lcfg_valid`` and stays
constant until both tv_loop and tv_post have accepted it (each with its own
ready, in the same or in different cycles). tv_post holds the layer it works
on and one layer ahead, tv_loop the layer it works on and two ahead, and each
keeps its ready low while all its places are full.
Layer 0 is presented as soon as the check pass has passed, possibly while the
copy is still running. Layer k > 0 is presented once both units have
accepted layer k-1 and tv_loop has reported the weight stream of layer k-1 as
good, so tv_loop can start the first tile of a layer while tv_post is still
writing the layer before. The read watermark keeps those reads behind the
writes. In a streaming model "layer k-1" means the last layer presented
before it, since skipped layers are never handed over, and the counts of
reports and layer pulses count presented layers only.

tv_loop reports the stream check of every layer it accepts with one
``loop_stream_done`` pulse, in layer order, with ``loop_stream_err`` set when
the stream failed. Pooling and FC layers have no stream and report
``loop_stream_err`` = 0. The pulse can come at any time after tv_loop has
taken the layer, before or after the tile and layer pulses of that layer and
of the one before. A layer is therefore held back until the report of the
previous layer. A convolution reports once tv_wdec has decoded its first
pass, which is usually well before the column has finished the layer before
it, and a layer of another kind reports with its first term. The report of the last layer must also be in before
the model is finished, because the counts of reports restart with the next
model.

Each unit takes at most one configuration per assertion of
``sched_lcfg_valid``, so ``sched_lcfg_valid`` must be low for at least one
cycle between two configurations. tv_sched reads the next descriptor from the
slot in between, which keeps it low for longer than that anyway.

For example, while tv_post drains layer 2 and holds layer 3, tv_loop can issue
layer 3 and hold layer 4. Layer 4 has then been taken by tv_loop only, and it
stays on the bus until tv_post retires layer 2.

Models are separated by a full barrier. The first layer of a model is
presented only after ``post_layer_done`` of the previous model's last layer,
because the new copy overwrites buffer 0 and tv_post fetches its parameter
records through ``sched_slot_sel``.

Stream errors
~~~~~~~~~~~~~

A report with ``loop_stream_err`` = 1 for layer k stops the model. No further
layer is presented, and tv_det gets no ``sched_det_start`` for the model,
because the last layer is never handed over. Layer k may still be on the bus
when its report comes (tv_loop has taken it and tv_post has not), and it then
stays there until tv_post takes it. tv_sched then waits for the
``post_layer_done`` of layer k, pulses ``sched_err_stream`` once and goes on
to the next model as after a finished model. Layer k takes the place of the
last layer everywhere: the watermark counts and the full barrier end with it,
``sched_slot_busy`` holds the slot until then, and the hop end, the engine
clock and ``sched_copy_hold`` behave as for a model that ended. A hop whose
models all stopped makes no decision, so ``sched_hop_cycles`` takes c.

For example, with model 0 failing in layer 2 while tv_post still drains layer
1, layers 1 and 2 both finish, layer 3 is never presented, and model 1 reads
its header a few cycles after the ``post_layer_done`` of layer 2. Nothing of a
failed stream is kept, so the next hop runs the model again from its header.

.. list-table:: Layer configuration
   :header-rows: 1

   * - Field
     - Value
   * - ``kind``, ``kh``, ``kw``, ``sy2``, ``sx2``, ``pad_y``, ``pad_x``,
       ``clamp``, ``relu6_max``, ``w_offset``, ``w_bytes``, ``p_offset``
     - Descriptor fields as stored
   * - ``in_ch``, ``out_ch``
     - Channel counts, 1 to 256 (descriptor field plus one)
   * - ``in_buf``
     - 0 for layer 0, then alternating
   * - ``in_ly``, ``in_lx``
     - Running level before the layer
   * - ``out_ly``, ``out_lx``
     - Level after the strides (equal to the input level for GAPOOL and FC)
   * - ``sub_rows``, ``pitch_log2``, ``sub_words``
     - Model geometry
   * - ``in_plane_words``, ``out_plane_words``
     - Plane words at the input and output level, or vector words
   * - ``in_vector``, ``out_vector``
     - Input is a vector (FC), output is a vector (GAPOOL, FC)
   * - ``last``
     - Last layer of the model, whose outputs are the logits
   * - ``first``
     - Layer 0 of the model, whether or not it runs in this hop
   * - ``stream``
     - Layer of a streaming model
   * - ``in_base``
     - Full mode: first word of the model's planes in ``in_buf``. Streaming:
       first word of the newest slot of the input ring
   * - ``out_base``
     - Full mode: first word of the model's planes in the other buffer.
       Streaming: first word of the slot that receives the output step (the
       next layer's input ring at its write pointer), or the output word of
       the last layer
   * - ``tap_base``
     - Streaming, five words of 10 bits: first word of the slot that kernel
       column kx reads, for kx = 0 to 4 (kx < KW used)
   * - ``tap_live``
     - Streaming, five bits: kernel column kx reads a step of the current
       stream (not before the start)
   * - ``ring_slot``, ``ring_depth``, ``ring_words``, ``ring_steps``,
       ``ring_top``
     - Streaming input ring: slot index of the newest step, R, Ws, steps
       held (saturating at R), first word of slot R - 1
   * - ``tpool_n``
     - N of a ``TPOOL`` layer
   * - ``step_words``
     - Streaming: W_step, the words of one input step, so the bitmap word of
       a slot lies at its ``tap_base`` plus W_step
   * - ``in_bitmap``
     - Streaming: the input ring carries bitmap words (the layer's
       RING_BITMAP)
   * - ``out_bitmap``
     - Streaming: the output ring carries bitmap words (RING_BITMAP of the
       next layer, 0 for the last layer)

In a streaming layer ``in_plane_words`` and ``out_plane_words`` are the
segment lines per channel of the input and output step (2^ly), or the vector
words, ``sub_rows`` is R0, ``in_lx`` and ``out_lx`` are 0 and ``in_buf`` is
RING_BUF of the layer (the output goes to the other buffer). Absolute
addresses are given, so tv_loop and tv_post never see regions. ``tap_base``
holds the slot address for every kx < KW whose distance KW - 1 - kx is below
R, whether or not the tap is live, and 0 for the other kx. ``tpool_n`` is
passed for every streaming layer as stored, and ``step_words`` is given for
every streaming layer whether or not its ring carries bitmaps. Full-mode
layers have ``stream`` = 0 and the ring fields at 0, ``in_bitmap``,
``out_bitmap`` and ``step_words`` included, and their ``in_base`` and
``out_base`` are the model's plane bases in ``in_buf`` and in the other
buffer. ``first`` is set for layer 0 in both modes. tv_loop uses it to take
the newest bitmap of a streaming layer 0 from ``sched_copy_zero`` rather than
from tv_post.

Read watermark
~~~~~~~~~~~~~~

The watermark always describes the producer of the layer that tv_loop is
issuing. tv_loop pulses ``loop_layer_next`` when the first read of a layer
enters its output register, and tv_sched counts these pulses, the
``post_layer_done`` pulses and the ``post_tile_done`` pulses of the layer that
tv_post is draining. The counts restart for every model. With L the layer that
tv_loop issues, the producer is layer L-1, or the feature copy for L = 0.

.. list-table:: Watermark for the layer tv_loop issues
   :header-rows: 1

   * - Producer
     - ``sched_rd_wm_all``
     - ``sched_rd_wm_tiles``
   * - None yet (no layer of the model started)
     - 0
     - 0
   * - Copy (L = 0), still running
     - 0
     - 0
   * - Copy (L = 0), finished
     - 1
     - 0
   * - Layer L-1, ``post_layer_done`` seen
     - 1
     - 0
   * - Layer L-1, being drained by tv_post
     - 0
     - ``post_tile_done`` pulses of layer L-1 so far
   * - Layer L-1, tv_post still on an earlier layer
     - 0
     - 0

Both outputs are registers loaded from the counts including the pulses of the
same cycle. A new layer's watermark is therefore in place in the cycle after
its ``loop_layer_next``, which is the first cycle in which tv_loop can check
that layer's first read, and a ``post_tile_done`` raises
``sched_rd_wm_tiles`` in the next cycle. For layer 0 the flag follows the end
of the copy with one extra cycle of delay. ``sched_rd_wm_all`` is 0 whenever a
copy write is made.

For example, with tv_loop on layer 3 and tv_post done with 6 of the 10 tiles of
layer 2, ``sched_rd_wm_tiles`` is 6. tv_loop lets a read of layer 3 through
when the second word of its pair lies below word 6 of its channel's plane. An
FC layer reads a vector and waits for ``sched_rd_wm_all``, so it starts only
when its GAPOOL or FC producer has finished.

A streaming layer reads slots that the producer writes in whole words, so
every streaming layer has a full barrier: ``sched_rd_wm_tiles`` stays 0 and
``sched_rd_wm_all`` rises when the previous presented layer of the model has
been written, or for the first presented layer when the copy has finished.
The older slots of a ring were written in earlier hops.

No read can wait on its own layer's writes. tv_loop issues in order, so every
read of layer L-1 has left tv_loop before the first read of layer L is
checked. tv_post also drains in order and its tile count restarts at every
``post_layer_done``, so tiles of one layer never count for another. tv_loop
can run two layers ahead of tv_post when a layer issues nothing but
end-of-pass tokens (all of its filters pruned). The tiles that tv_post reports
then belong to layer L-2, and the watermark stays at 0 until layer L-1 is
being drained. The reverse hazard cannot occur either, because layer L+1
writes the buffer that layer L reads only after its own reads, which come
after every read of layer L.

Detection handoff
~~~~~~~~~~~~~~~~~

``sched_det_start`` pulses in the cycle after the last layer's configuration
has been accepted by both units, possibly while earlier layers still run,
with ``sched_det_model``, ``sched_det_nclass`` (N_CLASSES), ``sched_det_hop``
and ``sched_det_warm``. These outputs are registers that hold their values
from the pulse until the next decision of the hop. ``sched_det_warm`` is 1 for
a streaming model whose hop count is below WARMUP and 0 otherwise. If the
decision of model 0 has not yet answered with ``det_done``, the start of
model 1 waits for it. A model is finished at the ``post_layer_done`` of its
last presented layer, and the next model starts its header read a few cycles
later. A streaming hop whose last layer does not run makes no decision.

Skipping control
----------------

With zero-skipping on, tv_loop sends every pass request with a mask of the
input channels that are all zero in the pass's window, and tv_wdec drops the
weights of those channels. tv_loop builds the masks from the zero flags that
tv_act keeps per word, one pass ahead of its reads. tv_sched takes part in two
ways: it fixes the enable for the whole hop, and it gives the mask builder a
watermark of its own, so that no flag is read before its word is written.

.. list-table:: Ports
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``reg_zero_skip``
     - in
     - 1
     - ``CTRL.ZERO_SKIP`` from tv_reg
   * - ``sched_zero_skip``
     - out
     - 1
     - Skipping enable of the running hop (register)
   * - ``loop_mb_layer_next``
     - in
     - 1
     - Pulse when the mask builder begins a layer
   * - ``sched_mb_wm_tiles``
     - out
     - ``TV_TILE_W``
     - Builder watermark, tiles of the producer written (register)
   * - ``sched_mb_wm_all``
     - out
     - 1
     - Builder watermark, producer completely written (register)

Enable
~~~~~~

``sched_zero_skip`` is loaded from ``reg_zero_skip`` at the hop start, in
cycle v of `Hop start and overrun`_, the same event that restarts the hop
timing. It shows the new value from cycle v+1, together with the ack and the
rise of ``sched_busy``, and holds it until the next hop start. A frame that
overruns loads nothing. Reset clears the flop, and the first hop start loads
it.

For example, firmware that clears ``CTRL.ZERO_SKIP`` while a hop runs sees
that hop finish with skipping on. The next frame starts a hop with
``sched_zero_skip`` = 0, and tv_loop then builds no mask.

Builder watermark
~~~~~~~~~~~~~~~~~

The mask builder reads the zero flags of the input words of a pass before
that pass's reads are issued, so it can be up to two layers ahead of the
layer tv_loop issues, and it can also start a layer after tv_loop has. It
therefore needs a watermark for its own layer. tv_loop pulses
``loop_mb_layer_next`` once for every layer configuration it has accepted, in
order, when the builder begins that layer, also for a layer that sends no
pass request (a pooling layer) and also with skipping off.

We count these pulses beside the count of ``loop_layer_next`` pulses and
apply the rules of `Read watermark`_ to it. The ``post_layer_done`` and
``post_tile_done`` counts, the copy state and the restart at every model are
shared. With L the layer the builder works on, the producer is layer L-1, or
the feature copy for L = 0.

.. list-table:: Watermark for the layer the builder works on
   :header-rows: 1

   * - Producer
     - ``sched_mb_wm_all``
     - ``sched_mb_wm_tiles``
   * - None yet (no layer of the model begun)
     - 0
     - 0
   * - Copy (L = 0), still running
     - 0
     - 0
   * - Copy (L = 0), finished
     - 1
     - 0
   * - Layer L-1, ``post_layer_done`` seen
     - 1
     - 0
   * - Layer L-1, being drained by tv_post
     - 0
     - ``post_tile_done`` pulses of layer L-1 so far
   * - Layer L-1, tv_post still on an earlier layer
     - 0
     - 0

The timing is that of the read watermark. Both outputs are registers loaded
from the counts including the pulses of the same cycle, so the watermark of a
new layer is in place in the cycle after its ``loop_mb_layer_next``. For
layer 0 the flag rises two cycles after the last copy write, and
``sched_mb_wm_all`` is 0 whenever a copy write is made. A streaming layer has
the full barrier, so ``sched_mb_wm_tiles`` stays 0 in a streaming model.
While the builder and tv_loop are on the same layer, the two watermarks are
equal in every cycle.

For example, with tv_post done with 6 tiles of layer 3, tv_loop on layer 3
and the builder already on layer 4, ``sched_rd_wm_all`` is 1 (layer 2 is
written) while the builder watermark shows 6 tiles of layer 3. The builder
may read the flags of a pass of layer 4 once the highest word of its window
lies below word 6 of its channel's plane. The same rules make an FC mask wait
for ``sched_mb_wm_all``.

Streaming models
----------------

A streaming model (header STREAM = 1) runs every hop on the newest frame
only. Each layer reads an input ring whose slots hold the time steps it still
needs, so between hops we must remember where every ring is written and how
much of it belongs to the current stream. That state lives in flops in
tv_sched and is described below. tv_loop and tv_post see only absolute slot
addresses in the layer configuration.

Stream state
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Per
     - Meaning
   * - write pointer, 6 bits
     - position and layer
     - Slot of the layer's input ring that the next step goes to, below R
   * - steps, 7 bits
     - position and layer
     - Steps of the current stream in the ring, saturating at R
   * - phase, 1 bit
     - position and layer
     - Stride-2 (SX2) layers: 1 after an odd number of input steps
   * - hop count, 16 bits
     - position
     - Hops of the current stream, saturating at 65,535

A restart sets all of a position's state to zero. It happens on a bind or an
unbind of the position, at reset, and from the next hop after MODEL_BAD or
STREAM_BAD of a streaming model and after an overrun for every bound
streaming model. A restart from the next hop is applied in cycle v+1 of that
hop, together with a ``sched_det_clear`` pulse for the model, so it comes
before any decision of the hop. A bind or an unbind in the same hop start
restarts the position as well, and only one pulse is given.
Full-recompute models have no stream, so their errors and overruns clear
nothing.

Which layers run
~~~~~~~~~~~~~~~~

The copy gives layer 0 one input step in every hop. The run pass then walks
the layers in order, and for each layer reads its descriptor and its state:

* A layer whose input ring got a step in this hop takes it. Its newest slot
  is the old write pointer, the write pointer moves on by one (back to 0 after
  R - 1), the step count grows by one up to R, and the phase toggles if the
  layer has SX2.
* A convolution, pooling, GAPOOL, TPOOL or GRU layer, or an FC layer that
  is not the model's last, runs if it took a step and either has no SX2 or
  had phase 0 before the step. Only convolutions and pooling layers can have
  SX2, so the others run exactly when they took a step.
* The last layer, when it is an FC, runs if its ring holds at least one step
  after this, whether or not a step came in this hop. Without a new step its
  newest slot is the slot before the write pointer.
* A layer that runs is presented, and the next layer's input ring gets a
  step. A layer that does not run is not presented, and the next layer gets
  no step.

An FC that is not the last layer therefore writes one step for each of its
input steps. Behind an SX2 layer it runs only in the hops in which that
layer produced, and so does a TPOOL or a GRU behind it, which never sees the
same FC output twice (see Time pooling behind a fully connected layer in
the interface specification). The last FC still runs in every hop, so the
model gives logits in every hop. ``tv_sched_stream`` gets the one bit
``every_hop`` (KIND = FC and the last layer) and applies the convolution rule
to every other layer.

A skipped layer costs its slot read and the four cycles of the ring pipeline.
The decision follows the last layer if it runs, with ``sched_det_warm`` set
while the hop count is below WARMUP. The hop count moves on by one when the
model has finished its hop, so the first hop of a stream has count 0. The
stream state of a layer is written in the first cycle of its ring pipeline,
before the layer is presented.

For example, the reference streaming network (layer 0 with SX2, ten block
layers, GAPOOL, TPOOL and FC) runs as follows after a restart.

.. list-table::
   :header-rows: 1

   * - Hop count
     - Layer 0 state before (pointer, steps, phase)
     - Layers presented
   * - 0
     - 0, 0, 0
     - all 14, decision with ``sched_det_warm`` = 1
   * - 1
     - 1, 1, 1
     - FC only (newest slot of its ring is still slot 0)
   * - 2
     - 2, 2, 0
     - all 14
   * - 3
     - 0, 3, 1
     - FC only

Layer 0's ring has R = 3, so its pointer wraps after hop 2 while its step count
stays at 3. From hop 84 (WARMUP) on, ``sched_det_warm`` is 0.

The reference GRU network (layer 0 with SX2, GAPOOL, GRU and FC) presents
all four layers in even hops and layer 0's copy and the FC in odd hops. With
an FC between GAPOOL and the GRU, that FC runs in the even hops only.

Region bases
~~~~~~~~~~~~

When a model is selected we form its two region bases, one per buffer, from
the bindings of this hop. Per position we keep STREAM, FOOT0 and FOOT1 of the
bound image in flops, read at the bind.

.. list-table::
   :header-rows: 1

   * - Model
     - Base in buffer b
   * - Streaming, position 0
     - 0
   * - Streaming, position 1
     - 768 - FOOTb of its own image
   * - Full, position 0
     - 0
   * - Full, position 1
     - FOOTb of model 0 when model 0 is bound and streams, 0 otherwise

A full model's planes start at its base in each buffer (``in_base`` and
``out_base``), and its copy starts at the base in buffer 0. A streaming
model's ring addresses (RING_BASE, OUT_BASE) are added to the base of their
buffer. With two full models both bases are 0 and nothing changes from a
block without streaming.

Streaming checks
~~~~~~~~~~~~~~~~

The check pass keeps a running end per buffer, which starts at 0, and the
buffer of the previous layer's ring. Layer k of a streaming model is bad
unless, besides the common rules above:

* R is 1 to 64. A convolution or average pooling layer has PAD_X = KW - 1 and
  R >= KW. A TPOOL has PAD_Y = PAD_X = 0, N of 1 to 64 and R >= N.
* Ws holds the step, 64 Ws >= 2^ly IN_CH R0 bytes for a plane input at level
  ly, and Ws >= ceil(IN_CH / 64) for a vector. Since 2^ly R0 is 5 times a
  power of two, the byte count is a shift and an add.
* RING_BITMAP is set only in a CONV, DWCONV or PWCONV layer, and then Ws
  also holds the bitmap word behind the step, so Ws >= W_step + 1.
* RING_BUF differs from the previous layer's RING_BUF. Layer 0's RING_BUF is
  0, because the copy writes buffer 0 only. Behind a GRU it is the other way
  round: RING_BUF equals the GRU's RING_BUF, and R >= 2.
* RING_BASE is at or above the running end of RING_BUF, and RING_BASE + R Ws
  is at most the model's FOOT of that buffer. The end then moves to
  RING_BASE + R Ws.
* The last layer has OUT_BUF different from its RING_BUF, OUT_BASE at or
  above the running end of OUT_BUF, and OUT_BASE + ceil(OUT_CH / 64) at most
  FOOT of OUT_BUF.

W_step is the number of words of one input step, ceil(2^ly IN_CH R0 / 64)
for a plane and ceil(IN_CH / 64) for a vector. The check compares bytes and
does not need it. It is formed in the last decoder stage for ``step_words``,
as the byte count rounded up to whole words. With RING_BITMAP set the byte compare is made with Ws - 1 in place of Ws,
which is the same as Ws >= W_step + 1, and Ws = 0 fails on its own. So a
layer with Ws = W_step is accepted without the flag and rejected with it, and
Ws = W_step + 1 is accepted either way. RING_BITMAP of a full-recompute model
is never looked at, like the other ring fields.

For example, layer 1 of the reference streaming network reads 64 channels at
ly = 0 with R0 = 20, so its step is 1280 bytes and W_step = 20. Its ring needs
Ws = 21 with RING_BITMAP set and Ws = 20 without. Layer 0's step is the 40
bytes of one frame, so W_step = 1 and the flag needs Ws = 2.

R Ws is a 7 x 8 bit product taken in the second decoder stage from the
registered slot word, and the compares use it a cycle later. During the check
pass we also keep, for every layer, the absolute word of its ring slot at the
write pointer and its RING_BITMAP. That word is where the layer before writes
its output step (``out_base``), and for layer 0 it is the target of the copy.
The flag becomes the layer before's ``out_bitmap``. Neither can change
between the check pass and the hand-off, because a ring only moves when its
own layer takes a step, which is after the layer before has been configured,
and the descriptor cannot change while its slot is in use.

Ring fields
~~~~~~~~~~~

The run pass sends each streaming layer through a four-stage ring pipeline
after its descriptor result. With n the newest slot and abs the ring's
region base plus RING_BASE:

* ``in_base`` = abs + n Ws, ``ring_slot`` = n, ``ring_steps`` the step count
  after this hop's step, ``ring_top`` = abs + R Ws - Ws.
* For tap column kx < KW with distance d = KW - 1 - kx < R,
  ``tap_base`` = abs + ((n - d) mod R) Ws, where the modulo is one conditional
  add of R Ws, and ``tap_live`` = d < ``ring_steps``.
* ``out_base`` is the ring slot kept from the check pass for the next layer,
  or the region base of OUT_BUF plus OUT_BASE for the last layer.
* ``out_bitmap`` is the RING_BITMAP kept from the check pass for the next
  layer, or 0 for the last layer, whose output word carries no bitmap.

n Ws is a 6 x 8 bit multiply from flops, and the products d Ws are shifts and
one add. No ring field is computed from a RAM output in the same cycle.

GRU state
~~~~~~~~~

A GRU reads its state h from word 0 of the previous slot of its output ring,
which is the next layer's input ring. The check pass keeps, for every layer,
the absolute word of its ring's previous slot, region base + RING_BASE +
((p - 1) mod R) Ws with p the write pointer, and whether the ring holds a
step of the current stream (step count not 0). The hand-off of a GRU takes
both of the next layer from these caches, as ``out_base`` takes its write
slot.

.. list-table::
   :header-rows: 1

   * - Field
     - Value in a GRU
     - In every other layer
   * - ``sched_lcfg_w8``
     - W8 (1)
     - W8 of the descriptor
   * - ``sched_lcfg_h_base``
     - Word of the previous slot of the output ring, region base included
     - 0
   * - ``sched_lcfg_h_live``
     - 1 when the output ring holds a step of the current stream
     - 0

The values cannot change between the check pass and the hand-off, because
the next layer takes its step only after the GRU has been presented and
written. For a GRU whose output ring has R = 3, Ws = 1 and base word 15, the
first hop of a stream gives ``h_base`` = 17 (slot 2, before the pointer 0)
with ``h_live`` = 0, so tv_loop masks every h read. The GRU writes slot 0, the
next layer takes that step, and the GRU's next run gives ``h_base`` = 15
with ``h_live`` = 1.

tv_post gets a GRU through the usual fields. ``kind`` is GRU, ``clamp`` 3,
``out_ch`` H, ``in_buf`` the GRU's RING_BUF, which is also the buffer it
writes, ``out_base`` the write slot of the output ring, ``out_vector`` 1,
``last`` 0 and ``out_bitmap`` 0. The latter holds because the next layer
takes a vector, so it is no convolution and its ring carries no bitmap.

Streaming copy
~~~~~~~~~~~~~~

The copy of a streaming model reads the same 40 rows in the same order as a
full copy (py slowest, row fastest) but keeps only byte 63 of each row, the
newest frame. In that order the i-th row to arrive belongs at byte i of the
step, since band y sits at byte (y mod 2^LY0) R0 + (y >> LY0). After the 40th
row the copy writes one word at the slot of layer 0's ring at its write
pointer, with bytes 40 to 63 zero. The ring read protocol and
``sched_copy_hold`` work as for a full copy, and the copy takes 41 cycles plus
the ring latency with no ring stalls.

When layer 0 has RING_BITMAP set, the copy writes the slot's bitmap word in
the cycle after the step, at slot word 1 (the step of one 40-byte frame is
one word). Bit 0 of it is 1 when all 40 band bytes of the frame are zero, and
every other bit is 0, because layer 0 has a single input channel. The copy
then makes exactly two writes and takes one cycle more. Without the flag it
writes the step alone, as before, and slot word 1 is not touched.

``sched_copy_zero`` is the same zero bit as a register for tv_loop's mask
builder, which takes the newest bitmap of layer 0 from it instead of reading
the word back. It is loaded at every streaming copy, whether or not layer 0's
ring carries bitmaps, and shows the new value from the cycle of the step
write, which is before the copy ends and so before layer 0's barrier opens.
It holds until the next streaming copy writes its step, a full copy leaves
it unchanged, and reset clears it. tv_loop looks at it only for a streaming
layer 0 with ``in_bitmap`` set and only once that layer's barrier has opened,
so it always sees the bit of its own model's copy. The next model's copy
starts only after this model has finished.

For example, in a silent stretch every band of the newest frame is zero. The
copy writes the step word with 64 zero bytes and then the bitmap word 1, and
``sched_copy_zero`` is 1 until the next hop's copy finds a nonzero band.

Engine clock
------------

``sched_eng_clk_en`` is 1 from cycle v+2 of a hop start until cycle c+4 of
its end, and 0 between hops. We keep the gate open until the hop has ended
rather than closing it at the last write, because the transfer of the logits
from tv_post is not visible at the tv_sched ports. The copy and every layer
configuration lie inside this window.

Verification
------------

The unit testbench (``make test-sched``) runs tv_sched with stand-ins for
tv_mel, tv_dma, tv_loop, tv_post and tv_det, at ring latencies of 1 to 4
cycles. The tv_loop and tv_post stand-ins hold two layers each, take configs
at random, and pulse ``loop_layer_next``, ``post_tile_done`` and
``post_layer_done`` as the real units do. The tv_loop stand-in reports each
layer's stream a few cycles after taking it, after its first read, or after
tv_post has written it, chosen at random per layer. A tile of the tv_loop stand-in waits
on the watermark for its share of the input words, and its last tile needs
the whole input. In every cycle the testbench compares the watermark with its
own count of the producer's tiles, and checks every read against the words
actually written. Deep models with a slow drain and layers that read nothing
make tv_loop run two layers ahead of tv_post. The test fails unless it has
seen early handoffs, layers starting two layers ahead, reads let through by
the tile count alone, layer 0 waiting for the copy and an FC layer waiting for
its producer.

A stand-in for the mask builder pulses ``loop_mb_layer_next`` for every
layer the tv_loop stand-in takes, either as soon as it can or only after the
tv_loop stand-in has started that layer, chosen at random per layer or fixed
for a hop. In the builder hops and the streaming cases it also builds one mask
per tile, waiting on the builder watermark for the tile's share of the input
words, and the tv_loop stand-in reads a tile only after its mask. In every
cycle the testbench compares the builder watermark with its own count of the
producer's tiles. Between models it allows the old value until the restart
and then checks that the watermark stays closed and is closed at every copy
write, and for layer 0 it checks that the flag is open two cycles after the
last copy write. These hops run both models with full and deep images, slow
drains, layers that read nothing and stream errors in either model. A
streaming model at LY0 = 2, whose convolutions write two tiles, gives the
half-written producers that the full barrier must hide. The test fails unless
it has seen layers begun ahead of and behind tv_loop, masks let through by the
tile count alone, waits for the copy and for a vector producer, builder
layers in model 1 and in streaming models, a restart between models, and a
half-written streaming producer.

``reg_zero_skip`` flips at random every 1 to 40 cycles through the whole run.
At every hop start the testbench expects ``sched_zero_skip`` to take the value
of the frame cycle, and in every other cycle to hold it. It fails unless hops
have started with both values and the input has flipped during hops.

Stream errors are planted in the first layer, in middle layers of a ten-layer
model with a slow drain, in model 0's last stream layer while model 1 waits,
in model 1 alone, in both models of a hop and in two hops in a row. The
testbench checks that no layer is offered before the good report of the layer
before it or after a failed report, that the failed model hands off exactly
its layers up to the failing one and starts no decision, that
``sched_err_stream`` pulses once per failed model and hop after the failing
layer was written, that the other model runs and decides normally, and the
hop's ``sched_hop_cycles``. It fails unless errors have landed while the
previous layer was draining, before and after the failing layer was written,
and with model 1 waiting. Check cases cover RELU6_MAX of 127, 128 and 255 and
an IMAGE_BYTES equal to, smaller than and larger than the loaded size.
The bound checker asserts that nothing is offered after a failed report
except the failing layer still on the bus, that no decision starts, and that
one ``sched_err_stream`` follows before the hop ends.

The streaming cases run a six-layer causal network (a strided 3 x 3
convolution, depthwise and pointwise layers, GAPOOL, TPOOL of 4 and FC) over
nine hops at position 0, then try to bind a full model with a 768-word
footprint beside it (refused with ``sched_err_bind``), bind a second stream
at position 1 and run both for five hops, force an overrun, and then bind a
small full model at position 1, whose planes and copy must start at the
stream's footprint. The
testbench keeps its own stream state from the run rule, and for every hop
compares the list of presented layers and all their ring fields, the one
copy word and its bytes, and the decision with its ``sched_det_warm``. It
checks that the overrun hop runs unchanged, that the next hop restarts both
streams, and that each model gets exactly one ``sched_det_clear``. The
watermark checker expects a full barrier for streaming layers. Fifteen images
that break one streaming rule each (LX0, FOOT0, layer 0's ring buffer,
PAD_X, R < KW, a short slot, two rings in one buffer, a ring below the
running end or past the footprint, TPOOL N against R and 0, R = 65, the
output word beside the last ring, a strided TPOOL, and TPOOL in a full model)
must raise ``sched_err_model`` in every hop with no hand-off, and a bad
stream must owe its restart and detector clear to the next hop.

Ring bitmaps get their own streaming cases. The six-layer network is given
RING_BITMAP on its three convolutions, with each of their slots one word
longer, and a ten-layer version with three depthwise blocks carries bitmaps
on its seven convolutions. The ten-layer network runs at position 0 beside
the six-layer one for nine hops, and then at position 1 beside the network
without bitmaps for six hops, over newest frames that are random, all zero,
or zero except one band. The six-layer networks' last layer therefore comes
after a model whose layer 6 carries a bitmap, and its ``out_bitmap`` must
stay 0. The testbench computes W_step, ``in_bitmap``, ``out_bitmap`` and
``first`` of every hand-off from the descriptors, and expects each copy with
the flag to write the step and then the bitmap word at slot word 1, with bit
0 set exactly for the all-zero frames. ``sched_copy_zero`` must show the
frame's zero bit at the copy's writes. The model without bitmaps must write
one word and leave slot word 1 alone, while its ``sched_copy_zero`` still
follows its frames. The test fails unless bitmap words of both values have
been checked.

A reference function in the testbench applies the two bitmap rules to an
image, and a set of images, each otherwise legal, is run against it for
three hops each: RING_BITMAP on GAPOOL and on TPOOL with room for the word
(rejected), RING_BITMAP set on every layer of a full-recompute model (ignored,
and the hand-offs equal those without it), a depthwise ring with Ws = W_step
and with Ws = W_step + 1, each with and without the flag, and layer 0's ring
of one word with the flag. Of the depthwise rings only Ws = W_step with the
flag is rejected. Each case also states the verdict it is meant to have, and
the test fails when the reference function disagrees with it.

INT8 dense and GRU layers have their own cases. A seven-layer network whose
head is GAPOOL, an INT8 FC, a GRU and an INT8 FC runs for eight hops at
position 0 beside a network whose head is GAPOOL, FC, TPOOL of 4 and FC,
then through an overrun and five restarted hops, and then a GRU of 64 units
runs at position 1 beside the FC and TPOOL network for seven hops, with a
rebind of the same slot in the middle. The testbench expects an FC that is
not the last layer, and everything behind it, to be presented only in the
hops in which layer 0 produced, and a GRU's ``h_base`` and ``h_live`` from
its own record of the output ring's pointer and count. It also checks
``w8``, ``clamp``, ``out_ch``, ``p_offset`` and ``out_vector`` of every
streaming hand-off. The test fails unless it has seen GRU hand-offs with
``h_live`` 0 and 1, and a non-last FC that ran and one that rested.

Thirty-two images, each at a rule's limit or one step past it, are run for
three hops each against a reference function that applies the INT8 and GRU
rules: the GRU network, a GRU in a full model, H of 64 and 65, W8 on a
pointwise convolution, on GAPOOL and on a full-model convolution, a GRU
without W8 or without CLAMP 3, CLAMP 3 on an FC, a GRU as layer 0, with a
plane input or as the last layer, output rings of R = 1 and R = 2 and one in
the other buffer, GRU and W8 FC dense areas that end at the image end and one
word past it, a GRU W_BYTES one short, H = 33 with blocks of 32 and of 64
bytes, GRU records that end at the image end and 8 bytes past it, an
unaligned GRU W_OFFSET, a padded GRU, KIND 8 in a stream, a W8 FC of 40
outputs with the INT4 and with the INT8 dense size, and W8 FCs in a full
model with 12 and with 40 outputs. Each case states the verdict it is meant
to have, and the test fails when the reference function disagrees.

The bound checker also asserts that ``sched_zero_skip`` changes only in the
ack cycle of a hop start and then equals ``reg_zero_skip`` of the cycle
before, and, for the builder watermark, that ``sched_mb_wm_tiles`` is 0
whenever ``sched_mb_wm_all`` is 1 or the model streams, that
``sched_mb_wm_all`` is 0 at every copy write, that the tiles move only with a
tile, layer or builder pulse, that within one builder layer of one model the
flag never falls and the tiles never decrease, and that both watermarks are
equal while the builder and tv_loop have counted the same number of layers.

The stream checker counts, for every position and layer, the steps taken
since the last restart, and checks the stream state against that count. Every
write pointer stays below R, every step count is the count saturated at R,
and the phase flop of an SX2 layer is the parity of the count (0 for other
layers). A layer runs by the rule above, so a stride-2 layer runs exactly
when its phase was 0. A restart leaves every pointer, count, phase and the hop
count of the position at zero in the next cycle, and no tap whose distance is
not below the count is live. The checker also asserts what the ring pipeline
needs from tv_sched: the layer and its ring fields are held from the cycle
before the start until the result, no write or restart falls in that cycle,
a restart never meets a layer in the pipeline, and a layer's ring fields
change only with a restart. The warm-up checker asserts that every decision
carries the ``sched_det_warm`` of its model's hop count, and the copy checker
that a streaming copy makes no full-mode write job. The copy checker also
asserts that a streaming copy whose layer 0 has RING_BITMAP set writes slot
word 1 exactly once, right after the step word, with bit 0 equal to the zero
test of the 40 band bytes and every other bit 0, that a copy without the flag
makes exactly one write, and that ``sched_copy_zero`` changes only with a
streaming step write. The layer configuration checker holds ``in_bitmap``,
``out_bitmap``, ``step_words`` and ``first`` stable with the other fields
while ``sched_lcfg_valid`` waits. It also asserts that ``in_bitmap``,
``out_bitmap`` and ``step_words`` are 0 in a full-recompute layer, that
``in_bitmap`` comes only with a convolution, that the last layer has no
``out_bitmap``, and that ``step_words`` of a streaming layer is not 0. For
INT8 and GRU layers it asserts that ``w8`` comes only with an FC or a GRU,
that CLAMP 3 comes exactly with a GRU, that a GRU is presented only in a
stream, with ``w8``, ``out_vector``, no ``last``, no ``out_bitmap`` and H of
1 to 64, and that every other layer has ``h_base`` and ``h_live`` at 0. The
stream checker asserts that the previous slot and the step presence handed
to a layer are those kept at the check of the layer behind it, with the
presence taken from its own step count.
