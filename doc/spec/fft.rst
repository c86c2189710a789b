FFT and two-channel split
=========================

tv_fft computes one 512-point complex DFT per frame and separates it into the
spectra of the two real channels. Channel 0 arrives in the real part and
channel 1 in the imaginary part. The transform is a radix-2^3 single-path
delay-feedback (SDF) pipeline in three radix-8 stages. Each stage is a radix-4
half (butterflies at delays D and D/2 with a trivial -j between them), a
rotator that multiplies by the Gaussian integer g = 169 + 70j or a variant of
it, and a radix-2 half (delay D/4). A twiddle multiplier follows stages 1 and
2. The pipeline writes its bit-reversed output into a reorder memory, and the
split then reads bins k and 512 - k and hands both channels' bin k to tv_mel.

The structure follows the radix-8 Cooley-Tukey processor of *Fast Fourier
Transform Processors Using Gaussian Residue Arithmetic*, section 3.1.1, where
the rotations of each radix-8 kernel are biased by pi/8 so that the rotator
only needs one small complex integer and its conjugate. We keep that idea and
use ordinary two's complement arithmetic.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 6 8 58

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``fft_in_ready``
     - out
     - 1
     - A whole frame can enter now.
   * - ``pcm_frame_valid``, ``pcm_frame_first``, ``pcm_frame_last``
     - in
     - 1 each
     - Sample strobe, high for 512 consecutive cycles per frame, with
       ``first`` on sample 0 and ``last`` on sample 511.
   * - ``pcm_frame_re``, ``pcm_frame_im``
     - in
     - 18 each
     - Sample x[n] = re + j im, both two's complement.
   * - ``pcm_frame_exp0``, ``pcm_frame_exp1``
     - in
     - 4 each
     - Block exponents, sampled with ``pcm_frame_first``.
   * - ``fft_bin_valid``, ``mel_bin_ready``
     - out, in
     - 1, 1
     - Bin handshake. A bin is taken in a cycle where both are high.
   * - ``fft_bin_index``, ``fft_bin_last``
     - out
     - 9, 1
     - Bin number k (0 to 256) and ``k == 256``.
   * - ``fft_bin_re0``, ``fft_bin_im0``
     - out
     - 24 each
     - X0[k], channel 0, two's complement.
   * - ``fft_bin_re1``, ``fft_bin_im1``
     - out
     - 24 each
     - X1[k], channel 1, two's complement.
   * - ``fft_bin_exp0``, ``fft_bin_exp1``
     - out
     - 4 each
     - The exponents that came with the frame, constant for its 257 bins.

Frame flow
----------

A frame starts in a cycle where ``pcm_frame_valid`` and ``pcm_frame_first``
are high while ``fft_in_ready`` is 1. The next 511 cycles carry samples 1 to
511, and tv_fft takes them without looking at ``pcm_frame_valid`` again.
``fft_in_ready`` changes only in the cycle after a frame starts (it falls) and
in the cycle after the split has issued its last memory read (it rises), so it
stays high while tv_pcm prepares its readout.

Counting the cycle of sample 0 as cycle 0, the pipeline runs without a stall
until it writes its last result into the reorder memory in cycle 1045. The
split starts in cycle 1046, or later if tv_mel has not yet taken every bin of
the previous frame, and the first bin is valid 4 cycles after the split
starts (cycle 1050). Bins k = 0, 1, ..., 256 leave in order at up to one bin
per cycle, and ``mel_bin_ready`` may stall them at any point. With
``mel_bin_ready`` held high, ``fft_in_ready`` rises again in cycle 1304. While
tv_mel is still taking the bins of one frame, the next frame can already enter
the pipeline. A frame occupies tv_fft for about 1,310 cycles, which is far
below the 6,144,000 cycles of a hop.

The output follows the usual valid and ready rules. Once ``fft_bin_valid`` is
high, it and every bin field stay unchanged until the bin is taken.

Reset
-----

``rst_n`` clears the frame control, the split's read state and the output
FIFO. A frame in the pipeline or in the split is dropped, and no bin of it
appears after reset. ``fft_in_ready`` is low while ``rst_n`` is low and rises
at the first clock edge after ``rst_n`` is released. The delay lines and the
reorder memory are not cleared. Their old contents only ever meet results that
are thrown away, because every output bin of a frame depends on that frame's
samples alone.

Notation
--------

All values are two's complement integers. For a complex value v, ``R(v, s)``
rounds both parts half up by a right shift,

.. code-block:: text

   R(v, s) = ((re v + 2^(s-1)) >> s) + j ((im v + 2^(s-1)) >> s)

with an arithmetic shift, so -2.5 rounds to -2 and 2.5 to 3. Multiplying by
-j maps (re, im) to (im, -re). ``round(y)`` for a real y is floor(y + 0.5).
``rev3(a, b, c) = a + 2b + 4c`` and ``rev9(p)`` reverses the nine bits of p.

Pipeline arithmetic
-------------------

The pipeline is exactly the following in-place computation on an array d of
512 complex integers. Index p is the position of a sample in the stream that
flows through the pipeline, and it never changes, only the data do. The
hardware applies each step as the stream passes, but any order that follows
the steps gives the same numbers. The NumPy model ``dv/model/fft_fixed.py``
implements exactly these steps.

