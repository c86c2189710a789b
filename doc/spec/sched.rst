Scheduler (tv_sched)
====================

tv_sched starts a hop on every frame from tv_mel, applies pending binds, and
runs model 0 and then model 1, each if it is bound. For each model it reads
and checks the header and the layer descriptors from the model's slot, copies
the feature map of the model's channel into activation buffer 0, hands the
layers one at a time to tv_loop and tv_post, and asks tv_det for a decision
when the last layer starts. It also owns the enable of the engine clock gate.
tv_sched runs on ``clk``.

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
   * - ``reg_bind_*``, ``sched_bound`` to ``sched_err_bind``
     - tv_reg
     - Binds, status, hop results and error pulses
   * - ``sched_slot_*``, ``dma_slot_*``
     - tv_dma
     - Descriptor reads from the model's slot
   * - ``sched_copy_wr_*``
     - tv_act
     - Feature copy writes into buffer 0
   * - ``sched_lcfg_*``, ``loop_lcfg_ready``, ``post_lcfg_ready``
     - tv_loop, tv_post
     - Layer configuration
   * - ``post_tile_done``, ``post_layer_done``, ``sched_rd_wm_*``
     - tv_post, tv_loop
     - Layer progress and read watermark
   * - ``sched_det_*``, ``det_done``
     - tv_det
     - Decision requests and model clears
   * - ``sched_eng_clk_en``
     - tv_clock_gate
     - Engine clock enable

Hop start and overrun
---------------------

tv_mel raises ``mel_frame_valid`` and holds it until it sees
``sched_frame_ack``. Let v be the first cycle in which tv_sched sees the
frame. The ack is a one-cycle pulse in cycle v+1, and tv_mel must drop
``mel_frame_valid`` in cycle v+2, because a frame still offered then counts as
a new one. What happens depends on ``sched_busy`` in cycle v.

* ``sched_busy`` = 0. The frame starts a hop. In cycle v+1 ``sched_copy_hold``
  and ``sched_busy`` rise, due binds are applied and the hop number
  ``mel_frame_hop`` of cycle v is kept for the decisions of this hop.
* ``sched_busy`` = 1. The frame is an overrun. ``sched_err_overrun`` pulses
  in cycle v+1, no bind is applied and nothing runs.

``sched_copy_hold`` stays high until the last ring row of the last feature
copy of the hop has been returned, or until it is clear that no further copy
will be made (the remaining models are unbound or fail their header check).

The hop ends in cycle c, the first cycle in which every bound model has been
finished or skipped and no decision is outstanding. If no model is bound, c
is at most 8 cycles after v+1. In cycle c+1 ``sched_hop_done`` pulses and
``sched_busy`` falls. ``sched_hop_cycles`` then takes the value d - (v+1),
where d is the cycle of the last ``det_done`` of the hop, or c when the hop
made no decision. It holds that value until the next hop ends. Note that d
can come before c, because tv_post may finish its last layer after the
logits have gone to tv_det.

Binds
-----

tv_reg sends ``reg_bind_valid`` only for a bind it has accepted. The bind
becomes the model's pending bind in the next cycle and replaces any older
pending bind of that model. A pending bind is due at a hop start if it arrived
in cycle v-1 or earlier and ``mel_frame_hop`` >= AT_HOP (32-bit unsigned). A
bind that arrives in cycle v itself waits for a later hop. A due bind is
applied in cycle v+1 as follows.

* Slot 3 unbinds the model.
* A slot that ``dma_slot_valid`` shows valid in cycle v binds the model to
  that slot and channel, and ``sched_det_clear`` pulses for the model.
* Any other slot drops the bind. ``sched_err_bind`` pulses and the model keeps
  its old slot.

In every case the pending bind is removed. Both models can apply a bind at the
same hop start, and then they share one ``sched_err_bind`` pulse.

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
   * - ``sched_err_overrun``, ``sched_err_model``, ``sched_err_bind``
     - One-cycle error pulses (OVERRUN, MODEL_BAD, BIND_INVALID).

Model processing
----------------

A model is processed in four steps.

1. The header (slot word 0) is read and checked. A bad header aborts the
   model at once.
2. The feature copy starts, and in parallel every layer descriptor (slot
   words 1 to N_LAYERS) is read once and checked in layer order.
3. If any check failed, tv_sched waits for the copy to finish, pulses
   ``sched_err_model`` once and moves on to the next model. No layer of that
   model is handed off and tv_det gets no start.
4. Otherwise each descriptor is read again, turned into a layer
   configuration and handed to tv_loop and tv_post.

