Mel bands and features
======================

tv_mel turns the split spectrum from tv_fft into two frames of 40 INT8
features, one per channel, and keeps the last 64 frames of each channel in a
feature ring. For every bin it forms the power of both channels and walks a
programmable sparse filter table that adds weighted powers into 40 band
accumulators per channel. When the last bin of a frame is in, each band gets a
floor, a fixed-point log2, the channel's block exponent removed, its running
mean subtracted, and a scale and saturation to INT8. The 80 bytes are written
into the rings, and then the frame is announced to tv_sched.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 6 8 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``fft_bin_valid``, ``mel_bin_ready``
     - in, out
     - 1 each
     - Bin handshake.
   * - ``fft_bin_index``, ``fft_bin_last``
     - in
     - 9, 1
     - Bin number k (0 to 256) and the last bin of the frame.
   * - ``fft_bin_re0``, ``fft_bin_im0``, ``fft_bin_re1``, ``fft_bin_im1``
     - in
     - 24 each
     - X0[k] and X1[k], two's complement.
   * - ``fft_bin_exp0``, ``fft_bin_exp1``
     - in
     - 4 each
     - Block exponents of the frame. tv_mel takes them from the last bin.
   * - ``reg_mel_floor``, ``reg_mel_ctrl``, ``reg_mel_scale``
     - in
     - 32 each
     - Register contents, see `Mel registers`_.
   * - ``reg_mtab_wr``, ``reg_mtab_rd``, ``reg_mtab_addr``, ``reg_mtab_wdata``
     - in
     - 1, 1, 9, 32
     - Table write or read, one cycle each.
   * - ``mel_mtab_rvalid``, ``mel_mtab_rdata``
     - out
     - 1, 32
     - Table read data, 2 cycles after ``reg_mtab_rd``.
   * - ``mel_frame_valid``, ``mel_frame_hop``
     - out
     - 1, 32
     - Frame-ready and its hop number.
   * - ``mel_hop``
     - out
     - 32
     - Frames delivered since reset (register ``HOP``).
   * - ``sched_frame_ack``, ``sched_copy_hold``
     - in
     - 1 each
     - Frame acknowledge and ring hold from tv_sched.
   * - ``sched_ring_rd_valid``, ``mel_ring_rd_ready``
     - in, out
     - 1 each
     - Ring row read request.
   * - ``sched_ring_rd_chan``, ``sched_ring_rd_band``
     - in
     - 1, 6
     - Channel and band of the row.
   * - ``mel_ring_rvalid``, ``mel_ring_rdata``
     - out
     - 1, 512
     - Row data, 5 cycles after the request was taken.

``reg_run`` is also an input. Table writes are ignored while it is 1, which
tv_reg already guarantees.

Mel registers
-------------

Every field resets to 0.

.. list-table::
   :header-rows: 1
   :widths: 16 12 18 54

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``MEL_FLOOR``
     - 31:0
     - ``FLOOR``
     - Floor added to every band, unsigned, in absolute power units (see
       `Band power`_).
   * - ``MEL_CTRL``
     - 9:0
     - ``TAB_LEN``
     - Number of table entries used, 0 to 512. Larger values act as 512.
   * - ``MEL_CTRL``
     - 19:16
     - ``NORM_SHIFT``
     - k, the running-mean shift. The mean moves by 2^-k of the difference
       each frame.
   * - ``MEL_CTRL``
     - 20
     - ``NORM_EN``
     - 1 subtracts the running mean, 0 subtracts ``LOG_OFFSET`` instead.
   * - ``MEL_CTRL``
     - 31:24
     - ``LOG_OFFSET``
     - Unsigned offset in log2 units, used when ``NORM_EN`` is 0.
   * - ``MEL_SCALE``
     - 15:0
     - ``SCALE``
     - Unsigned multiplier of the INT8 scaling.
   * - ``MEL_SCALE``
     - 20:16
     - ``SHIFT``
     - Right shift of the INT8 scaling, 0 to 31.

Other bits are reserved, read back as written, and are ignored.

Filter table
------------

The table holds up to 512 entries of 32 bits in a one-port RAM. Firmware
writes and reads it through ``MEL_TAB_ADDR`` and ``MEL_TAB_DATA`` while
``CTRL.RUN`` is 0. An entry is

.. list-table::
   :header-rows: 1
   :widths: 16 18 66

   * - Bits
     - Field
     - Meaning
   * - 8:0
     - ``BIN``
     - FFT bin k, 0 to 256.
   * - 14:9
     - ``BAND``
     - Band, 0 to 39. An entry with a larger band adds nothing.
   * - 15
     - reserved
     - Ignored.
   * - 31:16
     - ``WEIGHT``
     - Unsigned Q15 weight W (32768 is 1.0).

