Loop sequencer (tv_loop)
========================

tv_loop walks the layers of a model and turns every weight term into one
activation read. For a convolution it asks tv_wdec for one pass over the
weights per output tile, follows the term stream tile by tile, and computes
for each term the input word pair, funnel offset and lane mask that bring
each lane its input pixel. For pooling it makes the +1 terms itself, and for a
fully connected layer it broadcasts one input byte per term. In a streaming
model the same machinery works on one time step: a tile is one segment line
of one output channel, and every kernel column reads its own ring slot. A GRU
step is five passes with the lanes as hidden units: a state pass that tv_loop
makes itself and four INT8 dense gate passes from tv_wdec. The unit runs on
the engine clock ``eclk``.

Layer configs
-------------

tv_loop holds the layer its term stream is on and two layers ahead, and keeps
``loop_lcfg_ready`` low while all three places are full. A config is
taken in a cycle with ``sched_lcfg_valid`` and ``loop_lcfg_ready`` high. The
config bus stays up until tv_post has taken the same config, so tv_loop takes
at most one config per valid assertion and is ready again only after
``sched_lcfg_valid`` has been low for a cycle. tv_sched must therefore drop
``sched_lcfg_valid`` for at least one cycle between two configs.

The fields used are the kind, KH, KW, strides, pads, channel counts (1 to 256,
not minus one), W_OFFSET, W_BYTES (``sched_lcfg_w_bytes``), ``in_buf``,
``in_base``, the input and output levels, the sub-plane geometry
(``sub_rows`` R, ``pitch_log2`` log2 P, ``sub_words`` Wsp), the input and
output plane sizes in words and ``in_vector``. A streaming layer
(``stream`` = 1) also uses ``tap_base`` and ``tap_live``, and a ``TPOOL``
layer the ring fields ``ring_slot``, ``ring_depth``, ``ring_words``,
``ring_steps``, ``ring_top`` and ``tpool_n``. In a streaming layer R is the
segment height R0 = 40 >> LY0, and the plane sizes count segment lines per
channel (2^ly) or vector words. A fully connected layer also uses ``w8``, and
a GRU (KIND 7) uses ``h_base`` and ``h_live``. For a GRU, IN_CH is I, OUT_CH
is H, and ``in_base`` is the first word of the newest input step, as for a
streaming FC. Of the other fields a GRU uses only KIND, KH, KW, W_OFFSET,
W_BYTES and ``in_buf``.

.. list-table:: Config fields of INT8 and GRU layers
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``sched_lcfg_w8``
     - 1
     - The descriptor's W8, INT8 dense weights (FC and GRU)
   * - ``sched_lcfg_h_base``
     - 10
     - Word 0 of the previous slot of the GRU's output ring, region base
       included
   * - ``sched_lcfg_h_live``
     - 1
     - That slot holds a step of the current stream

Pass requests
-------------

A convolution (CONV, DWCONV, PWCONV) gets one pass request per output tile,
``out_plane_words`` in all, and a fully connected layer gets one. Pooling
layers (AVGPOOL, GAPOOL, TPOOL) send none. The request carries KIND,
W_OFFSET, W_BYTES, KH * KW, IN_CH and OUT_CH of its layer and the pass's
dead-input mask (see `Dead-input masks`_), and stays stable until
``wdec_pass_ready``. The first request of a streaming convolution with
bitmap words goes out before its mask is final (see `Late masks`_). ``loop_pass_first`` is set on the first request of
each layer and on no other. That is tile 0 in full mode, output segment 0 in
a streaming layer, the only pass of an FC layer and the R pass of a GRU.
Requests run ahead of the term stream by as much as tv_wdec takes, and may
already belong to either of the two layers held behind the one that still
streams. A
GRU gets four requests (see `GRU steps`_). An FC with W8 set gets one
request with ``loop_pass_w8`` = 1 and is otherwise handled exactly as an INT4
FC, and every request of another kind has ``loop_pass_w8``,
``loop_pass_h_ch`` and ``loop_pass_dead_h`` at 0.

Terms of a convolution pass belong to the tile given by the number of EOP
tokens seen so far in the layer. Tiles follow storage order, so tile t is word
t of the output plane: output sub-plane sp = t / Wsp with sp = (py << lx_out)
+ px, and word j = t mod Wsp of that sub-plane. We keep t, j, px and py as
counters and never divide. In a streaming layer tile t is output segment
sg' = t, so pass t covers segment t of every output channel, and py steps
with every tile.

Read rules
----------

Each term or token becomes one read on ``loop_rd_*``, in the order the terms
were taken. ``loop_rd_buf`` is the layer's ``in_buf``, and the tag repeats the
term. Word indices are taken modulo 1024.

.. list-table:: Read per layer kind
   :header-rows: 1

   * - Term
     - ``loop_rd_word``
     - ``loop_rd_offset``
     - ``loop_rd_mask``
     - ``loop_rd_bcast``
   * - Convolution and average pooling tap
     - in_base + floor(B / 64), B below
     - B mod 64
     - padding, outside and tail lanes
     - 0
   * - Global average pooling, channel c, word t
     - in_base + c * in_plane_words + t
     - 0
     - tail lanes of the word
     - 0
   * - Fully connected, input i (both modes)
     - in_base + (i >> 6)
     - i & 63
     - none
     - 1
   * - Streaming convolution and average pooling tap
     - floor(B / 64), B below
     - B mod 64
     - lanes from R0 up, rows outside the segment, dead taps
     - 0
   * - Streaming global average pooling, channel c, segment sg
     - floor(B / 64), B = 64 in_base + (sg * IN_CH + c) * R0
     - B mod 64
     - lanes from R0 up
     - 0
   * - ``TPOOL``, word g, term i
     - first word of slot (ring_slot - i) mod ring_depth, plus g
     - 0
     - every lane when i >= ring_steps, else channels from IN_CH up
     - 0
   * - GRU state term
     - h_base
     - 0
     - every lane when h_live = 0, else lanes from H up
     - 0
   * - GRU element x_i
     - in_base + (i >> 6)
     - i & 63
     - lanes from H up
     - 1
   * - GRU element h_u
     - h_base
     - u
     - every lane when h_live = 0, else lanes from H up
     - 1
   * - EOP token
     - 0
     - 0
     - all lanes
     - 0

In full mode ``in_base`` is the model's plane base in ``in_buf``. It is 0
except for a full model at position 1 while model 0 streams (see Regions in
the interface specification). In a streaming FC layer it is the first word
of the newest slot of the input ring.

Full-mode taps
~~~~~~~~~~~~~~

