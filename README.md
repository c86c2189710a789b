# Tarvisio-KWS

Tarvisio-KWS is a keyword-spotting block for a hearing-aid SoC, written in
Verilog-2005. It takes two 16 kHz PCM channels over AXI4-Stream, builds 40-band
log-mel features with a 512-point radix-2^3 FFT, and runs up to two sparse INT4
depthwise-separable networks per 16 ms hop on a 64-lane bit-serial column.
Firmware loads model images over AXI4, binds models to slots and channels, sets
per-class thresholds and reads detection events through APB4 registers.

This is release 1.2, which adds activation zero-skipping to the streaming
models of release 1.1. A streaming model computes only the newest time step
of every layer in each hop and keeps the steps its kernels still need in
history rings that survive between hops. Zero-skipping drops every weight whose
input is zero across the whole tile before it becomes column work, with
results bit-identical to skipping off. Convolutions and fully connected
layers skip in full-recompute and in streaming models, and the weight
decoder makes up to two steps per cycle so that it keeps ahead of the column
when many weights are dropped. It queues up to 1,024 decoded steps and
reports each layer's stream check as soon as it has decoded the layer's first
pass, and tv_loop holds two layers ahead of the column, so the decoder can
work through the next two layers while the column still works on the
current one. Every figure measured stands beside its
target and the make target that measured it under measured results, and
every miss is in the known-issues list (`doc/known_issues.rst`).

INT8 dense mode and GRU layers come on top of release 1.2. A fully
connected layer may hold INT8 weights, in full-recompute and streaming
models, and a streaming model may carry a GRU layer (the ONNX GRU with
`linear_before_reset` = 1) whose state lives in its output ring. Every INT8
weight is sent as four CSD term cycles, and tv_post applies the gates'
sigmoid and tanh from generated tables. These run in simulation against the
C model, the packer's NumPy model, onnxruntime and float64, and meet their
cycle targets there. Their mutant rows are killed or proved equivalent, the
CSD recode and the gate stage's pass order have proofs, and the netlist of
the RTL before the shorter streaming hand-over passes every gate-level
test, a hop of the reference GRU network among them. Of the layout runs
that the feature changed, `tv_sched_desc`, `tv_post_param`, `tv_loop`,
`tv_loop_gated`, `tv_wdec_decode`, `tv_wdec_dense8` and the glues of
tv_post and tv_wdec pass on the present RTL, and five have not yet been
made on it (`gru_layout`), so release 1.3 is not stated yet.

Streaming and zero-skipping run in simulation and meet their cycle targets
there, except for the two column-busy figures of zero-skipping and one of
the eight draws of the dead-channel streaming network at 50% whose
depthwise blocks are partly dense and partly sparse, listed as missed under
measured results. `make synth` meets setup at 2604 ps at both
corners (452 ps at the slow corner). tv_act and the requantizer of tv_post
are laid out only at reduced size, so 384 MHz is not signed off for the
block as a whole.

```
             AXI4-Stream PCM                 APB4                  AXI4 read
                   |                          |                        |
              +---------+               +----------+             +-----------+
              | tv_pcm  |               |  tv_reg  |-- load ---->|  tv_dma   |
              | ring,   |               | queue,   |             | CRC-32,   |
              | window  |               | irq      |             | 3 slots   |
              +---------+               +----------+             +-----------+
                   |                      |     ^  events              | weights,
              +---------+         binds   |     |                      | params,
              | tv_fft  |                 v     |                      | descriptors
              | 3 x R8  |           +----------+  +--------+           |
              | SDF     |           | tv_sched |->| tv_det |<-- logits-+---+
              +---------+           +----------+  +--------+               |
                   |                 | copy  | layer configs               |
              +---------+            |       v      (gated engine clock)   |
              | tv_mel  |--rings---->|  +---------+   +---------+   +---------+
              | log-mel |            |  | tv_loop |<--| tv_wdec |   | tv_post |
              +---------+            |  +---------+   +---------+   +---------+
                                     v       | reads                   ^   |
                                  +-------------+    +---------+       |   |
                                  |   tv_act    |--->| tv_col  |-------+   |
                                  | 2 x 48 KB   |<---+---------+  writes   |
                                  +-------------+<-------------------------+
```

## Features

- Two-channel AXI4-Stream ingress with pre-emphasis, a 1024-entry sample ring
  and per-channel block exponents.
