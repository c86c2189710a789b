# Tarvisio-KWS

Tarvisio-KWS is a keyword-spotting block for a hearing-aid SoC, written in
Verilog-2005. It takes two 16 kHz PCM channels over AXI4-Stream, builds 40-band
log-mel features with a 512-point radix-2^3 FFT, and runs up to two sparse INT4
depthwise-separable networks per 16 ms hop on a 64-lane bit-serial column.
Firmware loads model images over AXI4, binds models to slots and channels, sets
per-class thresholds and reads detection events through APB4 registers.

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
  cycle.
- Standard, depthwise and pointwise convolution (kernels up to 5x5, strides 1
  and 2, padding), average and global average pooling, and fully connected
  layers, on a 64-lane column with two 24-bit accumulator banks.
- Requantization with a 32-bit multiplier and shift, ReLU and ReLU6.
- Fixed-point softmax, smoothing over up to 16 hops, hysteresis and refractory
  periods, and a 16-entry event FIFO with a level interrupt.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, and the file list `rtl/tv_top.f` |
| `rtl/include/` | localparam include files |
| `sw/tv_regs.h` | C register header |
| `dv/` | testbenches, bound checkers, C reference model, scripts and test inputs |
| `doc/` | specification (`interface.rst`), design review, test plan, known issues |
| `syn/` | elaboration script, ASAP7 synthesis and timing flow |

## Running

The tools are Verilator 5.052, slang, Yosys 0.69 with `read_slang`, Verible
and Python 3.11 with NumPy. The test command is

```
make check
```

which runs `make lint` (Verilator `-Wall` and slang on `rtl/tv_top.f`),
`make elab` (Yosys elaboration that fails on latches, combinational loops,
undriven and multiply driven nets) and `make test` (every unit and top-level
test, closing with a line of the form `N passed, N failed`).

## Measured results

Every figure below comes from the make target named beside it, run on the
design as it is in this repository. The cycle figures are simulation cycles
of the 384 MHz clock.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Reference model at 50% sparsity, frame-ready to decision | at most 1.15 x terms | 184,646 cycles for 184,328 terms (1.002 x) | `test-top-perf-ref50` |
| Column busy, standard and pointwise layers, 30 / 50 / 80% sparsity | at least 92% | 97.4% to 100% | `test-top-perf-ref30`, `-ref50`, `-ref80` |
| Column busy, depthwise layers, 30 / 50 / 80% sparsity | at least 70% | 98.0% to 99.8% | `test-top-perf-ref30`, `-ref50`, `-ref80` |
| First layer at 80% sparsity, four weight draws | at least 92% | 96.7% to 99.5% | `test-top-perf-l0` |
| Two reference models, frame-ready to last decision | at most 450,000 cycles, PCM never stalled | 369,664 cycles, `tready` high throughout at the minimum spacing | `test-top-two-models` |
| INT8 features within 1 LSB of float64 NumPy | at least 99% | 99.86% over the committed cases, 99.95% over 104,320 values of 64-hop runs | `test-fe-model-accuracy`, `fe-accuracy` |
| Top class against the float network in onnxruntime | at least 97% | 99.0% (190 of 192 decisions) | `test-top-onnx` |
| FFT error against float64 `numpy.fft` | 10 LSB per bin, 1.5 LSB rms per frame | 5.0 LSB, 1.10 LSB rms | `test-fft` |
| Setup slack at 2604 ps after synthesis, slow and fast corner | 0 ps or more | 459 ps and 766 ps | `synth` |

The feature figure of `test-fe-model-accuracy` is measured on the C reference
model, which every front-end test (`test-fe-*`) matches bit for bit on the RTL.
`make fe-accuracy` measures the RTL directly. `make synth` needs the OpenROAD
flow scripts (`FLOW_HOME`) and takes about 50 minutes. No layout has been run,
so the timing figures are before placement. `make check` takes about 15
minutes on 8 cores.

## Known issues

See `doc/known_issues.rst`.