For a tap of a convolution or an average pooling tile, take the tap as ky =
tap / KW and kx = tap mod KW (found by comparing with KW, 2KW, 3KW and 4KW),
the channel c as IN (CONV, PWCONV) or OC (DWCONV, AVGPOOL), and on each axis
the tap offset k = kidx - PAD and the stride s. With the output phase p (py or
px) and l_in the input level on that axis, the input phase is (s*p + k) mod
2^l_in and the shift is floor((s*p + k) / 2^l_in), both taken from the two's
complement value. The input sub-plane is sp_in = (phase_y << lx_in) +
phase_x and the tap reads the 64-byte run that starts at byte

    B = 64 * (c * in_plane_words + sp_in * Wsp) + 64 * j + shift_y * P + shift_x

of the model's planes, that is, byte 64 * in_base + B of the input buffer.
Lane l reads byte B + l. A lane is masked (reads zero) when its output byte
64j + l is a tail byte of the sub-plane (64j + l >= R * P), or when its source
row r + shift_y or source column col + shift_x falls outside 0..R-1 or
0..P-1, where r = (64j + l) >> log2 P and col = (64j + l) mod P are the
output row and column in the sub-plane.

For example, a 3x3 stride-1 convolution with pad 1 at level (0, 0) has R =
40, P = 64 and Wsp = 40. Tile 5 is row 5. Its tap 0 (ky = kx = 0) has shift_y
= shift_x = -1, so input channel 2 is read from B = 64 * (2 * 40) + 64 * 5 - 64
- 1 = 5375, word 83 at offset 63 with an ``in_base`` of 0. Lane 0 needs
column -1 and is masked, lanes 1 to 63 read columns 0 to 62 of row 4.

B can be negative for channel 0 of sub-plane 0 when the run starts in the
padding above the plane. ``loop_rd_word`` then carries in_base + floor(B /
64) modulo 1024 (-1 reads as 1023 when ``in_base`` is 0), and the second word
of the pair is that value plus one modulo 1024. Every lane that would come
from a word below 0 or above 767 is masked, so tv_act can return anything for
such a word.

Streaming taps
~~~~~~~~~~~~~~

A streaming tap reads one segment line of the slot that its kernel column
kx reads. ``tap_base`` holds the first word of that slot for each kx (field
kx, 10 bits each) and ``tap_live`` bit kx tells whether the slot holds a step
of the current stream. The y axis works as in full mode with the output
segment sg' = t as the phase: k = ky - PAD_Y, s = 2 with SY2, l_in = in_ly,
input segment sg = (s*sg' + k) mod 2^l_in and shift = floor((s*sg' + k) /
2^l_in). With c chosen as in full mode the run starts at byte

    B = 64 * tap_base[kx] + (sg * IN_CH + c) * R0 + shift

of the input buffer, and lane l reads row l + shift of the line. Lane l is
masked when l >= R0, when l + shift lies outside 0..R0-1, or when
``tap_live`` bit kx is 0. There is no x padding to mask, because a step
before the stream start is a dead tap.

The address pipeline forms (sg * IN_CH + c) * R0 without a general multiply.
The layer config keeps IN_CH * R0, which the three bits of sg select and add,
and c * 5 is shifted by log2(R0 / 5). All byte arithmetic is modulo 2^16,
because only bits 15:6 (the word) and 5:0 (the offset) leave the pipeline.

For example, the first layer of the reference streaming network is a 3x3
convolution with SY2 and SX2 at LY0 = 1, so R0 = 20, l_in = 1 and IN_CH = 1,
with PAD_Y = 1. Take its input ring at word 0 with three slots of one word
and the newest step in slot 1, so ``tap_base`` is 2, 0 and 1 for kx = 0, 1
and 2. For the only output segment sg' = 0, tap ky = 0 has s*sg' + k = -1,
hence sg = 1 and shift = -1. At kx = 2 it reads B = 64 + 20 - 1 = 83, word
1 at offset 19. Lane 0 (row -1) is masked, lanes 1 to 19 read rows 0 to 18
of segment 1 (bands 1, 3, ..., 37), and lanes 20 to 63 are masked. In hop 0
of the stream kx = 0 and 1 read steps -2 and -1, so only bit 2 of
``tap_live`` is set and their reads are fully masked.

Pooling terms
-------------

For AVGPOOL we make, per output tile and per channel c, one term per tap with
``neg`` = 0, ``shift`` = 0, ``oc`` = c, ``first`` on tap 0 and ``last`` on the
last tap, and after the last channel of the tile an EOP with ``empty`` = 0.
The reads follow the tap rules above, in both modes.

For GAPOOL we make, per channel c, one term per input plane word t
(0 .. in_plane_words - 1) with ``first`` at t = 0 and ``last`` at the last
word, ``oc`` = c and tile 0. One EOP with ``empty`` = 0 follows the last
channel. The tail lanes of the last word of each sub-plane are masked. In a
streaming layer t runs over the input segments sg = 0 .. 2^ly - 1 instead,
and each term reads segment line sg of channel c in the newest slot.

``TPOOL`` makes, for each 64-channel word g = 0 .. ceil(IN_CH / 64) - 1,
N = ``tpool_n`` terms i = 0 .. N - 1, followed after the last word by one
EOP with ``empty`` = 0. Term i reads word g of the step i slots before the
newest one, with ``neg`` = 0, ``shift`` = 0, ``oc`` = g, tile 0, ``first`` at
i = 0 and ``last`` at i = N - 1. Lane l is channel 64g + l, so the read is
neither broadcast nor shifted. We walk the slots from ``in_base`` (the newest
slot) back by ``ring_words`` per term and go from slot 0 to ``ring_top``
(the first word of slot R - 1) by comparing the slot index with 0, so no
multiply or modulo is needed. Terms with i >= ``ring_steps`` belong to steps
before the stream start and are fully masked, and so are the lanes of
channels from IN_CH up.

For example, a ``TPOOL`` of N = 32 over 64 channels with its ring at word 100,
32 slots of one word and the newest step in slot 5, after six steps of the
stream, reads words 105, 104, ..., 100 for i = 0 to 5. Terms 6 to 31 read
words 131 down to 106 with every lane masked, so they add zero.

GRU steps
---------

A GRU step runs five passes in a fixed order, and each pass fills one bank
with lane u holding unit u. The tag's tile field (``TV_TAG_TILE_LSB``)
carries the pass number from ``TV_GRU_PASS_*``, which tv_col hands to
tv_post with the bank. We count the EOP tokens of the layer, and in a GRU
that count is the pass number.