- 512-point radix-2^3 single-path delay-feedback FFT in three radix-8 stages,
  with the pi/8 rotation done as multiplication by the Gaussian integer
  169 + 70j, and a two-channel split.
- 40 programmable triangular mel bands, fixed-point log2, running-mean
  normalization and INT8 feature rings of 64 frames per channel.
- Three 32 KB weight slots loaded by a 64-bit AXI4 manager with four bursts in
  flight and a CRC-32 check. Loads never disturb running models.
- Run-length-encoded sparse INT4 weights recoded into canonical-signed-digit
  terms, one term per cycle, with zero runs and pruned filters at no column
  cycle. The decoder takes up to two run-length steps per cycle.
- Weight streams checked as they are decoded. A stream that runs out of
  bytes or places a weight past its last filter stops its model after that
  layer with an error code of its own, and the other model runs on.
- Standard, depthwise and pointwise convolution (kernels up to 5x5, strides 1
  and 2, padding), average and global average pooling, and fully connected
  layers, on a 64-lane column with two 24-bit accumulator banks.
- Requantization with a 32-bit multiplier and shift, ReLU and ReLU6.
- Fixed-point softmax, smoothing over up to 16 hops, hysteresis and refractory
  periods, and a 16-entry event FIFO with a level interrupt.
- Streaming models beside full-recompute ones. Causal convolutions whose
  history lives in per-layer rings in the activation buffers, stride 2 in time
  as decimation, global pooling per step and time pooling over up to 64
  steps, warm-up hops without decisions, and per-image footprints that let a
  streaming model share the buffers with a second streaming or a small full
  model. A bind that would not fit is refused and the running models go on.
- Activation zero-skipping. tv_act keeps a zero flag per activation word,
  and every ring slot that a streaming convolution reads carries a bitmap
  word with a zero bit per channel. tv_loop builds the dead-input mask of
  each tile pass one pass ahead in full mode, from the bitmaps of the live
  taps in streaming mode and from the input bytes for a fully connected
  layer. tv_wdec drops the weights of dead inputs before the weight FIFO, so
  they cost no column cycle, and does not decode a later pass whose inputs
  are all dead. Its step queue lets it decode a pass whose mask is still
  owed, and its drop stage then takes two queued steps per cycle while the
  first one's weights are all dropped. tv_post writes a channel's later bias-only outputs from a
  stored byte in one cycle. `CTRL.ZERO_SKIP` (on after reset) turns skipping
  off, and `PERF_DROPPED` gives the weights dropped in the last hop.
- INT8 dense weights (`W8`) for fully connected layers, one or two slot
  words per input element, each weight recoded into its CSD digits by bit
  pairs and sent as four term cycles, with dead input elements skipped.
- GRU layers in streaming models, with up to 256 inputs and 64 hidden
  units. The state is the previous slot of the layer's output ring, so it
  survives between hops and a stream restart starts it from zero. tv_post
  requantizes each gate with its own record into 12-bit gate values, and a
  gate stage of four units per cycle applies 512-entry sigmoid and tanh
  tables. A fully connected layer that is not a model's last now runs only
  in hops in which its input received a new step.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, and the file list `rtl/tv_top.f` |
| `rtl/include/` | localparam include files |
| `sw/tv_regs.h` | C register header |
| `dv/` | testbenches, bound checkers, C reference model, scripts and test inputs |
| `doc/` | specification (`interface.rst`), design review, test plan, known issues |
| `syn/` | elaboration script, ASAP7 synthesis, timing and layout flow |

## Running

The tools are Verilator 5.052, slang, Yosys 0.69 with `read_slang`,
SymbiYosys, Verible, Icarus Verilog 13 and Python 3.11 with NumPy. The test
command is

```
make check
```

which runs the targets below in this order, except that `make formal` runs
beside `make test` and its report is printed after coverage:

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `rtl/tv_top.f` and on the synthesis list `rtl/tv_top_syn.f` (with port stubs of the PDK macros), then a Verible format check of every RTL file |
| `make elab` | Yosys elaboration that fails on latches, combinational loops, undriven and multiply driven nets |
| `make test` | every unit and top-level test, closing with a line of the form `N passed, N failed` |
| `make coverage` | line and branch coverage of `rtl/` merged from the runs of `make test` (the suite is not run twice), per unit and for the design, and the test plan's cover points |
| `make formal` | the SymbiYosys proofs in `dv/formal` |
| `make mutants` | the 58 one-line faults of `dv/mutants/mutants.tsv`, each planted in a copy of the tree and run against its own test or, for a row proved equivalent, its eqy proof |