Entries 0 to ``TAB_LEN`` - 1 are used, and they must be sorted by ``BIN``
(equal bins in any order). For each frame tv_mel walks the table once, in step
with the bins. An entry is used when its bin is not below the bin of any
earlier entry and not above 256. An entry that breaks the order is skipped,
and entries with a bin above 256 end the walk for that frame. A triangular
filter bank of 40 bands normally needs about 500 entries, since most bins feed
two neighbouring bands. ``dv/scripts/gen_mel_table.py`` builds such a table
with the register values that go with it.

As an example, the word 0x4000_0A11 is a weight of 0.5 (0x4000) from bin 17
into band 5. The generator's default bank (40 HTK mel bands from 20 Hz to
8 kHz) has 492 entries and comes with ``MEL_CTRL`` = 0x0014_01EC (492 entries,
k = 4, ``NORM_EN`` = 1), ``MEL_SCALE`` = 0x000F_0001 and ``MEL_FLOOR`` =
0x0000_0400.

A table access from APB takes the RAM port in the cycle it arrives, and the
walk waits for it. A read returns the entry 2 cycles after ``reg_mtab_rd``. The
walk reads entries at most four ahead of the one in use, and only while a bin
is waiting, so a table written between frames is always seen whole. If
firmware changes an entry while a frame is still being walked (``RUN`` was
just cleared), that frame may use the old or the new entry.

Band power
----------

For bin k, channel c (X0 or X1 from tv_fft, re and im 24 bits signed) the
power is exact:

.. code-block:: text

   P[c][k] = re^2 + im^2              (48 bits unsigned, at most 2^47)

Each used entry j adds the truncated product of the bin power and its weight
to the accumulator of its band:

.. code-block:: text

   A[c][b] = sum over used entries j with BAND = b of
             floor(P[c][BIN_j] * W_j / 2^15)

A has 57 bits and cannot overflow for any table. The frame's block exponent
e_c is the exponent that came with the bins. Because tv_pcm shifted channel c
left by e_c before the FFT, A is 2^(2 e_c) times the power at the block's fixed
scale. We call the power at that fixed scale (bin integers at e = 0) the
absolute units, and ``FLOOR`` is given in them. The floor is shifted to the
frame's scale before the add:

.. code-block:: text

   v = A[c][b] + (FLOOR << 2 e_c)     (63 bits unsigned)

tv_pcm doubles the windowed samples and tv_fft scales by 2^-7 (see the FFT
section), so the bins in absolute units are

.. code-block:: text

   X_abs[c][k] = 2^-6 * DFT(h * y_c)[k]

