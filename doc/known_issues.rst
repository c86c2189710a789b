============
Known issues
============

Each line names a failing test, a missed target, a weakness or a feature not
yet built, with its reason. A test listed here still runs in ``make test`` and
is reported, but its failure does not fail the run.

Failing tests
=============

None.

Missed targets and open figures
===============================

- ``timing``: the 384 MHz clock is not signed off for the block. Layout
  passed for ``tv_reg``, ``tv_loop`` and ``tv_fft_twiddle1`` only, with 20
  ps of hold slack at the slow corner as the tightest figure. ``make synth``
  meets 2604 ps for setup at both corners before layout (459 ps of slack at
  the slow corner), and at the fast corner 46 endpoints into the first FFT
  stage's delay-line macro miss hold by 2 ps, which layout has not yet
  checked.
- ``pnr_dma``: ``make pnr-tv_dma`` stops in the hold repair after clock tree
  synthesis with 1,669 endpoints failing hold by up to 351 ps. The unit SDC
  refers the port delays to an ideal clock, and the long tree to the twelve
  slot macros counts fully against the 130 ps minimum input delay. Every
  unit with macros will meet this until the layout runs get an input delay
  that includes the tree latency, or a tighter macro floorplan.
- ``pnr_runs``: the layout runs of ``tv_pcm``, ``tv_wdec``, ``tv_act``,
  ``tv_col``, ``tv_sched`` and of every split and reduced unit (``tv_det``,
  ``tv_fft`` apart from ``tv_fft_twiddle1``, ``tv_mel``, ``tv_post``) have
  not been made. The top level of ``tv_post`` (about 45,000 cells) has no
  run in the plan until its staging, pooling and packing move into modules
  of their own.
- ``gated_clock_skew``: no layout run holds both the free and the gated
  clock tree. On the flat netlist the gated tree may lag the free one by at
  most 42 ps and lead it by at most 47 ps before hold fails at the fast
  corner (``make pnr-gated-skew``), and that balance is unchecked.

Weaknesses
==========

- ``fft_rotator_margin``: the first FFT stage's rotator residue lies only
  1.5 dB below that stage's rounding (rms over the test frames). The choice
  was made on rms error at the output with windowed signals. Judged by peak
  error against a full-scale stage LSB, neither candidate rotator would pass
  at the present stage widths.
- ``coverage_asap7``: ``make coverage`` does not cover the ASAP7 macro
  wrappers in ``rtl/asap7``, because they are built only with
  ``TV_ASAP7_MACROS`` for synthesis. The gate-level tests (``make gate``)
  run them in the synthesized netlist, outside CI.
- ``dma_proof_bounded``: the tv_dma proof of ``make formal`` is bounded at
  18 cycles, which holds a reset and one complete 9-beat load, clean or
  failed. Induction and abc pdr did not converge within 5 to 7 minutes. The
  rest of a long image and back-to-back loads are checked only by the bound
  checker in simulation.
- ``crc_proof``: no proof shows that the flat CRC-32 update of tv_dma equals
  the serial definition (a SAT run did not finish in 200 s). The CRC is
  checked against the C reference in the tv_dma unit test and against a
  serial CRC in the bound checker.
- ``spec_relu6_max``: the specification gives ``RELU6_MAX`` a range of 0 to
  127, but no layer check rejects 128 to 255. The C model follows the
  requantization rule for those values (codes that read as negative), and
  no test loads one.
- ``spec_stream_overrun``: a weight stream that does not decode within
  ``W_BYTES``, or places a weight past the last filter, breaks no layer
  check, so the scheduler runs the model. The C model rejects such an image
  as a bad model, and what the block does with it is not specified. The
  packer never writes such a stream.
- ``model_bad_header_top``: every image of ``test-top-model-bad`` breaks a
  layer rule. No image with a bad header runs at the top level, where only
  the tv_sched unit test checks the header rules.

Not built
=========

- ``gate_hop``: no hop runs on the synthesized netlist. The top-level
  testbench reads internal signals that the flat netlist does not keep, so
  ``make gate-top`` covers registers, descriptors and model loads through the
  ports only.