Synthesis, layout and the gate-level tests run outside CI. `make synth`
synthesizes and times the whole block, `make pnr` lays it out unit by unit and
checks each run's reports, and `make gate` runs the reset test from X, a
register and load test, one hop of both full-recompute models, one hop of two
networks with dead channels, one hop of the reference streaming network
with and without its warm-up, and three hops of the reference GRU network
from its bind to its first decision on the synthesized netlist in Icarus,
checked through the ports against the C models, with zero-skipping on and the
dropped-weight counter compared. The hops start from a seeded random state
with `rst_n` low from time zero, once for each of `GATE_SEEDS` (1 and 2 by
default), the hop with dead channels once for each of `GATE_ZERO_SEEDS` (1),
the streaming hops once for each of `GATE_STREAM_SEEDS` (1) and the GRU hops
once for each of `GATE_GRU_SEEDS` (1). They need the OpenROAD flow scripts
(`FLOW_HOME`). `make synth` takes 25 to 80 minutes on one core, and each
seed of `make gate-hop` 36 to 85 minutes (`make -j2 gate-hop` runs both side
by side).

At 799,000 cells after synthesis the block is far past what one layout run
can take on a 24 GB machine, so `make pnr` lays it out unit by unit with the
flow configuration of synthesis (`syn/config.mk`, with the unit as its top)
and the synthesis SDC. A unit of up to about 40,000 cells runs whole, and a
larger one is split into its submodules. The cell counts below come from a
hierarchical synthesis of earlier RTL, except for the parts of tv_post, of
tv_wdec and of the mel table walk and the glue, which come from their own
runs.

| Form | Units |
| --- | --- |
| whole | tv_reg (9,142), tv_dma (10,362), tv_loop (10,934 in the hierarchical synthesis of earlier RTL; 27,943 in its own run), tv_pcm (11,959), tv_col (37,472; 40,627 in its own run) |
| split | tv_det (43,744) into softmax, smoothing and event FIFO; tv_fft (72,559) into its three stages, two twiddle multipliers and the split; tv_mel (101,892) into power, bands, rings and the table walk's band accumulators (19,004) and weight products (4,574) of one channel; tv_post into its requantizer, parameter reader (8,585), GRU gate stage (26,776) and word assembly with its write combiner (33,246 in its own run); tv_sched (40,942) into its feature copy (38,200 in its own run) and descriptor unit (3,274); tv_wdec (27,226 before INT8 dense mode) into its run-length decoder with its digit stages (22,508 in its own run), its step queue (5,428 in its own run and eight RAM macros) and its INT8 dense walk (19,533) |
| reduced | the requantizer of tv_post at 4 of its 32 lanes (`tv_post_requant4`, `LANES=4`, 30,408 cells against 231,331 at 32 lanes); tv_act at 128 of its 768 words per buffer (`tv_act128`, `WORDS=128`, 39,102 cells and eight `fakeram7_64x256` in its own synthesis of the present RTL, against 34,026 cells and sixteen `fakeram7_256x256` at the full size in the hierarchical synthesis of earlier RTL) |
| glue | what each split unit holds beside its children, synthesized with the children as black boxes: tv_det (7,041 cells), tv_fft (273), tv_mel (264), the mel table walk (1,460 and its two table macros), tv_post (40,175 in its own run, with its staging entries, lane-sum tree and job selection inside, and without the connections that it would only buffer from one port to another), tv_sched (17,573 in its own run, with its bind, stream-state and hop-tracking units inside) and tv_wdec (39,676 in its own run, with its fetch window, drop stage with its four pass records, weight FIFO, digit recoder and INT4 dense path); tv_top has none |
| harness | `tv_loop_gated`, tv_loop behind the clock gate with free-clock flops on the tv_sched side, the only run that holds both clock trees |

`make pnr` holds 37 runs. The last column says on which RTL each was made:
the present RTL, earlier RTL of a unit that has not changed since, or RTL
that has changed since. Every run made has passed layout at both corners.
`tv_post_gate`, the run of the GRU gate stage, has not been made, and four
runs stand on the RTL before INT8 dense mode and GRU layers (`gru_layout` in
the known-issues list).

