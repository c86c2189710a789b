=============
Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second time later in the same way. Each
finding below gives the failing case, its severity, the fix now in the design,
and the test or run that covers it. A covering test that does not exist yet is
marked as such.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 26 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The pi/8 rotator's angle error is not uniform. Samples multiplied by
       conj g keep twice the error of g, and the radix-2 half mixes them with
       exact ones. With 5+2j in stage 1, a 0 dBFS tone on channel 0 leaks into
       channel 1 at about -38 dB.
     - high
     - Each stage's Gaussian integer leaves a residue below that stage's
       rounding step, chosen with the bit-accurate NumPy model of the FFT.
     - ``fft_unit`` (rotator choice rerun), ``fe_level_split``, ``fe_level_split_swap``, ``fe_sweep``
   * - 2
     - A fully pruned last filter has no next term to carry its empty-filter
       count, so the bias-only word of channel 63 of the last tile is lost or
       read before it is written.
     - high
     - End-of-filter entries and an end-of-pass token with the count of
       trailing empty filters. A layer finishes only after tv_post has
       written them.
     - ``wdec_unit``, ``colpost_unit``, ``top_corner``, ``top_mixed``, with the engine checkers bound
   * - 3
     - An overrun frame applied a pending bind while the previous hop still
       ran, switched a slot in mid-model, let a queued load overwrite the slot
       being read, and let the new frame enter the ring before model 1 copied
       it.
     - high
     - Binds apply only at a frame-ready that starts a hop. Loads into bound,
       pending or running slots are rejected. tv_mel holds ring writes until
       the running hop's copies are done.
     - ``top_overrun``
   * - 4
     - The block exponent was added to the log with the wrong sign, so a -40
       dBFS tone read 24 log2 units high.
     - medium
     - The log subtracts 2e.
     - ``fe_tone_m40``, ``fe_sweep_m40``
   * - 5
     - One block exponent for both channels let a loud channel 0 cost a quiet
       channel 1 its precision and move its floor from frame to frame.
     - medium
     - One exponent per channel, and a floor in absolute units shifted by 2e.
     - ``fe_alternating``, ``fe_level_split``
   * - 6
     - At 80% sparsity the first layer has 2.76 terms per tile-channel and 13%
       empty filters. A drain taking a tile every three cycles reaches only 84%
       column use against a 92% target.
     - medium
     - tv_post accepts a tile-channel every two cycles, counting copies and
       bias-only tiles, with two staging entries beside the column's two
       banks.
     - ``top_perf_l0`` (four weight seeds) and ``colpost_unit``
   * - 7
     - Escapes merged without bound make the weight decoder's mixed-radix step
       a divider (a 5x5 kernel with 256 channels and a pruned filter).
     - medium
     - End-of-filter entries and at most one escape merged per step, so a
       step advances at most 32 positions. Each radix level closes in one
       cycle.
     - ``wdec_unit`` (5x5 x 256 channels, long runs) and ``top_perf_ref50``
   * - 8
     - Level (2,2) makes a sub-plane 160 bytes, 2.5 words, so a whole-word
       write overwrote half a word of the next channel.
     - medium
     - Superseded by second-review case 1. Each sub-plane is rounded up to a
       whole number of words with its tail bytes written as zero and masked
       on reads.
     - ``sched_unit`` (geometry of every input level) and ``top_tail_layout``
   * - 9
     - The sample ring is one-port and the frame readout owns it for 512
       cycles, so a beat arriving during the readout had nowhere to go.
     - medium
     - An eight-entry ingress FIFO. The specification gives the minimum
       sample spacing at which ``tready`` never falls.
     - ``pcm_unit``, ``fe_back_to_back``, ``fe_min_spacing``, ``top_two_models``
   * - 10
     - A reset with four bursts outstanding could deliver stale beats to the
       first load after reset, and ``rready`` was not held low in reset.
     - medium
     - ``rready`` is low in reset, and the AXI interconnect is reset with
       ``rst_n``.
     - ``dma_unit`` and ``top_reset_axi``
   * - 11
     - Every pooling output was packed as a vector, but a k x k average
       pooling layer feeds a convolution that reads planes.
     - low
     - Only global average pooling and fully connected layers write the
       vector layout.
     - ``top_mixed`` (average pooling followed by a depthwise convolution)

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 26 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - With at most three halvings over both axes and sub-planes of whole
       words, a buffer holds at most 153 channels of the smallest plane, and
       two ordinary 2x2-stride layers are rejected although their planes fit.
     - medium
     - Sub-planes are rounded up to whole words with masked tail lanes. The
       limit is three stride-2 layers per axis plus the buffer-capacity check.
     - ``sched_unit`` (a fourth stride-2 layer accepted when it fits) and ``top_tail_layout``
   * - 2
     - A load that failed with SLVERR was followed by its queued bind, which
       recorded a pending bind to the invalid slot. Every retry of the load was
       then rejected as a load into a pending slot.
     - medium
     - A bind whose slot is invalid when it executes is rejected with
       ``BIND_INVALID`` and records nothing.
     - ``top_load_errors`` and ``reg_unit``
   * - 3
     - The outcome of a second bind for a model with a bind already pending
       was undefined, and with it the load protection of the first slot.
     - medium
     - One pending bind per model. A second one is rejected with
       ``BIND_PENDING`` unless it sets ``REPLACE``, which drops the first and
       its slot's protection.
     - ``top_binds`` and ``reg_unit``
   * - 4
     - A class crossing its threshold during its refractory period could
       either be reported late or never, depending on the reading.
     - low
     - The refractory count blocks the off-to-on transition. After an event
       at hop h with refractory R, the class can next turn on at hop h + R +
       1.
     - ``det_unit`` and ``top_model``