``sched_slot_sel`` holds the slot of the model being processed and changes
only between models. Slot reads use the request and grant protocol with one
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

Layer checks
~~~~~~~~~~~~

The checks walk the layers with a running level (ly, lx), which starts at
(LY0, LX0), and a running input shape, which starts as a plane with one
channel. Layer k is bad unless all of the following hold, where IN_CH and
OUT_CH are the descriptor fields plus one and B = IMAGE_BYTES - 8:

* KIND <= 5, KH and KW are 1 to 5, PAD_Y and PAD_X are at most 4, CLAMP is
  not 3.
* IN_CH equals the channel count of the running input shape.
* PWCONV has KH = KW = 1 and both pads 0.
* DWCONV, AVGPOOL and GAPOOL have IN_CH = OUT_CH.
* CONV, DWCONV, PWCONV, AVGPOOL and GAPOOL take a plane. FC takes a vector
  and has KH = KW = 1.
* GAPOOL and FC have SY2 = SX2 = 0. SY2 needs ly >= 1 and SX2 needs lx >= 1.
* A plane input fits: IN_CH * Wsp * 2^(ly+lx) <= 768. A plane output fits:
  OUT_CH * Wsp * 2^(ly'+lx') <= 768, with (ly', lx') the level after the
  layer's strides.
* P_OFFSET is a multiple of 8 and P_OFFSET + 8 OUT_CH <= B.
* CONV, DWCONV and PWCONV have W_OFFSET + W_BYTES <= B. FC has W_OFFSET a
  multiple of 32, W_OFFSET + W_BYTES <= B and
  W_BYTES >= 32 ceil(OUT_CH / 64) IN_CH.
* The last layer (k = N_LAYERS - 1) is a GAPOOL or an FC with
  OUT_CH = N_CLASSES.

After the layer, the level becomes (ly', lx') and the input shape becomes
OUT_CH channels, a vector after GAPOOL and FC and a plane otherwise. Vector
capacity needs no check, because 256 channels take four words. Note that the
number of stride-2 layers is limited only by the levels, so a fourth stride-2
layer is legal when LY0 + LX0 >= 4 and the planes fit.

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
level (LY0, LX0). Ring row y holds band y, byte x being frame x (oldest first).
Pixel (y, x) goes to sub-plane (py, px) = (y mod 2^LY0, x mod 2^LX0), row
y >> LY0, column x >> LX0. Sub-plane sp = (py << LX0) + px starts at buffer
word sp * Wsp.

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
last write.

Layer handoff
-------------

A layer configuration is presented with ``sched_lcfg_valid`` and stays
constant until both tv_loop and tv_post have accepted it (each with its own
ready, in the same or in different cycles). Layer 0 is presented as soon as
the check pass has passed, possibly while the copy is still running. Layer
k > 0 is presented only after ``post_layer_done`` of layer k-1, so a layer
never starts while the previous one is still writing. tv_sched cannot see
when tv_loop moves from one layer to the next, so this full barrier is used
between all layers.

.. list-table:: Layer configuration
   :header-rows: 1

   * - Field
     - Value
   * - ``kind``, ``kh``, ``kw``, ``sy2``, ``sx2``, ``pad_y``, ``pad_x``,
       ``clamp``, ``relu6_max``, ``w_offset``, ``p_offset``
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
   * - ``last``, ``model``
     - Last layer of the model, model index

Read watermark
~~~~~~~~~~~~~~

``sched_rd_wm_all`` is 0 while a feature copy runs, from the cycle after the
header check passes until the cycle after the last copy write, and 1
otherwise. Because of the barrier, layer 0 waits for the
copy and every later layer finds its input complete. ``sched_rd_wm_tiles``
counts the ``post_tile_done`` pulses since the last ``post_layer_done`` (or
since reset) and saturates at 1023.

Detection handoff
~~~~~~~~~~~~~~~~~

``sched_det_start`` pulses in the cycle after the last layer's configuration
has been accepted by both units, with ``sched_det_model``, ``sched_det_nclass``
(N_CLASSES) and ``sched_det_hop``. If the decision of model 0 has not yet
answered with ``det_done``, the start of model 1 waits for it. A model is
finished at the ``post_layer_done`` of its last layer, and the next model
starts its header read a few cycles later.

Engine clock
------------

``sched_eng_clk_en`` is 1 from cycle v+2 of a hop start until cycle c+4 of
its end, and 0 between hops. We keep the gate open until the hop has ended
rather than closing it at the last write, because the transfer of the logits
from tv_post is not visible at the tv_sched ports. The copy and every layer
configuration lie inside this window.