.. list-table:: Passes of a GRU step
   :header-rows: 1

   * - Pass
     - Tile
     - Source
     - Elements
   * - state
     - 0
     - tv_loop
     - one +1 term
   * - R
     - 1
     - tv_wdec
     - x_0 to x_(I-1), then h_0 to h_(H-1)
   * - Z
     - 2
     - tv_wdec
     - as R
   * - NH
     - 3
     - tv_wdec
     - h_0 to h_(H-1)
   * - NX
     - 4
     - tv_wdec
     - x_0 to x_(I-1)

The state pass is one synthetic term with ``neg`` = 0, ``shift`` = 0,
``oc`` = 0 and ``first`` and ``last`` set, followed by an EOP with
``empty`` = 0, as for ``TPOOL``. Its read takes word ``h_base`` with the
lanes as units, so the bank holds the previous state h. The gate passes are
not taken from tv_wdec before the state EOP has gone, so the state pass
always comes first. The layer ends with the EOP of the NX pass.

A gate pass term carries ``wdec_term_h``, which tells whether its element
is h_(ic) or x_(ic), where ic is ``wdec_term_ic``. Every element read is
broadcast (see `Read rules`_). While ``h_live`` is 0 the previous slot lies
before the stream start, so the state read and every h element read have
every lane masked and the column adds zero. Lanes from H up are masked in
every read of a GRU. Like every read of a streaming layer, GRU reads wait
for ``sched_rd_wm_all``.

The four gate passes go to tv_wdec as INT8 dense passes of one group. With
E = 32 when H is at most 32 and E = 64 otherwise, the blocks of each pass
start at the following byte offsets.

.. list-table:: Gate pass requests
   :header-rows: 1

   * - Pass
     - ``loop_pass_w_offset``
     - ``loop_pass_in_ch``
     - ``loop_pass_h_ch``
     - ``loop_pass_dead``
     - ``loop_pass_dead_h``
   * - R
     - W_OFFSET
     - I
     - H
     - x mask
     - h mask
   * - Z
     - W_OFFSET + E (I + H)
     - I
     - H
     - x mask
     - h mask
   * - NH
     - W_OFFSET + 2 E (I + H)
     - 0
     - H
     - 0
     - h mask
   * - NX
     - W_OFFSET + E (2 (I + H) + H)
     - I
     - 0
     - x mask
     - 0

Every gate request has KIND 7, ``loop_pass_w8`` = 1, ``loop_pass_out_ch`` =
H, W_BYTES and KH * KW of the layer, and ``loop_pass_first`` on R only.
Offsets are taken modulo 2^16. The masks are given in `Masks of GRU
passes`_. We keep E (I + H) and E (2 (I + H) + H) in the layer config,
computed when the config is taken, so a request only adds one of them to
W_OFFSET.

For example, a GRU with I = 100, H = 40 and W_OFFSET = 4096 has E = 64
and E (I + H) = 8960, so its requests start at 4096, 13056, 22016 and 24576.
With ``in_base`` = 300 and ``h_base`` = 320, element x_70 reads byte 6 of
word 301 and h_5 reads byte 5 of word 320, both with lanes 40 to 63 masked.

Watermark
---------

A read waits at the output of the pipeline until the words it needs are
written. For a full-mode plane input the index of the second word relative
to the channel's plane, floor(B / 64) + 1 - c * in_plane_words with B
counted from the plane base as above, must be below ``sched_rd_wm_tiles``,
or ``sched_rd_wm_all`` must be high. A vector input (FC) and every read of a
streaming layer wait for ``sched_rd_wm_all``, because tv_sched keeps a full
barrier between streaming layers and holds ``sched_rd_wm_tiles`` at 0. EOP
tokens never wait. ``loop_rd_valid`` only rises once
the condition holds, and the following reads queue behind it.

tv_sched drives the watermark for the layer whose reads reach the port, and
tv_loop tells it when that layer changes with ``loop_layer_next``. Every item
carries a flag down the pipeline that marks the first term or token taken
from a new head layer. ``loop_layer_next`` pulses for one cycle when that item
moves into the output register. This can only happen once the last read of
the layer before has left the port, and tv_sched switches the watermark to
the new layer's producer in the next cycle, before the new read is checked.
A pulse moving the watermark any earlier could hold the old layer's last reads
against its own writes and lock up the engine. Every layer gives exactly one
pulse, including a layer that only issues end-of-pass tokens.

.. list-table:: Layer progress
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``loop_layer_next``
     - out
     - 1
     - The first read of a layer enters the output register

Dead-input masks
----------------

With zero-skipping on (``sched_zero_skip`` = 1), every pass request of a
full-mode convolution, of an FC layer and of a GRU carries ``loop_pass_dead``,
one bit per input channel or input element. A set bit tells tv_wdec that the channel's input is zero
in every word the pass reads, so its weights can be dropped. A streaming
convolution whose input ring carries bitmap words (``sched_lcfg_in_bitmap``)
gets a mask too, built from those words (see `Streaming masks`_). Bits from
IN_CH up are 0. A streaming convolution without bitmap words gets an all-live
mask and never waits, and with skipping off every mask is 0 and the requests
go out exactly as described above. The mask builder (tv_loop_mask) follows the pass-request
side of tv_loop, so it can be up to two layers ahead of the term stream.

Word sets
~~~~~~~~~

For the pass of tile t (output sub-plane (py, px), word j) we take every tap
(ky, kx) as in `Full-mode taps`_, but leave the channel term out:

    B_rel = 64 * (sp_in * Wsp + j) + shift_y * P + shift_x

The tap's run covers word floor(B_rel / 64), and the next word too when
B_rel mod 64 is not 0. The word set S of the pass is the union of these words
over all taps, keeping only words 0 to in_plane_words - 1, because any other
word belongs to no input of the channel and is read only by masked lanes.
Channel c below IN_CH is dead when the zero flag of word in_base + c *
in_plane_words + w of buffer ``in_buf`` is set for every w in S. An empty S
(every tap wholly in the padding) makes every channel dead. A word that only
masked lanes touch still counts when it lies in the plane, which keeps the
rule a plain function of the geometry that the C model computes the same way.

The read pipeline is busy with terms, so the builder walks the taps through a
three-stage pipeline of its own, one tap per cycle. Under the layer rules of
the interface specification a plane never exceeds 64 words, because levels
only fall from the input level and Wsp << (LY0 + LX0) is at most 64 for every
input level. The 64-word planes are the input planes at (LY0, LX0) = (3, 3),
(3, 2) and (2, 3), and at (3, 3), for example, a plane is 64 sub-planes of one
word. The builder therefore keeps S as a 64-bit map over the words of a
channel's plane, together with its highest word. It then reads the flag window
of tv_act once per channel, at word in_base + c * in_plane_words, one read per
cycle. Bit w of that window is word w of the channel's plane, and the channel
stays live when any word of S has a clear flag there. The window address grows
by in_plane_words per channel, so nothing is multiplied.

