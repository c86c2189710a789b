Detection (tv_det)
==================

tv_det turns the logits of each model into keyword events. For every decision
it computes a fixed-point softmax, averages each class over the last N hops,
and runs a hysteresis and refractory state machine per class. An event is
pushed into a 16-entry FIFO when a class turns on. tv_det runs on ``clk`` and
never stalls tv_post.

The arithmetic below is exact. The C reference model implements it with the
same integer widths, and the tables are produced by
``dv/scripts/gen_det_tables.py``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``sched_det_start``
     - in
     - 1
     - Pulse. A decision is wanted for ``sched_det_model`` with
       ``sched_det_nclass`` classes (1 to 16) at hop ``sched_det_hop``.
   * - ``sched_det_warm``
     - in
     - 1
     - With ``sched_det_start``: a warm-up hop of a streaming model. tv_det
       takes the logits and pulses ``det_done`` without changing its history,
       hysteresis, refractory counts or events.
   * - ``sched_det_clear``
     - in
     - 2
     - Bit m clears the history, hysteresis and refractory state of model m.
   * - ``post_logit_valid``, ``_class``, ``_value``, ``_last``
     - in
     - 1, 4, 8, 1
     - One INT8 logit per cycle, classes in order, ``last`` on the final one.
   * - ``reg_det_cfg``
     - in
     - 32
     - Bits 3:0 and 7:4 hold N-1 for model 0 and model 1.
   * - ``reg_thresh_*``
     - in
     - 1, 1, 4, 8, 8, 8
     - Pulse that writes ON, OFF and REFRACTORY of one class of one model.
   * - ``reg_evt_pop``
     - in
     - 1
     - Pulse that removes the head event.
   * - ``det_busy``
     - out
     - 1
     - A decision has been requested and is not finished.
   * - ``det_done``
     - out
     - 1
     - Pulse at the end of a decision.
   * - ``det_evt_push``
     - out
     - 1
     - Pulse when an event is stored in the FIFO.
   * - ``det_err_ovf``
     - out
     - 1
     - Pulse when an event is dropped because the FIFO is full.
   * - ``det_evt_count``
     - out
     - 5
     - Events in the FIFO (0 to 16).
   * - ``det_evt_hop``, ``_model``, ``_class``, ``_score``
     - out
     - 32, 1, 4, 8
     - Head event. All fields read 0 when the FIFO is empty.

Softmax
-------

Let n be the number of classes and l(c) the signed INT8 logit of class c. We
take m = max l(c) and d(c) = m - l(c), which lies in 0 to 255. Each class gets

    e(c) = EXP_TAB[d(c)],  EXP_TAB[d] = floor(32768 * exp(-d/8) + 0.5)

The table holds 16-bit unsigned values. EXP_TAB[0] is 32768, EXP_TAB[88] is 1
and every entry from 89 on is 0. The sum S = e(0) + ... + e(n-1) lies between
32768 and 524288, so it fits in 20 bits.

The reciprocal of S is formed without a divider, and the posteriors follow
from it.

1. Normalize. b is the index of the leading one of S (15 to 19) and
   M = S << (19 - b), so M lies in [2^19, 2^20).
2. Seed. i = M[18:13] (6 bits) and Y0 = RECIP_TAB[i] with
   RECIP_TAB[i] = floor(2^23 / (129 + 2i) + 0.5). This is 2^16 over the
   midpoint of the mantissa interval, 16 bits unsigned (65028 down to 32897).
3. Newton step. T = (M * Y0) >> 19 (17 bits), E = 2^17 - T (17 bits) and
   Y1 = (Y0 * E) >> 16. Y1 is at most 65532, so it fits in 16 bits.
4. Posterior. For every class

       q(c) = min(255, (e(c) * Y1 + 2^(b+7)) >> (b+8))

   The product needs 32 bits and the sum 33 bits.

Y1 approximates 2^(16+b) / S with a relative error below 7.4e-5, so q(c) is
256 e(c) / S rounded to nearest and clipped to 255, except that a quotient
within 7.4e-5 q(c) of a half may round either way. For example, two equal
logits give S = 65536, b = 16, M = 2^19, i = 0, Y0 = 65028, T = 65028,
E = 66044, Y1 = 65532, and q = (32768 * 65532 + 2^23) >> 24 = 128 for both
classes. A single class always gives q = 255.

Smoothing
---------

Each model keeps, per class, its last 16 posteriors and a count of the
decisions since reset or since its last clear. The count saturates at 16. A
decision first stores the new posterior and raises the count, then averages
the newest k posteriors of the class, where k = min(count, N) and N is the
model's DET_CFG field plus one, read when the decision starts.

    sum(c) = q(c, newest) + ... + q(c, k-th newest)      (at most 4080)
    s(c)   = (sum(c) * AVG_TAB[k]) >> 16,  AVG_TAB[k] = ceil(65536 / k)

AVG_TAB has 17-bit entries (65536 for k = 1, 4096 for k = 16). The generator
checks that s(c) equals floor(sum(c) / k) for every k from 1 to 16 and every
sum up to 255k, so the smoothed score is the exact floor of the mean.

Note that only posteriors written since the last clear take part (a warm-up
decision writes none, see `Warm-up <warm-up rule_>`_), and that a change of N takes effect at
the next decision without losing history. The count belongs to the model, so
the number of classes of a model must stay the same between clears. This holds in the block, because a model's image changes
only with a bind, and a bind clears the model.

Hysteresis and refractory
-------------------------

Every model and class has an ``on`` flag and a refractory counter ``refr``.
After the smoothed scores are known, the classes are visited in order 0 to
n-1 and each one is updated once:

1. If refr > 0, refr is decremented. The class may turn off (s < OFF clears
   ``on``) but it never turns on in this decision.
2. Otherwise, if ``on`` is 0 and s >= ON, ``on`` is set, an event
   {hop, model, class, s} is pushed and refr is loaded with REFRACTORY.
3. Otherwise, if ``on`` is 1 and s < OFF, ``on`` is cleared.

An event at hop h with refractory R allows the next event of that class at
hop h + R + 1 at the earliest. For example, with ON = 180, OFF = 120, R = 20
and N = 1, an event at hop 100, a score of 100 at hop 106 and a score of 200
from hop 112 on give the next event at hop 121.

The thresholds reset to ON = 255, OFF = 0 and REFRACTORY = 0 for every class,
so a class fires only on a smoothed score of 255 until it is programmed. A
THRESH write changes the values used from the next decision on. tv_reg holds
a write while ``det_busy`` is 1, and a write in the same cycle as
``sched_det_start`` already applies to that decision.

A clear of model m sets its count to 0 and clears ``on`` and ``refr`` of all
its classes. It keeps the thresholds. tv_sched raises a clear at a bind and
at every restart of a streaming model's stream, always at a hop start, when
no decision is in progress.

Warm-up
-------

A streaming model makes no decision during the first ``WARMUP`` hops of its
stream, because its outputs still depend on steps before the start. tv_sched
still runs the model and sends the logits, and it asserts ``sched_det_warm``
with ``sched_det_start``. We then run the decision exactly as any other, with
the same passes and the same timing, but hold off every state write: the
history row is not written back, the count does not advance, ``on`` and
``refr`` of every class stay as they are, and no event is pushed. The logits
are consumed and ``det_done`` pulses as usual, so tv_sched sees no
difference.

For example, with N = 16 and a class at ON = 200, a stream whose first six
hops are warm-up hops with a posterior of 250, followed by hops at 150, gives
no event. The average covers only the hops at 150, although it would have
reached 200 had the warm-up posteriors been kept.

Event FIFO
----------

The FIFO holds 16 events. Events are pushed in class order, at most one per
cycle. A push into a full FIFO drops the new event and pulses ``det_err_ovf``.
A pop and a push in the same cycle both take effect, even when the FIFO is
full, so the pushed event is stored. A pop of an empty FIFO is ignored.
``det_evt_count`` and the head fields change in the cycle after the push or
pop.

The push itself is not visible at the ports. ``det_evt_push`` or
``det_err_ovf`` pulses in the cycle after it, together with the change of
``det_evt_count``. A pop therefore meets the push that is reported in the
cycle after the pop, not the one reported in the same cycle. For example,
with the FIFO full, a pop in cycle t and a ``det_err_ovf`` pulse in cycle t
mean that the event pushed in cycle t - 1 was dropped, and an event reported
by ``det_evt_push`` in cycle t + 1 was stored in the room the pop made.

Decision timing
---------------

Logits are captured whenever they arrive, with or without a pending
``sched_det_start``, and a decision starts once both the start and the last
logit have been seen. ``det_busy`` rises in the cycle after
``sched_det_start`` and falls in the cycle after ``det_done``. When the last
logit came before the start, ``det_done`` pulses exactly 2n + 18 cycles after
``sched_det_start`` for n classes, so at most 50 cycles later. Events of the
decision are already counted in ``det_evt_count`` in the cycle of
``det_done``. A second ``sched_det_start`` must not come before ``det_done``
of the first.

Implementation
--------------

The decision runs as three passes over the classes, whether or not it is a
warm-up decision. The first pass forms d(c), looks up EXP_TAB and accumulates
S, one class per cycle. Five cycles of
reciprocal logic follow (normalize, seed, the two multiplies of the Newton
step and the subtraction between them). The third pass streams the classes
through the posterior multiply, the history row, the masked byte sum, the
average multiply and the hysteresis update, again one class per cycle.

The history is a 32 x 128 bit one-read-one-write RAM with one row per model
and class. A row holds 16 posteriors, newest in bits 7:0, and a decision
writes the row back shifted by one byte with the new posterior inserted. Rows
are never reset, because the count decides which bytes take part. The byte
mask of the newest k bytes and AVG_TAB[k] are registered from k, so the
masked sum and the average multiply start from flops. k is set when the
decision starts and holds until its last class has left the smoothing
pipeline, which a bound checker asserts. A warm-up flag is taken with the
start and gates the row write, the count update and the hysteresis step.

.. list-table:: Generated tables
   :header-rows: 1

   * - Module
     - Entries
     - Width
     - Content
   * - ``tv_det_exp_rom``
     - 256
     - 16
     - EXP_TAB[d]
   * - ``tv_det_recip_rom``
     - 64
     - 16
     - RECIP_TAB[i]
   * - ``tv_det_avg_rom``
     - 16
     - 17
     - AVG_TAB[k], addressed by k - 1

Verification
------------

``make test-det`` drives tv_det alone against a reference of the arithmetic
above, written in the testbench from the definitions (the tables are computed
from their formulas, not read from the ROMs). It runs the refractory example,
FIFO overflow with a push and a pop in one cycle, clears, a warm-up case and
3,000 random decisions on both models, of which about one in ten is a warm-up
decision. The warm-up case follows the example in `Warm-up <warm-up rule_>`_, then mixes warm
decisions into a refractory period and restarts the stream with a clear. The
bound checker asserts that a warm-up decision writes no history row, pushes
no event and leaves the counts, ``on`` flags and refractory counters as they
were.