Streaming convolution
=====================

The streaming plan was reviewed before its design work by a reviewer who had
only the requirements and the whole plan, and who worked ordinary operation,
limits, errors and mode changes, and the budgets.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 26 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - The reference streaming network's first layer has ``SX2``. Under the
       full-mode level rules that needs ``LX0`` = 1, which ``STREAM``
       forbids, and with ``LX0`` = 0 the level check fails at layer 0, so
       every hop is ``MODEL_BAD``.
     - high
     - In a streaming model ``SX2`` is time decimation. The x level stays
       0, and ``SX2`` counts neither in the x-level check nor towards the
       three stride-2 layers, which count the y axis alone.
     - ``top_stream_ref50``, ``top_stream_sx2`` (five ``SX2`` layers
       accepted) and ``top_stream_sy4`` (a fourth stride-2 y layer
       rejected)
   * - S2
     - A stride-2 layer with KW = 3 and R = 3 has the same write pointer and
       step count at hop 3 (odd step, must not produce) and hop 6 (even
       step, must produce).
     - high
     - One phase flop per layer, toggled on every input step and cleared at
       a restart. The layer produces when it is 0.
     - ``top_stream_s2r3`` (eight hops and more, rebound on an odd hop)
   * - S3
     - Position 0 runs the reference full model (640 words per buffer). A
       streaming bind to position 1 falls due, and under fixed halves model 0
       becomes ``MODEL_BAD`` in every hop although nothing about it changed.
     - high
     - Headers declare their footprint per buffer. Position 0's rings grow
       up from word 0 and position 1's down from the last word, with full
       planes between them. A bind whose pair does not fit is dropped with
       ``BIND_INVALID`` and the old binding stays.
     - ``top_stream_refused`` (refused both ways, both models run on) and
       ``top_stream_beside_full``
   * - M1
     - Rings alternate buffers, so the reference streaming network uses 321
       words in one buffer and 136 in the other, not about 230 in each.
     - low
     - Figures corrected. The packer reports the words used per buffer.
     - ``top_stream_two`` (two reference streaming networks in one hop)
   * - M2
     - After an overrun restarts a stream, the detector still holds the old
       smoothing history, so a class stays on through a keyword or an event
       fires partly from posteriors 1.4 s old.
     - medium
     - Every stream restart clears that model's smoothing, hysteresis and
       refractory state, as a bind does.
     - ``top_stream_restart`` (overrun, ``STREAM_BAD`` and ``MODEL_BAD`` with
       a class on, events after warm-up)
   * - M3
     - A legal network (5-wide stride-2 first layer, 16 depthwise layers of
       width 5, ``TPOOL`` of 64) needs 258 hops of warm-up, more than an 8-bit
       field holds.
     - low
     - ``WARMUP`` has 16 bits.
     - ``top_stream_long`` and the packer's rule check
   * - M4
     - ``TPOOL`` read one vector word per slot, so channels above 63 of a
       128- or 256-channel vector were never pooled.
     - medium
     - One ``TPOOL`` pass per 64-channel word.
     - ``top_stream_c128``, ``top_stream_c256`` and the random streaming
       networks

