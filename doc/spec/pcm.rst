PCM ingress and window
======================

tv_pcm takes both PCM channels from the AXI4-Stream port, applies
pre-emphasis and stores the two 17-bit results of every beat in one entry of a
1024-entry sample ring. Every 256 samples (one hop) a new 512-sample window is
complete. For each window we pick a block exponent per channel, multiply each
sample by a Hann coefficient and stream the 512 windowed samples to tv_fft as
complex values, channel 0 in the real part and channel 1 in the imaginary part.
The ring holds four hops, so samples keep arriving while a window waits for
tv_fft.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``tvalid``, ``tready``, ``tdata``
     - in, out, in
     - 1, 1, 32
     - AXI4-Stream beat. ``tdata[15:0]`` is channel 0 and ``tdata[31:16]``
       channel 1, both two's complement.
   * - ``reg_run``
     - in
     - 1
     - ``CTRL.RUN``.
   * - ``reg_preemph_en``, ``reg_preemph_coef``
     - in
     - 1, 16
     - ``CTRL.PREEMPH_EN`` and ``PREEMPH[15:0]``.
   * - ``fft_in_ready``
     - in
     - 1
     - tv_fft can take a whole frame.
   * - ``pcm_frame_valid``, ``pcm_frame_first``, ``pcm_frame_last``
     - out
     - 1 each
     - Windowed sample strobe, high for 512 consecutive cycles per frame.
       ``first`` marks sample 0 and ``last`` sample 511.
   * - ``pcm_frame_re``, ``pcm_frame_im``
     - out
     - 18 each
     - Windowed sample of channel 0 and channel 1, two's complement.
   * - ``pcm_frame_exp0``, ``pcm_frame_exp1``
     - out
     - 4 each
     - Block exponents of the frame, constant while ``pcm_frame_valid`` is
       high.

Ingress
-------

Beats enter an eight-entry FIFO. ``tready`` is high exactly when the FIFO is
not full, ``CTRL.RUN`` is 1 and ``rst_n`` is high, so it is low in reset and
while ``RUN`` is 0. Clearing ``RUN`` only stops new beats. Samples already in
the FIFO still go through pre-emphasis into the ring, and a frame that becomes
complete is still sent. Setting ``RUN`` again continues the stream where it
stopped. A beat can be accepted in the first cycle after reset if ``RUN``
is already 1 there. At the top level ``CTRL.RUN`` resets to 0, so the first
beat after a reset waits until firmware sets it.

Samples are numbered n = 0, 1, 2, ... per channel in the order they were
accepted since reset. Beat n carries x0[n] = ``tdata[15:0]`` and x1[n] =
``tdata[31:16]``.

Pre-emphasis
------------

With a = ``PREEMPH[15:0]`` as an unsigned Q15 number, each channel computes

.. code-block:: text

   r[n] = (a * x[n-1] + 2^14) >> 15
   y[n] = sat17(x[n] - r[n])     when PREEMPH_EN = 1
   y[n] = x[n]                   when PREEMPH_EN = 0

The product a * x[n-1] is exact (33 bits signed) and ``>>`` is an arithmetic
shift, so r rounds half up. ``sat17`` clamps to [-65536, 65535]. It is only
reached for a above 1.0, because for a up to 32768 the difference always fits.
x[n-1] is the previous accepted sample of the same channel, whatever
``PREEMPH_EN`` was, and x[-1] = 0 after reset. ``PREEMPH_EN`` and a are sampled
once per sample. For example, with a = 31785 (0.97), x[n-1] = 1000 and x[n] =
1200, r = (31,785,000 + 16,384) >> 15 = 970 and y = 230.

Sample ring and hops
--------------------

y0[n] and y1[n] are stored together in ring entry n mod 1024 (channel 0 in
bits 16:0, channel 1 in bits 33:17). Frame f (f = 0, 1, 2, ...) becomes ready
when sample 256f + 255 has been written. Its window is

.. code-block:: text

   u[i] = y[256f - 256 + i],  i = 0..511

with y[n] = 0 for n < 0. Frame 0 therefore starts with 256 zeros. Those ring
entries have never been written, and the readout substitutes zero instead of
reading them, so the ring needs no reset.

A sample may only overwrite an entry that no pending frame still needs. A
frame is pending from the moment it is ready until its readout starts, and the
FIFO stops draining when three frames are pending. That leaves two complete
hops (512 samples) of slack behind the oldest pending frame.

Block exponent
--------------

