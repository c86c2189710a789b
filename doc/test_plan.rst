=========
Test plan
=========

The block is checked at two levels. Unit testbenches cover the hardest units
on their own, and the top-level testbench drives ``tv_top`` through its four
ports only, the way firmware and the SoC would. This plan describes the
top-level testbench and its tests, and where each design-review case is
covered.

Top-level testbench
===================

The testbench (``dv/top/tb_top.sv``) is plain SystemVerilog for Verilator,
with no class library. It contains:

* an APB4 driver with random gaps of 0 to 3 idle cycles between accesses
  (``+apb_gap_max=N``), so that many transfers are back to back, and random
  ``PPROT``, using the register offsets and fields of ``sw/tv_regs.h`` (the
  build turns the header into SystemVerilog localparams, and descriptors are
  built by the header's own helper functions over DPI);
* an AXI4 read memory (``tb_axi_mem.sv``) with random ``ARREADY`` and
  ``RVALID`` gaps, SLVERR on a chosen address range, and checks of the burst
  rules (8-byte beats, INCR, ID 0, at most 16 beats, no 4 KB crossing, at most
  four bursts outstanding). It is reset together with the block;
* a PCM driver that sends a tone with noise on channel 0 and a chirp on
  channel 1, with a random spacing between beats and occasional long stalls;
* passive monitors on the engine wires of ``tv_top`` and a cycle watchdog.

Expected values come from the C reference model (``dv/model/c/tvm_eng.c``),
called over DPI. The model parses the image with the same header and
descriptor checks as the scheduler, decodes the weight streams into dense
INT4 weights, and computes every layer from the dense weights, so a wrong or
missing CSD term also shows up as a data error. It then lays every output
plane out in the activation layout and lists the words in the order tv_post
writes them. A layer whose stream has a stream error keeps the weights placed
before the failing entry, and the model stops after that layer with no logits
and no decision, so the testbench expects nothing of the model after it in
that hop.

The engine is checked at layer boundaries without trusting the front end.
When the scheduler copies a model's input into buffer 0, the testbench
collects the copy words, turns them back into the 40 x 64 map and runs the
model on that map. The same map is also rebuilt from the feature writes that
tv_mel marks on its observation signals, and the two must agree. With
``+fe_check`` the map is compared with the front-end model as well.

.. list-table:: Monitors
   :header-rows: 1

   * - Signals
     - Check
   * - ``sched_frame_ack``, ``sched_err_overrun``, ``mel_frame_hop``
     - Starts a hop in the model, applies binds that are due, and checks
       ``sched_bound`` two cycles later.
   * - ``u_mel.mel_feat_wr_*``
     - Builds the feature rings that the copy must match.
   * - ``sched_copy_wr_*``
     - Every input word of each model, then runs the model on the copied map.
       A model's copy must not start before the model ahead of it in the hop
       has made its last write.
   * - ``wdec_term_*`` (on a handshake)
     - Every term and end-of-pass token against the expected pass of the
       current layer, including ``first``, ``last``, ``empty`` and the dense
       lane digits.
   * - ``post_wr_*``
     - Every output word in write order: buffer, word address and all 64
       bytes.
   * - ``post_logit_*``
     - Class order, value and ``last``.
   * - ``sched_det_start``, ``det_evt_push``, ``det_done``
     - Model, class count and hop of each decision, and the number of events
       pushed, against the detection model. A model that stopped at a stream
       error must not start a decision.
   * - ``u_sched.sched_err_stream``
     - STREAM_BAD pulses of each hop, which must equal the number of models
       that stopped at a stream error in that hop. A pulse outside a hop is
       an error.
   * - ``reg_thresh_*``
     - Each threshold write to tv_det against the THRESH descriptors pushed,
       in order.
   * - ``col_retire``
     - Counts terms per layer in order and records each layer's first and
       last retire cycle.
   * - ``reg_evt_pop``, ``det_evt_push``, ``det_err_ovf``
     - The model's event FIFO in cycle order. A push is reported in the cycle
       after it, so a pop acts on the FIFO after the arrival reported in its
       own cycle. Each arrival must be stored or dropped as the model says.
   * - ``sched_hop_done``
     - Hop length from the starting acknowledge to the last ``det_done``,
       which ``PERF_HOP_CYCLES`` must show. Every model of the hop must have
       delivered its copy, writes, terms, logits and decision by then.
   * - ``prdata``
     - 0 outside the access phase of a read.
   * - ``tready``, ``arvalid``, ``rready``, ``pready``, ``irq``
     - All low while ``rst_n`` is low.

Events are read back through ``EVENT_COUNT``, ``EVENT_HOP`` and
``EVENT_INFO`` and popped with ``EVENT_POP``, and each one must match the head
of the model's event FIFO.

Model images
============

``dv/scripts/tv_pack.py`` builds every image from NumPy arrays. Weights are
uniform nonzero INT4 values with a chosen fraction set to zero at random
positions. Biases, ``MULT`` and ``SHIFT`` are calibrated per channel on
synthetic feature maps so that each layer's outputs span most of the INT8
range. The packer also has a NumPy integer reference of the engine, which the
model self-test compares with the C model word by word.

.. list-table:: Images used by the tests
   :header-rows: 1

   * - Image
     - Network
     - Sparsity
     - Special content
   * - ``minimal``, ``minimal_b``
     - CONV 3x3 stride 2 (1 to 64) at level (1, 1), GAPOOL, FC 64 to 12
     - 50%
     -
   * - ``minimal_corner``
     - as above
     - 80%
     - last filter of every layer fully pruned, weight -8
   * - ``reference_corner``
     - CONV 3x3 stride 2 to 64, five DW 3x3 + PW blocks, GAPOOL, FC to 12
     - 50%
     - last filter's zero tail coded as escapes that end exactly at the end
       of each tile pass, weight -8
   * - ``reference_0``, ``reference_1``, ``reference_30``, ``reference_80``
     - reference network
     - 50%, 50%, 30%, 80%
     -
   * - ``mixed``
     - CONV 3x3 stride 2 (1 to 16) at level (2, 1), AVGPOOL 3x3, DW 3x3 with
       a stride on y only, PW 16 to 32, GAPOOL, FC 32 to 12
     - 50%
     - last filter of every layer fully pruned, weight -8
   * - ``l0_21`` to ``l0_24``
     - minimal network, four weight seeds
     - 80%
     -
   * - ``tail``
     - CONV 3x3 stride 2 (1 to 16) at level (2, 2), DW 3x3 stride 2, PW 16
       to 32, GAPOOL, FC 32 to 8
     - 50%
     - every sub-plane is 10 x 16 bytes in three words, with 32 tail bytes
   * - ``conv5_s11``, ``conv5_s21``, ``conv5_s12``, ``conv5_s22``
     - CONV 5x5 with padding 2 (1 to 8) at strides (1, 1), (2, 1), (1, 2)
       and (2, 2), then 5x5 DW layers (see below), PW to 16, GAPOOL, FC 16
       to 12
     - 50%
     - every stride pair on CONV and on DW, DW padding 0, 1 and 4 at every
       stride pair
   * - ``pool``
     - CONV 3x3 (1 to 12) at level (2, 2), AVGPOOL 2x2 stride 2, AVGPOOL
       5x5 padding 2, DW 3x3, AVGPOOL 2x2 stride 2 padding 1, AVGPOOL 5x5
       padding 4, PW 12 to 24, GAPOOL, FC 24 to 256, FC 256 to 16
     - 50%
     - FC after FC, four output groups, 256 inputs to 16 classes
   * - ``wide``
     - CONV 3x3 stride 2 (1 to 16) at level (2, 2), PW 16 to 64, DW 3x3
       stride 2, PW 64 to 256, DW 5x5 over 256 channels, PW 256 to 64,
       GAPOOL, FC 64 to 12
     - 50%
     - 64 planes of 12 words and 256 planes of 3 words, each exactly 768
       words
   * - ``acc``
     - CONV 5x5 stride 2 (1 to 16) at level (2, 2), DW 3x3 stride 2, PW 16
       to 256, CONV 5x5 256 to 4, GAPOOL, FC 4 to 4
     - 50%, PW 100%, CONV 5x5 0%
     - the largest legal sum, see below
   * - ``dense``, ``pruned``
     - CONV 3x3 stride 2 (1 to 16) at level (1, 1), DW 3x3, AVGPOOL 3x3, PW
       16 to 32, CONV 3x3 32 to 16, GAPOOL, FC 16 to 32, FC 32 to 10
     - 0%, 100%
     - ``pruned`` is bias-only from end to end, with a gain of one in the
       records of its weight layers, so every word holds the biases
   * - ``random_101`` to ``random_114``, ``random_119``, ``random_121``
     - drawn by the packer from the seed (see below)
     - 0 to 100% per layer
     -

The reference network uses ReLU after its depthwise layers (ReLU6 with a
limit of 96 in every second block) and no clamp after its pointwise layers.
We keep the pointwise layers linear because with a ReLU there the rounding
error of a random network doubles with every block, and the float comparison
below would measure noise rather than the engine.

Strides are written as (y, x) here. The 5x5 depthwise layers of the four
``conv5`` images are listed below as ((y stride, x stride), padding), and
they are placed so that the three paddings meet all four stride pairs. In
``conv5_s12`` a PW layer feeds the DW layer with a stride on x only.

.. list-table:: Depthwise layers of the conv5 images
   :header-rows: 1

   * - Image
     - Input level
     - DW layers
   * - ``conv5_s11``
     - (0, 1)
     - ((1, 2), 0), ((1, 1), 0), ((1, 1), 1), ((1, 1), 4)
   * - ``conv5_s21``
     - (3, 1)
     - ((2, 1), 0), ((2, 2), 1), ((1, 1), 4)
   * - ``conv5_s12``
     - (2, 3)
     - ((2, 1), 4), PW 8 to 12, ((1, 2), 1), ((2, 2), 0)
   * - ``conv5_s22``
     - (3, 3)
     - ((2, 2), 4), ((2, 1), 1), ((1, 2), 4)

In ``acc`` the PW layer has every filter pruned and records that give -128
for every output, so the CONV 5x5 reads 256 channels of -128. Every one of its
weights is -8, so an interior pixel sums 25 x 256 x 8 x 128 = 6,553,600, the
bound given under Accumulation in the interface specification. Its four
records add a bias of 100 - 6,553,600, of -6,553,600, of 0 with a scale of
127 / 6,553,600, and of 200 - 6,553,600, so an interior pixel of channel 0
reads 100 only if the sum is exact, and an overflow turns it into -128.

A random network starts at a random input level and has two to seven layers
drawn from CONV (60% while the map has one channel, 25% after), DWCONV,
PWCONV and AVGPOOL. Each axis has a kernel of 1 to 5, padding of half the
kernel or a random 0 to 4, and a stride of 2 with probability 0.4 where the
level allows it. CONV and PWCONV draw 2 to 256 output channels on a log scale,
cut to what the buffer holds. The clamp is none, ReLU or ReLU6 (limit 127, 96,
64 or random). Each weight layer's sparsity is 0 or the image's value with
probability 0.15 each, and uniform between them otherwise. A layer that would
take the model past 60,000 column terms or 20,000 stream bytes is drawn again.
GAPOOL, an optional hidden FC (30%) and an FC to 1 to 16 classes close the
network. The packer refuses to write an image that breaks a layer rule, and
``tv_pack.py show`` prints the layers of any image.

The images below break exactly one rule each and keep a valid CRC, so their
loads succeed. They are meant for the MODEL_BAD tests. ``tv_pack.py check``
names the rule, and the model test checks that the C model rejects each image
in the header or at the same layer. The header images are built from
``mixed`` by changing header fields only, and the RELU6_MAX images from
``conv5_s21`` by changing one descriptor field.

.. list-table:: Images that break one rule
   :header-rows: 1

   * - Image
     - Built from
     - Broken layer and rule
   * - ``bad_kind``
     - ``mixed``
     - layer 1 (AVGPOOL) has KIND 6
   * - ``bad_kernel``
     - ``mixed``
     - layer 2 (DW) has KH 6
   * - ``bad_channels``
     - ``mixed``
     - layer 3 (PW) has IN_CH 17 after a producer of 16
   * - ``bad_capacity``
     - ``wide``
     - layer 1 (PW 16 to 65) writes 780 words
   * - ``bad_level``
     - ``conv5_s21``
     - layer 3 (DW) is a fourth stride-2 layer on y from LY0 = 3
   * - ``bad_magic``
     - ``mixed``
     - header, MAGIC 0xCB575654 (bit 31 flipped)
   * - ``bad_layers_0``, ``bad_layers_33``
     - ``mixed``
     - header, N_LAYERS 0 and 33
   * - ``bad_classes_0``, ``bad_classes_17``
     - ``mixed``
     - header, N_CLASSES 0 and 17
   * - ``bad_ly0``, ``bad_lx0``
     - ``mixed``
     - header, LY0 4 and LX0 8
   * - ``bad_image_bytes_low``
     - ``mixed``
     - header, IMAGE_BYTES 8 below the loaded size (see below)
   * - ``bad_image_bytes_high``
     - ``mixed``
     - header, IMAGE_BYTES 8 above the loaded size
   * - ``bad_last_kind``
     - ``mixed``
     - N_LAYERS 3 and N_CLASSES 16, so layer 2 (DW 16 to 16) is the last
   * - ``bad_last_classes``
     - ``mixed``
     - N_CLASSES 13, so layer 5 (FC to 12) does not match it
   * - ``bad_relu6_128``
     - ``conv5_s21``
     - layer 2 (DW with ReLU6) has RELU6_MAX 128
   * - ``bad_relu6_255``
     - ``conv5_s21``
     - layer 3 (DW with no clamp) has RELU6_MAX 255

The channel fields hold the count minus one in 8 bits, so a count over 256
cannot be written, and ``bad_channels`` breaks the producer rule instead.

In both IMAGE_BYTES images the load descriptor's ``BYTES`` and the trailer
agree with each other and not with the header. ``bad_image_bytes_low`` carries
8 zero bytes in front of its trailer that IMAGE_BYTES does not count, so every
weight area and parameter record still lies inside the size that the header
gives. Only the comparison with the loaded size can reject either image.

The control ``relu6_127`` is ``conv5_s21`` with RELU6_MAX 127 in layer 2
(``--relu6-max 127``), the top of the range. On the packer's synthetic maps
its layer 2 output reaches 127, so the clamp at that limit is exercised.

Images with a stream error come from ``tv_pack.py build --bad-stream KIND``.
The network is drawn and calibrated as without the option, and then packed
with one layer's stream rewritten, so every other image keeps its bytes.
``--bad-layer`` picks the layer by index, or as ``first``, ``last`` (the last
layer that has a weight stream) or ``random``. The packer refuses an image in
which that layer does not fail, or an earlier one does, and like every image
it must pass the layer rules with a valid CRC. Each stream the packer writes
needs its last entry, which the kinds below rely on.

.. list-table:: Stream error kinds
   :header-rows: 1
   :widths: 14 86

   * - Kind
     - Stream of the chosen layer
   * - ``short``
     - One byte short, so the pass needs an entry at ``W_BYTES``.
   * - ``mid``
     - Ends right after the last escape that has a weight entry behind it.
       A stream without such an escape ends instead with an escape in place
       of its last entries that leaves the position below T.
   * - ``past``
     - The last entry gives way to the escapes and the weight entry that
       place a weight at exactly T (*p* + ``RUN`` = T), followed by one more
       entry that no pass may read.
   * - ``zero``
     - ``W_BYTES`` = 0, with ``W_OFFSET`` where the stream would have started,
       so every filter of the layer is empty.
   * - ``random``
     - One of the four, drawn from the seed by a generator of its own, as is
       the layer with ``--bad-layer random``.

.. list-table:: Images with a stream error
   :header-rows: 1
   :widths: 22 26 52

   * - Image
     - Built from
     - Failing layer
   * - ``stream_short``
     - ``mixed``, seed 30
     - ``short`` in layer 3 (PW 16 to 32), the last layer with a stream
   * - ``stream_mid``
     - ``conv5_s21``, seed 62, 80%
     - ``mid`` in layer 1 (DW 5x5), after the escape from 175 to 191 in
       the last filter (T = 200)
   * - ``stream_past``
     - ``tail``, seed 40
     - ``past`` in layer 0 (CONV 3x3), whose last weight gives way
   * - ``stream_zero``
     - ``minimal``, seed 5
     - ``zero`` in layer 0, the only layer with a stream
   * - ``stream_overlap``
     - ``reference``, seed 10 (as ``reference_0``)
     - ``past`` in layer 1 (DW 3x3), which follows the CONV with 10 tiles of
       64 channels
   * - ``stream_random_118``
     - ``random``, seed 118
     - ``past`` in layer 2 (DW 2x3) of four layers with a stream
   * - ``stream_random_124``
     - ``random``, seed 124
     - ``mid`` in layer 1 (CONV 1x4), by the fallback escape
   * - ``stream_pruned_past``
     - ``stream_pruned``, seed 70, ``--no-bitmaps``
     - ``past`` in layer 0, a fully pruned CONV 2x2 of one filter (T = 4),
       whose stream becomes one weight entry at *p* + ``RUN`` = 4 and the
       entry behind it, so the layer fails at its first entry

Tests
=====

Every test runs in ``make test`` on a fixed seed. Verilator starts every
register and memory from random values (``+verilator+rand+reset+2``), and
PCM beats are mostly spaced 40 to 200 cycles apart so that a hop takes a few
tens of thousands of cycles. The block then applies backpressure now and
then, which the driver honours. The testbench is built once into ``build/top`` and shared
by all tests.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Target
     - Stimulus
     - Checks
   * - ``test-top-model``
     - Packer and C model self-test, no simulation
     - CRC-32 against zlib and the check value, CSD table, requantization
       rounding and clamps, softmax example values and error bound, the
       refractory case, FIFO overflow, smoothing, image checks (RELU6_MAX
       127 and 128 in layer 0 of each image), and 35 images (every network,
       the random one on ten seeds, eight of them with a stream error of each
       kind) run by both the C model and the NumPy reference word by word, up
       to the failing layer where there is one. Both decoders also run the
       two stream error examples of the interface specification, W_BYTES of
       0, and an escape and an end-of-filter that pass T without an error.
       The C model's image checks, loaded with ``ctypes``, must agree with
       the packer's own rule checks on those images, on every kind of image
       that breaks a rule, on ``relu6_127``, and on 12 random field changes
       of each, which also reach ``CLAMP`` and ``RELU6_MAX``, and on every
       legal one the two decoders must find the same first layer with a
       stream error. Twenty streaming networks, four of them with a TPOOL
       behind an FC, run over a stream of random frames with a restart on
       an odd hop, and their logits in every hop must equal the packer's
       NumPy pass (``tv_pack.py stream-expect``). On an odd step of an
       ``SX2`` first layer exactly the first FC and the layers behind it
       run
   * - ``test-top-registers``
     - Register accesses with byte strobes, RO writes, unmapped addresses, a
       bad opcode, pushes into a full queue
     - Reset values, strobes, PSLVERR, ``ERR_STATUS`` and ``ERR_FIRST``,
       8 accepted descriptors
   * - ``test-top-minimal``
     - Front end programmed, ``minimal`` loaded, bound, thresholds at 20,
       smoothing over three hops, three hops
     - Every monitor, features against the front-end model, the events, the
       interrupt, ``PERF_COL_BUSY`` against the terms of the hop
   * - ``test-top-mixed``
     - ``mixed`` on model 0, fed from channel 1, two hops
     - Sub-plane geometry of level (2, 1), average pooling, a stride on one
       axis, empty filters in every layer kind
   * - ``test-top-slow-bus``
     - As ``test-top-minimal`` with ``ARREADY`` 20%, ``RVALID`` 25% and APB
       gaps up to 8 cycles
     - As above
   * - ``test-top-corner``
     - ``minimal_corner`` on model 0 and ``reference_corner`` on model 1
     - Bias-only words of pruned filters, EOP counts, -8 terms, the escape
       that ends a pass
   * - ``test-top-reset-apb``
     - Reset during an APB write, then an ID read whose setup phase is the
       first cycle after reset
     - ID value, the write did not land, a hop runs correctly afterwards
   * - ``test-top-reset-axi``
     - Reset with two or more bursts outstanding, then the same load pushed
       from the first cycle after reset
     - The load completes with status 0, no stale beat reaches it, and the
       model runs correctly from that slot
   * - ``test-top-reset-pcm``
     - Reset with ``TVALID`` high, ``TVALID`` held into the first cycle after
       reset
     - ``TREADY`` low with ``RUN`` = 0, then the block runs correctly
   * - ``test-top-reset-engine``
     - Reset early in a hop with a PCM beat offered, the hop still running
     - As above
   * - ``test-top-reset-layer``
     - Reset 100 to 400 cycles into a hop, inside layer 0
     - As above
   * - ``test-top-load-errors``
     - SLVERR in the middle of a load, a load with one flipped bit, a load
       into the bound slot, a bind to an invalid slot, all while model 0 runs
     - Status 3, 4, 2 and 5, the slots stay invalid, no AXI read for the
       rejected load, model 0's outputs keep matching, then both models run
   * - ``test-top-binds``
     - ``minimal`` bound to slot 0 and running, ``minimal_b`` in slot 1,
       ``mixed`` in slot 2. A bind to slot 1 for a far hop, a second bind to
       slot 2 without ``REPLACE``, then with ``REPLACE``, and loads into the
       slots in between. Then an SLVERR load into slot 1 with a bind of
       model 1 to slot 1 queued behind it, and the retry
     - Status 6 for the second bind, with slot 2 still free to load. Status
       2 and no AXI burst for loads into the pending slot. After the
       replacement, slot 1 loads and slot 2 is rejected, and ``STATUS``
       shows ``PENDING`` with model 0 still on slot 0. Model 0 then runs the
       ``mixed`` image from slot 2 and every word matches. The queued bind
       completes with status 5 and leaves nothing pending, and the retried
       load and bind put model 1 on slot 1
   * - ``test-top-tail-layout``
     - ``tail`` on model 0, three hops
     - Two stride-2 layers on both axes from level (2, 2). Every output word
       matches the model, tail bytes included (they must be 0), and so do
       the copy's tail bytes
   * - ``test-top-overrun``
     - Two models, a bind pending for a later hop, then PCM as fast as
       ``TREADY`` allows, with loads into the bound and the pending slot,
       and APB gaps of 0 or 1 cycle (``+apb_gap_max=1``)
     - Overruns counted in ``PERF_OVERRUNS`` and flagged, no bind applied at
       an overrun, both loads rejected, every model run matches, model 0
       ends on its new slot
   * - ``test-top-perf-ref50``, ``-ref30``, ``-ref80``
     - One hop of the reference network at each sparsity
     - Column use per layer against the targets, and at 50% the hop length
       against 1.15 times the terms
   * - ``test-top-perf-l0``
     - ``l0_21`` to ``l0_24``, one hop each
     - First layer column use of at least 92%
   * - ``test-top-two-models``
     - ``reference_0`` and ``reference_1`` in one hop, PCM at the minimum
       sample spacing (1,800 to 1,900 cycles) while the hop runs
     - Hop length of at most 450,000 cycles, column use per layer,
       ``TREADY`` high whenever a beat is offered
   * - ``test-top-onnx``
     - ``minimal`` and ``minimal_b`` on both channels for 24 hops, feature
       maps and logits written to a file
     - ``dv/scripts/onnx_check.py``: top-class agreement of at least 97%
       between the engine and the float network on those maps, for those
       two images and for ``reference_0`` and ``reference_1``
   * - ``test-top-net-conv5-a``, ``-conv5-b``
     - ``conv5_s11`` with ``conv5_s21``, and ``conv5_s12`` with
       ``conv5_s22``, two models in one hop
     - Every monitor at every layer boundary, 5x5 CONV and DW at all four
       stride pairs, DW padding 0, 1 and 4, a PW-fed DW with a stride on x
       only
   * - ``test-top-net-pool``
     - ``pool`` on model 0 and ``pruned`` on model 1, one hop
     - AVGPOOL 2x2 stride 2 and 5x5 with padding, FC after FC with 256
       outputs and then 256 inputs to 16 classes, and a network of passes
       that are lone end-of-pass tokens, every word bias-only
   * - ``test-top-net-wide``
     - ``wide`` on model 0, one hop
     - PW 64 to 256 and 256 to 64, DW over 256 channels, output sets of
       exactly 768 words
   * - ``test-top-net-acc``
     - ``acc`` on model 0 and ``dense`` on model 1, one hop
     - The largest legal accumulator sum held exactly, a PW with every
       filter pruned over 256 channels (an end-of-pass token with ``empty``
       256), and every weight layer kind at 0% sparsity
   * - ``test-top-net-random-101`` to ``-108``
     - ``random_101`` to ``random_108`` on model 0, two hops each
     - Every monitor at every layer boundary
   * - ``test-top-net-random-109-110``, ``-111-112``, ``-113-114``
     - Two random networks in one hop
     - As above
   * - ``test-top-event-overflow``
     - ``minimal`` with every class at ON = 0, rebound before each of three
       hops, so 36 events meet the 16-entry FIFO with no pop. A fourth hop
       follows after the FIFO is drained
     - Events stored and dropped against the model. ``EVENT_OVF`` is the
       only bit in ``ERR_STATUS`` and ``ERR_FIRST``, ``irq`` rises with only
       ERROR enabled, the 16 kept events come out in order, the bit stays set
       until cleared, and the fourth hop stores its events without a drop
   * - ``test-top-event-pop-full``
     - As above, plus eight back-to-back pops from the cycle of the next
       hop's last logit
     - Each arriving event is stored or dropped as the model decides in cycle
       order, and the kept events come out in order
   * - ``test-top-model-bad``
     - ``minimal`` as model 0, with ``bad_kind``, ``bad_kernel``,
       ``bad_channels``, ``bad_capacity`` and ``bad_level`` in turn as model
       1, two hops each
     - As described under `MODEL_BAD tests`_. The bad model does its feature
       copy and nothing after it
   * - ``test-top-model-bad-header``
     - The seven header images and the two last-layer images in turn as
       model 1, then ``bad_magic``, ``bad_lx0`` and ``bad_last_kind`` as
       model 0 with ``minimal`` as model 1
     - As above. A bad header stops the model before its feature copy, and
       a bad last layer after the copy
   * - ``test-top-model-bad-size``
     - ``bad_image_bytes_low`` and ``bad_image_bytes_high`` as model 1, then
       as model 0
     - As above, with IMAGE_BYTES compared with the ``BYTES`` of the load
       that made the slot valid. The model stops before its feature copy
   * - ``test-top-model-bad-relu6``
     - ``bad_relu6_128`` and ``bad_relu6_255`` as model 1, the control
       ``relu6_127`` as model 1, then ``bad_relu6_255`` as model 0
     - As above for the bad images, which do their feature copy and nothing
       after it. The control raises no error and both models match the C
       model in both hops
   * - ``test-top-stream-short``
     - ``stream_short`` as model 0 and ``minimal_b`` as model 1, one hop
     - As described under `Stream error tests`_, for a stream one byte
       short in the last layer with a stream, while model 1 waits
   * - ``test-top-stream-mid``
     - ``minimal`` as model 0 and ``stream_mid`` as model 1, one hop
     - As above, for a stream that ends right after an escape in every tile
       pass of a DW 5x5 layer, with the failing model second in the hop
   * - ``test-top-stream-past``
     - ``stream_past`` as model 0 and ``minimal_b`` as model 1, one hop
     - As above, for a weight placed at exactly T in the first layer, with
       an entry behind it that must not be read
   * - ``test-top-stream-zero``
     - ``stream_zero`` as model 0 and ``minimal_b`` as model 1, one hop
     - As above, for ``W_BYTES`` = 0, so every pass is a lone end-of-pass
       token that counts 64 empty filters and the layer writes bias-only
       words
   * - ``test-top-stream-overlap``
     - ``stream_overlap`` as model 0 and ``minimal_b`` as model 1, one hop
       (``+overlap``)
     - As above, and the failing DW layer retires its first term before the
       CONV ahead of it has made its last write
   * - ``test-top-stream-repeat``
     - ``minimal`` as model 0 and ``stream_short`` as model 1, two hops
     - As above in each hop, so the model fails again in the second hop with
       its own STREAM_BAD pulse and register bits, and model 0's decisions
       and events keep matching the C model
   * - ``test-top-stream-random-118-119``, ``-121-124``
     - ``stream_random_118`` with ``random_119``, and ``random_121`` with
       ``stream_random_124``, one hop each
     - As above, on kinds and layers drawn by the packer's stream error mode
   * - ``test-top-apb-back-to-back``
     - Every transfer back to back: register writes and reads, unmapped and
       unaligned accesses, mel table accesses, a rejected descriptor, eight
       pushes behind a load that gets no read data with a refused ninth,
       ``STATUS`` polled during a hop, and event pops
     - Each read right behind the access it observes (``QUEUE_LEVEL`` after
       a push, ``MEL_TAB_ADDR`` after a table access, status registers after
       a clear, the event registers after a pop), ``pslverr`` only where
       specified, and thresholds reach tv_det in order

MODEL_BAD tests
---------------

The four ``test-top-model-bad`` targets run one testbench test
(``model_bad``) on different image lists. ``minimal`` stays in slot 0 on the
good model, and each image under test is loaded into slot 1 or 2 in turn and
bound to the other model, so every load meets a free slot. On the model under
test, classes 0 to 3 have ``ON`` = 0, so any decision it made would push
events. Each image runs for two hops, one at a time, and after each hop the
testbench checks that:

* exactly one hop started, with one ``MODEL_BAD`` pulse
  (``sched_err_model``), or none for the control;
* the good model's copy, terms, writes, logits and decision matched the C
  model, and the hop had one decision and one set of logits (two for the
  control), with no decision from the model under test;
* ``STATUS`` shows both models bound, each to its own slot;
* ``ERR_STATUS`` holds ``MODEL_BAD`` alone, ``ERR_FIRST`` reads
  ``MODEL_BAD`` with its valid bit, ``IRQ_STATUS.ERROR`` is set and ``irq``
  is high with only ERROR enabled, and ``irq`` falls once both registers are
  cleared (for the control, no error bit and ``irq`` low);
* every event read back matches the C model, which has none from the model
  under test.

The C model decides what each image must do, and it must reject every bad
image and accept the control. It expects no feature copy for an image whose
header fails and a copy followed by nothing for one that fails a layer rule,
because tv_sched checks the header before the copy and the layer descriptors
during it. A copy, term, write or logit that the C model does not expect is
an error.

Stream error tests
------------------

The ``test-top-stream`` targets run one testbench test (``stream_bad``),
each on one image with a stream error and one good image. Both images are
loaded into slots 0 and 1 and bound to their own model and channel, with the
thresholds of the MODEL_BAD tests, so a decision of the failing model would
push events. The hops run one at a time, and after each hop the testbench
checks that:

* exactly one hop started, with one STREAM_BAD pulse
  (``u_sched.sched_err_stream``) inside it;
* the failing model's copy, terms, column terms and writes matched the C
  model up to the end of its failing layer, and it gave nothing after that
  layer, no logit and no decision;
* the good model's copy, terms, writes, logits and decision matched the C
  model, and its copy started after the last write of the model ahead of it;
* ``PERF_COL_BUSY`` equals the terms of both models, the failing one up to
  its failing layer;
* ``STATUS`` shows both models bound;
* ``ERR_STATUS`` holds ``STREAM_BAD`` alone, ``ERR_FIRST`` reads
  ``STREAM_BAD`` with its valid bit, ``IRQ_STATUS.ERROR`` is set and ``irq``
  is high with only ERROR enabled, and ``irq`` falls once both registers are
  cleared;
* every event read back matches the C model, which has none from the
  failing model.

A test also fails when its good model made no event at all, since its events
would then be compared with nothing.

The tv_loop checker runs in these tests as in every top-level test, so each
stream report is also checked against the check pulses of the real tv_wdec.
A convolution must report in the cycle after its pulse, or in the cycle after
the report of the layer before if that comes later, with the pulse's flag.

Streaming model tests
---------------------

The streaming tests run models whose layers keep their history in rings
between hops. Most of them use one testbench test (``stream_run``). It loads
one or two images, binds each to its own model and channel at the next frame,
and then sends PCM paced so that every frame starts a hop of its own, by
holding back the last sample of a frame until the hop before it has ended.
It runs the warm-up plus 8 hops unless ``+hops`` says otherwise, in
stretches of 16 with the events read back after each. The C model runs every
streaming hop from the copied frame and its own copy of the rings, so every
copy word, term, output word, logit and decision is compared as in full mode.
It also knows which layers each hop must hand over, so a layer that runs when
it should not, or the reverse, shows up as a missing or unexpected term. The
testbench fails an event of a model whose hop lies inside its warm-up, and a
run in which no event followed the warm-up.

.. list-table:: Streaming images
   :header-rows: 1
   :widths: 22 48 30

   * - Image
     - Network
     - Purpose
   * - ``stream_ref_0``, ``stream_ref_1``, ``stream_ref_30``, ``stream_ref_80``
     - the reference network made causal (CONV 3x3 with ``SY2`` and ``SX2``
       at ``LY0`` = 1, five DW 3x3 + PW blocks, GAPOOL, TPOOL of 32, FC to
       12), 50%, 50%, 30% and 80%
     - warm-up of 84 hops, 144 words in buffer 0 and 336 in buffer 1 with
       the bitmap words
   * - ``stream_small``, ``stream_small_b``
     - CONV 3x3 stride 2 (1 to 8), DW 3x3, PW 8 to 16, GAPOOL, TPOOL of 4,
       FC to 4
     - short warm-up, for restarts and binds
   * - ``stream_s2r3``
     - CONV with ``SY2`` only, DW 3x3 with ``SX2`` and a ring of exactly 3
       slots, PW, AVGPOOL 2x3, DW 3x2, GAPOOL, TPOOL of 6, FC
     - the phase of a stride-2 layer whose ring wraps with the same period
   * - ``stream_sx2``
     - CONV with ``SX2`` and four DW layers with ``SX2`` (five time
       decimations), PW, GAPOOL, TPOOL of 2, FC
     - more than three ``SX2`` layers are legal
   * - ``stream_sy4``
     - CONV 3x3 stride 2 and two DW layers with ``SY2`` at ``LY0`` = 3,
       packed with a fourth ``SY2`` layer
     - must fail the layer rules
   * - ``stream_long``
     - CONV 5x5 stride 2, 16 DW 5x5 layers, GAPOOL, TPOOL of 64, FC
     - a warm-up of 258 hops
   * - ``stream_c128``, ``stream_c256``
     - 128 and 256 channels into GAPOOL and TPOOL
     - two and four ``TPOOL`` passes
   * - ``stream_decimate``
     - CONV 3x3 stride 2 (1 to 8), PW 8 to 6, GAPOOL as the last layer
     - odd hops run the copy alone and hand over no layer
   * - ``stream_random_201``, ``202``, ``204``, ``207``
     - drawn by the packer: ``LY0`` 0 to 3, one to six layers with kernels
       up to 5 x 5, ``SX2`` with probability 0.3, up to 256 channels,
       GAPOOL, TPOOL of 1 to 64, an optional hidden FC
     - checked against the C model's own full-mode run of the causal
       network (``+causal``)
   * - ``stream_fc_tpool``
     - CONV 3x3 with ``SY2`` (1 to 16), DW 3x3, PW 16 to 32, GAPOOL, FC 32 to
       24, TPOOL of 5, FC to 6
     - a TPOOL behind an FC with every layer running in every hop, warm-up
       of 8 hops
   * - ``stream_fc_tpool_s2``
     - as above with ``SX2`` in the CONV and the DW layer and an FC 32 to
       72, 50%
     - the hidden FC gets a new step every fourth hop and runs only then,
       TPOOL over two vector words, warm-up of 24 hops
   * - ``stream_fc_tpool_random_224``
     - convolutions drawn as for ``stream_random`` (here ``LY0`` = 3 and two
       ``SX2`` layers), GAPOOL, FC to 8 to 100 channels, TPOOL of 2 to 12, FC
       to the classes
     - a TPOOL behind an FC with an irregular decimation, warm-up of 19
       hops
   * - ``stream_ref_t4``
     - the reference streaming network with a TPOOL of 4 steps
       (``stream_ref_t4``, seed 22)
     - warm-up of 28 hops, scores that move from hop to hop
   * - ``stream_random_351``
     - drawn by the packer (seed 351, layer sparsity up to 70%): CONV 4x1,
       DW 1x5, AVGPOOL 2x3 with ``SY2`` and ``SX2``, CONV 1x5 with ``SY2``,
       GAPOOL, TPOOL of 4, FC to 15
     - warm-up of 20 hops, scores that move from hop to hop
   * - ``bad_stream_*``, ``bad_ring_*``, ``bad_tpool_*``, ``bad_out_buffer``,
       ``bad_foot0_769``
     - ``stream_small`` (or ``mixed``) with one field changed
     - each breaks one streaming layer rule

.. list-table:: Streaming tests
   :header-rows: 1
   :widths: 22 38 40

   * - Target
     - Stimulus
     - Checks
   * - ``test-top-stream-ref50``, ``-ref30``, ``-ref80``
     - ``stream_run`` on one reference streaming network, 92 hops, then a
       hop that runs every layer and a hop of copy and FC, each measured
       alone (``+perf``)
     - Every word against the C model through the warm-up and after it,
       the events, column busy per layer against its target
   * - ``test-top-stream-perf-ref50``
     - As above on ``stream_ref_1`` with ``+ratio``
     - The every-layer hop within 1.15 times its terms, the copy and FC hop
       within 2,000 cycles
   * - ``test-top-stream-two``
     - ``stream_ref_0`` and ``stream_ref_1`` in one hop, 6 hops, then the
       two images swapped between the models (``+swap``)
     - Both regions at once, position 1 growing down from word 767, and
       the streams restarted by the swap
   * - ``test-top-stream-two-perf``
     - Both reference streaming networks, one measured hop
     - Two models within 450,000 cycles, PCM never stalled
   * - ``test-top-stream-beside-full``
     - ``stream_ref_0`` beside the small full model ``mixed``, then swapped
     - The full model's planes start above the streaming region of
       position 0, and below that of position 1 after the swap
   * - ``test-top-stream-refused``
     - ``reference_0`` and ``mixed`` bound, then a streaming bind beside
       the full reference model, the streaming network beside ``mixed``, a
       full reference bind beside it, and both binds due at one frame
     - Each refused bind gives BIND_INVALID alone and keeps both bindings
       in ``STATUS``, and the model that stays keeps streaming with matching
       words and events
   * - ``test-top-stream-s2r3``
     - ``stream_s2r3``, rebound after 5 hops (``+rebind_at=5``), so the
       stream restarts on an odd hop
     - The stride-2 layer produces on steps 0, 2, 4 of the new stream
   * - ``test-top-stream-sx2``
     - ``stream_sx2``
     - Five ``SX2`` layers run, and a new vector step reaches TPOOL every
       32 hops
   * - ``test-top-stream-sy4``
     - ``model_bad`` with ``stream_sy4`` and ``stream_sx2`` as the control
     - MODEL_BAD for the fourth ``SY2`` layer, none for the control
   * - ``test-top-stream-long``
     - ``stream_long`` (``+warmup=258``)
     - The 16-bit ``WARMUP`` field, no decision before hop 258
   * - ``test-top-stream-c128``, ``-c256``
     - ``stream_c128``, ``stream_c256``
     - ``TPOOL`` over two and four vector words
   * - ``test-top-stream-restart``
     - ``stream_small`` with every class turned on at its first decision,
       beside ``stream_ref_0``, which makes the hops long enough for PCM to
       overrun one. Then model 1 is rebound to a model with a weight stream
       error and to one that breaks a ring rule, and finally unbound
     - After the overrun model 0 gives every class again once its new
       warm-up is over. STREAM_BAD and MODEL_BAD in every hop of model 1
       leave model 0 alone, and the unbind and a further warm-up give no new
       event. The errors are raised on model 1, because a fault in mid-stream
       of the same position cannot be made from the ports without a bind,
       which restarts the stream anyway
   * - ``test-top-stream-binds``
     - ``stream_small`` and ``stream_s2r3``, model 1 bound during model 0's
       warm-up, unbound in mid-stream, both rebound at one frame on an odd
       hop of model 0, and model 0 moved to ``stream_small_b``
     - Events show which stream restarted and when, final ``STATUS``
   * - ``test-top-stream-reset``
     - Reset 100 to 400 cycles into a hop of two streaming models, a load in
       the first cycle after reset, then both rebound
     - The new streams never read the old ring contents, events after the
       warm-up
   * - ``test-top-stream-bad-header``
     - ``stream_decimate`` with every class on, and ``bad_magic`` as model 1,
       10 hops run one at a time
     - Even hops hand over every layer and decide, odd hops hand over none.
       MODEL_BAD in every hop, and every class fires once after the
       warm-up, so model 1's error never restarts model 0. The engine
       checker must put the MODEL_BAD of an odd hop on model 1
   * - ``test-top-model-bad-stream``
     - ``model_bad`` with every ``bad_stream`` image
     - MODEL_BAD for each streaming rule, ``TPOOL`` in a full model and a
       ``FOOT0`` of 769
   * - ``test-top-stream-random-201``, ``-202``, ``-204``
     - One random streaming network each, 8 hops, every class on
       (``+on=0``)
     - As ``stream_run``, and each hop's logits against the C model's own
       full-mode run of the causal network over the frames so far
   * - ``test-top-stream-random-207``
     - A random network with a short warm-up, run 8 hops past it
     - As above, with events after the warm-up
   * - ``test-top-onnx-stream``
     - ``stream_ref_0`` for 184 hops with ``+dump``
     - The float check below on the 100 decisions after the warm-up
   * - ``test-top-stream-fc-tpool``
     - ``stream_fc_tpool`` for 21 hops, rebound (so the stream restarts on
       an odd hop), then 40 hops, with ``+dump`` and ``+causal``
     - As ``stream_run`` with the ``WARMUP`` of 8 (``+warmup``), events in
       both streams, and the logits of every hop of both streams against
       the packer's NumPy pass (below)
   * - ``test-top-stream-fc-tpool-s2``
     - ``stream_fc_tpool_s2`` for 31 hops, rebound, then 48 hops
     - As above with a ``WARMUP`` of 24. The hidden FC and the TPOOL run
       only in the hops in which the GAPOOL writes a step
   * - ``test-top-stream-fc-tpool-random-224``
     - ``stream_fc_tpool_random_224`` for 41 hops, rebound, then 60 hops
     - As above, with the ``WARMUP`` the packer computes
   * - ``test-top-stream-events-ref``
     - ``stream_events`` on ``stream_ref_t4``, channel 0, smoothing of 2
       hops, an overrun between the streams
     - As described under `Streaming event tests`_
   * - ``test-top-stream-events-random``
     - ``stream_events`` on ``stream_random_351``, channel 1, smoothing of
       3 hops, a bind between the streams
     - As above

The ``test-top-stream-fc-tpool`` targets run ``dv/top/stream_numpy_test.sh``,
which runs ``stream_run`` with a dump and then ``tv_pack.py
stream-dump-check`` on it. The testbench fails on any logit of the block
that differs from the C model, and the dump holds every newest frame with
the C model's logits, so the check holds the block to the NumPy pass
(``stream_logits`` in the packer) in every hop, warm-up hops included. A
line with stream hop 0 starts a new stream, a gap fails the check, and so
does a dump with fewer than two streams or a stream with no hop past its
warm-up. Note that the NumPy pass runs an FC that is not the last layer only
on a new input step, and the TPOOL behind it averages those steps, so a
block that ran the hidden FC in every hop would differ from it in almost
every hop of ``stream_fc_tpool_s2``.

Streaming event tests
---------------------

The event tests make classes turn on, off and on again on a stream, with
thresholds chosen from the C model's own scores.
``dv/top/stream_events_test.sh`` runs the testbench test ``stream_events``
twice. Each run writes ``DET_CFG``,
loads one streaming image, pushes a threshold descriptor for every class and
binds the model. It then runs two streams of the warm-up plus ``+hops`` hops
(40 for ``stream_ref_t4``, 48 for ``stream_random_351``), in stretches of 4
hops with the events read back after each, and restarts the stream between
them. The ``overrun`` restart lets the frame after a hop that runs every
layer end while that hop still runs, and the ``bind`` restart binds the
model again.

The PCM noise of this test is drawn from the sample index instead of
``$urandom``, so both runs hear the same frames and restart on the same hop,
although their bus traffic differs. The first run keeps the reset thresholds
(``+calibrate``) and writes the smoothed scores of every decision of the C
model. ``dv/scripts/event_thresholds.py`` picks ON, OFF and REFRACTORY for
each class from the levels that class reaches. It prefers, in this order, a
class that turns on in both streams, turns on again within a stream, meets
its refractory count, and has OFF up to 2 below ON. It runs the detection
rules over the scores to check the counts below and writes the event line it
expects. The second run programs those thresholds and must write the same
scores as the first and print the expected event line.

The second run fails unless it sees the following.

* At least 20 events (``+min_events``), none of them dropped.
* A class with two events in one stream, which it can only have by turning
  off between them.
* A class with events in both streams.
* A decision in which a class at or above ON was held off by its refractory
  count, as counted by the C model.

Every event is compared with the head of the C model's FIFO as it is popped,
and the number of events of every decision with the model's, as in every
top-level test. The C model also counts the off transitions, which the ports
do not show. The design's off transitions are seen only through the next
event of a class, so a late or missing one after the last event of a class in
a stream goes unnoticed.

.. list-table:: Event counts of the second run
   :header-rows: 1

   * - Target
     - Hops
     - Events (first stream, second stream)
     - Off transitions (C model)
     - Events again within a stream
     - Classes on again after the restart
     - Refractory holds
   * - ``test-top-stream-events-ref``
     - 138
     - 37 (20, 17)
     - 30
     - 25, in 6 classes
     - 6
     - 5
   * - ``test-top-stream-events-random``
     - 136
     - 26 (12, 14)
     - 22
     - 14, in 6 classes
     - 6
     - 4

Buffer checker
--------------

``tv_engine_sva`` is bound into ``tv_top`` in every top-level test and sees
only the wires between the units. It keeps a record of every word of both
activation buffers and follows the layer configurations as tv_loop and
tv_post take them. A read belongs to the layer of the last
``loop_layer_next``, and a write to the oldest layer that tv_post has taken
and not yet finished.

For full-recompute layers the checks are those of release 1.0. Every word is
written at most once per producer (one layer, or one feature copy), a read
of a lane that is not masked must find its word written by the current
producer of that buffer, and a producer may not write a buffer while reads
of it are still in flight. Only a read that returns data to at least one
lane counts as in flight. An EOP token (a read of word 0 of the layer's
input buffer) and a tap that lies wholly in the padding have every lane
masked, and tv_loop sends them without waiting for the watermark. Their
data is never used, so the checker leaves them out. The copy has no buffer
field of its own, so the checker takes the buffer from the write select
inside tv_act (``u_act.wr_valid`` and ``u_act.wr_buf``) and fails every copy
write that does not reach buffer 0 there.

For a streaming layer it checks the following.

* Every word of the output step lies in the slot at ``out_base`` in the
  other buffer, is written exactly once per layer run, and every word of the
  step has been written at the layer's ``post_layer_done``. The slot turns
  invalid when tv_post takes the layer, so a read of it before the new write
  fires even though an old step is still in the RAM.
* Every lane that is not masked reads a word of the layer's input ring
  inside a step, in a slot whose age (steps behind the newest) is below
  ``ring_steps``. A convolution or pooling slot must belong to a tap with
  ``tap_live`` = 1, a GAPOOL or FC read must be of the newest slot, and a
  TPOOL read of one of the newest N. A dead tap is therefore fully masked.
* The word must have been written since the stream start of the same model
  position. The checker counts restarts itself: a ``sched_det_clear`` pulse
  from that hop on, and an overrun, MODEL_BAD or STREAM_BAD from the next
  hop on. A slot that was not written since then reads as stale.
* The newest slot of a convolution, pooling, GAPOOL or TPOOL layer must have
  been written in this hop, and any older slot in an earlier hop. An FC
  layer may read a newest slot from an earlier hop.
* When tv_loop takes the layer, ``in_base`` is the newest slot of the ring
  given by ``ring_top``, ``ring_depth`` and ``ring_words``, ``tap_live``
  matches ``ring_steps``, and each live ``tap_base`` points at its slot.
* A GRU writes the slot at ``out_base`` in its own buffer instead of the
  other one. Besides the newest slot of its input ring it may read only
  word ``h_base``, and only with ``h_live`` set, where that word must have
  been written since the stream start and in an earlier hop. A read of the
  slot it writes in this hop is a violation.

The model position of a copy, a layer and a MODEL_BAD or STREAM_BAD pulse
is the bound model whose slot in ``sched_model_slot`` is the one that
``sched_slot_sel`` selects, which tv_sched holds for the whole of a model.
No port of tv_sched carries the model index itself. When both positions
are bound to one slot they run the same image, so they pass or fail its
header and layer checks together. The checker then counts off the copies
and the MODEL_BAD pulses of the hop in model order, and gives a layer or a
STREAM_BAD to the model of the last copy. A layer handed over on another
slot than that of the last copy is a violation.

A planted fault that ties the watermark input of tv_loop high makes the
checker fire in ``test-top-mixed``, and one in tv_act that sends word 3 of
every copy to buffer 1 makes it fire in ``test-top-minimal``. With the first
fault, ``pruned_pool`` with its AVGPOOL made 1x1 without padding makes it
report that the CONV starts writing buffer 0 while an unmasked read of the
AVGPOOL is in flight.
``dv/unit/sched/tb_engine_sva.sv`` runs it on a legal sequence, on one of
each full-mode fault, on a copy into buffer 1 and on a copy while no bound
model has the selected slot. A layer and a copy that start while reads with
every lane masked are in flight pass. A layer that starts while a read with
one unmasked lane is in flight, and a copy that starts while an unmasked
read is in flight, are one violation each. Its GRU steps read the input step
and the state legally, and then read the slot being written, read a word
that is neither, write the other buffer, read an unmasked state before the
stream start and read a state written in the same hop, each one violation.

Layers that retire no term
--------------------------

A layer whose passes retire no term sends nothing but EOP tokens, and the
layer behind it may start with taps that lie wholly in the padding. tv_loop
sends both kinds of read without waiting for the watermark, so they can reach
tv_act before the producer of the buffer they name has made its first write.
The networks below do that in every hop. Each test fails if the buffer
checker counts such a read as one in flight.

.. list-table:: Tests of layers that retire no term
   :header-rows: 1
   :widths: 22 40 38

   * - Target
     - Image and stimulus
     - Checks
   * - ``test-top-pruned-stream``
     - ``stream_pruned`` (seed 70, ``--no-bitmaps``): streaming at ``LY0`` =
       1, a fully pruned CONV 2x2 from 1 to 1 channel with ``SY2`` and
       ``PAD_Y`` 2, a CONV 2x5 from 1 to 9, GAPOOL and an FC to 7.
       ``stream_run`` with every class on (``+on=0``) for the warm-up plus 8
       hops, then the two measured hops of ``+perf`` without the busy
       targets (``+busy=0``)
     - As ``stream_run``, with ``PERF_COL_BUSY``, ``PERF_DROPPED`` and
       ``PERF_HOP_CYCLES`` in the measured hops. Layer 0's ring has no
       bitmap word, so its pass does not wait for the copy, and its lone
       EOP token is still in tv_act when the copy writes its first word
   * - ``test-top-pruned-stream-bad``
     - ``stream_pruned_past`` as model 0 and ``minimal_b`` as model 1, two
       hops
     - As described under `Stream error tests`_. Layer 0 fails at its first
       entry and still runs to its end, with its token in flight at the
       copy in both hops
   * - ``test-top-pruned-pool``
     - ``pruned_pool`` (seed 71): full recompute at level (3, 1), a fully
       pruned CONV 3x3 stride 2 from 1 to 4 channels and two DW 3x3 with
       ``SY2``, all three held at 0 by their bias, then a CONV 3x3 from 4 to
       4 at level (0, 0), an AVGPOOL 5x5 with padding 4, GAPOOL and an FC
       to 5. ``stream_run`` with every class on for 2 hops, then the two
       measured hops
     - As ``test-top-pruned-stream``. With skipping on, the CONV retires no
       term and its three passes are lone EOP tokens. The AVGPOOL's first
       tap (buffer 0, word 1021, offset 60) has every lane masked and
       leaves tv_loop one cycle before the CONV's first bias-only write

Zero-skipping tests
-------------------

Zero-skipping drops a weight whose input channel is zero in every word that
its pass reads, so every layer output, logit and event must be the same with
skipping on and off, and only the cycles may change. The testbench sets
``CTRL.ZERO_SKIP`` in every write of ``CTRL`` unless the test runs with
``+zero_skip=0``. It keeps a copy of ``CTRL`` from its own writes and hands
the bit to the C model at each hop start, because the block samples it there
and a write during a hop takes effect at the next one. The C model then builds
the mask of every pass from the data the block wrote, and checks the terms of
each pass against its live weights, so a dropped weight that should have run,
or the reverse, is a term mismatch.

Streaming convolutions skip when their input ring carries bitmap words. The
packer sets ``RING_BITMAP`` on every streaming CONV, DWCONV and PWCONV layer
by default and sizes Ws to hold the word, so every streaming test runs on
bitmaps unless its image was packed without them. The C model predicts the
bitmap words that the copy and tv_post write together with the step, and
builds each streaming mask from the bitmaps of the live kernel columns.

After every hop, in every top-level test, a reader process reads
``PERF_COL_BUSY`` and ``PERF_DROPPED`` and compares them with the model's live
terms and dropped weights of that hop. The reader takes the APB bus ahead of
the test's next transfer, and a hop that ends before both reads are done
fails the test. A reset during the reads leaves that hop unchecked, since it
clears both registers. The register test expects ``CTRL`` to reset to 0x4 and
``PERF_DROPPED`` to 0.

Plusargs
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Plusarg
     - Effect
   * - ``+zero_skip=0``
     - Every write of ``CTRL`` clears ``ZERO_SKIP``.
   * - ``+trace=FILE``
     - Writes every copy word, output word, logit, popped event and bind, and
       for each hop its setting, its cycles from frame-ready to the last
       decision, the layer kinds handed over and the model's live terms,
       terms without skipping, dropped weights and decode cycles, then the
       two registers as read.
   * - ``+steady``
     - PCM noise drawn from the sample index, so that two runs hear the same
       frames whatever their timing.
   * - ``+pcm=silence``, ``+pcm=tone``
     - Zero samples, or the two tones without noise, which leaves the bands
       far from both tones at the floor.
   * - ``+pcm=bands``
     - As ``tone``, with a second tone of 6 kHz on channel 0. Channel 0 then
       has live bands near 440 Hz and 6 kHz and silent bands between them.
   * - ``+mel_offset=N``
     - ``LOG_OFFSET`` of the front end, 30 by default. With 20 a band at the
       floor gives a feature of exactly 0, so silence copies zero words.
   * - ``+busy=0``
     - The column-busy table is printed and not held to its targets.

Images
~~~~~~

The packer's ``--dead-fraction F --dead-seed S`` picks round(F x ``OUT_CH``)
output channels of every hidden ReLU or ReLU6 layer and gives them a bias
below any accumulator the weights can reach, so they are 0 whatever the
input. With ``--dead-mult`` it picks them in every convolution layer that is
not the last, pointwise layers included, and sets their ``MULT`` to 0 once
the network has been calibrated without them. Every other channel keeps the
parameters of the live network, so a depthwise channel behind a dead input
gives its bias alone, and where that bias is negative it is dead as well.
The ``stream_exact50`` images need a network in which exactly half of every
hidden layer is dead in the run. With ``--dead-follow`` the packer draws the
dead channels of layer 0 and of each pointwise layer, and gives each
depthwise layer exactly the dead channels of its input. All of them get
``MULT`` = 0 as soon as their layer is calibrated, so every later layer is
calibrated on its input with the dead channels at 0. A live ReLU or ReLU6
channel that would be above 0 on fewer than 25% of its calibration sums gets
the bias that puts it above 0 on the largest 25%. ``--depthwise-top P`` sets
the bias of every live depthwise channel so that acc + ``BIAS`` is above 0
only on the largest P% of its calibration sums. A channel whose largest sum
is shared by more sums than that keeps all of them, because it would be dead
otherwise. The synthetic maps look nothing like the features of the
testbench's PCM, which sit near -80 except in the band of the 440 Hz tone, so
on them a calibrated channel often stays 0 in the run.
``--noise-calibration N`` therefore calibrates on the first N frames of the
default PCM with ``+steady``, computed by the float front end with the
testbench's settings. The run uses ``+steady`` as well, so it hears the same
samples, and the block's features come within 1 LSB of those frames.

``--depthwise-mixed`` works as ``--depthwise-top`` with a P of its own for
every depthwise layer. Each block is either dense, with P drawn uniformly from
25 to 60, or sparse, with P from 2 to 5, and every network has at least one
block of each kind. The draw takes a generator of its own, seeded from the dead
seed, to leave the weights and dead channels those of the network without the
option. The packer prints the drawn P of every block, and the test log repeats
it. In such a network the pointwise layers behind dense blocks are bound by
their live terms and those behind sparse blocks by their decode cycles. The
decoder must then work ahead across layers to keep the hop near the larger of
the two sums.

``dv/top/zero_images.py`` builds the images whose dead channels are
chosen by hand. It empties their filters and zeroes their biases, and
``build.sh`` runs it beside the image list. It also sets ``RING_BITMAP`` and
Ws in packed images where the packer's own ``--bad`` rules do not reach,
and raises the biases of the cost images.

.. list-table:: Images for zero-skipping
   :header-rows: 1
   :widths: 24 40 36

   * - Image
     - Network
     - Dead channels
   * - ``reference_dead25``, ``reference_dead50``
     - reference network, seed 10, 50%
     - 25% and 50% of CONV and DW outputs
   * - ``stream_ref_dead25``, ``stream_ref_dead50``
     - reference streaming network, seed 10, 50%
     - as above
   * - ``stream_dead50_61`` to ``stream_dead50_66``
     - reference streaming network, seeds 61 to 66, 50%, ``WARMUP`` 0
     - 32 outputs of every CONV, DW and PW layer by ``MULT`` = 0 (dead seeds
       161 to 166), and 2 to 11 more per DW layer through their bias
   * - ``stream_exact50_71`` to ``stream_exact50_76``
     - reference streaming network, seeds 71 to 76, 50%, ``WARMUP`` 0,
       calibrated on the first 26 frames of the default PCM
     - exactly 32 outputs of every CONV, DW and PW layer by ``MULT`` = 0 (dead
       seeds 171 to 176), the DW ones where their input is dead. Live DW
       outputs are above 0 on the top 3% of their sums in 71 to 73, on the
       top 10% in 74 and 75, and as calibrated in 76
   * - ``stream_mixed50_81`` to ``stream_mixed50_88``
     - as ``stream_exact50``, seeds 81 to 88
     - as ``stream_exact50`` (dead seeds 181 to 188), with live DW outputs
       above 0 on the top P% of their sums, P drawn per block by
       ``--depthwise-mixed``
   * - ``random_dead_141`` to ``random_dead_144``
     - random networks
     - 15%, 40%, 65% and 90% of each hidden ReLU layer
   * - ``stream_random_dead_241`` to ``stream_random_dead_243``
     - random streaming networks
     - 20%, 50% and 80%
   * - ``zero_fc_silence``
     - ``minimal``, every CONV bias below 0 and the GAPOOL biases at 0
     - none, but silence gives an all-zero FC input
   * - ``zero_fc_first``, ``zero_fc_last``
     - ``minimal``, the other GAPOOL channels lifted by a bias of about 20
     - CONV and GAPOOL channel 0, or 63
   * - ``zero_dw_pw``
     - CONV 3x3 (1 to 16) at level (1, 1), DW 3x3 with stride 2, PW 16 to
       32, GAPOOL, FC to 12
     - CONV channels 0, 7 and 15, so three DW filters are empty. DW channels
       0 and 7 keep a bias that gives about 50 (bias-only tiles), and DW
       channels 4 and 15 are dead for the PW
   * - ``zero_watermark``
     - CONV and DW layers from level (3, 3) down to planes of two tiles and
       then of one tile, each read by a PW layer, GAPOOL, FC
     - two DW channels before the PW on two tiles, four before the PW on one
       tile
   * - ``zero_stream_bad``
     - ``zero_dw_pw`` with a ``past`` stream error in the PW layer
     - as ``zero_dw_pw``
   * - ``zero_stream_tpool``
     - reference streaming network whose TPOOL scales its sum by 1/256
     - none, but one step over 32 rounds to 0 in every channel, so the FC
       input of the first hop of a stream is all zero
   * - ``zero_dw_half``
     - reference network, seed 13, 80%
     - half the outputs of layer 0 and of each pointwise layer that feeds a
       depthwise layer, with the other half lifted above 0, so every
       depthwise layer has exactly 32 empty filters in every tile, whose
       biases give bias-only tiles
   * - ``zero_stream_bands``
     - reference streaming network, seed 10, 50%
     - channel 0 of the last pointwise layer, so bit 0 of the last plane step
       that tv_post writes before each layer 0 is set
   * - ``stream_ref_plain25``
     - ``stream_ref_dead25`` packed with ``--no-bitmaps``
     - as ``stream_ref_dead25``, but no ring carries bitmap words
   * - ``zero_cost_ref``, ``zero_cost_stream``
     - ``reference_0`` and ``stream_ref_0`` with every hidden bias raised
       above the most negative accumulator the layer can reach
     - none. No hidden output byte can be 0, so no word, line or vector
       element is ever dead
   * - ``bad_bitmap_gapool``, ``-tpool``, ``-fc``
     - ``stream_small`` (seed 14) with ``RING_BITMAP`` set on its GAPOOL,
       TPOOL or FC layer
     - ``MODEL_BAD``
   * - ``bad_bitmap_words``, ``-words-dw``
     - ``stream_small`` with Ws equal to the step's words and the flag set,
       in layer 0 (one word, written by the copy) or in layer 1 (three words,
       written by tv_post)
     - ``MODEL_BAD``
   * - ``bitmap_full``
     - ``mixed`` with ``RING_BITMAP`` set in every layer
     - none. A full-recompute model ignores the flag and must run

Checks
~~~~~~

``dv/top/zero_compare.py`` reads the traces of a run with skipping on and of
the same run with it off (``dv/top/zero_onoff.sh``). The hops must be the
same and carry their own setting, the run with skipping off must drop
nothing, and the copy words, output words, logits and events must be
identical in order. It prints the cycles of both runs for every hop.

``dv/top/zero_check.py`` works from the image itself. ``bound`` counts the
weights that read channels dead by construction, where a channel is dead
when its bias requantizes to 0 with the largest and with the smallest
accumulator that INT8 inputs can reach through its live inputs. Layer 0's
input is dead when every copied word is zero, leaving out the bitmap words
that the copy writes into a streaming layer 0's ring, and deadness carries
through the layers. Every hop with skipping on must drop at least those weights,
since zero words in the data only add drops. A streaming hop counts the
layers that run in it, worked out from the hop of the stream (a stride-2
layer runs on its even input steps, an FC layer and everything behind it in
every hop). Its convolutions count only where their input ring carries
bitmaps, and its layer 0 only when every frame of the run is silent. With
``--with IMAGE`` the bound adds model 1's image, and with ``--unskipped`` the
image must carry no bitmaps and no hop may drop more weights than its FC
layers hold. ``fc`` finds the FC input in the trace (the word written just
before the FC output) and checks which of its elements are zero. ``perf``
reads the figures and the column-busy table of a measured hop from the log.
With ``--dead-tiles N`` it also reads the copied map from the trace and
counts the tiles of the reference network's first layer whose word set is
all zero. At least N of them must lie before a live tile, because only those
fall inside the layer's busy window. On ``+pcm=bands`` the measured hop has
tiles 2 to 5 dead and the others live. ``zero_compare --no-drops`` fails a hop
that has a dead input, since the cost figure is defined only for hops without
one.

For example, ``zero_fc_silence`` on silence must drop exactly 2,943 weights
in each hop: the 288 nonzero weights of layer 0 in each of its 10 tiles, and
63 of the 64 dense words of the FC, whose pass still runs element 0.

``hops``, which ``dv/top/zero_hops.sh`` runs, takes every hop of model 0's
stream that runs all layers from a given stream hop on (counted from the
bind, so 0 is the first hop). The cycles come from the trace, where the testbench counts them from frame-ready
to decision, the same count that ``PERF_HOP_CYCLES`` is read against in the
hops of ``+perf``. The live terms and decode cycles come from the C model's
table, which ``+cycles`` prints after every hop, and the register reads from
the trace. By stream hop 20 every ring of the reference streaming network
holds only steps of the stream. With ``--dead-fraction F``, ``hops`` also
reads from the trace the step that each convolution layer writes into the
ring of the next layer, in every hop of the run. Exactly round(F x
``OUT_CH``) outputs of each layer from layer 0 to the last pointwise layer
must be 0 in every step, no other output may be, and each depthwise layer
must be 0 on exactly the channels of its input. A layer that writes no step
fails the check.

Targets
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Target
     - Stimulus
     - Checks
   * - ``test-top-zero-onoff-ref``, ``-onoff-stream-ref``
     - ``reference_0`` for 3 hops and ``stream_ref_0`` for 12 hops, each
       with skipping on and off (``make test-top-zero-onoff`` runs all four)
     - ``zero_compare``, and every monitor of both runs
   * - ``test-top-zero-onoff-random-142``, ``-onoff-stream-random-241``
     - ``random_dead_142`` for 3 hops and ``stream_random_dead_241`` for 12
     - As above, and the run with skipping on must drop weights
   * - ``test-top-zero-fc-silence``
     - ``zero_fc_silence`` on silence, two hops
     - Every copied word zero, exactly 2,943 weights dropped per hop, FC
       input all zero
   * - ``test-top-zero-fc-stream``
     - ``zero_stream_tpool``, rebound after 11 hops, then 4 more
     - FC input all zero in the first hop of both streams, nonzero in some
       later hop. Exactly 63 weights dropped in the second hop of each stream,
       where the FC alone reads the same vector again, because the streaming
       convolutions of the first hop drop weights too
   * - ``test-top-zero-fc-first``, ``-fc-last``
     - ``zero_fc_first`` and ``zero_fc_last``, two hops
     - FC input zero at element 0, or 63, and nowhere else
   * - ``test-top-zero-dw-pw``
     - ``zero_dw_pw`` on the tones, two hops
     - Drops beyond the dead channels, some copied words zero
   * - ``test-top-zero-silence``
     - ``reference_0`` on silence, two hops
     - Every weight of layer 0 dropped, and the dead channels that follow
   * - ``test-top-zero-stride2``
     - ``minimal`` on the tones, two hops
     - The stride-2 CONV on a level (1, 1) map with some zero words drops
       weights
   * - ``test-top-zero-watermark``
     - ``zero_watermark``, two hops
     - Drops of the PW layers on planes of one and two tiles
   * - ``test-top-zero-toggle``
     - ``zero_dw_pw``, seven hops. ``ZERO_SKIP`` is written between hops and
       halfway through two of them
     - Each hop runs with the setting at its start, drops weights exactly
       when skipping is on, and ``CTRL`` reads back as written
   * - ``test-top-zero-reset``
     - ``reference_dead50`` for a hop with skipping on, then a hop with it
       off cut by a reset 100 to 400 cycles in, then ``reference_0`` for two
       hops
     - ``CTRL`` reads 0x4 and ``PERF_DROPPED`` 0 after the reset, and the
       hops after it match the model
   * - ``test-top-zero-stream-bad``
     - ``zero_stream_bad`` beside ``minimal_b``, one hop, with skipping on
       and off
     - As ``stream_bad`` in both runs, ``zero_compare`` on the outputs of
       the failing layer and the good model, and weights dropped
   * - ``test-top-zero-random-141`` to ``-144``
     - ``random_dead_141`` to ``random_dead_144``, two hops
     - ``bound``, and weights dropped
   * - ``test-top-zero-stream-random-241`` to ``-243``
     - ``stream_random_dead_241`` to ``stream_random_dead_243``, 12 hops
       (``+causal``)
     - As above
   * - ``test-top-zero-cost``
     - ``reference_0`` and ``zero_cost_ref`` for 3 hops, ``stream_ref_0`` and
       ``zero_cost_stream`` for 12, skipping on and off
     - See the figures below. The two lifted images must drop nothing in any
       hop (``--no-drops``)
   * - ``test-top-zero-perf-ref25``, ``-perf-ref50``
     - One measured hop of ``reference_dead25`` and ``reference_dead50``
       (``perf``)
     - See the figures below
   * - ``test-top-zero-stream-perf-ref25``, ``-stream-perf-ref50``
     - ``stream_ref_dead25`` and ``stream_ref_dead50`` as in
       ``test-top-stream-perf-ref50``
     - See the figures below
   * - ``test-top-zero-stream-dead50-61`` to ``-66``
     - ``stream_dead50_61`` to ``stream_dead50_66``, 26 measured hops each
       (``+measured +perf``, ``+hops=23``)
     - ``hops``: stream hops 20, 22 and 24, which run every layer, each held
       to the hop figure below, with ``PERF_COL_BUSY`` equal to its live
       terms and ``PERF_DROPPED`` to the model's count
   * - ``test-top-zero-stream-exact50-71`` to ``-76``
     - ``stream_exact50_71`` to ``stream_exact50_76``, 26 measured hops each
       with ``+steady``
     - ``hops --dead-fraction 0.5``: the hop figure as for the ``dead50``
       tests, and exactly half of every hidden layer 0 over the run
   * - ``test-top-zero-stream-mixed50-81`` to ``-88``
     - ``stream_mixed50_81`` to ``stream_mixed50_88``, 26 measured hops each
       with ``+steady``
     - As the ``exact50`` tests. The log begins with the drawn P of each
       depthwise block
   * - ``test-top-zero-stream-two``
     - ``stream_ref_dead25`` as model 0 and ``stream_ref_dead50`` as model
       1, six hops
     - ``bound`` over both images, so the streaming convolutions of both
       models drop the weights of their dead channels
   * - ``test-top-zero-stream-plain``
     - ``stream_ref_plain25``, six hops
     - ``bound --unskipped``: only the FC layer drops, and every streaming
       convolution retires all its terms
   * - ``test-top-zero-stream-bands``
     - ``zero_stream_bands`` on the tones (``+mel_offset=20``), 12 hops
     - ``bound``. The copied frame is never all zero while tv_post's last
       step has bit 0 set, so layer 0 must not drop anything
   * - ``test-top-zero-stream-silence``
     - ``stream_ref_0`` on silence (``+mel_offset=20``), six hops
     - ``bound --silence``: every frame is zero, so every weight of layer 0
       is dropped
   * - ``test-top-zero-bands-ref50``, ``-bands-ref80``
     - One measured hop of ``reference_0`` and ``reference_80`` on
       ``+pcm=bands`` (``+mel_offset=20``)
     - ``perf`` with ``--dead-tiles 2``, column busy of every layer on live
       terms, and at 50% the hop figure
   * - ``test-top-zero-stream-bad-bands``
     - ``reference_past_l0`` (``reference_0`` with a ``past`` stream error in
       layer 0) beside ``minimal_b`` on ``+pcm=bands``, skipping on and off
     - As ``stream_bad`` in both runs and ``zero_compare``, so the wholly
       dead passes that are not decoded still report the error
   * - ``test-top-zero-dw-half``
     - One measured hop of ``zero_dw_half`` on the tones
       (``+mel_offset=20``)
     - ``perf``, column busy of the depthwise layers on live terms
   * - ``test-top-model-bad-bitmap``
     - ``bad_bitmap_gapool``, ``-tpool``, ``-fc``, ``-words`` and
       ``-words-dw`` as model 1 and ``bad_bitmap_words`` as model 0 beside
       ``minimal``, then ``bitmap_full`` as a control
     - ``MODEL_BAD`` from the block and the C model for each bad image, and
       a clean run of ``bitmap_full``

The live terms and decode cycles of a hop are the C model's. A live term
belongs to a weight whose input is not dead, by the mask of its pass. With
bitmaps the column retires exactly the live terms, and a streaming image
without bitmaps retires every term of its convolutions. The decode cycles
count the pairs and lone steps of every sparse pass by the two-step rule, and
none for a wholly dead pass that is not its layer's first. ``perf`` also
counts from the image the terms left once the channels dead by construction
are taken out, and the model's live terms may not exceed them. Column busy
is taken as the live terms of a layer over its window.

The busy targets hold with skipping on, and a layer that drops weights gets
no allowance for it. The C model's busy table holds every standard and
pointwise layer to 92% and every depthwise layer to 70% on the terms retired,
in ``test-top-perf-ref30``, ``-ref50`` and ``-ref80`` as in their ``-off``
twins. Tests that measure
networks outside the targets (dead channels, silent bands) pass ``+busy=0``
and hold only the figures that ``perf`` is given.

.. list-table:: Zero-skipping figures
   :header-rows: 1
   :widths: 44 28 28

   * - Figure
     - Target
     - Test
   * - Hop cycles with skipping on, nothing dead, in a hop that runs a
       convolution
     - at most 2% above skipping off
     - ``test-top-zero-cost``
   * - The same, in a hop of copy and FC only
     - at most 16 cycles above
     - ``test-top-zero-cost``
   * - Frame-ready to decision, 25% and 50% dead
     - at most 1.15 x max(live terms, decode cycles)
     - ``test-top-zero-perf-ref25``, ``-ref50``, ``-stream-perf-ref25``,
       ``-stream-perf-ref50``, ``-stream-dead50-61`` to ``-66``,
       ``-stream-exact50-71`` to ``-76``, ``-stream-mixed50-81`` to ``-88``
   * - Column busy on live terms, CONV and PWCONV, 25% dead
     - at least 92%
     - ``test-top-zero-perf-ref25``, ``-stream-perf-ref25``
   * - Streaming copy and FC hop, 25% and 50% dead
     - at most 2,000 cycles
     - ``-stream-perf-ref25``, ``-stream-perf-ref50``
   * - Column busy on live terms, first layer on silent bands at 50% and
       80% sparsity, and every other layer of that hop
     - at least 92% (CONV, PWCONV), 70% (DWCONV)
     - ``test-top-zero-bands-ref50``, ``-bands-ref80``
   * - Column busy on live terms, depthwise layers with half their inputs
       dead at 80% sparsity
     - at least 70%
     - ``test-top-zero-dw-half``

INT8 dense mode and GRU tests
-----------------------------

The GRU and INT8 fully connected layers go through the same scoreboard as
every other layer. The C model decodes each W8 dense area into INT8
weights, checks every INT8 term cycle (the 64 lane digits of each element
and pass), every gate pass, the h' word of each GRU step and the logits,
and predicts ``PERF_COL_BUSY`` and ``PERF_DROPPED`` of each hop. The runs of
up to 24 hops add ``+causal``, so the C model also compares every streamed
GRU network with its full-mode computation up to the GRU followed by a
sequential GRU scan from the stream start. The 206-hop runs leave it out,
because that comparison stops early in a long stream (after 37 of the 206
hops of ``gru_ref_0``). Two references do not come from the C model.
``dv/scripts/onnx_check.py`` runs the float network with the ONNX GRU
(``linear_before_reset`` = 1, ``initial_h`` = 0) over the whole stream, and
``dv/scripts/gru_step_check.py`` compares single GRU steps of the C model
with a float64 step on the same INT8 inputs and dequantized weights.

Most GRU tests run with ``+on=0``. Every class then turns on at the first
decision of a stream and stays on, so a stream gives exactly one event per
class, and ``+first_decision`` requires the first one in hop ``stream start
+ WARMUP``. The event itself is compared with the C model, so the block
must decide in exactly the hop the C model gives. With two models model 1
gets other thresholds (``+on1=N``), because two sets of 12 events in one
hop would overflow the 16-entry event FIFO.

Plusargs and scripts
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Plusarg
     - Effect
   * - ``+cycles=FILE``
     - Writes the cycle of every hop start and end, layer handover, run of
       retired terms, output word and decision, and prints the C model's
       busy table at the end of every hop.
   * - ``+pace_min=N``, ``+pace_max=N``
     - Sample gaps of paced PCM, 8 to 24 cycles by default. The GRU tests
       use 2 to 6, below the minimum spacing, so ``tready`` may fall.
   * - ``+run_gap_min=N``, ``+run_gap_max=N``
     - Sample gaps of the one-hop stretches of the MODEL_BAD tests, 64 to
       160 by default.
   * - ``+measured``
     - Every hop of ``stream_run`` is a measured hop: PCM at the minimum
       spacing while the engine runs, ``tready`` required high, and at most
       450,000 cycles from frame-ready to the last decision.
   * - ``+first_decision``
     - With ``+on=0``, the first event of each stream of model 0 must come
       at the end of its warm-up.
   * - ``+on1=N``
     - Thresholds of model 1 in ``stream_run``, the value of ``+on`` by
       default.

``dv/top/gru_check.py`` reads a log and its cycle trace. It splits each
hop's retired terms over the layers in run order, by the counts of the C
model's busy table, and takes each layer's last write before the first term
of the layer after it. A GRU layer's cycles run from its first term to its
h' write, and exactly one write must lie in that span. Its busy figure is
its terms over the span from its first to its last term. An INT8 FC layer
runs from its first term to its last write. Every GRU and INT8 FC layer
must retire exactly the live terms of the C model. The script prints each
figure with its target and the verdict. ``dv/top/gru_perf.sh`` runs a test
with the trace and then the script, and ``dv/top/gru_onnx_test.sh`` runs a
stream with the dump and then ``onnx_check.py``.

Images
~~~~~~

.. list-table:: Images for INT8 and GRU layers
   :header-rows: 1
   :widths: 24 76

   * - Image
     - Network
   * - ``gru_ref_0``, ``gru_ref_1``
     - Reference GRU network (layer 0 at 50%, GAPOOL, GRU I = H = 64,
       INT8 FC to 12), seeds 10 and 11, ``WARMUP`` 2
   * - ``gru_ref_dead90``
     - The same with 58 of the 64 layer 0 outputs dead, so 58 of the 64 x
       elements are 0 in every step
   * - ``gru_g2``
     - Layer 0 with time stride 2, GAPOOL, INT8 FC 64 to 64, GRU 64 to 48,
       INT8 FC to 12
   * - ``gru_h1``, ``gru_h63``
     - GRU with H = 1 and H = 63 behind the reference front. ``gru_h63``
       carries weights -128, 127 and four-digit values (``--fc8-extreme``)
   * - ``gru_i1``, ``gru_imax``
     - GRU with I = 1 (``--fc8-extreme``), and I = 168 with H = 8, the
       largest I that fits a slot, behind an INT8 FC of three groups
   * - ``fc8_full``, ``fc8_full_extreme``
     - Reference full model with its FC in W8, the second with the extreme
       weights
   * - ``fc8_stream_12`` to ``fc8_stream_64``
     - Reference streaming front, INT8 FC to 12, 32, 33 or 64 outputs and,
       except for 12, an INT8 FC to 12 classes behind it, extreme weights
   * - ``bad_gru_full`` to ``bad_fc8_area``
     - One layer rule of the INT8 mode or the GRU broken (``--bad``), see
       the targets

Targets
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 37 37

   * - Target
     - Stimulus
     - Checks
   * - ``test-top-gru-ref``
     - ``gru_ref_0`` for 206 hops, ``+on=0``
     - Every term, write, logit, event and ``PERF_DROPPED`` against the C
       model, ``WARMUP`` equal to 2, first decision at hop 2 of the stream,
       top class against onnxruntime on at least 97% of at least 200
       decisions from hop ``WARMUP`` on
   * - ``test-top-gru-step``
     - ``gru_step_check.py`` on random GRUs of eight shapes from 1 x 1 to
       256 x 64
     - At least 99% of h' within 2 LSB of float64, and the packer's integer
       step equal to the C model's
   * - ``test-top-gru-g2``
     - ``gru_g2`` for 206 hops
     - As ``test-top-gru-ref``. The FC before the GRU must write only in
       even hops, or the writes and the onnxruntime check both fail
   * - ``test-top-gru-shape-h1-h63``, ``-shape-i1-imax``
     - Two GRU networks side by side, 12 hops
     - C model and first decision
   * - ``test-top-fc8-full``
     - One measured hop of ``fc8_full``
     - C model, the full model's busy targets, the INT8 FC figure
   * - ``test-top-fc8-full-extreme``
     - ``fc8_full_extreme``, one hop
     - C model, events
   * - ``test-top-fc8-stream-12-32``, ``-33-64``
     - Two ``fc8_stream`` networks side by side, 12 hops
     - C model, first decision
   * - ``test-top-gru-restart``
     - ``gru_ref_0``: a bind completed inside a GRU layer, a frame that
       lands inside a GRU layer (overrun), and a reset inside a GRU layer,
       each followed by a new stream
     - Each restart lands inside the GRU layer, the new stream starts from
       h = 0 as in the C model and gives one event per class at the end of
       its warm-up
   * - ``test-top-gru-beside-full``
     - ``reference_0`` beside ``gru_ref_0``, three measured hops, then in
       swapped positions three more
     - C model, at most 450,000 cycles per hop, ``tready`` high at the
       minimum spacing
   * - ``test-top-gru-two``
     - ``gru_ref_0`` beside ``gru_ref_1``, twelve measured hops in each
       position order
     - As above
   * - ``test-top-zero-onoff-gru-ref``, ``-onoff-gru-g2``
     - ``gru_ref_0`` and ``gru_g2`` for 12 hops with skipping on and off
     - ``zero_compare``, weights dropped with skipping on, and
       ``PERF_DROPPED`` of every hop against the C model
   * - ``test-top-gru-sparse-x``
     - ``gru_ref_dead90``, restarted by a bind after 5 hops, then 8 hops
     - C model, a GRU step of at most 200 live terms, and every GRU step
       within 1.10 x its live terms + 100 cycles
   * - ``test-top-model-bad-gru``
     - ``bad_gru_full``, ``-h65``, ``-no-w8``, ``-clamp``, ``-plane`` and
       ``-last`` as model 1, ``bad_gru_ring_r1``, ``-ring-buf`` and
       ``-area`` as model 0, beside ``minimal``, then ``gru_ref_0`` as a
       control
     - ``MODEL_BAD`` from the block and the C model for each bad image,
       and the other model's layers, logits and events unchanged
   * - ``test-top-model-bad-w8``
     - ``bad_w8_conv``, ``bad_gate_conv`` and ``bad_fc8_area`` as model 1,
       ``bad_w8_conv`` as model 0, then ``fc8_stream_12`` as a control
     - As above
   * - ``test-top-gru-perf-ref50``
     - ``gru_ref_0`` for 6 paced hops, then a measured hop of every layer
       and one of copy and FC
     - The GRU and hop figures below in every hop
   * - ``test-top-fc8-perf-stream``
     - ``gru_imax`` (INT8 FC of 64 to 168, then of 8 to 12) beside
       ``fc8_stream_64`` (64 to 64, then 64 to 12), 12 hops
     - The INT8 FC figure in every hop, at least 36 FC passes

In ``test-top-gru-restart`` the testbench places a GRU layer from its
first dense term to the next write, its h' word, because tv_sched hands
layers over ahead of their turn. The overrun frame's samples come with gaps
of 1 to 3 cycles, and its last one is held until 300 cycles past the GRU
layer's start in the last GRU hop, counted from the last sample of the
frame that started the hop, so the front end's latency cancels out.

The broken rules are a GRU in a full-recompute model, H = 65, ``W8`` on a
convolution, a GRU without ``W8``, the ``GATE`` clamp on a convolution, a
GRU without it, a GRU with a plane input, a GRU as the last layer, a GRU
output ring of one slot, a GRU output ring in the other buffer, and a GRU
or INT8 FC dense area past the image end.

.. list-table:: INT8 and GRU figures
   :header-rows: 1
   :widths: 44 28 28

   * - Figure
     - Target
     - Test
   * - GRU layer of the reference GRU network, first term to h' write
     - at most 1.10 x 4 x 3 (I + H) + 100 cycles (1,790)
     - ``test-top-gru-perf-ref50``
   * - Column busy in that layer, first to last term
     - at least 92%
     - ``test-top-gru-perf-ref50``
   * - INT8 FC layer, first term to last write
     - at most 4 x ``IN_CH`` x groups + 60 cycles
     - ``test-top-fc8-full``, ``test-top-fc8-perf-stream``
   * - Reference GRU network at 50%, frame-ready to decision in a hop that
       runs every layer
     - at most 3,200 cycles
     - ``test-top-gru-perf-ref50``
   * - GRU step with few live elements, first term to h' write
     - at most 1.10 x live terms + 100 cycles
     - ``test-top-gru-sparse-x``
   * - One GRU step against float64
     - at least 99% of h' within 2 LSB
     - ``test-top-gru-step``
   * - Top class against onnxruntime after warm-up
     - at least 97% of at least 200 decisions
     - ``test-top-gru-ref``, ``test-top-gru-g2``
   * - Two models with a GRU network, frame-ready to last decision
     - at most 450,000 cycles, PCM never stalled
     - ``test-top-gru-beside-full``, ``test-top-gru-two``

The live terms of a GRU step are the C model's: one for the state pass and
four per live element of each gate pass, with four for an all-dead pass.
Without dead elements they are 1 + 12 (I + H), so the live budget is then
1.1 cycles above the element budget. The figures of
``test-top-gru-perf-ref50`` are held in every hop of the run, paced or
measured.

Performance figures
===================

The column-busy figure of a layer is the number of terms the column must
retire in that layer, divided by the layer's busy window. The window runs from
the cycle of the layer's first retired term to the cycle of its last, both
included. The terms are counted from the model: CSD terms of the nonzero
weights once per tile for convolutions, one synthetic term per tap, channel
and tile for AVGPOOL, one per channel and input plane word for GAPOOL, and the
dense terms for FC. The monitor attributes ``col_retire`` pulses to layers in
order, so the sum must also equal ``PERF_COL_BUSY``.

.. list-table:: Targets
   :header-rows: 1

   * - Figure
     - Target
     - Test
   * - Column busy, CONV and PWCONV, at 30%, 50% and 80% sparsity
     - at least 92%
     - ``test-top-perf-ref30``, ``-ref50``, ``-ref80``, ``-l0``
   * - Column busy, DWCONV
     - at least 70%
     - ``test-top-perf-ref30``, ``-ref50``, ``-ref80``
   * - Reference network at 50%, frame-ready to decision
     - at most 1.15 times the terms
     - ``test-top-perf-ref50``
   * - Two reference networks
     - at most 450,000 cycles
     - ``test-top-two-models``
   * - Float agreement of the top class
     - at least 97% of decisions
     - ``test-top-onnx``
   * - Streaming reference network at 50%, frame-ready to decision in a hop
       that runs every layer
     - at most 1.15 times the terms
     - ``test-top-stream-perf-ref50``
   * - The same, in a hop of copy and FC only
     - at most 2,000 cycles
     - ``test-top-stream-perf-ref50``
   * - Column busy in streaming layers, at 30%, 50% and 80% sparsity
     - at least 92% (CONV, PWCONV), 70% (DWCONV)
     - ``test-top-stream-ref30``, ``-ref50``, ``-ref80``
   * - Two streaming reference networks
     - at most 450,000 cycles
     - ``test-top-stream-two-perf``
   * - Float agreement of the streaming network after warm-up
     - at least 97% of decisions
     - ``test-top-onnx-stream``

The float network has the same layers with the dequantized weights and each
requantization folded into a float scale (``MULT / 2^SHIFT``). It keeps every
layer's clamp at the INT8 range, so it differs from the engine only in
rounding. A tie between INT8 logits counts as agreement for any tied class.
``onnx`` 1.23.2 and ``onnxruntime`` 1.31.1 are pinned, and the check fails if
they cannot be imported.

For a streaming model the float network is the causal network itself. Each
convolution and pooling layer has an explicit left padding of KW - 1 steps and
no right padding, GAPOOL sums the rows of each step, TPOOL sums the newest N
vector steps with zeros before the stream start, and FC runs in every hop on
the newest step of its input. The graph holds each input step of the first
FC over the D hops until the next one, where D is 2 to the number of ``SX2``
layers, so the FC and the layers behind it have one step per hop. One run
over every frame since the stream start gives the logits of every hop,
because no output depends on a later frame. The logits of hop *n* are output
step *n* of a network with an FC, and output step floor(*n* / D) of one that
ends in a TPOOL without an FC. The
check first runs the packer's integer reference of the same network over the
same frames, which must give the dump's logits in every hop, and then counts
the decisions from hop ``WARMUP`` on. A dump line of a streaming run holds the
hop, the model, the image, the hop count of the stream, the 40 bytes of the
newest frame and the logits (``-`` when the last layer did not run). A line
with hop count 0 starts a new stream, and a gap in the counts fails the check.

Design-review cases
===================

.. list-table::
   :header-rows: 1
   :widths: 6 50 44

   * - #
     - Case
     - Covered by
   * - 1
     - Rotator angle error leaks channel 0 into channel 1
     - Front-end feature tests (not in this testbench)
   * - 2
     - Fully pruned last filter loses its bias-only word
     - ``test-top-corner`` (``minimal_corner`` and the empty-filter counts of
       both images), ``test-top-model``
   * - 3
     - Overrun applies a bind, a load overwrites a running slot, a frame
       enters the ring before model 1's copy
     - ``test-top-overrun``
   * - 4, 5
     - Block exponent sign, one exponent for both channels
     - Front-end feature tests, and ``test-top-minimal`` with ``+fe_check``
   * - 6
     - First layer at 80% misses 92% column use
     - ``test-top-perf-l0``
   * - 7
     - Unbounded escape merging in the decoder
     - tv_wdec unit test; ``reference_corner`` runs long escapes at the top
       level
   * - 8
     - Level (2, 2) splits a tile over two sub-planes
     - ``test-top-mixed`` runs a (2, 1) model, and ``test-top-tail-layout``
       a (2, 2) model with 32 tail bytes in every sub-plane
   * - 9
     - PCM beats lost during a readout
     - PCM unit test, and ``test-top-two-models`` (no backpressure at the
       minimum spacing during a two-model hop)
   * - 10
     - Stale AXI beats after a reset with bursts outstanding
     - ``test-top-reset-axi``
   * - 11
     - Average pooling output in the vector layout
     - ``test-top-mixed`` (AVGPOOL followed by a depthwise convolution)
   * - S1
     - ``SX2`` in the first layer of the reference streaming network needs an
       x level that ``STREAM`` forbids
     - ``test-top-stream-ref50`` (the network runs), ``test-top-stream-sx2``
       (five ``SX2`` layers), ``test-top-stream-sy4`` (a fourth ``SY2`` layer
       is still refused)
   * - S2
     - A stride-2 layer with KW = 3 and R = 3 has the same ring state on an
       odd and an even step
     - ``test-top-stream-s2r3`` (restart on hop 5), ``test-top-stream-binds``
       (rebind on an odd hop), cover points ``c_stream_stride2_skip`` and
       ``c_stream_restart_odd``
   * - S3
     - A streaming bind beside the full reference model breaks the model
       already running
     - ``test-top-stream-refused``, ``test-top-stream-beside-full``, cover
       point ``c_bind_refused``
   * - M1
     - Ring use per buffer was miscounted
     - ``test-top-stream-two``, ``test-top-stream-two-perf`` (two reference
       streaming networks, 480 words each with bitmaps)
   * - M2
     - A restart keeps the old smoothing and hysteresis state
     - ``test-top-stream-restart`` (overrun with every class on),
       ``test-top-stream-binds``, ``test-top-stream-events-ref`` and
       ``-random`` (classes on again after an overrun and a bind)
   * - M3
     - ``WARMUP`` needs more than 8 bits
     - ``test-top-stream-long`` (258 hops), ``test-top-model``
   * - M4
     - ``TPOOL`` pooled only the first 64 channels
     - ``test-top-stream-c128``, ``test-top-stream-c256``, the random
       streaming tests, cover point ``c_stream_tpool_words``
   * - Z1
     - A dense FC pass with every input element dead would never end
     - ``test-top-zero-fc-silence`` (full mode), ``test-top-zero-fc-stream``
       (the first even hop after a stream restart), ``test-top-zero-fc-first``
       and ``-fc-last``, cover point ``c_dense_all_dead``
   * - Z2
     - Word flags seldom find a dead channel in a streaming ring slot
     - ``test-top-zero-stream-perf-ref25`` and ``-ref50`` (speed with
       bitmaps), ``test-top-zero-stream-two``, ``test-top-zero-cost``
       (``zero_cost_stream``), ``test-top-zero-stream-plain``,
       ``test-top-model-bad-bitmap``
   * - D1
     - A wholly dead pass of layer 0 still decodes its weights
     - ``test-top-zero-bands-ref50`` and ``-bands-ref80`` (four dead tiles
       between live ones), ``test-top-zero-stream-bad-bands`` (a stream
       error behind them)
   * - D2
     - Bias-only tile-channels of a depthwise layer with half its channels
       dead hold the drain at two cycles each
     - ``test-top-zero-dw-half``
   * - D3
     - Decode budgets counted as half the weights
     - The hop figures of ``test-top-zero-perf-ref25``, ``-ref50`` and the
       streaming twins use the C model's decode cycles
   * - D4
     - The term invariant fails literally with skipping on
     - The C model's term check in every test (delivered terms against the
       live weights of each pass)
   * - D5
     - A streaming layer 0 took its newest bits from tv_post
     - ``test-top-zero-stream-bands`` and ``test-top-zero-stream-silence``
   * - G1
     - Booth digits of an INT8 weight differ from its CSD expansion
     - ``test-top-fc8-full-extreme``, ``test-top-fc8-stream-12-32`` and
       ``-33-64`` (weights -128, 127 and four-digit values, each INT8 term
       cycle against the C model's CSD digits), ``gru_h63`` and ``gru_i1``
       in the shape tests, and the tv_wdec unit test
   * - G2
     - An FC in front of a GRU repeats its step in the odd hops of a
       stride-2 stream, so the GRU advances twice per step
     - ``test-top-gru-g2`` (C model and onnxruntime over 206 hops), the
       hidden INT8 FC of ``fc8_stream_32`` to ``-64`` and of ``gru_imax``,
       and ``test-top-stream-fc-tpool``, ``-fc-tpool-s2`` and
       ``-fc-tpool-random-224`` under the new rule
   * - G3
     - ``WARMUP`` of a GRU network has no finite value
     - ``test-top-gru-ref`` (``WARMUP`` 2 and the first decision in hop 2
       of the stream), ``+first_decision`` in the other GRU tests and in
       each stream of ``test-top-gru-restart``
   * - G4
     - H = 128 cannot be loaded
     - ``test-top-model-bad-gru`` (``bad_gru_h65``, ``bad_gru_area``),
       ``test-top-model-bad-w8`` (``bad_fc8_area``),
       ``test-top-gru-shape-h1-h63`` and ``test-top-gru-ref`` (H = 64)
   * - G5
     - A gate stage of one unit per cycle stalls the column behind short
       passes
     - ``test-top-gru-sparse-x`` (x mostly zero right after a restart)
   * - G6
     - The streaming self-check has nothing to compare for a GRU network
     - ``+causal`` in the shape, FC, two-model and sparse tests, which
       needs the C model's GRU scan to agree with the stream in every hop,
       and the GRU streams of the C model's self-test in ``test-top-model``.
       The 206-hop runs of ``test-top-gru-ref`` and ``-gru-g2`` do not use
       ``+causal``. They compare every hop with the C model's stream and the
       decisions with onnxruntime

Cover points
============

Every cover point is a cover property in ``dv/sva/tv_cover_sva.sv``, except
the four streaming points that need the stream record of the buffer checker,
which are in ``dv/sva/tv_engine_sva.sv``, and the zero-skipping points, which
are in the checkers of tv_loop, tv_wdec and tv_post.
``make coverage`` reads the counts from the merged coverage data of the test
run and fails if any of them is zero or missing.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Property (bound to)
   * - A pass that is a lone end-of-pass token
     - ``c_lone_eop`` (tv_top, a term handshake with no term since the last
       end-of-pass token)
   * - A first term with ``empty`` of at least one
     - ``c_first_empty`` (tv_top)
   * - A term of weight -8
     - ``c_minus8`` (tv_top, not dense, ``neg`` with ``shift`` 3)
   * - A dense term with a two-digit lane
     - ``c_dense_two_digit`` (tv_top, two dense terms in a row for the same
       output and input channel)
   * - An escape that ends exactly at the end of a tile pass
     - ``c_escape_pass_end`` (tv_wdec_decode)
   * - Every clamp mode, and a ReLU6 output at ``RELU6_MAX``
     - ``c_clamp_none``, ``c_clamp_relu``, ``c_clamp_relu6`` and
       ``c_relu6_at_max`` (tv_post_requant)
   * - Four AXI bursts outstanding, an SLVERR beat
     - ``c_four_bursts``, ``c_slverr_beat`` (tv_top)
   * - A load rejected before any read
     - ``c_load_rejected`` (tv_reg_dispatch)
   * - A full descriptor queue
     - ``c_push_full`` (tv_reg, a write to ``DESC_PUSH`` while the queue is
       full)
   * - An event popped, an overrun frame
     - ``c_event_popped``, ``c_overrun`` (tv_top)
   * - Reset with each port busy
     - ``c_reset_apb_busy``, ``c_reset_axi_busy``, ``c_reset_pcm_busy``,
       ``c_reset_engine_busy`` (tv_top, the first edge in reset with the port
       busy in the cycle before)
   * - An access in the first cycle after reset
     - ``c_apb_first_cycle``, ``c_pcm_first_cycle`` (tv_top)
   * - A stride-2 streaming layer that takes a step and does not run
     - ``c_stream_stride2_skip`` (tv_engine_sva, a step written into the
       ring of an ``SX2`` layer in a hop that does not hand that layer over,
       of a model that stopped at neither MODEL_BAD nor STREAM_BAD)
   * - A streaming layer skipped because its model stopped
     - ``c_stream_stop_skip`` (tv_engine_sva, STREAM_BAD of a model whose
       failing layer is not its last, so the next layer has a step and is
       not handed over)
   * - A stream restart after an odd number of hops
     - ``c_stream_restart_odd`` (tv_engine_sva)
   * - A dead tap
     - ``c_stream_dead_tap`` (tv_top, a streaming convolution or pooling
       layer taken with ``tap_live`` 0 for a column below KW)
   * - A TPOOL pass over more than one vector word
     - ``c_stream_tpool_words`` (tv_top, TPOOL with more than 64 channels)
   * - A bind refused by the footprint check
     - ``c_bind_refused`` (tv_top, ``sched_err_bind`` while the slot of the
       model's last bind is valid and the model is on another slot)
   * - A warm-up hop, and the first decision after the warm-up
     - ``c_stream_warm_hop``, ``c_stream_warm_end`` (tv_top)
   * - A combiner line that straddles two words
     - ``c_stream_line_straddle`` (tv_engine_sva, a streaming output word
       whose first byte lies inside a line of R0 bytes)
   * - A skipping mask with no dead channel, one with every channel dead
     - ``c_mask_live``, ``c_mask_all_dead`` (tv_loop and tv_wdec checkers)
   * - A dense pass with every element dead
     - ``c_dense_all_dead`` (tv_wdec checker), ``c_vector_all_dead`` (tv_loop
       checker)
   * - A sparse pass that drops weights
     - ``c_sparse_dropped`` (tv_wdec checker)
   * - A mask read as soon as the builder watermark allows it
     - ``c_builder_watermark`` (tv_loop checker, a flag window read whose
       highest word is the last one the watermark allows)
   * - A ring bitmap word read for a streaming mask, and a streaming pass
       with a dead channel
     - ``c_bitmap_read``, ``c_stream_mask_dead`` (tv_loop checker)
   * - A streaming bitmap word written
     - ``c_post_bitmap_write`` (tv_post checker)
   * - A pair of decode steps that places two weights, a step sent alone
       because it ends its filter, and a second step discarded behind a
       pass end or failure
     - ``c_pair``, ``c_pair_cut``, ``c_pair_discard`` (tv_wdec checker)
   * - A wholly dead pass left undecoded
     - ``c_dead_pass`` (tv_wdec checker)
   * - A bias-only tile-channel drained from the byte store
     - ``c_post_bias_byte_drain`` (tv_post checker)
   * - The GRU state pass, each gate pass and an INT8 FC pass
     - ``m_gru_state_pass``, ``m_gru_r_pass``, ``m_gru_z_pass``,
       ``m_gru_nh_pass``, ``m_gru_nx_pass``, ``m_fc8_pass`` (C model), hit by
       ``test-top-gru-ref`` and every other GRU test
   * - A gate value saturated by ``GATE`` at -8 and at 8 - 1/256
     - ``m_gate_sat_low`` (C model), hit by ``test-top-gru-ref`` and most
       GRU tests, and ``m_gate_sat_high``, hit by
       ``test-top-gru-shape-h1-h63``, ``-shape-i1-imax`` and
       ``test-top-gru-sparse-x``
   * - Table index 0 and 511 (after the cap)
     - ``m_gate_index_0``, ``m_gate_index_511`` (C model), hit by
       ``test-top-gru-ref`` and most GRU tests
   * - A GRU step with every h element dead
     - ``m_gru_h_all_dead`` (C model), hit by the first step of every stream
       in every GRU test
   * - h' at -127 and at 127
     - ``m_gru_out_min``, ``m_gru_out_max`` (C model), hit by
       ``test-top-gru-ref`` and most GRU tests

The points marked C model are counted by the C model from the data of each
run, and each test prints them as ``model cover:`` lines at its end.

The tv_loop checker also has ``c_report_ahead``, a convolution that reports
while an earlier layer still streams, and ``c_report_held``, a report held
back because its check pulse came before the layer before had reported.
They are not cover points of ``make coverage``. tv_sched presents a layer
only after the report of the layer before, so no report is ever held back at
the top level. The tv_loop unit testbench counts both kinds of report itself
and fails if either is missing.

Line and branch coverage
========================

Every testbench is built with Verilator line and branch coverage, and
``make coverage`` merges the data that the last ``make test`` left, so the
suite is not run twice. The report covers the files under ``rtl`` only and
gives each unit apart. The target is 90% of lines and 90% of branches for the
design as a whole. Every exclusion is in ``dv/coverage/exclusions.txt`` with
its reason, and an exclusion whose line no longer matches fails the report.

Formal proofs
=============

``make formal`` runs the SymbiYosys proofs in ``dv/formal``, four at a time
(or as many as the machine has cores, if fewer) with a wall-clock limit of
1,800 seconds each (``FORMAL_JOBS``, ``FORMAL_TIMEOUT``). It prints one line
per proof with its mode, depth, seconds and verdict. Only a PASS from sby
counts, so a failed, undecided (UNKNOWN) or timed-out proof fails the target
unless it is listed as a known issue. In ``.ci/run`` on six cores, beside
``make test``, the longest proofs took 116 seconds (``post_gate_cover``),
78 seconds (``dma``) and 68 seconds (``sched_stream``). In ``make check`` it runs beside ``make test``, which can slow a
proof several times over, so the limit guards against a hung proof rather
than a slow one. A timed-out proof still fails.

Each harness instantiates the unit and leaves its inputs free, apart from the
interface rules in the table. It reads internal state only for the invariants
that induction needs. Order and loss are proved with a tracked item. The
harness picks any one accepted entry and counts the entries ahead of it. It
then checks that this entry is at the head, with its own data, exactly when
that count reaches zero. Every property is also a concurrent assertion in the
unit's bound checker in ``dv/sva``, with a reference queue in place of the
tracked item, and runs in the unit and top-level tests.

.. list-table::
   :header-rows: 1
   :widths: 14 10 16 36 24

   * - Proof
     - Mode
     - Design
     - Properties
     - Assumptions
   * - ``formal_fifo``
     - prove, k = 8
     - tv_fifo, DEPTH 4, WIDTH 4
     - level, ``push_ready`` and ``pop_valid`` exact; order kept, nothing lost
       or duplicated
     - none
   * - ``formal_det_fifo``
     - prove, k = 6
     - tv_det_fifo, 16 x 45
     - count, ``stored`` and ``dropped`` exact, a pop frees room for a push in
       the same cycle; order
     - none
   * - ``formal_reg_queue``
     - prove, k = 8
     - tv_reg_dispatch, eight entries
     - a push into a full queue is refused and changes nothing; descriptors
       run in push order with their own fields; the head starts in the cycle
       after the dispatcher is idle, and a descriptor takes at most 4 cycles
       besides waiting for tv_dma or tv_det
     - ``dma_load_done`` only for a load that was sent
   * - ``formal_col``
     - prove, k = 8
     - tv_col
     - no term is written into a bank that tv_post owns; at most two banks
       and two tokens are queued; every finished bank and token leaves once,
       in finishing order, with its tag, ``empty`` and lane-0 sum
     - filters never interleave, tokens come between filters, an item held
       by a stall does not change
   * - ``formal_dma``
     - bmc, depth 18
     - tv_dma, slot RAMs with free read data, CRC update replaced by rotate
       and XOR
     - at most four bursts in flight; no burst crosses 4 KB; addresses run up
       from SRC inside the image; the CRC starts at its initial value and
       folds each beat except the trailer once, in order; a slot turns valid
       only on completion of a load with all beats OKAY and a matching
       trailer; a failed load leaves it invalid; other slots are untouched;
       all flags clear after reset
     - one AXI ID, ``rlast`` on the last beat, no EXOKAY, interconnect reset
       with the block; one legal load at a time
   * - ``formal_sched_slots``
     - prove, k = 4
     - tv_reg_dispatch with tv_sched and a loader model
     - no load is accepted into a bound, pending or running slot, and the
       slot stays free until the load completes; a second bind for a model
       with a pending bind only with REPLACE; a running model reads its bound
       slot
     - the loader completes only a load it was sent
   * - ``formal_sched_stream``
     - prove, k = 12
     - tv_sched_stream, layers 0 to 2 of both positions, R of 1 to 64, KW of
       1 to 5
     - every write pointer below its R; every step count and phase flop as
       counted from the restart; a handed layer runs by the run rule, so a
       stride-2 layer exactly on phase 0; a restart clears the position,
       hop count included, for the next cycle; no tap of a step before the
       restart is live, and ``tap_live`` is d < ``ring_steps``;
       ``next_slot``, ``next_bitmap``, ``next_prev`` and ``next_live`` are
       the slot word, bitmap flag, previous slot word and step presence
       last written for the layer after the one addressed a cycle earlier,
       and 0 until it is written after reset
     - layer and ring fields held from the cycle before the start to the
       result, with no write or restart in that cycle; a slot write also
       follows a cycle on its layer with no write or restart; no restart
       while a layer is in the ring pipeline; ring fields change only with
       a restart
   * - ``formal_act_zero``
     - prove, k = 6
     - tv_act, 10 words per buffer, banks that keep one row
     - a word's zero flag is set exactly when its last write since reset
       held 64 zero bytes, for writes from either port, from both in one
       cycle and above the last word; reset clears every flag and
       ``act_zf_flags``; the window shows each flag as it stood a cycle
       earlier and 0 past the last word; a byte-zero read returns the word
       as written, with all 64 zero bits set exactly when its flag was set
       at the request
     - none
   * - ``formal_wdec_drop``
     - prove, k = 6
     - tv_wdec_drop at full width, records, masks and head steps free in
       every cycle
     - the weights of live channels leave in stream order with their fields,
       and no weight of a dead channel leaves; ``first`` and ``last`` sit on
       the first and last live weight of each filter; the empty counts of
       first weights and of the end-of-pass are those of the unmasked stream
       with the dead channels removed; each pass gets exactly one
       end-of-pass, in the cycle after its last step; only the last live
       weight waits; ``busy`` and the drop report are exact, undecoded dead
       passes included; ``take`` never exceeds the valid head steps, takes
       a second step only behind a void first one, nothing in the flush
       cycle and no step of a late record that ends the pass or has a
       weight with its mask bit set, and takes every step that may go;
       records never overflow or underflow and match the reference; a late
       mask goes to the oldest late record; the weight FIFO is never
       written past 16 entries
     - records only with room; late masks only for a late record and only
       clearing bits; head steps only with a record, each with a weight or
       a pass end; output channels never go back within a pass and stay
       below OUT_CH; the step behind a pass end belongs to the next record;
       the FIFO level grows only by the stage's pushes and falls by at most
       one per cycle
   * - ``formal_wdec_recode8``
     - prove, k = 1
     - tv_wdec_recode8, all 256 INT8 weights
     - the pair digits give the weight back, and so do the digits of the
       single bits; no bit pair holds two digits, no two digits are
       adjacent, and no bit is both plus and minus; a sign or odd flag only
       on a pair with a digit
     - none
   * - ``formal_wdec_dense8``
     - prove, k = 2
     - tv_wdec_dense8 at full width
     - in term cycle k of an element every lane carries exactly the CSD
       digit of its bit pair k, and an end-of-pass carries none; after four
       cycles every lane's digits sum to its weight; an element keeps its
       weights and tags for exactly four cycles, with ``first`` and ``last``
       on the first and fourth, and leaves the FIFO on the fourth; no
       returned element meets a full FIFO
     - a restart only while no pass runs or in the cycle its end-of-pass is
       taken; every granted slot word returns two cycles later
   * - ``formal_post_gate``
     - prove, k = 8
     - tv_post with ``REQUANT_LANES`` 4, GRU layers of 1 to 4 units, so
       one job per gate pass
     - the gate stage gets the state bank, then R, Z, NH and NX, each pass
       covering units 0 to H - 1 in order, four per job; no NX job within
       two cycles after an R or Z job; exactly one h' word per step, 7
       cycles after the last NX job enters, at the layer's ``out_base`` in
       ``in_buf``, and no other write; a step opens only after the last
       word and once per layer, and the layer retires after its word; the
       pass counter follows the bank tags
     - configs held while valid, with clamp ``GATE`` and H of 1 to 4;
       banks held until taken, in the order state, R, Z, NH and NX, each
       followed by its end-of-pass and none with bias-only channels; slot
       grants only on a request, with data two cycles later
   * - ``formal_post_gate_full``
     - bmc, depth 32
     - as ``formal_post_gate``, H of 1 to 64
     - as ``formal_post_gate``
     - as ``formal_post_gate``, with H of 1 to 64

``formal_col_cover`` (depth 10), ``formal_dma_cover`` (depth 18),
``formal_sched_slots_cover`` (depth 20), ``formal_sched_stream_cover``
(depth 24) and ``formal_act_zero_cover`` (depth 8) show that the cases above
are reached. They reach a full hand-off queue and a bank refilled as it
leaves, a clean and a failed load completing, a load or a replacing bind
while a model is bound, and, in the stream state, a pointer wrap at R > 2, a
pre-start tap masked beside a live one, a stride-2 layer that rests on a
phase of 1 and produces again on 0, a restart on an odd step after which
that layer produces on its first step, and a hand-off in model 1 whose next
layer has a slot and a set bitmap flag. In tv_act they reach a flag set and
cleared again, a zero write above the last word, both write ports in one
cycle, a set flag in a window that runs past the last word, a byte-zero
read of a flagged word during a stall, and a word that still holds zeros
from before a reset and reads as all zero with its flag clear.
One cover is the case that a pointer and a step count alone cannot tell
apart. A stride-2 layer with R = 3 rests on input step 3, where its pointer
is at slot 0 and its count saturated at 3, the same as before step 6, on
which it must produce.

The tv_dma proof is bounded. Depth 18 holds a reset and one 9-beat load, the
smallest legal image, to its completion. The CRC-32 function itself is
checked in simulation.

tv_sched_stream has no parameter for the number of layers, so the stream
harness tracks layers 0 to 2 of each position and keeps ``layer`` below 3 by
an assumption. The entries of the other layers are never addressed. R, KW,
``SX2`` and the every-hop flag (a last FC) of each tracked layer are free, legal values that
change only with a restart of their position. The harness counts the steps of
every layer since its restart (saturating at 64) with their parity, and
checks the flops and the four-cycle ring pipeline against that count. A run
with all 32 layers had not finished its base case after eleven minutes. The
bound checker keeps the same count for all 64 entries, learns the ring fields
of a layer at its first start after a restart, and asserts the harness
assumptions as properties of tv_sched.

The stream harness also keeps the slot word and bitmap flag that the check
pass last wrote for layers 0 to 3, whichever model wrote them. Layer 3 is
never written, so layer 2 must see 0 behind it. Whether the last layer's
``out_bitmap`` is 0 is decided in tv_sched and is not part of this proof.
The bound checker of tv_sched_stream records the same writes for all 32
layers, checks both caches against them, and checks ``next_slot`` and
``next_bitmap`` after every layer below 31 in the unit test and at the top
level.

The tv_act proof tracks one word of one buffer, chosen freely and held for
the whole trace, with a shadow of its flag and contents. Each bank is a
stand-in that stores only the row of that word and returns free data for
the others, so the proof holds for any contents of the rest. At 10 words per
buffer the addresses from 10 to 1023 all land on the last row of a bank,
and the proof closes by induction in about 20 seconds. The bound checker of
tv_act keeps reference flags for every word of both buffers and the
contents of every word written since reset, and asserts the same
properties in the unit test and at the top level. Unlike the proof, it does
not compare contents that were written before a reset.

The drop stage of tv_wdec has no parameters, so we prove it at full width.
It takes up to two steps per cycle from the head of the step queue and
keeps four pass records, so its state is one held weight, the pending
end-of-pass with its empty count and error flag, three 16-bit counters and
the records with their 256-bit masks. The harness does not use a tracked
item here. It keeps reference records, pushed at each restart, popped at a
pass's end and updated by each late mask in the oldest record that owes
one. From the steps taken it builds a reference queue of the tokens the
stage still owes, from the drop rules alone: a weight is live when its mask
bit in its pass's record is clear, a live weight at or past the next
unaccounted filter opens that filter and counts the filters it passes over
as empty, and a weight is last when the next live token is the end-of-pass
or lies in another filter. A step is void when it ends nothing and all its
weights are dropped by a mask that is final, and a step of a late record
that ends the pass or has a weight with its bit set must wait. The queue
never holds more than the held weight and the end-of-pass, and it is sized
for three so that an overrun fails an assertion instead of losing a token.
The held weight, the counters, the flush flop and all four records are
tied to the reference, whose record i is compared with the stage's record
at the head plus i, and the FIFO level is held one entry short of full in
the flush cycle, so induction closes at k = 6. With Yices it took about six
minutes, so the proof runs on Bitwuzla, where it takes about 20 seconds.
``formal_wdec_drop_cover`` (depth 8, about 10 seconds) reaches two steps
taken in one cycle with a live weight behind the void one, a late wait
released by the final mask, a second pass's record pushed while the first
pass drains, a step of that pass taken right behind the first pass's end,
all four records held while a pass drains, a late mask to a record behind
the head, two records owing a mask at once, two pushes behind a held weight
with a channel dead, a failed pass whose end-of-pass carries its last live
weight, and an undecoded dead pass after a failed first pass. Planted in a copy of the drop stage, a take in the flush cycle
fails the proof.

The bound checker ``tv_wdec_drop_sva`` keeps the same reference in
simulation and asserts each property as a concurrent assertion. It also
asserts the rules that the proof assumes of the decoder, the step queue and
tv_wdec, so the unit and top-level tests check them on the real design. The
step queue has a checker of its own, ``tv_wdec_steps_sva``, with a reference
queue of every pushed step. Both heads must equal its two oldest entries
(the pushed step itself on the direct path), the level must equal its
count, a take never exceeds the valid heads, and each bank slot is read
only after its write and written only after its read, with the banks never
above 1,024 entries. It covers a step that went through a bank, a level above
one bank (512), a level at the issue limit (1,019), a pushed step taken in
its own cycle and two steps taken in one cycle.
``tv_wdec_sva`` checks that every stream check carries the error flag of
its first pass's end-of-pass token and comes before that token is taken.

The INT8 recoder is combinational, so ``formal_wdec_recode8`` covers all 256
weights in one step and takes about a second. It states the CSD rules on
their own terms, without the recoder's comparison of 3x with x: the digits
sum back to the signed weight, pair by pair and bit by bit, and no two of
them touch. ``formal_wdec_dense8`` takes the weights from the head of the
element FIFO and computes each lane's digit with the usual right-to-left
non-adjacent form, so it does not reuse the recoder either. The harness
counts the term cycles of each element itself and keeps the weights and
tags of its first cycle. Induction needs that count to match the stage's
own, the lane sums so far, the words in flight and the FIFO credit, and it
closes at k = 2 in about a minute. The walk that picks the live elements
and fetches their words is left to the bound checker.
``formal_wdec_recode8_cover`` reaches -128, 127, 0, a digit in every pair
and a minus digit on an odd bit below a plus digit.
``formal_wdec_dense8_cover`` (depth 16, 25 seconds) reaches -128 through its
four cycles, a term held inside an element, a wide element that fills the
FIFO and a restart in the cycle in which the last pass ends.

The gate stage has no size parameter, because its 64 units and 16 slots
come from the include file, so the harness limits H with an assumption.
``formal_post_gate`` runs tv_post with the narrowest requantizer and H from
1 to 4, where every gate pass is a single job, and at that size it is an
unbounded proof. Induction closes at k = 2 once the harness also asserts
that its bank tags follow the staging entries and the port, that the pass
counter stays one past the last job issued until the pass's marker is done,
and that every job in the wait register and the requantizer carries the
next pass of the open step with the layer's address and buffer. Jobs are at
least three cycles apart, the NX job that ends a step matches the word that
is due and the pending-word flag, and the line combiner stays idle. We run
it at k = 8 for a deeper base case, which takes about 5 seconds.
``formal_post_gate_full`` checks the same properties for H from 1 to 64
with ``abc bmc3``, leaving out the invariants that hold only at one job per
pass. Its 32 cycles hold a reset and the first GRU step to its h' word, and
it takes about 25 seconds. Later steps of the larger layers are checked by
the bound checker only.

``formal_post_gate_cover`` (depth 30, H of 1 to 4) reaches the h' word, a
bank that waits while the word is due, an NX job of four units, an R job of
one unit, two gate jobs in the requantizer at once, both staging entries
full while a job is in flight, and a layer that retires with the next
config already taken. ``formal_post_gate_full_cover`` (depth 30, H of 1 to
64) reaches the h' word, the waiting bank, a whole job ahead of a part job
and the last NX job of five units. The h' word needs 28 cycles. Both covers
are checked only from cycle 27 (26 for the full range), because idle cycles
after reset move every earlier case into that window and the solver is
spared the earlier steps. They take about 100 and 50 seconds.

The bound checkers ``tv_wdec_dense8_sva``, ``tv_wdec_recode8_sva`` (bound
into every lane's recoder) and ``tv_post_gate_sva`` assert the same
properties in ``make test-wdec``, ``make test-colpost`` and the top-level
tests. Planted in copies of the RTL, an odd flag that misses minus digits
fails ``formal_wdec_recode8`` and ``make test-wdec``, three term cycles per
element fail ``formal_wdec_dense8`` and ``make test-wdec``, and an h' word
after every NX job fails ``formal_post_gate_full`` and ``make
test-colpost``. At one job per pass every NX job ends its step, so that
fault passes ``formal_post_gate``. A pass counter that skips a pass, a
pending-word flag that is never set, a gate pipeline one stage short, a
marker that leaves while a gate job waits, a gate job with the wrong
buffer, a line flush on every marker and a staging head that never moves
each fail ``formal_post_gate`` on one of its induction invariants.

Mutants
=======

``make mutants`` checks the tests themselves. Each row of
``dv/mutants/mutants.tsv`` is a one-line RTL fault with the cheapest test
that runs its line, and that test must fail once the fault is planted.
Faults are planted only in copies of the tree, never in the product.

The rows were drawn once by ``dv/mutants/draw.py`` from the RTL lines of
``rtl/ctrl``, ``rtl/fe``, ``rtl/eng`` and ``rtl/common`` that carry logic,
leaving out generated tables, comments, declarations, parameters, port
connections and the ``TV_ASAP7_MACROS`` branches. A line is control logic
when one of its identifiers contains ``state``, ``ptr``, ``count``,
``valid``, ``ready``, ``busy`` or ``done``. GNU ``shuf`` with a fixed random
source orders each class, the first 15 lines of each become rows, and
``shuf`` also picks the fault from those the line allows:

* ``==`` and ``!=`` swapped, ``<`` to ``<=``, ``>`` to ``>=``, ``>=`` to ``>``
* ``+`` and ``-``, ``&`` and ``|``, ``&&`` and ``||`` swapped
* a constant or a constant bit index changed by one
* an ``if`` condition negated
* a registered right-hand side replaced by the register's reset value

Line numbers are those of the commit named in the table header, unless a
header comment gives a row the present line of its moved text (m30 and m53).
A row leaves only when its line is gone or it does not build, and it stays
in the header as a comment. ``draw.py --drop ID --data 1`` (or
``--control 1``) then adds a replacement from the same order.

Rows m32 to m39 were added for streaming convolution, four of each class.
They come from the streaming lines, which the script defines with two
limits. ``--files`` keeps the lines of ``rtl/eng/tv_sched*.v``,
``tv_loop*.v``, ``tv_post*.v`` and ``tv_det*.v``, and ``--since 4368882``
keeps the lines that ``git blame`` dates after the release 1.0 RTL. Blame
ignores whitespace and follows a line moved within a file or into another
file of the same commit, so the release 1.0 lines that moved into
tv_sched_track are not counted as new. The limits only skip lines of the same
``shuf`` order, so a draw without them is unchanged, and the header records
the options of each draw. Each row runs the unit test of its file, because
all four unit testbenches run streaming layers. ``--target GLOB=TARGET``
gives rows drawn from matching files another test, such as a top-level
streaming test, and none of the rows so far needs it.

Rows m42 to m51 come from the zero-skipping lines, five of each class. The
limits keep the lines of ``tv_act``, ``tv_loop`` (with ``tv_loop_mask``),
``tv_wdec``, ``tv_post`` and ``tv_sched`` that changed after release 1.1
(``--since 69b8471``). They also run their unit tests, because each of
those testbenches drives and checks the new ports of its unit. The tv_act
test checks the zero-flag read port cycle by cycle, the tv_loop test checks
every pass mask and bitmap read against its own reference, and the tv_wdec
test checks the drop report of every pass against the C model's count.

Rows m52 to m59 come from the lines of INT8 dense mode and GRU layers, four
of each class. The limits keep the lines of ``tv_wdec``, ``tv_post``,
``tv_loop`` and ``tv_sched`` that changed after release 1.2
(``--since f26b114``). The gate tables ``tv_gate_sigmoid_rom`` and
``tv_gate_tanh_rom`` are generated, so the globs and the script both leave
them out. The draw gave each of the four units at least one row, so no
second draw was needed. Every row runs its unit test, because each of those
testbenches runs INT8 fully connected and GRU passes through its unit.

Each draw is one command, given here with the commit it drew from.

.. list-table:: Draws
   :header-rows: 1

   * - Rows
     - Command
   * - m01 to m30
     - ``python3 dv/mutants/draw.py --commit 7f7ec3c``
   * - m31 (for m28)
     - ``python3 dv/mutants/draw.py --drop m28 --data 1 --commit f4523a1``
   * - m32 to m39
     - ``python3 dv/mutants/draw.py --control 4 --data 4 --files 'rtl/eng/tv_sched*.v' --files 'rtl/eng/tv_loop*.v' --files 'rtl/eng/tv_post*.v' --files 'rtl/eng/tv_det*.v' --since 4368882 --commit 0545fd0``
   * - m40, m41
     - ``python3 dv/mutants/draw.py --control 1 --data 1 --files 'rtl/eng/tv_det*.v' --since 4368882 --commit 4945594``
   * - m42 to m51
     - ``python3 dv/mutants/draw.py --control 5 --data 5 --since 69b8471 --files 'rtl/eng/tv_act*.v' --files 'rtl/eng/tv_loop*.v' --files 'rtl/eng/tv_wdec*.v' --files 'rtl/eng/tv_post*.v' --files 'rtl/eng/tv_sched*.v' --commit 67ebf62``
   * - m52 to m59
     - ``python3 dv/mutants/draw.py --control 4 --data 4 --since f26b114 --files 'rtl/eng/tv_wdec*.v' --files 'rtl/eng/tv_post*.v' --files 'rtl/eng/tv_loop*.v' --files 'rtl/eng/tv_sched*.v' --commit c7545b8``

A survivor whose fault cannot change any output is proved equivalent instead.
Its eqy configuration ``dv/mutants/equiv/<id>.eqy`` compares the planted
module with the unmutated one, and ``run.py`` runs that proof in place of the
row's test. For m36 (the reset value of the pending footprint in
tv_sched_bind) Yosys ``sim`` first writes the state after a held reset as the
initial value of every register in both designs. Only the ports are matched,
so the state of both lies in one partition, and PDR proves every output equal
from reset onwards. The proof takes a few seconds. It fails, as it should,
when the footprint that a header fetch writes or the reset value of ``busy``
is changed instead, and when the designs start from undefined values.

m45 sets the reset value of ``layer_placed`` in tv_wdec_drop to all ones.
The register is read only when the oldest record belongs to an undecoded
dead pass. tv_loop opens every layer with a first pass and tv_wdec pushes
the records in pass order, so a dead pass's record always sits behind the
record of a first pass, which writes ``layer_placed`` when it reports. A
reset clears both units, so the value written at reset is never seen. PDR
on the whole of tv_wdec did not finish within ten minutes, so the proof
covers the drop stage alone. Its wrapper
(``dv/mutants/equiv/tv_wdec_drop_m45_env.v``) holds three rules of tv_wdec
and leaves every other input free: a record is pushed only with room, a
dead pass's record only after a first pass's record has been pushed since
reset, and head steps only while a record is held. With four records the
proof keeps every register in a partition of its own, except
``layer_placed`` and the record flags, head and count that the argument
needs, puts the report and record outputs in one partition and runs ABC's
scorr ahead of PDR. It takes about a minute on one core. It fails, as it should, without either
of the last two rules. Without the third, a report with no record held
turns the record count over, and the stage can then read a dead pass's
record before any first pass has reported.

The first two rules are proved on the whole of tv_wdec by
``dv/mutants/equiv/m45_order.sby``::

    sby -f -d build/m45_order dv/mutants/equiv/m45_order.sby

Its wrapper (``tv_wdec_m45_env.v``) marks the first request after reset or
after an FC request as a first pass, as tv_loop does, and a checker bound
into tv_wdec_drop asserts both rules at every record push. The head fetch's
ready, the free-record flag and the two terms of the restart that watch the
running pass are free inputs there, which leaves only the request and
restart logic in the proof. It passes in about 16 seconds and fails without
the request rule. The third rule depends on the end-of-pass steps held in
the step queue's banks, which PDR cannot follow, so it is not proved on
tv_wdec. ``tv_wdec_drop_sva`` asserts it (``a_record_underflow``) in the
unit and top-level tests. ``run.py`` does not run the order proof, so
``make mutants`` checks only the drop stage part of m45.

m58 sets the reset value of ``p_end_s2`` in tv_sched_gru to all ones. The
register is read only under ``gru_s2``, which reset clears and which is
written in the same cycle as ``p_end_s2``. Its proof is built like that of
m36 and takes a second. It fails, as it should, when the reset value of
``gru_s2`` is changed as well and when the record end that a descriptor
writes is changed instead.

m52 and m56 change reset values in tv_wdec_dense8 and tv_wdec, whose FIFOs
and slot windows are not reset. With only the ports matched, those registers
start from different undefined values in the two designs, and the outputs
that show them differ from the first cycle whatever the fault. These two proofs therefore keep
the name of every register, so each register is a partition of its own, and
leave X-propagation on, so a register that is not reset is compared only
once it has been written. They hide only the mutated register and what the
argument needs in the same partition.

m52 sets the reset value of ``flight2_valid`` in tv_wdec_dense8 to one. The
register takes ``flight1_valid`` one cycle after reset and is read only
together with the slot's ``rvalid``, so the mutant differs only if a word
returns in the first cycle after reset. tv_dma_slots returns a word two
cycles after a grant and clears both stages in reset, so none does. The
wrapper (``dv/mutants/equiv/tv_wdec_dense8_m52_env.v``) models that read
port, with the grants of the sparse fetch as a free input, and the wrapper's
``rvalid`` stage is hidden with ``flight2_valid``. The proof takes about a
minute on two cores. It fails, as it should, when ``rvalid`` is a free input
and when the two words of a wide element are swapped in the FIFO write.

m56 sets the reset value of ``next_w8`` in tv_wdec to one. The register is
read only while ``next_valid`` is set, and every accept that sets
``next_valid`` also writes ``next_w8``. Its proof covers the whole of
tv_wdec, with ``next_w8`` and ``next_valid`` hidden, so every partition that
reads ``next_w8`` also holds ``next_valid``. The restart inputs of the
decode and dense stages keep their names, which cuts the other stages off
from those two registers. The run-length decoder tv_wdec_decode and the
step queue tv_wdec_steps are the same modules in both designs. The
partition of the decoder's input-channel digit register did not finish in
12 minutes with PDR or k-induction, and the queue's banks would add a
partition for every entry. The proof therefore cuts both out. Their inputs
from the rest of tv_wdec become outputs that must match and their outputs
become inputs shared by both designs, which loses nothing for a fault
outside them, because equal inputs from an equal state give equal outputs.
The proof then takes about three and a half minutes on one core. It fails, as it should, when the decoder's ``active`` input
loses its ``!cur_dense`` term.

For each row ``dv/mutants/run.py`` copies ``rtl``, ``dv``, ``sw``, ``syn``,
the Makefile and the known-issues list into ``$(BUILD)/mutants/<id>``,
replaces the old text (it must appear exactly once on its line, or once in
the file if the line has moved), lints ``tv_top`` with Verilator and runs
the row's make target in the copy with its own build folder. The unmutated
targets run first and must pass. ``MUTANT_JOBS`` tests run at a time (four,
or as many as the machine has cores, if fewer), each on its own share of the
cores. The wall-clock limits (1,800 s for a unit test or an eqy proof, 3,600
s for a top-level or front-end test, which builds its own testbench) guard
against a hung run rather than a slow one, because on a loaded machine a
test can take several times its time alone.

.. list-table:: Verdicts
   :header-rows: 1

   * - Verdict
     - Meaning
   * - killed
     - the test failed: a FAIL result, an assertion, a data mismatch or the
       testbench's cycle watchdog
   * - survived
     - the test passed
   * - no build
     - lint or the test build reported an error
   * - timeout
     - the test ran past the wall-clock limit (1,800 s for a unit test)
   * - line gone
     - the old text is no longer in the file
   * - equivalent
     - the row's eqy proof passed
   * - not proved
     - the row's eqy proof failed, was undecided or ran out of time

The target fails on any row that is not killed or proved equivalent, unless
the table waives that survivor with a reason (two rows at most).

The table holds 66 rows. The 30 earlier rows were last run with 29 killed,
and m24 is waived because its two accumulator banks are symmetric, so no
test or checker can tell a start in bank 1 from a start in bank 0. Of the
eight rows drawn from the streaming lines of tv_sched, tv_loop, tv_post and
tv_det, seven were killed by their unit tests and m36 was proved equivalent.
None of them fell in tv_det, so two more were drawn from its streaming lines
alone. m40 is killed, and m41 is waived: it changes the reset value of
``start_warm``, which is written with every decision start before anything
reads it, and eqy could not run the proof of tv_det with its children as
black boxes. Of the ten rows drawn from the zero-skipping lines, nine are
killed by their unit tests, in the last run of ``make mutants`` each by an
assertion of a bound checker (m44 by ``a_report_count`` of the drop stage's
checker), and m45 is proved equivalent. That makes 46 of the first 50 rows killed, two proved equivalent (m36 and m45) and
two waived (m24 and m41). The ten rows take about three minutes with
``MUTANT_JOBS=2`` and a little over two with ``MUTANT_JOBS=4``, counting the
builds of their three unmutated targets.

Of the eight rows drawn from the INT8 dense and GRU lines, five are killed by
their unit tests. m54 and m57 trip assertions of the tv_loop checker, m55 an
assertion of the gate stage's checker, m53 the cycle limit of the tv_loop
testbench and m59 the descriptor checks of the tv_sched testbench. m52 and
m56 and m58 are proved equivalent.

Four rows, m61 to m64, were drawn from the lines of tv_wdec and tv_loop that
the step queue, the queued drop stage and the early stream reports changed.
All four fell in tv_wdec and are killed by its unit test, m61 by the push
order check of the tv_wdec checker, m62 by the step queue's checker and m63
and m64 by the token check of the drop stage's checker.

Four more rows, m65 to m68, were drawn from the lines of tv_loop, its mask
builder and the drop stage that the two layers ahead and the four pass
records changed. All four are killed by their unit tests: m65, a final mask
sent only from the finished state, by the tv_loop testbench, m67, an early
request with every channel marked, by ``a_mask_in_ch`` of the tv_loop
checker, and m66 and m68, a record ring that runs backwards, by ``a_busy``
of the drop stage's checker.
