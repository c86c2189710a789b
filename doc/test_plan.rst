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

* an APB4 driver with random idle cycles between accesses and random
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
writes them.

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
       pushed, against the detection model.
   * - ``reg_thresh_*``
     - Each threshold write to tv_det against the THRESH descriptors pushed,
       in order.
   * - ``col_retire``
     - Counts terms per layer in order and records each layer's first and
       last retire cycle.
   * - ``sched_hop_done``
     - Hop length from the starting acknowledge to the last ``det_done``,
       which ``PERF_HOP_CYCLES`` must show.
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

The reference network uses ReLU after its depthwise layers (ReLU6 with a
limit of 96 in every second block) and no clamp after its pointwise layers.
We keep the pointwise layers linear because with a ReLU there the rounding
error of a random network doubles with every block, and the float comparison
below would measure noise rather than the engine.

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
       refractory case, FIFO overflow, smoothing, image checks, and ten
       images run by both the C model and the NumPy reference word by word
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
     - Reset while a hop runs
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
       ``TREADY`` allows, with loads into the bound and the pending slot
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

The float network has the same layers with the dequantized weights and each
requantization folded into a float scale (``MULT / 2^SHIFT``). It keeps every
layer's clamp at the INT8 range, so it differs from the engine only in
rounding. A tie between INT8 logits counts as agreement for any tied class.
``onnx`` 1.23.2 and ``onnxruntime`` 1.31.1 are pinned, and the check fails if
they cannot be imported.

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

Cover points
============

The tests above are built to reach these points, and the monitors report the
counts in each log.

* A pass that is a lone end-of-pass token, and a first term with ``empty`` of
  at least one.
* A term of weight -8, and a dense term with a two-digit lane.
* An escape that ends exactly at the end of a tile pass.
* Every clamp mode, including a ReLU6 output at ``RELU6_MAX``.
* Four AXI bursts outstanding, an SLVERR beat, a load rejected before any
  read.
* A full descriptor queue, an event popped, an overrun frame.
* Reset with each port busy, and an access in the first cycle after reset.