Activation zero-skipping
========================

The zero-skipping plan was reviewed before its design work by a reviewer who
had only the requirements and the whole plan, and who worked ordinary
operation, limits, errors and mode changes, and the budgets. The reviewer
recomputed the full-mode budgets of the reference network at 50% sparsity
and found them sound. Its convolutions retire 183,520 terms in a hop, and
the hop becomes bound by decoding once more than 35% of the weights are
dropped. With 50% of the channels dead the hop takes about 121,220 cycles
against a target of 137,632. On no legal sub-plane does the mask of a
layer's first pass wait for the watermark.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 26 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Z1
     - A fully connected layer in dense mode gets an all-zero input vector,
       as in the first even hop after a stream restart, where ``TPOOL``
       divides one step by 32, or from silence through ReLU. No weight word
       is fetched, no term carries ``last``, the bank never reaches tv_post
       and the hop never ends. Closing the group as an empty filter instead
       would give all 12 logits the bias of class 0. The same hang follows
       when only the last input element is dead and ``last`` stays on it.
     - high
     - A dense pass is never empty. With every element dead it still runs
       element 0, whose input is zero, so the results do not change. In
       dense mode ``first`` and ``last`` go to the lowest and highest live
       elements, which the mask gives before the pass, and in run-length
       mode to the first and last live weights.
     - ``top_zero_fc_silence`` (full mode, every element dead),
       ``top_zero_fc_first`` and ``top_zero_fc_last`` (the first and the last
       element dead) and ``top_zero_fc_stream`` (the first even
       hop after a stream restart), results and dropped count against the
       C model
   * - Z2
     - A streaming ring slot packs 20-byte lines of several channels into
       each word, so word flags find a dead channel only when its
       neighbours are dead too. That finds 10% of the dead channels at 50%
       dead and 1.2% at 25%, and the reference streaming network at 50%
       dead takes about 20,100 cycles against a target of 13,763. Building
       masks from word flags at each streaming barrier (403 flags per even
       hop) would also add about 250 cycles to a hop with no margin left.
     - high
     - Every ring that a convolution reads carries one bitmap word per
       slot, one bit per channel, written by tv_post and by the feature
       copy. The newest step's bits go straight from their writer to the
       mask builder, and the older live steps cost at most KW - 1 bitmap
       reads. The reference streaming network grows to 144 and 336 words
       per model, and two still fit.
     - ``top_zero_stream_perf_ref25`` and ``top_zero_stream_perf_ref50``
       (dropped count against the C model, 1.15 x max(live terms, decode
       cycles)), ``top_zero_cost`` (nothing dead, streaming and full mode),
       ``top_zero_stream_two`` (two streaming models with dead channels side
       by side), ``top_zero_stream_plain`` (a streaming image without
       bitmap words) and ``top_model_bad_bitmap`` (the layer rules of the
       bitmap flag)

Two decode steps per cycle
==========================