Each run is `make pnr-<run>`. Slack is in ps after routing, at the slow
(`wc`) and the fast (`bc`) corner; `doc/timing.rst` gives cells, macros and
parameters.

| Run | Form | Setup slow | Hold slow | Setup fast | Hold fast | DRC | Unrouted | Peak (GB) | RTL of the run |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `tv_reg` | whole | 247 | 83 | 658 | 35 | 0 | 0 | 3.4 | present |
| `tv_dma` | whole | 648 | 85 | 867 | 30 | 0 | 0 | 15.9 | earlier, unchanged since |
| `tv_pcm` | whole | 284 | 60 | 949 | 18 | 0 | 0 | 4.7 | earlier, unchanged since |
| `tv_fft_stage1` | split | 624 | 84 | 1208 | 14 | 0 | 0 | 6.4 | earlier, unchanged since |
| `tv_fft_twiddle1` | split | 291 | 100 | 1077 | 40 | 0 | 0 | 3.8 | earlier, unchanged since |
| `tv_fft_stage2` | split | 835 | 92 | 1308 | 28 | 0 | 0 | 6.4 | earlier, unchanged since |
| `tv_fft_twiddle2` | split | 267 | 103 | 1063 | 35 | 0 | 0 | 3.6 | earlier, unchanged since |
| `tv_fft_stage3` | split | 845 | 102 | 1356 | 37 | 0 | 0 | 2.5 | earlier, unchanged since |
| `tv_fft_split` | split | 788 | 82 | 1250 | 24 | 0 | 0 | 3.7 | earlier, unchanged since |
| `tv_fft_glue` | glue | 876 | 102 | 964 | 39 | 0 | 0 | 1.4 | earlier, unchanged since |
| `tv_mel_power` | split | 1002 | 53 | 1434 | 24 | 0 | 0 | 8.5 | earlier, unchanged since |
| `tv_mel_band` | split | 300 | 58 | 1090 | 27 | 0 | 0 | 6.8 | earlier, unchanged since |
| `tv_mel_ring` | split | 414 | 67 | 709 | 7 | 0 | 0 | 11.5 | earlier, unchanged since |
| `tv_mel_acc` | split | 214 | 83 | 595 | 38 | 0 | 0 | 7.1 | earlier, unchanged since |
| `tv_mel_weigh` | split | 387 | 64 | 1132 | 31 | 0 | 0 | 1.9 | earlier, unchanged since |
| `tv_mel_walk_glue` | glue | 536 | 64 | 804 | 30 | 0 | 0 | 2.9 | earlier, unchanged since |
| `tv_mel_glue` | glue | 767 | 81 | 914 | 34 | 0 | 0 | 2.8 | earlier, unchanged since |
| `tv_sched` | whole | not passed (`pnr_sched_whole`) | | | | | | |  |
| `tv_sched_copy` | split | 482 | 82 | 882 | 35 | 0 | 0 | 15.1 | present |
| `tv_sched_desc` | split | 835 | 80 | 1350 | 35 | 0 | 0 | 3.4 | present |
| `tv_sched_glue` | glue | 290 | 82 | 727 | 28 | 0 | 0 | 17.1 | before INT8 and GRU, changed since |
| `tv_loop` | whole | 311 | 63 | 628 | 30 | 0 | 0 | 10.8 | present |
| `tv_loop_gated` | harness | 432 | 59 | 928 | 25 | 0 | 0 | 10.1 | present |
| `tv_wdec_decode` | split | 28 | 62 | 560 | 28 | 0 | 0 | 9.6 | present |
| `tv_wdec_dense8` | split | 574 | 54 | 971 | 22 | 0 | 0 | 6.6 | present |
| `tv_wdec_steps` | split | 557 | 105 | 810 | 30 | 0 | 0 | 5.9 | present |
| `tv_wdec_glue` | glue | 70 | 62 | 540 | 29 | 0 | 0 | 17.9 | present |
| `tv_act` | whole | not passed (`pnr_act`) | | | | | | |  |
| `tv_act128` | reduced | 382 | 67 | 787 | 14 | 0 | 0 | 22.9 | before INT8 and GRU, changed since |
| `tv_col` | whole | 387 | 102 | 860 | 48 | 0 | 0 | 11.0 | before INT8 and GRU, changed since |
| `tv_post_requant4` | reduced | 369 | 58 | 1118 | 28 | 0 | 0 | 9.8 | before INT8 and GRU, changed since |
| `tv_post_param` | split | 228 | 82 | 654 | 38 | 0 | 0 | 4.0 | present |
| `tv_post_gate` | split | not made | | | | | | | |
| `tv_post_pack` | split | 459 | 82 | 1107 | 36 | 0 | 0 | 12.0 | present |
| `tv_post_glue` | glue | 45 | 93 | 517 | 40 | 0 | 0 | 15.0 | present |
| `tv_det_softmax` | split | 950 | 58 | 1574 | 25 | 0 | 0 | 3.4 | earlier, unchanged since |
| `tv_det_smooth` | split | 347 | 57 | 1286 | 24 | 0 | 0 | 7.9 | earlier, unchanged since |
| `tv_det_fifo` | split | 942 | 103 | 1392 | 36 | 0 | 0 | 1.9 | earlier, unchanged since |
| `tv_det_glue` | glue | 459 | 61 | 955 | 28 | 0 | 0 | 6.7 | earlier, unchanged since |