An FC layer, in both modes, has one pass and a vector input. Element i is
dead when input byte i is 0. The builder reads the byte-zero bits of words
in_base to in_base + ceil(IN_CH / 64) - 1 of ``in_buf`` and keeps the bits
below IN_CH.

Streaming masks
~~~~~~~~~~~~~~~

A streaming convolution reads one ring slot per kernel column, and each slot
of a ring with ``RING_BITMAP`` set holds a bitmap word at slot word W_step
(``sched_lcfg_step_words``). Bit c of that word is set when every segment
line of channel c in the slot's step is zero. Channel c (for DWCONV, filter
c) is dead when its bit is set for every live kernel column, that is, every
kx with ``tap_live`` bit kx set. The builder makes this mask once per layer,
and every pass of the layer carries it.

The column kx = KW - 1 reads the newest step, which was written in this hop
just before the layer. We take its bits from the writer rather than from the
ring: ``post_step_zero`` for a layer fed by tv_post, and ``sched_copy_zero``
as bit 0 for layer 0 (``sched_lcfg_first``). The older live columns kx = 0 to
KW - 2 each cost one byte-zero read of word ``tap_base[kx]`` +
``sched_lcfg_step_words`` of ``in_buf``, whose bitmap comes back on
``act_zb_bits``. The mask is the AND of these bitmaps and of the newest bits,
with the bits from IN_CH up cleared. A layer with no live column has every
channel dead, because all of its reads are masked.

The older slots were written in earlier hops, so their reads do not wait
for the barrier. The first one is on the port two cycles after
``loop_mb_layer_next``, and they follow one per accepted cycle in rising
kx. The newest bits are only exact once the
producer has finished, so they are taken in the first cycle with
``sched_mb_wm_all`` high, counted from the cycle after the pulse. They hold
from then until the layer's mask is final, because tv_post writes the next
step only after the layer's terms, which need that mask.

For example, take a 3 x 3 depthwise layer on 64 channels with W_step = 20,
``tap_base`` = (42, 0, 21) and ``tap_live`` = 0b110 in the second hop of a
stream. Column 0 lies before the start and is left out. Column 1 costs one
read of word 20, and column 2 takes ``post_step_zero``. If the word gives
0x30 and tv_post gives 0x21, the mask is 0x20, so channel 5 is dead in every
pass of the layer and channel 4, zero in the older step only, stays live.

Masks of GRU passes
~~~~~~~~~~~~~~~~~~~

A GRU builds two masks once per step, and all four gate requests carry
them as the table in `GRU steps`_ gives. Element x_i (i below I) is dead
when byte i of the input step is 0, and h_u (u below H) is dead when byte u
of word ``h_base`` is 0. The builder reads the byte-zero bits of words
``in_base`` to ``in_base`` + ceil(I / 64) - 1, as for an FC, and then of
word ``h_base``, all from ``in_buf`` and only once ``sched_mb_wm_all`` is
high. When ``h_live`` is 0 it skips the read of ``h_base`` and marks every
h_u below H dead, because the state reads as zero. Bits from I and from H
up are 0, and with skipping off both masks are 0. The state pass has no
request and never skips.

The R request waits for these reads as an FC request does, so it rises
ceil(I / 64) + ``h_live`` + 5 cycles after the first cycle after the pulse
with ``sched_mb_wm_all`` high, while ``act_zb_ready`` stays high. Z, NH and
NX are ready as soon as the request before is taken. For the example in
`GRU steps`_ with ``h_live`` = 1 the builder reads words 300, 301 and 320.

Waiting for the producer
~~~~~~~~~~~~~~~~~~~~~~~~

A flag is exact only once the producer has written its word, so the builder
waits as the reads do, on a watermark of its own. tv_sched drives
``sched_mb_wm_tiles`` and ``sched_mb_wm_all`` for the builder's layer under
the rules of the read watermark, with ``loop_mb_layer_next`` in place of
``loop_layer_next``. The builder pulses ``loop_mb_layer_next`` once for every
accepted layer, in order, in the cycle it begins the layer, and looks at the
watermark from the next cycle on. A pooling layer pulses and is passed over.
The builder begins layer L + 1 only after tv_wdec has taken the last request
of layer L and, for a streaming convolution, after the final late mask of
layer L has gone.

A full-mode pass reads no flag before the highest word of S lies below
``sched_mb_wm_tiles`` or ``sched_mb_wm_all`` is high, and an FC pass makes
no byte-zero read before ``sched_mb_wm_all``. The mask therefore never
depends on timing. Between reads ``loop_zf_word`` rests at 1023, where the
window covers no word of the buffer, so any other address on the port is a
read.

Timing
~~~~~~

The builder works one pass ahead. When a request is taken, the mask already
built for the next pass moves to the request port and the builder starts on
the one after, so it has the whole decoding time of a pass for each mask.
``loop_pass_valid`` stays low until the mask of its request is complete.
With its words written, a full-mode mask takes KH * KW + IN_CH + 6 cycles.
Its request rises that many cycles after the request before it, or
KH * KW + IN_CH + 7 cycles after the layer's ``loop_mb_layer_next``. An FC
request rises ceil(IN_CH / 64) + 5 cycles after the first cycle after the
pulse with ``sched_mb_wm_all`` high, while ``act_zb_ready`` stays high.

A streaming layer's first request does not wait for its mask. It rises in
the cycle after ``loop_mb_layer_next``, unless it went out early, and is
late, as described below. Its
final mask goes out on the late port in the later of two cycles: the cycle
in which the mask is complete, which is the later of the first cycle after
the pulse with ``sched_mb_wm_all`` high and the cycle after the last
``act_zb_valid`` of its bitmap reads, and the cycle after the request was
taken. It does not go out while an early request of the next layer is on
offer (see Late masks below). The k older live columns take k cycles of reads and three of
latency, so with ``act_zb_ready`` high the reads are back by the fifth
cycle after the pulse for k = 1 and by the (k + 4)-th in general. The
producer still has its whole drain ahead when the builder begins, so in
practice the final mask goes out in the first cycle of the barrier. Every
later request of the layer carries the final mask and is ready as soon as
the one before is taken.

Late masks
~~~~~~~~~~

The newest step of a streaming layer's input is written just before the
layer runs, so its mask is final only at the barrier. We do not hold the
first request until then. It goes out with ``loop_pass_late`` set and every
channel below IN_CH marked as possibly dead, and tv_wdec fetches and decodes
it while the producer drains. The mask follows on the late port, one
``loop_mask_valid`` cycle at a time, never in the cycle of the request's
take:

* When the layer has an older live column and its bitmaps are back before
  the barrier opens, the AND of the older bitmaps goes out with
  ``loop_mask_final`` at 0, in the cycle after the last answer or the cycle
  after the take, whichever is later. A channel that is zero in no older
  step is live whatever the newest step holds, so tv_wdec can send its
  terms at once.
* The final mask goes out with ``loop_mask_final`` at 1, at the time given
  under `Timing`_.

The builder stays on the layer until the final mask has gone, so it makes
no read of the next layer before then. tv_wdec holds the late
pass's EOP until three cycles after the final mask at the earliest, and the
pass side leaves the layer in the cycle after that mask, so the term stream
never finishes a layer that the pass side still holds. With skipping off,
for a streaming convolution without bitmap words and for every other kind,
no request is late.

One request of the next layer may still go out meanwhile. Once every
request of the builder's layer is taken, and the next layer held is a
streaming convolution with bitmap words, its first request would be late
anyway, so it goes out at once, with every channel below its IN_CH in doubt
and without a pulse of ``loop_mb_layer_next``. When the final mask of the
layer before has gone, the builder begins the next layer as usual, except
that it offers no first request. It reads the older bitmaps and sends that
request's partial and final masks as if the request had been taken in the
cycle of the pulse. Two requests may therefore owe masks at once, and their
masks come in request order. Its later requests, if any, wait for the final
mask as before. While the early request waits for ``wdec_pass_ready``, the
final mask of the layer before waits too, so the request stays on the port
unchanged until it is taken. That costs tv_wdec nothing, because the pass
of the layer before is then still queued in it.

This lets tv_wdec decode a layer that is bound by its decode cycles while
the column still works on a layer bound by its terms two places before it.
For example, in a hop of the reference streaming network the first request
of pointwise layer 4 goes out as soon as layer 3's request has been taken,
while layer 3's final mask still waits for layer 2 to leave the column.

For the depthwise example above, the request goes out in the cycle after
the pulse with all 64 channels in doubt. Once word 20 is back, the partial
mask 0x30 clears every other channel, so filters 0 to 3 and 6 to 63 decode
on. At the barrier the final mask 0x20 follows, and filter 4 goes on while
filter 5 is dropped.


The first pass of a layer usually waits for its producer. The later passes
find their words written, because the producer keeps ahead of them, except in
planes of one or two tiles, where tile 0 already needs all of the producer's
output.

Examples
~~~~~~~~

Take a pointwise layer with IN_CH = 8 on a level-(0, 0) plane of the
reference geometry (R = 20, P = 32, Wsp = 10, so in_plane_words = 10), with
``in_base`` 0. Tile 4 has one tap with no shift, so B_rel = 256 and S = {4}.
The builder reads the windows at words 0, 10, ..., 70 and looks at bit 4 of
each, which is word 4 of channel c. If words 14, 54 and 64 are zero and the
others are not, channels 1, 5 and 6 are dead and the request carries
``loop_pass_dead`` = 0x62. The mask takes 1 + 8 + 6 = 15 cycles.

A 3x3 convolution with SY2, SX2 and pad 1 reading a level-(1, 1) plane of the
same geometry has in_plane_words = 40 in four sub-planes of 10 words. For
tile 0 the kernel indices 0, 1 and 2 give the input phases 1, 0, 1 and the
shifts -1, 0, 0 on each axis. Tap (0, 0) reads sub-plane 3 from B_rel = 64 *
30 - 32 - 1 = 1887, which is words 29 and 30, and all nine taps give S = {0,
9, 10, 19, 20, 29, 30}. The builder waits until ``sched_mb_wm_tiles`` reaches
31. Words 9, 19 and 29 end sub-planes 0 to 2 and are touched only by masked
lanes of runs that start in the padding, but they lie in the plane and count.

.. list-table:: Mask builder ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``sched_zero_skip``
     - in
     - 1
     - Zero-skipping on, constant during a hop
   * - ``loop_mb_layer_next``
     - out
     - 1
     - The builder begins the next accepted layer
   * - ``sched_mb_wm_tiles``
     - in
     - 10
     - Builder watermark, words per channel written by the producer
   * - ``sched_mb_wm_all``
     - in
     - 1
     - The producer of the builder's layer has finished
   * - ``loop_zf_buf``, ``loop_zf_word``
     - out
     - 1, 10
     - Flag window address, 1023 between reads
   * - ``act_zf_flags``
     - in
     - 64
     - Zero flags of the window addressed in the cycle before
   * - ``loop_zb_valid``, ``act_zb_ready``
     - out, in
     - 1, 1
     - Byte-zero read handshake
   * - ``loop_zb_buf``, ``loop_zb_word``
     - out
     - 1, 10
     - Byte-zero read address
   * - ``act_zb_valid``, ``act_zb_zero``
     - in
     - 1, 64
     - Byte-zero bits, three cycles after the request is taken
   * - ``act_zb_bits``
     - in
     - 256
     - Bits 255:0 of the word of a byte-zero read, with ``act_zb_valid``
   * - ``sched_lcfg_in_bitmap``
     - in
     - 1
     - The layer's input ring carries bitmap words (streaming convolutions)
   * - ``sched_lcfg_step_words``
     - in
     - 8
     - W_step, slot word of the bitmap, 0 in full mode
   * - ``sched_lcfg_first``
     - in
     - 1
     - The layer is layer 0 of its model
   * - ``post_step_zero``
     - in
     - 256
     - Zero channels of the last streaming plane step of tv_post
   * - ``sched_copy_zero``
     - in
     - 1
     - The last streaming copy wrote an all-zero frame
   * - ``loop_pass_dead``
     - out
     - 256
     - Dead input channels of the pass request, or those in doubt for a
       late request
   * - ``loop_pass_late``
     - out
     - 1
     - The request's mask is not final
   * - ``loop_mask_valid``, ``loop_mask_final``
     - out
     - 1, 1
     - A late mask for the owed request, and whether it is final
   * - ``loop_mask_dead``
     - out
     - 256
     - The late mask
   * - ``loop_pass_first``
     - out
     - 1
     - The request is the first of its layer
   * - ``loop_pass_w8``
     - out
     - 1
     - INT8 dense pass (FC with W8, and every GRU gate pass)
   * - ``loop_pass_h_ch``
     - out
     - 7
     - Number of h elements of the pass, 0 for an FC
   * - ``loop_pass_dead_h``
     - out
     - 64
     - Dead h elements of a GRU gate pass
   * - ``wdec_term_h``
     - in
     - 1
     - The dense term's element is h_(ic) rather than x_(ic)