The zero-skipping measurements showed pointwise layers bound by decoding one
weight per cycle. With skipping on, the worst pointwise layers of the
reference network were busy on 90.3% (50% sparsity) and 85.5% (80%) of their
cycles, because zero regions of the features drop 20% to 44% of their
weights. The answer, a decoder that makes up to two steps per cycle, passes
that skip decoding when every input is dead, and a one-cycle drain of
bias-only outputs, was reviewed in the same way before its design work.
D6 was found later, by measuring hops of the finished design.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 26 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - Layer 0 has one input channel, so each of its passes is wholly live
       or wholly dead. With two of its ten tiles reading all-zero features
       at 50% sparsity, each dead pass still decodes its 288 weights (at
       least 144 pair cycles) only to drop them, and the column retires
       nothing meanwhile. Layer 0 is then busy for about 89% of its cycles,
       and about 80% at 80% sparsity.
     - high
     - A pass whose mask marks every input channel dead is not decoded
       unless it is its layer's first pass. Its end-of-pass token follows at
       once with every filter empty, the first pass's error flag and its
       dropped count, which is the token a full decode gives.
     - ``top_zero_bands_ref50`` and ``top_zero_bands_ref80`` (layer 0 on
       features with silent bands, busy and outputs against the C model),
       ``top_zero_stream_bad_bands`` (a malformed stream whose later passes
       are wholly dead, with skipping on and off), and the dead-pass cases
       of the tv_wdec unit test
   * - D2
     - A steady tone settles the normalized features to zero, so about half
       of layer 1's channels are dead in every tile. A depthwise pass at 80%
       sparsity then has about 88 live terms but needs 128 drain cycles, two
       per tile-channel, and the layer is busy for about 69% of its cycles.
       Two steps per cycle does not help.
     - high
     - tv_post keeps each channel's requantized bias byte once it is known
       in the layer and writes every later bias-only tile-channel or line of
       that channel from it in one cycle.
     - ``top_zero_dw_half`` (depthwise layers with half their channels dead
       at 80% sparsity, tone stimulus, busy on live terms and outputs
       against the C model) and the half-dead depthwise layers of the
       tv_col and tv_post unit test
   * - D3
     - A step that ends its filter goes alone, so a 9-tap depthwise filter
       at 80% sparsity decodes about 1.8 weights in about 1.28 cycles, and a
       bound of half the nonzero weights runs low.
     - low
     - The figures count decode cycles as the C model counts pairs and lone
       steps.
     - ``top_zero_perf_ref25``, ``top_zero_perf_ref50`` and the streaming
       speed figures (decode cycles of every hop from the C model), and the
       model self-test ``top_model``, which checks the C model's count
       against a second count written apart from it
   * - D4
     - With skipping on, the delivered term stream leaves out the dropped
       weights, so the first invariant of the requirements, read literally,
       fails at the reset value.
     - low
     - The invariant reads: the delivered terms and the terms of the
       dropped weights together equal the CSD expansion of the dense
       weights, and a weight is dropped only where its input channel is
       dead for the pass. It is checked at the drop stage's input and
       output.
     - the tv_wdec checker in every unit and top-level test, and the
       drop-stage proof ``formal_wdec_drop`` of ``make formal``
   * - D5
     - The newest input step of a streaming layer 0 is written by the
       feature copy, not by tv_post, so taking the newest bits from tv_post
       would use another layer's bits.
     - low
     - Layer 0's newest bits come from the copy.
     - ``top_zero_stream_bands`` (a dead channel in the last layer before
       a layer 0 whose frame is never zero) and ``top_zero_stream_silence``
       (every frame zero), dropped count against the C model
   * - D6
     - In a streaming network whose depthwise blocks differ in density,
       the pointwise layers behind dense blocks are bound by their live
       terms and those behind sparse blocks by their decode cycles. With
       tv_loop holding one layer ahead, the decoder cannot spend the spare
       cycles of a term-bound layer on the decode-bound layer two places
       after it, and a hop costs about the sum over its layers of max(live
       terms, decode cycles), up to 1.22 x the larger total.
     - high
     - tv_loop holds two layers ahead and sends the next streaming layer's
       late first request while the final mask of the layer before is still
       owed. tv_wdec keeps four pass records and a step queue of 1,024
       steps, so it decodes up to two layers ahead of the column.
     - ``top_zero_stream_mixed50_81`` to ``_88`` (dense and sparse blocks
       drawn per network, hop figure and dead channels on the run), with
       the ``exact50`` and ``dead50`` draws, and the tv_loop and tv_wdec
       unit tests