Start with d[p] = x[p] for p = 0..511, x in arrival order. Stage s = 1, 2, 3
works on three bits of p, h = 11 - 3s, m = h - 1 and l = h - 2 (bits 8, 7, 6
for stage 1, bits 5, 4, 3 for stage 2 and bits 2, 1, 0 for stage 3). Write
p_h, p_m and p_l for those bits of p. A butterfly on bit b replaces every pair
(d[p], d[q]) with bit b of p clear and q = p + 2^b by

.. code-block:: text

   d[p] = d[p] + d[q]
   d[q] = d[p] - d[q]      (both from the old values)

Each stage does these steps in order:

1. Butterfly on bit h (delay D = 256, 32, 4).
2. Trivial rotation: d[p] = -j d[p] where p_h = 1 and p_m = 1.
3. Butterfly on bit m (delay D/2).
4. Rotator: d[p] = R(d[p] * q(p), 10), with q(p) from the table below.
5. Butterfly on bit l (delay D/4).
6. Twiddle, stages 1 and 2 only: d[p] = R(d[p] * T_s(e_s(p)), 17).

The rotator factor depends on the three bits of the stage:

.. list-table::
   :header-rows: 1
   :widths: 12 12 12 24 40

   * - p_l
     - p_h
     - p_m
     - q(p)
     - Value for g = 169 + 70j
   * - 0
     - any
     - any
     - g
     - 169 + 70j
   * - 1
     - 0
     - 0
     - g
     - 169 + 70j
   * - 1
     - 1
     - 0
     - conj g
     - 169 - 70j
   * - 1
     - 0
     - 1
     - -j g
     - 70 - 169j
   * - 1
     - 1
     - 1
     - -j conj g
     - -70 - 169j

The product d[p] * q(p) is exact, and -j is part of the factor, so it is
applied before the rounding. In radix-8 terms the stage needs W8^(p_l * (p_h
+ 2 p_m)) at this point. We multiply every sample by that factor times a
common e^(j pi/8), which turns the four rotations into g, conj g, -j g and -j
conj g once g stands in for 1 + tan(pi/8) j. The twiddle tables then divide by
g itself. Samples that got g or -j g come out exact, and those that got conj g
keep the small angle residue discussed under the choice of the rotator.

The twiddle exponents are

.. code-block:: text

   e_1(p) = (p mod 64) * rev3(p_8, p_7, p_6)      (0 to 441)
   e_2(p) = (p mod 8)  * rev3(p_5, p_4, p_3)      (0 to 49)

After stage 3 the array holds the transform in bit-reversed order:
Z[rev9(p)] = d[p].

As an example, take p = 200 (binary 011 001 000). In stage 1, p_h = 0, p_m = 1
and p_l = 1, so step 2 leaves it alone, the rotator factor is -j g and the
twiddle exponent is 8 * rev3(0, 1, 1) = 48. In stage 2 its bits are 0, 0, 1,
so it gets g and e_2(200) = 0 * 4 = 0. In stage 3 all three bits are 0 and it
gets g again. It ends as Z[rev9(200)] = Z[38].

Twiddle tables
--------------

Each table stores a quarter period and builds the rest with exact -j
rotations:

.. code-block:: text

   T_1(e) = (-j)^(e >> 7) * B_1(e mod 128)
   T_2(e) = (-j)^(e >> 4) * B_2(e mod 16)

   B_1(r) = round(2^24 * exp(-2 pi j r / 512) / g)          r = 0..127
   B_2(r) = round(2^32 * exp(-2 pi j r / 64) / g^2)         r = 0..15

with g = 169 + 70j and g^2 = 23661 + 23660j. ``round`` applies to the real
and imaginary part separately, in IEEE double precision. B_1 absorbs the
stage 1 rotator and B_2 the rotators of stages 2 and 3, because a constant
factor commutes with the butterflies that follow it. Every entry fits 18 bits
signed. The generated tables are in ``rtl/fe/tv_fft_twiddle_rom512.v`` and
``rtl/fe/tv_fft_twiddle_rom64.v``, and a C model can check its own against
these values:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - r
     - B_1(r)
     - B_2(r)
   * - 0
     - 84736 - 35098j
     - 90764 - 90760j
   * - 1
     - 84299 - 36135j
     - 81431 - 99220j
   * - 8
     - 80888 - 43234j
     - 3 - 128357j
   * - 15
     - 76880 - 50015j
     - -81427 - 99223j
   * - 127
     - -34055 - 85160j
     -

Widths
------

Every width below holds for any input, so nothing in the pipeline saturates or
wraps. The shifts were chosen as the smallest that keep the rotator and
twiddle outputs inside their widths under the worst-case bounds (component
bound through the rotator, magnitude bound through the twiddles).

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Point
     - Stage 1
     - Stage 2
     - Stage 3
   * - Stage input
     - 18
     - 19
     - 19
   * - After the butterfly on bit h
     - 19
     - 20
     - 20
   * - After the butterfly on bit m
     - 20
     - 21
     - 21
   * - Rotator product before rounding
     - 28
     - 29
     - 29
   * - After the rotator, shift 10
     - 18
     - 19
     - 19
   * - After the butterfly on bit l
     - 19
     - 20
     - 20
   * - After the twiddle, shift 17
     - 19
     - 19
     -