Stream reports
--------------

tv_loop reports once for every config it accepts, in layer order, whether
the layer's weight stream decoded cleanly. tv_wdec checks the stream of a
convolution (CONV, DWCONV, PWCONV) when the decode of the layer's first pass
ends, and pulses ``wdec_check_valid`` with the pass's error flag. That is at
least two cycles before the pass's EOP can be taken, and for a layer whose
requests run ahead of the term stream it often comes while the head layer is
still streaming. The later passes decode the same stream, and their flags
are not looked at. AVGPOOL, GAPOOL, TPOOL, FC and GRU layers have no stream
to check and report a clean stream in the cycle after their first term or
token is taken. Streaming layers report in the same way.

A convolution reports in the cycle after its check, or in the cycle after
the report of the layer before it, whichever is later, so reports keep layer
order and come at most one per cycle. A check belongs to the oldest held
convolution that has none yet. We keep a check that arrives for a layer
ahead until the layers before it have reported, which they do by then
unless one of them is a pooling, FC or GRU layer that has not sent its first
term yet. No report waits for a later layer, so tv_sched may hold back
layer k + 1 until layer k has reported. A layer ahead therefore reports
while the column still works on the head layer, and tv_sched hands over the
next layer early enough for tv_wdec to decode it while the column finishes
the current one.

For example, in a hop of the reference streaming network layer 1 (DWCONV) is
the layer ahead while the column retires the terms of layer 0. Its first
pass leaves tv_wdec's digit stages about 160 cycles after its request, layer
1 reports in the next cycle, and tv_sched presents layer 2 right away.
tv_loop takes layer 2 into its third place, and its first request goes out
as soon as the final mask of layer 1 has gone, or at once when layer 1's
request has been taken and its mask is still owed.

.. list-table:: Stream report
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``sched_lcfg_w_bytes``
     - in
     - 16
     - W_BYTES of the layer, held with the rest of the config
   * - ``loop_pass_w_bytes``
     - out
     - 16
     - W_BYTES of the pass request's layer
   * - ``wdec_check_valid``
     - in
     - 1
     - One-cycle pulse, the first pass of a convolution layer has been decoded
   * - ``wdec_check_err``
     - in
     - 1
     - That pass ended in a stream error, valid with ``wdec_check_valid``
   * - ``loop_stream_done``
     - out
     - 1
     - One-cycle pulse, one per accepted layer
   * - ``loop_stream_err``
     - out
     - 1
     - The layer's stream failed, valid with ``loop_stream_done``

Stall and timing
----------------

The read pipeline has four address stages and an output register, so a term
taken in cycle n is offered as a read from cycle n + 5 on. While
``col_stall`` is high nothing moves. ``loop_term_ready`` is low, the pipeline
holds every stage, and a read already offered stays on the port unchanged.
``act_rd_ready`` is low during a stall as well. Outside stalls and watermark
holds tv_loop takes one term and issues one read per cycle.

``loop_term_ready`` depends combinationally on ``act_rd_ready`` and
``col_stall`` through the pipeline enable. Pass requests and the mask
builder are not affected by the stall.

.. list-table:: Read tag (``loop_rd_tag``)
   :header-rows: 1

   * - Field
     - Bits
     - Content
   * - ``TV_TAG_EOP``
     - 0
     - End-of-pass token
   * - ``TV_TAG_NEG``, ``TV_TAG_SHIFT_LSB``
     - 1, 3:2
     - Digit of a sparse term
   * - ``TV_TAG_FIRST``, ``TV_TAG_LAST``
     - 4, 5
     - First and last term of the filter
   * - ``TV_TAG_OC_LSB``
     - 13:6
     - Output channel (FC: group)
   * - ``TV_TAG_TILE_LSB``
     - 23:14
     - Output tile (0 for GAPOOL and FC, the pass number for a GRU)
   * - ``TV_TAG_EMPTY_LSB``
     - 32:24
     - Empty filter count of a first term or an EOP
   * - ``TV_TAG_DENSE`` and lane digits
     - 33, 353:34
     - Dense mode term and its 64 lane digits (3-bit shifts from bit 162)

Verification
------------

The unit testbench drives random legal layers at every input level from (0,
0) to (3, 3), kernels 1 to 5, pads 0 to 4 and strides 1 and 2 on either axis,
of every kind, with random plane bases, plus directed corners (5x5 with pad
4 and stride 2 on both axes, tail lanes at level (3, 3)). A model of tv_wdec
sends random terms for each pass. For every read the testbench works out in
full-plane coordinates which input pixel each lane needs, or zero, maps it
through the polyphase layout and compares it with the lane's byte B + l or
its mask bit. It also checks the tag, the pass request fields, that a pass
request holds all of its fields until it is taken, the watermark rule under
a slowly rising watermark, and that nothing moves while ``col_stall`` is
high. The watermark restarts with every ``loop_layer_next``, as in tv_sched,
and the testbench checks that each layer pulses once and that every read
belongs to the layer of the last pulse.

Streaming layers of every kind are mixed in at random places, so the two
modes follow each other in the layer queue. They cover LY0 0 to 3, kernels 1
to 5, SY2 on and off, random tap bases and live bits, and random rings (1 to
64 slots of 1 to 255 words, any newest slot, any number of steps held) with
N from 1 to the ring depth. The testbench computes each lane's byte from the
slot layout of the interface specification (segment, channel and row of the
slot for a tap, slot (ring_slot - i) mod R for a ``TPOOL`` term) and checks
that every streaming read waits for ``sched_rd_wm_all``. Directed streaming
corners cover five-row lines with a 5x5 stride-2 kernel, 256 channels on
40-row lines, a ``TPOOL`` of N = 64 that wraps its ring with only 10 steps
held, and a one-slot ``TPOOL`` ring. Byte addresses are compared modulo
2^16, as ``loop_rd_word`` wraps at 1024. At full rate the testbench
measures 25,018 reads in 25,156 cycles over 50 mixed layers.

These runs keep zero-skipping off and drive random values on the builder's
inputs. Configs are handed as soon as tv_loop takes them, so it often holds
three layers, and requests and stream reports run up to two layers ahead
of the term stream. No earlier RTL held three layers, so the port timing of
these runs has no reference of its own and rests on the checks above.

One more run with skipping off compares the timing with the RTL that held
one layer ahead. It hands the config of layer k only after
``loop_layer_next`` of layer k - 1, so layer k - 2 has finished and tv_loop
never holds a third layer. It takes 100 random full-mode and 100 streaming
layers with random timing and then 30 and 20 at full rate, 250 layers in
170,153 cycles, from seeds of its own so that the runs before it do not move
its stimulus. A signature of every transfer on the config, pass, term and
read ports, cycle by cycle, must equal the one that the RTL of commit
953e239 gives under the same testbench. The RTL of commit 870a70b, which
matched release 1.1 and has no check pulse, gives the same value with the
check flag on its ``wdec_term_err`` and the pulse left out. The stream
reports are left out of the signature.

