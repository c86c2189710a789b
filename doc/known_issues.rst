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

- ``timing``: the 384 MHz clock is not signed off. ``make synth`` meets 2604
  ps for setup at both corners before placement (459 ps of slack at the slow
  corner), but no layout has been run. At the fast corner 46 endpoints into
  the first FFT stage's delay-line macro miss hold by 2 ps, which the hold
  repair after clock tree synthesis is expected to fix.
- ``synth_roms``: the Hann window and 512th-root twiddle tables exceed the
  flow's 4,096-bit memory limit when read as ROMs, so ``make synth`` lowers
  processes without ROM inference (``syn/canonicalize.tcl``). Splitting each
  table by its top address bit would remove the workaround.

- ``ci_time``: ``make check`` takes about 15 minutes on 8 cores against an
  aim of 10. Most of it is the Verilator build of the two top-level
  testbenches.

Weaknesses
==========

- ``fft_rotator_margin``: the first FFT stage's rotator residue lies only
  1.5 dB below that stage's rounding (rms over the test frames). The choice
  was made on rms error at the output with windowed signals. Judged by peak
  error against a full-scale stage LSB, neither candidate rotator would pass
  at the present stage widths.
- ``event_overflow_top``: the top-level testbench counts events per decision
  including dropped ones, so a top-level test that overflows the event FIFO
  would report a false mismatch. FIFO overflow is checked in the tv_det unit
  test only.
- ``model_bad_top``: no image that fails the descriptor checks is run at the
  top level. The checks are covered by the tv_sched unit test.
- ``apb_back_to_back_top``: the top-level APB driver leaves one idle cycle
  between transfers. Back-to-back transfers are exercised by the tv_reg unit
  test and the front-end testbench.

Not built
=========

- ``coverage``, ``formal`` and ``mutants``: the line and branch coverage
  target, the SymbiYosys proofs and the table of 30 one-line faults are not
  built yet. Unit tests were checked by hand with planted faults, which are
  not kept in the repository.
- ``pnr``: the place-and-route run at both corners, the gate-level reset test
  in Icarus and the netlist top-level test are not built yet.