Z has 20 bits, and the worst-case bound of every component is 370,742.

Two-channel split
-----------------

For k = 0..256, with A = Z[k] and B = Z[(512 - k) mod 512] (so A = B for
k = 0 and k = 256), the split outputs exact sums without a division:

.. code-block:: text

   re0 = re A + re B        im0 = im A - im B
   re1 = im A + im B        im1 = re B - re A

This is 2 X0[k] and 2 X1[k] for X0 = (Z[k] + conj Z[-k]) / 2 and
X1 = (Z[k] - conj Z[-k]) / 2j. No rounding takes place. Each value has 21
significant bits and is sign-extended to 24.

Scale and accuracy
------------------

With x_0[n] = ``pcm_frame_re`` and x_1[n] = ``pcm_frame_im`` as integers and
DFT(x)[k] = sum_n x[n] exp(-2 pi j n k / 512),

.. code-block:: text

   re_c + j im_c  ~=  2^-7 * DFT(x_c)[k]        c = 0, 1

The gains of the rotators cancel exactly against the tables, and what is left
is 2^-10 per rotator, 2^24 / 2^17 and 2^32 / 2^17 for the twiddles, and 2 from
the split. For example, a full-scale Hann-windowed tone on bin 32, w[n] =
round(131071 * hann[n] * cos(2 pi 32 n / 512)), gives about 2^-7 * 131071 *
128 = 131,071 at k = 32 on channel 0. tv_mel removes the block exponents.

The error against float64 ``numpy.fft``, the magnitude of out - 2^-7 DFT per bin and channel,
must stay within two limits: at most 10 output LSB on every bin, and at most
1.5 LSB rms over the 257 bins of a frame. In the unit test the largest error
is 5.0 LSB and the largest frame rms 1.10 LSB. The largest errors come from
unwindowed tones that fall exactly on a bin, where the roundings add up
coherently in one bin (about 7 LSB). A windowed full-scale tone peaks near
131,071, so the rms error sits about 100 dB below it.

Storage
-------

Delay lines of more than 4,096 bits use the one-read-one-write RAM wrapper,
and the others are flops behind the same wrapper or short shift registers.
The reorder memory is two one-port banks.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Memory
     - Words
     - Bits
     - Kind
   * - Stage 1 delay at 256
     - 256
     - 38
     - RAM
   * - Stage 1 delay at 128
     - 128
     - 40
     - RAM
   * - Stage 1 delay at 64
     - 64
     - 38
     - flops
   * - Stage 2 delays at 32, 16, 8
     - 32, 16, 8
     - 40, 42, 40
     - flops
   * - Stage 3 delays at 4, 2, 1
     - 4, 2, 1
     - 40, 42, 40
     - shift register
   * - Reorder banks (bins 0 to 255, 256 to 511)
     - 2 x 256
     - 40
     - RAM
   * - Output FIFO
     - 8
     - 84
     - flops

Choice of the rotator
---------------------

A Gaussian integer rotates by arg g instead of pi/8. Samples that get g see
no error after the table takes out 1/g, but samples that get conj g are left
with an angle error of 2 (arg g - pi/8), and the radix-2 half mixes them with
the others. The residue cannot be folded away, so we require it to stay below
the rounding of its own stage. We measure both at the output with a float
copy of the pipeline in which everything is exact except the thing under test
(``dv/scripts/fft_choose_rotator.py``), rms over bins, on full-scale
Hann-windowed tones, tone pairs with one channel 40 dB down, and windowed
noise. A candidate passes a stage when its residue is below the stage's
rotator rounding in every frame.

.. list-table::
   :header-rows: 1
   :widths: 12 16 18 18 18 18

   * - Stage
     - g
     - Residue (LSB rms)
     - Rounding (LSB rms)
     - Worst frame
     - Result
   * - 1
     - 70 + 29j
     - 0.357
     - 0.122
     - +12.0 dB
     - above
   * - 1
     - 169 + 70j
     - 0.061
     - 0.101
     - -1.5 dB
     - below
   * - 2
     - 70 + 29j
     - 0.366
     - 0.172
     - +9.4 dB
     - above
   * - 2
     - 169 + 70j
     - 0.063
     - 0.286
     - -10.4 dB
     - below
   * - 3
     - 70 + 29j
     - 0.370
     - 0.485
     - +1.8 dB
     - above
   * - 3
     - 169 + 70j
     - 0.064
     - 0.485
     - -13.5 dB
     - below

Every stage therefore uses 169 + 70j. 5 + 2j and 29 + 12j fail by 47 dB and
more. Stage 1 rounds to 18 bits rather than 19 because its residue would
otherwise sit above its rounding, and the extra bit would buy no accuracy.
With 70 + 29j in every stage the output error grows from 0.85 to 1.41 LSB
rms.