A further run with skipping on takes 200 random full-mode layers with their
planes inside the buffer, 80 streaming layers and directed corners. The
corners are planes of one and two tiles, stride 2 on a level-(1, 1) plane,
64-word planes whose last runs spill past word 63, 1x1 taps wholly in the
padding, and maps with every word zero or none. The testbench keeps a random
zero map per input plane or vector and answers the flag window and byte-zero
ports with the port timing of tv_act. A word that the builder watermark has
not yet passed returns a stale flag, mostly set. It works out the word set of
every pass from lane 0's input pixel of each tap in full-plane coordinates,
taking all 64 bytes of the run, and compares every ``loop_pass_dead`` with
the mask this gives. It checks every flag read against the builder
watermark, for the pass after the one on offer, every byte-zero read against
``sched_mb_wm_all``, and one ``loop_mb_layer_next`` per layer, never before
the last request of the layer before.

The full-rate batch then runs again with skipping on and no zero in any
plane or vector, with the same terms and config gaps. Its streaming
convolutions keep their random bitmaps. It takes 25,018 reads in 32,592
cycles. The difference is the builder, because the testbench's passes carry
at most six terms while a full-mode mask takes KH * KW + IN_CH + 6 cycles.
The run checks that time for every mask whose request before was taken at
once (237 masks, 33.9 cycles on average against 35.9 for KH * KW + IN_CH +
8).

Streaming convolutions with bitmap words run in the skipping batch, with KW
1 to 5, random live columns (the newest one sometimes not live, and some
layers with none), layer 0 taking its newest bit from ``sched_copy_zero``, and
random bitmaps with their bits from IN_CH up set at random. The testbench
answers a byte-zero read of a live older column's bitmap word with that
column's bitmap on ``act_zb_bits`` and random bits on ``act_zb_zero``, and
fails any other address. It drives random ``post_step_zero`` and
``sched_copy_zero`` until the builder watermark opens and again once the
layer's final mask has gone. Its reference is the AND of the live columns'
bits below IN_CH. It checks that the first request is late, rises in the
cycle after the builder's pulse (unless it went early, as described below)
and marks every channel below IN_CH, that a partial mask comes exactly when
`Late masks`_ says and equals the AND of the older columns, and that the
final mask equals the reference and comes in the cycle given under
`Timing`_. Every later request must carry the final mask. Streaming
convolutions without bitmap words, and the skipping-off runs, must carry a
zero mask, make no bitmap read and send no late request or mask.
``loop_pass_first`` is checked on every request in every run. The skipping
batch holds 160 streaming layers, 96 of them convolutions with bitmap words,
and gives 167 streaming masks (116 with a dead channel, 49 with every channel
dead), 72 bitmap reads, 60 of them before the barrier opened, and 82 late
requests at the builder's pulse, 67 of them taken before the barrier, 12
taken a cycle or more after it, and 22 with a partial mask. Now and then the
testbench holds ``wdec_pass_ready`` low for 10 to 40 cycles, which makes the
late takes.

Early requests are checked cycle by cycle. The testbench works out when one
is due: the builder's first request owes its final mask, every request of
the builder's layer was taken, and the next layer is accepted, is a
streaming convolution with bitmap words and has sent no request yet. From
then on ``loop_pass_valid`` must be high with that layer's request, late
and first, with every channel below its IN_CH in doubt, until tv_wdec takes
it. The final mask of the layer before must not come while the request is
on offer, and its expected cycle is the one given under Timing above or the
cycle after the last cycle with the request on offer, whichever is later,
so the builder never begins the layer with the request still up. A
request of a layer that the builder has not begun is allowed only while one
is due. The model of tv_wdec keeps the late passes in request order. Every
late mask goes to the oldest pass that owes one, which must be the first
pass of the builder's layer, and each late pass's EOP is held until three
cycles after its own final mask. The builder must not begin a layer while a
pass of an earlier layer owes a mask. A layer whose request went early gets
its partial and final masks at the times given above, counted from its own
pulse and never before the cycle after the early take.

A chain batch with skipping on makes early requests common. It has 120
chains, each a head and then two to four streaming convolutions. Four heads
in five are a streaming pooling layer (GAPOOL, AVGPOOL or TPOOL), the rest
streaming convolutions. Of the convolutions after the head, 90% have
bitmap words and 85% have one output segment, so that a layer's only
request still owes its final mask when the next layer is due. Configs are
handed again in the cycle after the bus drops, and the model of tv_wdec
keeps four pass records instead of two. The batch holds 492 layers, 329 of
them one-segment convolutions with bitmap words, and gives 257 late
requests at the builder's pulse and 97 early ones.

The slot of a layer cannot be seen at the ports, so the testbench counts
layer k as two slots behind the head only when layer k - 2 has certainly not
finished. That is a layer with passes whose last EOP has not been taken, or
a pooling layer with more than five reads still owed, which is more than the
address pipeline holds. Over all runs it counts 112 early requests, all 112
taken while the layer before still owed its final mask (so two passes owed
masks at once), 27 final masks held back while an early request was on
offer, 2,008 configs taken into slot 2, 617 convolution requests taken from
slot 2, 297 of them with a pooling layer at the head, and 211 convolution
reports from slot 2.
It fails if any of these counts is zero.

The model of tv_wdec sends one ``wdec_check_valid`` pulse for the first pass
of every convolution, with a random error flag drawn for the layer, and none
for any other pass. Its delay after the request's take is drawn as one cycle
for 30% of these passes, 2 to 9 cycles for 60% and 20 to 79 cycles for the
rest, and the pulses keep pass order and never share a cycle. The model then
holds the pass's EOP until three cycles after the pulse. Outside the pulses
``wdec_check_err`` carries random flags, so a flag taken from the wrong cycle
shows up. The testbench checks one stream report per layer in order, with its
flag, and that a convolution reports in the cycle after its pulse or in the
cycle after the report of the layer before, whichever is later. An FC layer
must report in the cycle after its first term or token is taken. A layer
without a stream must report before its first read, and when the layer before
took tokens from tv_wdec, no earlier than two cycles after the last of them,
because it reports as the head layer.