INT8 dense mode and GRU layers
==============================

The plan for INT8 dense weights and GRU layers was reviewed before its
design work by a reviewer who had only the requirements and the whole plan.
The reviewer also judged the one-step accuracy target at risk with 6 fraction
bits at the table inputs, because three roundings before a tanh of slope 1
can add up to 3 LSB. The requantizer therefore gives the gates 8 fraction
bits, a + r b is kept exact and rounded once to the table step, and the
one-step test against float64 measures the result.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 26 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - The plan recoded INT8 weights into radix-4 Booth digits. For w = 9
       Booth gives +x, -x << 3 and +x << 4, while the CSD expansion is +x
       << 3 and +x, so the term stream no longer equals the CSD expansion
       of the dense weights and the invariant checker fails on the first
       lane holding 9.
     - high
     - Weights are recoded to CSD. An INT8 value's digits lie in bits 0 to
       7 and are never adjacent, so each bit pair holds at most one and an
       element still takes four term cycles.
     - ``test-top-fc8-full-extreme``, ``test-top-fc8-stream-12-32`` and
       ``-33-64`` (weights -128, 127 and four-digit values, every term
       against the C model's digits), the INT8 section of the tv_wdec unit
       test (every INT8 value in every lane), the INT8 checker bound to
       tv_wdec, the proof of the recode over all 256 values
       (``formal_wdec_recode8``) and the proof of the dense walk's four term
       cycles (``formal_wdec_dense8``)
   * - G2
     - In layer 0 (stride 2), ``GAPOOL``, FC, GRU and FC, the FC ran in
       every hop on the newest vector, so in odd hops it wrote the same step
       again and the GRU advanced twice for each real step.
     - high
     - A fully connected layer that is not the model's last runs by the
       convolution rule, only when its input ring received a new step. The
       last layer still runs in every hop.
     - ``test-top-gru-g2`` (C model and onnxruntime over 206 hops) and
       ``test-top-stream-fc-tpool``, ``-fc-tpool-s2`` and
       ``-fc-tpool-random-224`` under the new rule
   * - G3
     - ``WARMUP`` counts hops until no output depends on a step before the
       stream start. A GRU's state reaches back to the start for ever, so
       no finite value exists and the 16-bit field would saturate.
     - high
     - The zero initial state is the GRU's defined start, as ``initial_h``
       = 0 is in the float network, and ``WARMUP`` counts only the
       receptive field of the layers that are not recurrent.
     - ``test-top-gru-ref`` (``WARMUP`` 2 from the packer, first decision
       in hop 2 of the stream) and the first decision of every stream of
       ``test-top-gru-restart``
   * - G4
     - H up to 128 cannot be loaded. H = 128 with I = 1 needs 2 x 3 x 129 x
       64 = 49,536 bytes, past a 32 KB image.
     - low
     - H is 1 to 64, one lane group, and the dense area's size inside the
       image bounds I further.
     - ``test-top-model-bad-gru`` (H = 65 and a dense area past the image
       end), ``test-top-model-bad-w8`` and the GRUs of H = 1, 63 and 64 in
       ``test-top-gru-shape-h1-h63`` and ``test-top-gru-ref``
   * - G5
     - With skipping on, passes can be a few elements long (the first hop
       after a restart has h all dead). A gate stage of one unit per cycle
       needs 64 cycles per bank, so the column stops behind it.
     - low
     - The gate stage takes at least four units per cycle, a bank in at
       most 16 cycles, so only passes of fewer than four live elements can
       wait on it.
     - ``test-top-gru-sparse-x`` (x mostly zero right after a restart,
       layer cycles against the budget on live terms)
   * - G6
     - The C model's streaming self-check compares with its own full-mode
       computation, but a GRU in a full-recompute model is ``MODEL_BAD``,
       so there is nothing to compare with.
     - low
     - For a GRU network the self-check runs full mode up to the GRU's
       input, then a sequential GRU scan over the vector steps.
     - The GRU streams of the C model's self-test in ``test-top-model``
       and ``+causal`` in the shorter GRU tests