Each channel keeps the peak magnitude of y over every hop,
``P[h] = max |y[n]|`` for n = 256h .. 256h + 255, with P[-1] = 0. The window of frame f spans hops
f - 1 and f, so its peak is m = max(P[f-1], P[f]), a value from 0 to 65536. The
block exponent is the left shift that brings m as close as possible to 2^16
without reaching it:

.. code-block:: text

   e = clamp(16 - bitlen(m), 0, 15)

where bitlen(m) is the number of bits needed for m (bitlen(0) = 0, bitlen(1) =
1, bitlen(65535) = 16, bitlen(65536) = 17). An all-zero window gives e = 15.
Every shifted sample u[i] * 2^e then lies in [-65536, 65535].

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Window peak m
     - e
     - Note
   * - 0
     - 15
     - silence
   * - 1
     - 15
     - clamped
   * - 327 (a -40 dBFS tone without pre-emphasis)
     - 7
     - 327 * 128 = 41,856
   * - 32768 .. 65535
     - 0
     - full scale
   * - 65536
     - 0
     - only with pre-emphasis gain

Hann window
-----------

The window is a periodic Hann window in a generated table of 17-bit unsigned
coefficients,

.. code-block:: text

   H[i] = floor(65536 * (0.5 - 0.5 * cos(2 * pi * i / 512)) + 0.5),  i = 0..256
   H[i] = H[512 - i],                                               i = 257..511

computed in IEEE double precision (no entry lies within 0.003 of a rounding
tie). H[0] = 0, H[128] = 32768 and H[256] = 65536. The windowed sample is

.. code-block:: text

   s[i] = u[i] * 2^e                  (17 bits signed)
   w[i] = (s[i] * H[i] + 2^14) >> 15  (18 bits signed, round half up)

so w[i] = round(2 * s[i] * H[i] / 65536) and lies in [-131072, 131070]. The
factor 2 uses the spare bit of the 18-bit FFT input. ``pcm_frame_re`` carries
w of channel 0 and ``pcm_frame_im`` w of channel 1, with ``pcm_frame_exp0`` and
``pcm_frame_exp1`` the two exponents. For example, s = -20000 at i = 100 (H =
21,729) gives w = (-434,580,000 + 16,384) >> 15 = -13,262.

Frame readout
-------------

tv_pcm starts the readout of the oldest pending frame in a cycle in which
``fft_in_ready`` is 1, the ingress pipeline is empty, and either the FIFO is
empty or three frames are pending. Ring writes win over a readout start, so a
beat waiting in the FIFO never has to wait a whole readout. The first windowed
sample leaves 6 cycles after the start cycle, and ``pcm_frame_valid`` then
stays high for 512 consecutive cycles with ``pcm_frame_first`` on sample 0 and
``pcm_frame_last`` on sample 511. tv_fft must keep ``fft_in_ready`` high from
the start cycle until it sees ``pcm_frame_first``. The readout owns the ring
port for the 512 cycles in which it reads, and no sample enters the ring in
that time.

Minimum sample spacing
----------------------

A beat is never dropped, but ``tready`` falls when the FIFO fills. With a
spacing of S cycles between accepted beats it never falls if two conditions
hold.

The FIFO must cover one readout. While a readout runs no beat leaves the FIFO
for at most 513 cycles, and eight beats arrive in that time only when S is 73
or less. Any spacing of 74 cycles or more therefore keeps a free entry.

The ring must cover the wait for tv_fft. After frame f is ready the FIFO keeps
draining for 512 more samples (until three frames are pending), and seven more
beats fit in the FIFO. If the readout of frame f starts D cycles after its last
sample was accepted, ``tready`` stays high when

.. code-block:: text

   519 * S >= D + 520

In the running block D is the time the feature rings are held while tv_sched
copies the features for the models of a hop (up to 450,000 cycles), plus the
time tv_fft and tv_mel need for the frames in front of this one (a few
thousand cycles, counted as 10,000). A single hold of that length needs S >=
888. Holds can come once per hop, though, and the front end only catches up
between them if a hop lasts longer than a hold with its margin, 256 * S >=
460,000. The specification's minimum sample spacing is therefore 1,800 cycles
(213 kHz), and the product's 16 kHz stream has 24,000 cycles per sample.
Faster streams are held off with ``tready`` and lose nothing.

Reset
-----

``rst_n`` clears the FIFO, the sample counter, the pending frames, x[n-1], the
hop peaks and the readout. After reset the ring reads as zero, and the next
beat is sample 0 of a new stream. ``tready`` is low while ``rst_n`` is low.