Because configs are handed at once, passes of up to three layers are often
queued in tv_wdec together, and a convolution often reports while the layer
before it still streams. The testbench counts these reports of a layer
ahead, and the reports held back because their pulse came before the layer
before had reported, and fails if either count is zero. The whole run gives
1,228 pulses (336 in the cycle after the take and 149 at least 20 cycles
after it), 491 reports of a layer ahead and 274 held-back reports. A last
run of 80 random layers and 40 streaming layers hands each config only
after the report of the layer before, as tv_sched may, and would hang if a
report waited for a later layer.

GRU layers and FC layers with W8 set come last, in four batches of 60
among 60 layers of the other kinds: skipping off and on, each with random
timing and at full rate. The other layers get random ``sched_lcfg_w8``,
``sched_lcfg_h_base``, ``sched_lcfg_h_live`` and ``wdec_term_h``, which must
change nothing. A GRU has I from 1 to 256 (1 and 256 often), H from 1 to 64
(1, 32, 33 and 64 often), ``h_live`` set in 60% of the layers, and random
``in_base`` and ``h_base``. The model of tv_wdec sends one to three
elements per gate pass, four term cycles each, with random x and h
elements. The testbench checks each GRU read against the table in `Read
rules`_, the tag's tile field against the pass, every gate request's
offset, counts and ``loop_pass_w8`` from the formulas in `GRU steps`_, and
both masks against random zero bytes of the input step and of the state
word. It checks the byte-zero reads of a GRU in order, at ``in_base`` + g and
then at ``h_base``, with none of ``h_base`` while ``h_live`` is 0, and the
rise of the R request after the barrier when no read was refused. At full
rate the reads of every INT8 FC layer, and of every GRU layer from its
first R term on, follow each other with no gap cycle, with skipping off and
on. The runs give 173 requests of each gate pass and 67 INT8 FC requests,
5,685 GRU reads (1,016 of them h reads before the stream start, and 67 state
reads before the start), 348 masked requests (219 with a dead x element, 234
with a dead h element, 150 with every h element dead), and 17 R requests
timed against the barrier.

The bound checker ``tv_loop_sva`` checks read and pass request stability, the
stall freeze, EOP masks, one config per valid assertion, and that
``loop_layer_next`` comes only in a cycle where the port is free to move. It
also checks that every stream report is owed by an accepted layer, that the
error flag comes only with a report, that only a convolution reports an
error, and that a layer's first read reaches the port only after the layer
before it has reported. It gives each check pulse to the oldest accepted
convolution that has none yet, and there must be one. A convolution must
report exactly when it is the oldest layer not yet reported and its pulse
came in an earlier cycle, with the pulse's flag. So no convolution reports
before its pulse, and if two layers were reported in one cycle, the second
would be missing in the next. Up to three layers wait for their reports. A
layer of another kind must report as the head layer of the term stream. The
covers ``c_report_ahead`` and ``c_report_held`` count reports of a
convolution made while an earlier layer still streams and reports held back
behind the layer before, and ``c_report_slot2`` reports from slot 2. For
streaming layers it follows the config of the layer at the port and checks
that lanes from R0 up are masked, that a layer with no live kernel column
reads nothing, that ``TPOOL`` terms before the stream start are fully masked
and read at offset 0 without broadcast, and that every streaming read comes
with ``sched_rd_wm_all``.

It counts the layers held from each config's take to its ``layer_done`` and
checks that at most three are held, that ``slot_valid`` has exactly that
many slots filled from slot 0, and that ``loop_lcfg_ready`` is high exactly
when fewer than three are held and no config was taken during the present
valid assertion. It follows the pass side's layer through ``pass_advance``
and checks that the pass side leaves only an accepted layer, is never
behind the head nor more than two layers ahead of it, that ``pass_slot`` is
that distance, and that the head's ``layer_done`` finds the pass side gone
or leaving. The covers ``c_config_slot2`` and ``c_request_slot2`` count
configs taken into slot 2 and requests taken from it.

For the masks it follows the builder's layer through ``loop_mb_layer_next``
and checks that the mask holds with its request, is 0 from IN_CH up, with
skipping off and for streaming convolutions, and that every accepted layer
gets one pulse, in order, for the pass side's layer and only after the last
request of the layer before. It computes the word set of the pass being
built from the config and checks that no flag window read covers a word of
it above the builder watermark, that every plane the builder serves has at
most 64 words, that flag reads come only for full-mode convolutions with
skipping on, and that byte-zero reads come only for FC layers with
``sched_mb_wm_all`` or for streaming layers with bitmap words, at the bitmap
word of a live older column. From the bitmaps it sees come back and the
newest bits at the final late mask it computes its own streaming mask, and
checks that the final mask equals it, that a partial mask equals the AND of
the older bitmaps and comes before the barrier, that a late request of the
builder's layer is its first with every channel below IN_CH in doubt, and
that every later request of the layer carries the final mask.

It works out when an early request is due in the same way as the testbench
and checks that it is then on offer with the next layer's fields, late and
first, with every channel below that layer's IN_CH in doubt and no h
elements, until it is taken. Every other request must belong to the
builder's layer, carry its kind, counts, W_OFFSET and W_BYTES and stay
within its number of passes, so a second request of a layer whose request
went early, or an early request of any other layer, fails. At most two
requests owe late masks, the builder's first and the early one. No final
mask goes while an early request is on offer, and the builder never begins
a layer whose early request is still up. Late masks
come only while the builder's first request owes one and was taken in an
earlier cycle. Neither the pass side nor the builder leaves a layer that
owes one, also in the cycle the builder begins a layer whose request went
early. ``loop_pass_first`` must be set on exactly the first request of each
layer, whether it went early or after the layer's ``loop_mb_layer_next``.
The covers ``c_early_taken`` and ``c_two_owed`` count early requests taken
and cycles with two requests owing masks.

For GRU layers it checks that the reads at the port go through the passes
state, R, Z, NH and NX in that order, by the tag's tile field and the EOP
tokens, and that the layer ends on the NX token. It checks that the state
read takes ``h_base`` without broadcast and that every element read is
broadcast, that lanes from H up are masked in every GRU read, and that with
``h_live`` at 0 the state read and every read of ``h_base`` are fully masked,
except a read of one of the layer's x words, which the testbench's random
bases may place on ``h_base``.
On the request side it checks the four gate requests in order with their
offsets and counts, that ``loop_pass_dead_h`` is 0 from ``loop_pass_h_ch``
up and with skipping off, that every h element is dead while ``h_live`` is
0, that byte-zero reads of a GRU wait for ``sched_mb_wm_all``, and that no
request of another kind has h elements or an INT8 mark it should not. The
cover ``c_bitmap_read`` counts bitmap reads for a streaming mask,
``c_stream_mask_dead`` streaming passes with at least one dead channel and
``c_late_partial`` partial late masks.