`make pnr-tv_act` (full size) and `make pnr-tv_sched` (whole unit) do not pass,
and neither is part of `make pnr`, which lays out tv_sched as its two
parts and its glue. `doc/timing.rst` has the figures of every run, and the
known-issues list gives the reason for each miss.

## Measured results

Every figure below comes from the make target named beside it. The
simulation, synthesis, formal and mutant figures were measured on the design
as it is in this repository, and the layout and gate-level figures on the
RTL that each row or the paragraph below the table names. The cycle figures
are simulation cycles of the 384 MHz clock.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Reference model at 50% sparsity, frame-ready to decision | at most 1.15 x terms | 143,884 cycles for 143,533 terms with skipping on (1.002 x), 184,645 cycles for 184,328 terms with it off (1.002 x) | `test-top-perf-ref50`, `test-top-perf-ref50-off` |
| Column busy, standard and pointwise layers, 30 / 50 / 80% sparsity, on the terms the column retires | at least 92% | 98.8% to 100% with skipping on, 98.8% to 100% with it off | `test-top-perf-ref30`, `-ref50`, `-ref80`, and each with `-off` |
| Column busy, depthwise layers, 30 / 50 / 80% sparsity, on the terms the column retires | at least 70% | 93.6% to 99.8% with skipping on, 99.1% to 99.8% with it off | `test-top-perf-ref30`, `-ref50`, `-ref80`, and each with `-off` |
| First layer at 80% sparsity, four weight draws | at least 92% | 98.7% to 99.5% | `test-top-perf-l0` |
| Two reference models, frame-ready to last decision | at most 450,000 cycles, PCM never stalled | 281,374 cycles with skipping on, `tready` high throughout at the minimum spacing | `test-top-two-models` |
| INT8 features within 1 LSB of float64 NumPy | at least 99% | 99.86% over the committed cases, 99.95% over 104,320 values of 64-hop runs | `test-fe-model-accuracy`, `fe-accuracy` |
| Top class against the float network in onnxruntime | at least 97% | 99.0% (190 of 192 decisions) | `test-top-onnx` |
| Reference streaming network at 50% sparsity, frame-ready to decision in a hop that runs every layer | at most 1.15 x terms (about 21,100 cycles) | 14,875 cycles for 14,440 terms with skipping on (1.030 x), 18,992 cycles for 18,615 terms with it off (1.020 x) | `test-top-stream-perf-ref50`, `test-top-stream-perf-ref50-off` |
| The same, in a hop that runs only the copy and the FC layer | at most 2,000 cycles | 440 cycles with skipping on, 433 with it off | `test-top-stream-perf-ref50`, `test-top-stream-perf-ref50-off` |
| Column busy, streaming standard and pointwise layers, 30 / 50 / 80% sparsity | at least 92% | 100% with skipping on | `test-top-stream-ref30`, `-ref50`, `-ref80` |
| Column busy, streaming depthwise layers, 30 / 50 / 80% sparsity | at least 70% | 95.8% to 100% with skipping on | `test-top-stream-ref30`, `-ref50`, `-ref80` |
| Two reference streaming networks, frame-ready to last decision | at most 450,000 cycles, PCM never stalled | 27,470 cycles, `tready` high throughout at the minimum spacing | `test-top-stream-two-perf` |
| Top class against the causal float network over the whole stream, after warm-up | at least 97% | 100% (100 of 100 decisions) | `test-top-onnx-stream` |
| Words of the reference streaming network in each buffer, bitmap words included | 144 and 336 | 144 and 336 (`WARMUP` 84) | `test-top-model` |
| GRU layer of the reference GRU network at 50% sparsity, first term to h' write | at most 1.10 x 4 x elements + 100 cycles (1,790) | 1,361 cycles | `test-top-gru-perf-ref50` |
| Column busy in that GRU layer | at least 92% | 95.6% | `test-top-gru-perf-ref50` |
| Reference GRU network at 50% sparsity, frame-ready to decision in a hop that runs every layer | at most 3,200 cycles | 2,305 cycles | `test-top-gru-perf-ref50` |
| INT8 fully connected layer, first term to write | at most 4 x elements x groups + 60 cycles | 274 cycles against 316 for 64 to 12 outputs, 50 against 92 for 8 to 12, 219 against 252 for 16 to 192 outputs (a full last group) | `test-top-fc8-full`, `test-top-fc8-perf-stream`, `test-colpost` |
| One GRU step of the C model against float64 on the same INT8 inputs and dequantized weights | at least 99% of h' within 2 LSB | 100% (98.2% within 1 LSB) | `test-top-gru-step` |
| Top class against onnxruntime (float network with the ONNX GRU), reference GRU network and the G2 network, after warm-up | at least 97% over at least 200 hops | 100% (204 of 204) and 100% (204 of 204) | `test-top-gru-ref`, `test-top-gru-g2` |
| Reference full model beside the reference GRU network, and two reference GRU networks, frame-ready to last decision | at most 450,000 cycles, PCM never stalled | 158,954 and 4,571 cycles at most, `tready` high throughout | `test-top-gru-beside-full`, `test-top-gru-two` |
| GRU networks: layer outputs, logits and events with skipping on and off | identical | identical, `PERF_DROPPED` equal to the C model in every hop | `test-top-zero-onoff-gru-ref`, `-gru-g2` |
| GRU layer with x mostly zero right after a restart | within its budget on live terms | 131 cycles for 65 live terms against 172 | `test-top-gru-sparse-x` |
| Zero-skipping: layer outputs, logits and events with skipping on and off | identical | identical on the reference network, the reference streaming network and two random networks with dead channels, and on a stream error whose later passes are wholly dead | `test-top-zero-onoff`, `test-top-zero-stream-bad-bands` |
| Zero-skipping: `PERF_DROPPED` after every hop | equal to the C model | equal in every top-level test, which all run with skipping on unless they test it off, streaming images with and without bitmap words and two streaming models with dead channels side by side included | `test` |
| Zero-skipping cost where nothing is dropped, hop that runs a convolution | at most 2% over skipping off | at most +0.02% in full mode (184,679 against 184,645 cycles) and +0.28% in streaming mode (19,010 against 18,957), networks whose hidden biases keep every output above zero | `test-top-zero-cost` |
| Zero-skipping cost where nothing is dropped, hop of copy and FC only | at most 16 cycles over skipping off | at most +7 cycles (441 against 434) | `test-top-zero-cost` |
| Reference network with 25% / 50% of hidden channels dead, frame-ready to decision | at most 1.15 x max(live terms, decode cycles) | 1.003 x (120,418 cycles) and 1.004 x (87,666 cycles) | `test-top-zero-perf-ref25`, `-ref50` |
| Reference streaming network with 25% / 50% of hidden channels dead, frame-ready to decision | at most 1.15 x max(live terms, decode cycles) | 1.036 x (12,865 cycles) and 1.049 x (9,582 cycles), with dead channels in layer 0 and the depthwise layers only | `test-top-zero-stream-perf-ref25`, `-ref50` |
| The same at 50% with 32 outputs of every convolution layer, pointwise layers included, held at 0 by `MULT` = 0, six draws, stream hops 20, 22 and 24 | at most 1.15 x max(live terms, decode cycles) | 1.076 x to 1.116 x, worst 6,775 cycles for max(5,662 live terms, 6,070 decode cycles) against 6,980 | `test-top-zero-stream-dead50-61` to `-66` |
| The same with exactly half of every hidden layer dead, each depthwise layer's dead set that of its input, six draws of weights, dead channels and one density of the live depthwise outputs, stream hops 20, 22 and 24 | at most 1.15 x max(live terms, decode cycles) | 1.050 x to 1.101 x, worst 6,690 cycles for max(3,340 live terms, 6,079 decode cycles) against 6,990 | `test-top-zero-stream-exact50-71` to `-76` |
| The same with each depthwise block dense or sparse, drawn per network, eight draws, stream hops 20, 22 and 24 | at most 1.15 x max(live terms, decode cycles) | 1.058 x to 1.140 x in the seven draws that meet it, missed in draw 85 (a known issue): 1.191 x, 7,241 cycles for max(6,058 live terms, 6,078 decode cycles) against 6,990 | `test-top-zero-stream-mixed50-81` to `-88` |
| Column busy on live terms, standard and pointwise layers, 25% dead | at least 92% | 99.8% to 99.9% in the reference network, 100% in the reference streaming network | `test-top-zero-perf-ref25`, `test-top-zero-stream-perf-ref25` |
| First layer on features with silent bands, wholly dead tiles between live ones, column busy | at least 92% | missed: 89.6% at 50% sparsity, 77.0% at 80% | `test-top-zero-bands-ref50`, `-ref80` |
| Depthwise layers with half their channels dead at 80% sparsity, column busy on live terms | at least 70% | missed in layer 1 at 66.1%, the other four at 77.4% to 89.4% | `test-top-zero-dw-half` |
| tv_wdec alone after synthesis, setup slack at 2604 ps, slow and fast corner | 0 ps or more | 533 ps and 1207 ps (78,507 cells and eight RAM macros) | `pnr-synth-tv_wdec`, `pnr-synth-timing-tv_wdec` |
| tv_post alone after synthesis, setup slack at 2604 ps, slow and fast corner | 0 ps or more | 639 ps and 1576 ps (332,427 cells), on the RTL before an FC group stopped at its last output (`doc/timing.rst`) | `pnr-synth-tv_post`, `pnr-synth-timing-tv_post` |
| FFT error against float64 `numpy.fft` | 10 LSB per bin, 1.5 LSB rms per frame | 5.0 LSB, 1.10 LSB rms | `test-fft` |
| Setup slack at 2604 ps after synthesis, slow and fast corner | 0 ps or more | 452 ps and 771 ps (799,692 cells; 46 endpoints into one FFT delay-line macro miss hold by 2 ps at the fast corner before layout; the layout run of that stage repairs them) | `synth` |
| Layout at 2604 ps, slow and fast corner: setup and hold slack, router DRC, unrouted nets | no negative slack, no violation, none unrouted | every run made is clean: worst setup 28 ps (tv_wdec_decode, slow corner) and 45 ps (tv_post_glue, slow corner), both on paths from input to output through both port budgets, worst hold 7 ps (tv_mel_ring, fast corner). On the present RTL, `tv_loop`, `tv_loop_gated`, `tv_wdec_decode`, `tv_wdec_dense8`, `tv_wdec_steps`, `tv_wdec_glue`, `tv_sched_desc`, `tv_post_param`, `tv_post_pack` and `tv_post_glue` were laid out, and `tv_reg`, `tv_sched_copy` and the units that have not changed since earlier releases stand on their earlier runs. Not made on the present RTL: `tv_post_gate` (no layout yet), `tv_post_requant4`, `tv_col`, `tv_sched_glue` and `tv_act128` (`gru_layout`). Not passed, and outside `make pnr`: tv_act at full size, tv_sched whole | `pnr-tv_reg`, `pnr-tv_dma`, `pnr-tv_loop`, `pnr-tv_pcm`, `pnr-tv_act128`, `pnr-tv_col`, `pnr-tv_post_requant4`, `pnr-tv_post_param`, `pnr-tv_post_gate`, `pnr-tv_post_pack`, `pnr-tv_post_glue`, `pnr-tv_det_softmax`, `pnr-tv_det_smooth`, `pnr-tv_det_fifo`, `pnr-tv_det_glue`, `pnr-tv_fft_stage1`, `pnr-tv_fft_twiddle1`, `pnr-tv_fft_stage2`, `pnr-tv_fft_twiddle2`, `pnr-tv_fft_stage3`, `pnr-tv_fft_split`, `pnr-tv_fft_glue`, `pnr-tv_mel_power`, `pnr-tv_mel_band`, `pnr-tv_mel_ring`, `pnr-tv_mel_acc`, `pnr-tv_mel_weigh`, `pnr-tv_mel_walk_glue`, `pnr-tv_mel_glue`, `pnr-tv_sched_copy`, `pnr-tv_sched_desc`, `pnr-tv_sched_glue`, `pnr-tv_loop_gated`, `pnr-tv_wdec_decode`, `pnr-tv_wdec_dense8`, `pnr-tv_wdec_steps`, `pnr-tv_wdec_glue` |
| Free and gated clock trees after layout (harness run) | no negative slack | hold 25 ps from free to gated flops and 33 ps back at the fast corner | `pnr-tv_loop_gated`, `pnr-gated-run` |
| Synthesized netlist from X: control outputs known after reset | all known | all known, and low in reset where required | `gate-reset` |
| Synthesized netlist: registers, descriptors, a clean and a corrupted model load | pass | pass | `gate-top` |
| Synthesized netlist: one hop of both models from a seeded random start with skipping on, events, registers and dropped weights against the C models | pass | pass with seeds 1 and 2 (15,090 cycles each, 42 weights dropped) | `gate-hop` |
| Synthesized netlist: one hop of two networks with dead channels with skipping on, events, registers and dropped weights against the C models | pass | pass with seed 1 (11,448 cycles, 1,880 weights dropped) | `gate-hop-zero` |
| Synthesized netlist: one hop of the reference streaming network, registers, term count and dropped weights against the C models | pass | pass with seed 1 (20,996 cycles, 3,700 weights dropped) | `gate-hop-stream` |
| Synthesized netlist: the same network with a `WARMUP` of 0, whose hop decides, with the twelve events of every class | pass | pass with seed 1 (21,102 cycles) | `gate-hop-stream-decide` |
| Synthesized netlist: the reference GRU network from its bind over three hops to its first decision, whose GRU step reads the state word the first step wrote, every hop's registers, term count and dropped weights and the twelve events against the C models | pass | pass with seed 1 (17,106 cycles, 3,528 terms and 333 weights dropped over the three hops) | `gate-hop-gru` |
| Line and branch coverage of `rtl/` | at least 90% each | 99.8% of lines (6,787 of 6,799), 99.8% of branches (4,016 of 4,025), every unit at least 98.4% | `coverage` |
| Cover points of the test plan | each reached | all 43 reached, the GRU and INT8 points from the C model's counts | `coverage` |
| SymbiYosys proofs | all pass | 23 of 23 (thirteen proofs, ten covers), the tv_dma proof bounded at depth 18 and the gate stage at full size at depth 32, the drop-stage and zero-flag proofs by induction at depth 6, and the gate stage by induction for layers of up to four units | `formal` |
| One-line RTL faults caught by their own test | all, at most two waived | 59 of 66 killed, m36, m45, m52, m56 and m58 proved equivalent, m24 and m41 waived | `mutants` |
| `.ci/run` on 8 cores | at most 30 minutes | not measured on the present tree; 45.1 minutes on 6 cores (`taskset -c 0-5`, `make check` 2,704 s, 202 tests, 4 of them failing as listed known issues), with `make synth` on the other two cores (`ci_time`) | `check` |
| `.ci/run` on 2 cores (`taskset -c 6,7`) | well within 120 minutes | missed: 178 minutes (`make check` 10,678 s, of which lint, elaboration and the tests took 140 minutes), with layout runs and `make synth` on the other six cores, on the tree before the testbench builds came ahead of the tests and the mutant limits were raised; that run failed on a mutant time-out that those limits now avoid (`ci_time`) | `check` |

The feature figure of `test-fe-model-accuracy` is measured on the C reference
model, which every front-end test (`test-fe-*`) matches bit for bit on the RTL.
`make fe-accuracy` measures the RTL directly. The synthesis figures come
from the present RTL. The gate-level figures come from the netlist of the
RTL before the shorter streaming hand-over and the one-cycle GAPOOL channel,
which changed tv_post, tv_loop and tv_wdec, and the present netlist has not
been simulated (`handover_layout`). The layout runs marked as made on the
present RTL were made on it, those of units that have not changed since on
earlier RTL, and the runs of `gru_layout` on the RTL before INT8 dense mode
and GRU layers. tv_act and the requantizer of tv_post are laid out at
reduced size, so the block as a whole is not signed off at 384 MHz.

## Known issues

See `doc/known_issues.rst`.