where h is the periodic Hann window and y_c the pre-emphasized samples of the
window in sample units. A float reference computes the band value as
``sum_j (W_j / 32768) |X_abs[c][BIN_j]|^2 + FLOOR`` and continues with an exact
log2 and the same normalization and scaling. A full-scale tone on one bin
gives about 2^34 in its bin, the FFT's rounding noise is about 2 per bin at
e = 0, and ``FLOOR`` = 1024 (the table generator's default) sits 72 dB below
full scale and well above that noise.

Log2
----

The log2 is taken from the position of the leading one and a table of the next
eight bits. With v' = max(v, 1):

.. code-block:: text

   p    = floor(log2 v')                        (0 to 62)
   i    = floor(v' * 2^8 / 2^p) - 256           (0 to 255)
   T[i] = floor(1024 * log2(1 + (2i + 1) / 512) + 0.5)
   L    = 1024 p + T[i]                         (Q10 log2 units)

i is the eight bits below the leading one (zeros fill in below bit 0 when p is
below 8). T is a generated 256-entry table of 10-bit values (T[0] = 3, T[255] =
1023), computed in IEEE double precision. Each entry is the log2 of the middle
of its interval, so the error of L is below 0.003 log2 units plus the rounding
of T. For example, v = 1000 gives p = 9, i = 244, T[244] = 990 and L = 10206,
against 1024 * log2(1000) = 10204.96. The block exponent then comes off:

.. code-block:: text

   f = L - 2048 e_c                             (18 bits signed, Q10)

Running-mean normalization
--------------------------

Every band of every channel has a mean M (signed, units of 2^-18 log2, 27 bits
is enough). With x = 256 f (the log value in the same units) and k =
``NORM_SHIFT``:

.. code-block:: text

   m = x                          for the first frame after reset
   m = M[c][b]                    otherwise
   d = x - m
   M[c][b] = m + (d >> k)         (arithmetic shift, rounds down)
   g = d                          when NORM_EN = 1
   g = x - 2^18 * LOG_OFFSET      when NORM_EN = 0

The mean is updated for every frame whatever ``NORM_EN`` is. After reset every
mean is empty, so the first frame of each band sets its mean to its own value
and, with ``NORM_EN`` = 1, comes out as 0. With k = 0 the mean is always the
previous frame, so the feature is the frame-to-frame difference.

INT8 scaling
------------

With s = ``SCALE`` and r = ``SHIFT``:

.. code-block:: text

   q = sat8((g * s + 2^(r-1)) >> r)     when r > 0
   q = sat8(g * s)                      when r = 0

The product is exact and ``>>`` is arithmetic, so q rounds half up, and
``sat8`` clamps to [-128, 127]. ``SCALE`` = 1 with ``SHIFT`` = 15 gives 1/8 log2
unit (about 0.38 dB) per step. ``SCALE`` = 24,660 with ``SHIFT`` = 30 gives 0.5 dB per
step.

As an example, take one band with e = 0, k = 4, ``NORM_EN`` = 1, ``SCALE`` = 1
and ``SHIFT`` = 15. The first frame after reset has v = 1000, so L = f = 10206
and x = 2,612,736. The mean starts at x, and the feature is 0. The second frame
has v = 4000, so f = 12254 and x = 3,137,024. Then d = 524,288 (two log2
units), the mean moves to 2,612,736 + (524,288 >> 4) = 2,645,504, and q =
(524,288 + 16,384) >> 15 = 16.

Feature rings
-------------

Each channel has a ring of 40 rows (one per band) of 64 bytes in a one-port
RAM. The frame with hop number h (hop numbers start at 1, see below) goes into
byte (h - 1) mod 64 of each row, written by read-modify-write. tv_mel writes
one byte per cycle in the order band 0 channel 0, band 0 channel 1, band 1
channel 0, and so on, and marks each write on the observation signals below.

tv_sched reads a row through the ring read port. A request is taken in a cycle
in which ``sched_ring_rd_valid`` and ``mel_ring_rd_ready`` are both high, and
``mel_ring_rvalid`` is high with the row exactly 5 cycles later. A request can
be taken every cycle. The row comes out rotated so that byte x
(``mel_ring_rdata[8x+7:8x]``) holds the frame with hop number H - 63 + x, where
H = ``mel_hop``. Byte 63 is the newest frame and byte 0 the oldest. Bytes of
frames that were never written since reset (hop number below 1) read as 0.
``mel_ring_rd_ready`` is low while a frame is being written into the rings and
in reset.

Frame handshake
---------------

The rings are written only while ``mel_frame_valid`` and ``sched_copy_hold``
are both 0. tv_mel starts writing a frame in such a cycle, and since the hold
only rises with an acknowledge, nothing can stop the 80 writes once they have
begun. The cycle after the last write, tv_mel increments ``mel_hop``, raises
``mel_frame_valid`` and drives ``mel_frame_hop`` with the new ``mel_hop``. So
the first frame after reset has hop number 1 and ``HOP`` reads the hop number
of the newest frame in the rings. ``mel_frame_valid`` stays high until the
cycle after ``sched_frame_ack``. If tv_sched raises ``sched_copy_hold`` with the
acknowledge, the next frame waits until the hold falls. Its bins are
accumulated in the meantime, and once the accumulators hold a finished frame
``mel_bin_ready`` falls until that frame has been written.

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Observation signal
     - Width
     - Meaning
   * - ``mel_feat_wr_valid``
     - 1
     - A feature byte is written into a ring in this cycle.
   * - ``mel_feat_wr_chan``
     - 1
     - Channel.
   * - ``mel_feat_wr_band``
     - 6
     - Band, 0 to 39.
   * - ``mel_feat_wr_hop``
     - 32
     - Hop number the frame will carry (``mel_hop`` + 1).
   * - ``mel_feat_wr_value``
     - 8
     - The INT8 feature q.

Throughput
----------

Bins enter an eight-deep queue, and ``mel_bin_ready`` is high while it has
room. The walk takes one cycle per used or skipped entry and one per bin, so a
frame with a 512-entry table takes about 770 cycles. Writing a frame takes 80
cycles plus a pipeline of about 15. Both are far below the time between hops.

Reset
-----

``rst_n`` clears the hop counter, the frame handshake, the accumulators, the
walk and the mean state. The table RAM and the ring RAMs keep their contents,
but no ring byte of a frame that was not written since reset is ever shown.
The table keeps its entries, but ``TAB_LEN`` in ``MEL_CTRL`` resets to 0, so
firmware writes ``MEL_CTRL`` again before it sets ``RUN``.
