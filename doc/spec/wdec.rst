Weight decoder (tv_wdec)
========================

tv_wdec turns a layer's run-length coded weight stream into canonical signed
digit (CSD) terms, one term per cycle, in the order output channel, input
channel, tap. tv_loop asks for one pass over the layer's weights per output
tile, and tv_wdec answers each pass with its terms followed by one end-of-pass
(EOP) token. Fully connected layers use a dense mode in which every term
carries one digit for each of the 64 lanes, with INT4 weights or, for
fully connected and GRU layers with ``W8``, INT8 weights. Each request also names the
input channels whose input is zero for the whole pass, and we drop the
weights of those channels before they become terms. The unit runs on the
engine clock ``eclk``.

Passes
------

A pass request is taken when ``loop_pass_valid`` and ``wdec_pass_ready`` are
both high. The decoder holds one request ahead of the pass it is decoding, so
``wdec_pass_ready`` is high whenever that queue slot is free. The fields are
counts, not counts minus one.

.. list-table:: Pass request
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``loop_pass_kind``
     - 4
     - Layer kind. ``TV_KIND_FC`` selects dense mode, ``TV_KIND_DWCONV`` drops
       the input channel level. Every other kind is decoded as a convolution,
       unless ``loop_pass_w8`` is set.
   * - ``loop_pass_w_offset``
     - 16
     - Byte offset of the stream in the slot (32-byte aligned for FC).
   * - ``loop_pass_w_bytes``
     - 16
     - W_BYTES, the length of the stream in bytes.
   * - ``loop_pass_taps``
     - 5
     - KH * KW, 1 to 25 (1 for FC).
   * - ``loop_pass_in_ch``
     - 9
     - IN_CH, 1 to 256. In an INT8 pass, the number of x elements, 0 to 256
       (0 for a GRU's NH pass).
   * - ``loop_pass_out_ch``
     - 9
     - OUT_CH, 1 to 256 (a GRU: H).
   * - ``loop_pass_dead``
     - 256
     - Pass mask, bit c set when input channel c is dead (depthwise: channel
       and filter c, FC: input element c). Bits at or above IN_CH are 0.
   * - ``loop_pass_first``
     - 1
     - The pass is the first pass of its layer (full mode: tile 0, streaming:
       the first output segment, FC: its only pass).
   * - ``loop_pass_w8``
     - 1
     - INT8 dense pass (an FC layer with ``W8``, or a GRU gate pass).
       ``loop_pass_kind`` is then ``TV_KIND_FC`` or ``TV_KIND_GRU``.
   * - ``loop_pass_h_ch``
     - 7
     - Number of h elements of an INT8 pass, 0 to 64 (0 for FC and for a
       GRU's NX pass).
   * - ``loop_pass_dead_h``
     - 64
     - Dead bits of the h elements, bit u for h_u. Bits at or above
       ``loop_pass_h_ch`` are 0.
   * - ``loop_pass_late``
     - 1
     - The mask is not final. ``loop_pass_dead`` then marks every channel
       that may still be dead, and the final mask follows on the late port.
       Only a sparse first pass is late.

.. list-table:: Late mask port
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``loop_mask_valid``
     - 1
     - One cycle, a new mask for the oldest pass whose final mask is owed
   * - ``loop_mask_final``
     - 1
     - The mask is final
   * - ``loop_mask_dead``
     - 256
     - The mask, with every bit set that the pass's mask before it did not
       have cleared

Every pass starts again at the stream's first entry with the position at 0,
so the tile passes of one layer produce identical term streams. A request
carries no tile number, and tv_loop counts EOP tokens to know which tile the
terms belong to.

Decoding
--------

The stream holds one entry per byte, RUN in bits 7:4 and an INT4 VALUE in bits
3:0. The position p runs over output channel, input channel and tap (tap
fastest). A depthwise layer has no input channel level. The rules are:

* VALUE != 0: p advances by RUN, the weight VALUE sits at p, and p advances by
  one more.
* VALUE = 0 and RUN != 0 (escape): p advances by RUN + 1.
* VALUE = 0 and RUN = 0 (end of filter): p jumps to the start of the next
  filter. If p already sits at a filter start, that whole filter is skipped.
* The pass ends when p reaches or passes OUT_CH times the filter size (T).
  Entries after the one that ends it are never looked at.

Runs and escapes may cross tap, channel and filter boundaries.

A step is an optional escape, one main entry, and an optional end-of-filter
right behind a main entry that is a weight or a second escape. A step
therefore moves p by at most 31 positions before its weight plus one,
followed by the end-of-filter jump. For example the bytes ``0xF0 0x23 0x00``
(escape of 16, weight 3 after a run of 2, end of filter) are one step that
places the weight 18 positions ahead and then closes the filter.

The position is kept as three digits, tap, input channel and output channel,
and each digit has its own pipeline stage. A stage adds the incoming amount
to its digit and finds the carry into the next level by comparing the sum with
the multiples 1 to 64 of its radix, which are computed when the pass starts.
There is no divider and no search over several cycles, and each digit closes
its loop in one cycle. A depthwise pass uses an input channel radix of one.

Each group that places a weight or ends the pass leaves the last digit stage
as one step and waits in the step queue (below). The drop stage takes steps
from the queue's head, drops the weights of dead channels, and holds one live
weight back until the next one or the end of the pass shows whether it is the
last of its filter. Weights then wait in a 16-entry FIFO with two write
ports, and the output stage sends one CSD digit per cycle from its head.

Pairs
~~~~~

We decode up to two steps per cycle. The issue stage parses the step at the
window pointer and, from its length, the step right behind it. A pair uses
at most five bytes, because its first step holds no end-of-filter entry. The
two steps go down the digit stages together, and each stage carries both
positions.

The steps of a pass are grouped in order from the first. A step starts a pair
with the step after it unless one of the following holds, in which case it
goes alone:

* it holds an end-of-filter entry;
* it is the pass's last step;
* it needs a byte past the stream's end, which is the case when its main
  entry lies at or past W_BYTES.

This is the grouping of the decode cycles in the block specification
(Performance figures), and each pair or lone step is one cycle. The hardware
follows it with two exceptions, neither of which changes a term. A step is
also sent alone when the two words in the window do not hold all five bytes
the pair might need (the pointer sits in the last four bytes of the first
word and the second word has not arrived), which costs a decode cycle and is
rare. The issue stage cannot know
that a step is the pass's last, so it pairs such a step like any other and
the digit stages discard the second step (below).

Inside a stage, each step's weight position and the position after it are
reduced side by side. The second step's amount is the first step's whole
move plus its own, so its sums reach 63 + 1 above the digit, and the stage
compares them with the multiples up to 64 of the radix. One table of 64
multiples per level serves every sum of both steps. A lone step sends its
own amounts in both positions, so the digit register always takes the
second position and its loop stays one add, one compare bank and one
subtract. The escape-alone position keeps its own carry chain for each
step.

At the output channel stage we look at the first step alone. When it takes
p to or past T, or fails, the pass ends there and the second step is
discarded together with any weight it would place and any error it would
raise. Otherwise the second step is judged by the usual rules. The
end-of-filter jump, the pass end and every error are therefore decided
exactly as for one step per cycle, and the delivered terms, their tags, the
empty counts, the failing entry and the EOP are identical to those of one
step per cycle for any stream and any mask.

For example, take a 3x3 convolution from 2 to 2 channels (T = 36) with p =
7, so filter 0, input channel 0, tap 7, and the bytes ``0x13 0x25 0x00`` at
the pointer. The first step (``0x13``) places the weight 3 at p = 8 and
leaves p = 9. It holds no end of filter, so the second step (``0x25 0x00``)
joins it. Its weight 5 sits at 9 + 2 = 11 and it closes the filter. At the
tap stage the sums are 7 + 1 = 8 for the first weight (tap 8, no carry) and
7 + 2 + 2 = 11 for the second (tap 2, carry 1), so the second weight lands
on input channel 1, tap 2. The end-of-filter then sends the tap and input
channel digits to 0 and the output channel stage to filter 1. The next
step starts a new group.

Stream end and errors
---------------------

We decode only entries 0 to W_BYTES - 1 of the stream. Each word in the
decoder's window carries a flag that marks the stream's last word, and a step
compares the byte index of each entry it needs with the registered index of
the last byte in that word. A step never waits for a word that will not come,
and the check adds no wide adder to the step or to the digit stages.

A pass fails when a step needs an entry past the end while p is still below
T, or when a weight entry would place its weight at p + RUN >= T. An escape or
end of filter that takes p to or past T ends the pass normally, even when a
weight entry follows it in the same step. To tell the two cases apart, the
tap and input channel stages carry the position after the escape alone as a
second carry chain beside the weight position.

A failed pass delivers the terms of every weight placed before the failing
entry, gives the last of them ``last``, and closes with its one EOP with
``wdec_term_err`` = 1 and ``empty`` counting every filter after the last one
that had a term (OUT_CH when no weight was placed). With W_BYTES = 0 the pass
is a lone EOP with the error flag. Every pass of the layer fails at the same
entry. Dense mode never reports an error.

Term stream
-----------

``wdec_term_valid`` and ``loop_term_ready`` form a valid/ready handshake. While
``wdec_term_valid`` is high and ``loop_term_ready`` is low every term field
holds its value.

.. list-table:: Term fields
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``wdec_term_eop``
     - 1
     - End-of-pass token. Only ``wdec_term_empty`` and ``wdec_term_err`` are
       meaningful with it.
   * - ``wdec_term_err``
     - 1
     - On an EOP, the pass ended in a stream error. Zero on every other term.
   * - ``wdec_term_neg``
     - 1
     - Digit sign (1 = subtract).
   * - ``wdec_term_shift``
     - 2
     - Digit position s, the digit is 2^s.
   * - ``wdec_term_first``
     - 1
     - First term of the output channel's filter in this pass.
   * - ``wdec_term_last``
     - 1
     - Last term of the filter.
   * - ``wdec_term_oc``
     - 8
     - Output channel (dense mode: group of 64 outputs).
   * - ``wdec_term_ic``
     - 8
     - Input channel, equal to ``wdec_term_oc`` for a depthwise layer
       (dense mode: input element i).
   * - ``wdec_term_tap``
     - 5
     - ky * KW + kx (0 in dense mode).
   * - ``wdec_term_empty``
     - 9
     - On a first term, the number of empty filters directly before this
       filter in the pass. On an EOP, the number of empty filters after the
       last filter that had a term. A filter is empty when it is fully pruned
       or all its weights are dropped.
   * - ``wdec_term_dense``
     - 1
     - Dense mode term.
   * - ``wdec_term_lane_nz``, ``_lane_neg``, ``_lane_shift``
     - 64, 64, 192
     - Dense mode lane digits, lane l in bit l (shift in bits 3l+2:3l). Zero
       on sparse terms. INT4 digits have a shift of at most 3.
   * - ``wdec_term_h``
     - 1
     - INT8 term whose element is h_ic rather than x_ic. Zero on every other
       term.

Each nonzero weight becomes one or two terms, larger magnitude first:

.. list-table:: CSD recoding
   :header-rows: 1

   * - Weight
     - Terms
     - Weight
     - Terms
   * - 1
     - +1
     - -1
     - -1
   * - 2
     - +2
     - -2
     - -2
   * - 3
     - +4 -1
     - -3
     - -4 +1
   * - 4
     - +4
     - -4
     - -4
   * - 5
     - +4 +1
     - -5
     - -4 -1
   * - 6
     - +8 -2
     - -6
     - -8 +2
   * - 7
     - +8 -1
     - -7
     - -8 +1
   * -
     -
     - -8
     - -8

A pass produces, for each output channel with at least one nonzero weight, its
terms in tap order within input channel order, the first carrying ``first``
and the count of empty filters before it, the last carrying ``last``. The pass
closes with exactly one EOP. A pass without any nonzero weight is a lone EOP
with ``empty`` = OUT_CH. A fully pruned filter never produces a term, so it
costs no column cycle.

Dense mode
----------

For an FC layer the pass walks the dense area word by word. Word
W_OFFSET/32 + g * IN_CH + i holds the 64 INT4 weights of outputs g*64 .. g*64+63
for input i, lane l in bits 4l+3:4l. For each word we send one term with every
lane's first CSD digit (``lane_nz`` = 0 for a zero weight). When any lane has a
second digit, a second term follows with the second digits and ``lane_nz`` set
only for those lanes. With no dead element, ``first`` marks the first term of
i = 0 and ``last`` the final term of i = IN_CH - 1 of each group, ``oc`` is g
and ``ic`` is i. After
the last group (g = ceil(OUT_CH/64) - 1) comes one EOP with ``empty`` = 0.
Lanes past OUT_CH hold zero in the image and so carry no digit.

INT8 dense mode
---------------

An INT8 pass (``loop_pass_w8`` = 1) runs over the elements x_0 to
x_(IN_CH-1) and then h_0 to h_(H-1), H being ``loop_pass_h_ch``. An FC pass
has x elements only, a GRU's R and Z passes have both, its NH pass h only
and its NX pass x only. Output group g holds outputs 64 g to 64 g + 63, and
its block for element e (counted over x, then h) has E_g = 32 bytes when the
group has at most 32 outputs and 64 otherwise, byte l being the weight of
lane l. With n = IN_CH + H elements, block (g, e) starts at byte W_OFFSET +
64 n g + E_g e, so an element takes one slot word or two. A GRU has one
group, and tv_loop points W_OFFSET at the pass's own blocks.

Each lane's weight w is sent in its non-adjacent form, the CSD form of the
INT4 table, with digits d_k in {-1, 0, +1} at bits 0 to 7 and never two
adjacent. We get it without a table. With x the weight sign-extended to 10
bits, the digits sit where 3x and x differ, one bit up: +1 where 3x has the
bit and -1 where x has it. Each bit pair (2k, 2k + 1) then holds at most one
digit, so an element is exactly four term cycles, pair 0 first. In cycle k
lane l has ``lane_nz`` when its weight has a digit in pair k, ``lane_neg``
when that digit is -1, and ``lane_shift`` 2k or 2k + 1. A lane without a
digit has ``lane_neg`` and ``lane_shift`` at 0. ``oc`` is the group, ``ic``
the element's index within x or within h, and ``wdec_term_h`` tells which.
For example, lane weights 9, -128 and 107 give the following digits.

.. list-table:: INT8 digits by cycle
   :header-rows: 1

   * - Weight
     - Cycle 0
     - Cycle 1
     - Cycle 2
     - Cycle 3
   * - 9 = 8 + 1
     - +, shift 0
     - +, shift 3
     -
     -
   * - -128
     -
     -
     -
     - -, shift 7
   * - 107 = 128 - 16 - 4 - 1
     - -, shift 0
     - -, shift 2
     - -, shift 4
     - +, shift 7

Each group runs its live elements in sequence order, x before h. ``first``
goes on cycle 0 of the lowest live element and ``last`` on cycle 3 of the
highest. A group with no live element runs the pass's first element (x_0,
or h_0 when IN_CH is 0) with both tags, so an INT8 pass is never empty.
After the last group comes one EOP with ``empty`` = 0. The drop report of an
INT8 pass is, per group, n minus the live elements, or n - 1 when none is
live, summed over the groups. For example, a GRU R pass with I = 16, H = 40,
x_3 dead and every h dead (the first step after a stream start) sends x_0 to
x_15 without x_3 in 60 cycles, with ``first`` on x_0 and ``last`` on x_15,
and reports 41.

An element walk picks the next live element with two priority encoders,
one over the x elements above the current one and one over the h elements,
so a dead element costs no cycle. The walk fetches the element's one or two
words into a four-entry element FIFO, and each entry holds the 64 weight
bytes with the element's tags. The walk runs ahead of the term cycles and
needs at most two grants per four cycles. It starts on a queued INT8 pass as
soon as it has finished the running pass, so the next pass's first elements
wait in the FIFO when the running one sends its EOP. The recode works on the
FIFO's head entry and the cycle count selects the pair.

Weight drops
------------

An input channel is dead for a pass when its input is zero everywhere the
pass reads it, so every product with its weights is zero. tv_loop builds the
mask, and we make sure that no term leaves for a dead channel.

In a sparse pass the position walk never looks at the mask. Every pass of a
layer therefore decodes the same weights and fails at the same entry, whatever
its mask. The drop happens in the drop stage behind the step queue, which
holds a weight back until it knows whether the weight is the last of its
filter. A nonzero
weight at (oc, ic, tap) is dropped when bit ic of the mask is set, or bit oc
for a depthwise layer. It never enters the weight FIFO and gives no term. The
held weight is always the last live one, so ``first`` goes on the first term
of the filter's first live weight and ``last`` on the last term of its last
live weight. A filter whose weights are all dropped is counted in ``empty``
exactly like a fully pruned filter, and tv_post writes its bias-only tile.

The drop stage looks at the two oldest steps in the queue in each cycle. It
takes the oldest step, and also the step behind it when every weight of the
oldest one is dropped, so a run of dropped weights drains at up to four
weights per cycle while the decoder places at most two. Of the held weight
and the live weights of the step it handles, in stream order, every one but
the last is pushed and the last is held, so up to two weights enter the
weight FIFO per cycle. The FIFO (``tv_fifo_2w``) has two write ports and one
read port. Its second port writes only together with the first, and the
entry on the first port is the older, so the FIFO keeps stream order. The
drop stage takes a step only while the FIFO has room for two more entries,
or three for the step that ends the pass, because the end-of-pass entry is
pushed in the cycle after it. In that cycle it takes no step.

Each pass that has restarted has a record in the drop stage with its mask,
OUT_CH, its late flag and whether it is the first pass of its layer or an
undecoded dead pass. There are four records, kept in pass order from the
pass whose steps reach the head of the queue, and a record is freed by its
pass's drop report. A sparse pass restarts only while a record is free, so
the decoder works at most three passes ahead of the drop stage.

Step queue
~~~~~~~~~~

The step queue (``tv_wdec_steps``) holds decoded steps between the digit
stages and the drop stage, so the decoder can go on while the drop stage
waits, for a late mask or for room in the weight FIFO. A step holds the
weights its group places (value, output channel, input channel and tap of
each, 54 bits with the flags). Groups that place no weight and do not end the
pass, such as an escape pair, leave no step.

The oldest eight steps sit in a window of flops and the rest in two RAM
banks of 512 entries, one for the even and one for the odd steps counted from
the first, so the window refills two steps per cycle from the banks. A read
is issued when the window has room for it on arrival, and its steps join the
window in the cycle after the RAM returns them. While the banks hold no step
and return none, a new step goes straight into the window, and it is visible
at the head in the cycle it leaves the digit stages, so an empty queue adds
no cycle. The decoder issues a group only while the queue holds at most
1,019 steps, because each of its four stages may still be on its way with one, and
so the banks never overflow however the steps split between them and the
window.

For example, while the column retires the terms of a 3 x 3 depthwise layer
of the reference streaming network, the decoder decodes the next layer's
pointwise pass, whose mask is late, into the queue. When the final mask
comes, the drop stage finds most of the queued weights dead and takes two
steps in most cycles until it has caught up with the decoder.

The queue is this deep because the decoder may work up to two layers ahead
of the column. Take a hop in which pointwise layer 2 is bound by its live
terms and pointwise layer 4 by its decode cycles. The decoder finishes
layer 2 and the depthwise layer 3 while the column is still on layer 2, and
goes on with layer 4, whose mask is final only once layer 3 has left the
column. By then the queue holds the rest of layers 2 and 3 and several
hundred steps of layer 4, which the column would otherwise have to wait
for.

With skipping on, the delivered terms of a pass together with the terms of
its dropped weights equal the CSD expansion of the weights its walk places,
and a weight is dropped only where the pass mask marks its input channel
dead (depthwise: its filter). The checker tests this at the drop stage's
input and output in every cycle: each weight that comes in is either pushed
(possibly a cycle later, when it was held) or dropped and counted, and no
dropped weight has a live channel.

For example, take a 3x3 convolution from 2 to 3 channels where filter 0 has
weights on both input channels, filter 1 only on input channel 1 and filter 2
only on input channel 0. With channel 1 dead, filter 0 sends the terms of its
channel 0 weights with ``last`` on the final one, filter 1 sends nothing, and
the first term of filter 2 carries ``empty`` = 1.

A failed pass delivers the live terms of the weights placed before the
failing entry, with ``last`` on the final one. Its EOP counts every filter
after the last filter that had a live term, or OUT_CH when none had one.

A dense pass knows its mask before it starts, so it fetches and sends only
the live elements of each group, in rising order. ``first`` goes on the first
term of the lowest live element and ``last`` on the final term of the highest.
When every element is dead, each group still runs element 0 with both tags,
because tv_post must still write the biases of the group's outputs. A dense
pass is therefore never empty. The next live element comes from a priority
encoder over the live elements above the current one, so a skipped element
costs no cycle. For example, an FC layer from 48 inputs to 130 outputs with
elements 0 and 47 dead sends elements 1 to 46 in each of its three groups,
with ``first`` on element 1 and ``last`` on element 46.

Late masks
~~~~~~~~~~

A streaming convolution's mask depends on the step that the layer before
writes last, so tv_loop sends the layer's first request before the mask is
known, with ``loop_pass_late`` set, and we fetch and decode it while the
producer, and often the whole layer before, still runs in the column. Its
``loop_pass_dead`` marks every channel that may still be dead. Masks then
come on the late port, in pass order and never in the cycle of their
request's take: possibly one that clears the channels found live so far,
and then the final mask. Each one replaces the pass's mask in the oldest
record, or in the queued request, that still owes one, and a mask only ever
clears bits. Two passes may owe masks at once, because tv_loop sends the
first request of the next streaming layer while the final mask of the layer
before is still on its way. All masks of the older pass then come first.

A weight whose bit is clear is live in the final mask too, so it goes on at
once. A weight whose bit is still set could be dropped or not, and a step
with such a weight waits at the head of the step queue until the final mask
comes. The pass's last step waits there in the same way, so neither its EOP
nor its drop report leaves before the final mask, and the EOP reaches the
term port three cycles after that mask at the earliest. The decoder does not
wait. It goes on decoding the late pass into the queue and may restart on
the pass behind it, up to the queue's room. The terms, tags, empty counts
and drop report are those of a request that carried the final mask from the
start.

For example, the first pass of a 3 x 3 depthwise layer of the reference
streaming network is taken two cycles after the layer's config, while the
column still works on the pointwise layer before. By the time the producer
writes its last word, the whole pass may sit in the step queue, and filters
of channels that the older bitmaps show live have already gone to the weight
FIFO.

Every pass, failed passes included, reports how much it dropped.

.. list-table:: Drop report
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``wdec_drop_valid``
     - 1
     - High for one cycle once per pass, in pass order.
   * - ``wdec_drop_count``
     - 16
     - Sparse pass: nonzero weights dropped. Dense pass: dense words not
       fetched, summed over the groups, which is IN_CH minus the live
       elements per group, or IN_CH - 1 per group when none is live. INT8
       pass: elements not sent, counted the same way over its n elements.

The report comes no later than the cycle after tv_loop takes the pass's EOP.
A sparse pass reports in the cycle its EOP enters the weight FIFO, which can
be well before the EOP is taken, and a dense pass in the cycle after its EOP
is taken. The FC example above reports 3 x 2 = 6.

Stream check
~~~~~~~~~~~~

tv_loop reports each layer's stream check to tv_sched, which hands over the
next layer only after that report, so we tell tv_loop the result as soon as
the decode of the layer's first sparse pass ends, without waiting for its
terms. In the cycle after that pass's last step leaves the digit stages we
pulse ``wdec_check_valid``, with the pass's error flag in
``wdec_check_err``. This is at least two cycles before the pass's EOP can be
taken, and far earlier when the column is the bound. Dense and INT8 passes
and undecoded dead passes give no pulse.

.. list-table:: Stream check
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``wdec_check_valid``
     - 1
     - One cycle per sparse pass with ``loop_pass_first``, in pass order
   * - ``wdec_check_err``
     - 1
     - The pass ended in a stream error, the flag its EOP will carry

Dead passes
~~~~~~~~~~~

A sparse pass whose mask marks every input channel dead is not decoded,
unless ``loop_pass_first`` is set. Its only output is an EOP with ``empty``
= OUT_CH and the error flag of the layer's first pass, and its drop report
gives the number of nonzero weights that the layer's first pass placed,
dropped or not. That is exactly the token and the count a full decode would
give, because every pass of a layer decodes the same stream and every weight
it places would be dropped. We keep the placed count and the error flag of
the latest first pass for this. A dead pass fetches no slot word and goes
down the digit stages as a single step marked dead, so its EOP stays in
order behind the previous pass. The first pass of a layer is always decoded,
whatever its mask, so the count and the flag are known before a later pass
needs them. A dense pass is never skipped.

For example, a pointwise layer whose first pass places 2,048 weights and
whose third pass has every input channel dead answers the third pass with an
EOP carrying ``empty`` = 64 and a drop report of 2,048, a few cycles after
the pass starts.

A mask with no dead channel changes nothing. Terms, tags, slot reads and
cycles are then exactly as described in the rest of this specification.

Slot reads
----------

tv_wdec reads slot words through the shared slot port. It raises
``wdec_slot_req`` with ``wdec_slot_addr`` only when it has room for the data,
counting words already granted. Data arrive with ``dma_slot_rvalid`` exactly
two cycles after ``dma_slot_gnt``.

When a pass request is queued, we first fetch its two leading words into a
head buffer. A pass starts from these flops, and the main fetch continues at
the third word into a four-word prefetch FIFO. At full rate a pair uses
at most five entries, so the FIFO holds more than 20 cycles of work and the
term stream does not wait on the arbiter in normal operation. Dense mode uses
one word per term or per two terms and needs a grant on most cycles.

No fetch reads past the word that holds byte W_OFFSET + W_BYTES - 1. The head
buffer takes one word when the stream fits in its first word and none when
W_BYTES is 0. For an FC layer the layer rules make W_BYTES cover the dense
area. Words still in the prefetch FIFO when a pass ends are dropped.

A dense pass reads only the words of the elements it runs, in the order it
sends them. Its head words are the first two of those, and a pass that runs
a single word learns so at its first head grant and fetches one. The main
fetch carries on the walk from the third word and stops after the last
element of the last group, even when W_BYTES reaches further.

An INT8 pass fetches no head words. Its element walk reads the slot port
whenever the fetch above leaves it free, which is always the case while an
INT8 pass runs, and it too reads only the words of the elements it sends.
It does not compare them with W_BYTES, because the layer rules make W_BYTES
cover the INT8 dense area.
While a sparse or INT4 dense pass runs, the walk of a queued INT8 pass takes
the cycles in which that pass's fetch does not request.

Timing
------

With ``loop_term_ready`` held high and no grant delay, the decoder sends one
term per cycle as long as it keeps ahead of the output stage. A pair places
up to two weights per cycle, about three terms, so the column sets the pace
unless about two thirds of the weights are dropped. The following cases cost
cycles:

* A step with no weight (an escape pair, or a lone end of filter) uses half
  or all of a decode cycle. Gaps above 31 zeros and runs of empty filters are
  the usual cause.
* A step that ends its filter goes alone, so short filters decode at close
  to one cycle per filter. A 3x3 depthwise filter at 80% zeros, with about
  two weights, takes about 1.3 cycles.
* A pass in which every filter is pruned takes one cycle per filter before
  its lone EOP, because each end-of-filter entry ends a step.
* Between passes the decoder refills its pipeline. With only one-digit
  weights this shows as about two idle cycles per pass.
* A dense pass starts only after the previous pass has fully drained, which
  costs one or two cycles per pass.
* An INT8 element takes exactly four cycles, whatever its weights. Its
  walk runs one or more elements ahead, so neither an element change nor a
  group change costs a cycle, and an INT8 pass queued behind another INT8
  pass of two or more elements sends its first term in the cycle after the
  other's EOP. Behind a pass of one element it may wait one cycle.
* A dropped weight takes its place in a decode step but no term cycle.
* A late pass sends nothing while a step with a weight of a channel in
  doubt, or its last step, waits at the head of the step queue for the final
  mask. The decoder goes on meanwhile until the queue is full.

From an idle decoder with immediate grants, the first term of a pass appears
12 cycles after the request is taken, a little later when the first filter
has a single weight far from the next one.

With ``loop_term_ready`` held high and immediate grants, a pass ends within
the number of cycles in the table below, with one exception to the first row
that is given at the end of this section. We count up to and including
the cycle in which the pass's EOP is taken, starting at the later of two
cycles:

* the cycle after the previous pass's EOP is taken;
* the eighth cycle after the pass's request is taken, or the fourth for an
  undecoded dead pass.

Terms include the EOP, and decode cycles are those of the two-step rule. A
sparse pass whose previous pass was dense may take 2 cycles more than its
row.

.. list-table:: Pass time at full rate
   :header-rows: 1

   * - Pass
     - Cycles at most
   * - Sparse, no dead channel
     - max(terms, decode cycles) + 6
   * - Sparse, some input channels dead
     - terms + decode cycles + 6
   * - Undecoded dead pass
     - 5
   * - Dense
     - terms + 2
   * - INT8 dense
     - terms + 2, terms being 4 x elements sent + 1

A sparse pass restarts at the earliest in the cycle in which the previous
pass's last step leaves the digit stages, provided the drop stage has a
record free, and with an empty step queue it issues its first group one
cycle before that pass's EOP can be taken. After its last group it needs 7 more cycles to its EOP, or
8 when its last weight has two digits, because the weight waits in the drop
stage for the end of the pass. A decoder-bound pass can therefore end 6
cycles after max(terms, decode cycles). Behind a dense pass the restart
comes only in the cycle the dense EOP is taken, because both paths share the
word window and the term port, and this adds 2 cycles.

The second starting point covers a request taken late. A queued request
first fetches its two head words, so its first group cannot issue before the
sixth cycle after the request. The eighth cycle after the request then plays
the part of the cycle after the previous EOP. This start latency cannot
hide behind a previous pass that lasts only a few cycles. For example, back-to-back passes over the stream ``0x05 0xF0 0xF0
0x33`` (3 terms, 2 decode cycles) take 8 cycles each from the previous EOP,
because each request is taken only 7 cycles before that EOP. The same rule
covers a pass on an idle decoder. An undecoded dead pass fetches no head
words and starts 4 cycles sooner.

With dead channels the decoder and the column overlap through the step
queue. A run of live weights fills the weight FIFO while the column is the
bound, and the decoder goes on into the queue. A run of dropped weights then
drains from the queue at up to two steps per cycle while the decoder adds
one. What holds is that in every cycle the column sends a term, the decoder
issues a group, or the queue is full.

The first row rests on the weight FIFO and the step queue covering the
change from a column-bound stretch to a decoder-bound one, and it is not a
guarantee. A stream that follows a column-bound stretch of more than about
1,000 steps with a long run of steps without weights can exceed it, and such a
pass meets only the bound of the second row.

Verification
------------

The unit testbench packs random layers with its own packer written from the
image rules, including escapes split at random and zero runs carried across
filter boundaries, and compares every term against the CSD expansion of the
dense weights. Each layer runs as three back-to-back passes, under random
``loop_term_ready`` and grant delays and at full rate.

Late masks run in three sections of their own after the dead masks. The
testbench's model of tv_loop shows a late request only while at most one
pass owes its final mask, as tv_loop does, so a late first request is often
taken while the pass before it still waits for its final mask. The reference
gives each late mask to the oldest pass that still owes one, and the terms,
tags and drop count of a late pass are fixed only when its final mask is
sent. Terms of that pass taken before then are kept and checked at that
point, and an EOP or a drop report before the final mask is an error.

In the first section, the first pass of every sparse layer goes out late,
with every channel in doubt or with the dead channels and half of the
others, and a random mask from the set below follows 1 to 201 cycles after
the take. Half of the late passes first get a mask that clears some of the
live channels, and then their final mask up to 200 cycles later. Layers run
with one or two passes, under random ready and grant, slow grants and at
full rate, and every term, tag and drop report is checked against the final
mask. Pass times are not checked for a late pass and the pass behind it.

In the second section the final mask comes 1,300 to 1,800 cycles after the
take. Five large layers each run a late first pass with two more passes
queued behind it, twice over, under random ready and grant and at full rate.
The decoder runs ahead of the waiting pass until the step queue is full, and
the section fails unless the queue goes past one bank (512 steps) and
reaches the issue limit of 1,019 steps. The testbench prints how often it
saw each and the largest level (1,024 on the present RTL), and checks every
term, tag and drop report as in the other sections.

The third section fills the drop stage's records. Six small layers each run
a late first pass whose final mask comes 300 to 700 cycles after the take,
once with three more passes of the layer behind it and once with one more
pass and the next layer's late first pass, under random ready and grant and
at full rate. The section fails unless all four records are held, two
records owe a mask at once, a late mask goes to a record behind the head and
a late request is taken while another pass owes its mask. The testbench
reads the record count, head and late flags of the drop stage for these
counts and for nothing else.

Stream checks are followed in every section. Each decoded sparse first pass
must get exactly one ``wdec_check_valid`` pulse, in pass order and before
its EOP is taken, and ``wdec_check_err`` must equal the error flag of that
pass's EOP in the reference. A pulse with no pass owed one, an error flag
without a pulse and a pass that ends without its check are errors, so
dense, INT8 and undecoded dead passes must get none.

Every layer then runs with dead masks: none dead, all dead, one dead, 25%,
exactly 50% and 90% dead at random, only the last channel live, only the
first and the last live, only the first dead and only the last dead. On
depthwise layers these are dead filters, and on FC layers dead input
elements. The reference drops the weights of dead channels after its walk of
the bytes, so it knows nothing of the decoder's stages. It gives the terms,
tags, empty counts, the error flag and the dropped count of each pass, and
the testbench checks every drop report against it, in pass order and no later
than the cycle after the EOP is taken. At full rate it holds every pass to
its row of the pass time table, with decode cycles from its own walk of the
steps. For every grant of a dense pass it
checks that the word belongs to an element the pass runs. Three small FC
layers with one input, two inputs and two groups add passes that fetch only
one or two words.

A second set of layers checks the stream end. Its reference walks the bytes
within W_BYTES by the position rules and gives the terms and the error flag.
For six shapes it runs a stream one byte short, a stream cut right after an
escape and before its weight, one cut inside the last filter, a weight exactly
at T and one past it, W_BYTES = 0, and good streams with bytes after their
end (random bytes, and an escape that reaches or passes T followed by a weight
and an end of filter). The two streams of the specification's example and
streams that end on a word boundary or cross one word boundary are added.
These run as three passes each and then mixed with the first set, under the
same delays, and then again with every dead mask above, so that a failing
stream must fail at the same entry with any mask. For every grant the testbench checks that the word lies in the
stream of the running or the queued pass.

The bound checker ``tv_wdec_sva`` checks the handshakes, that first and last
terms pair up, that an EOP only follows a closed filter, that no term appears
without an open pass, that the error flag comes only with an EOP, and that
every head word lies in the queued pass's stream and every main word in the
running pass's stream. It keeps the mask of every pass from its request to its
EOP and checks that no sparse term names a dead channel (depthwise: a dead
output channel), that a dense term names a live element or element 0 of a
group with none live, that dense ``first`` and ``last`` sit on the lowest and
highest live element, that every term between ``first`` and ``last`` keeps its
output channel, and that each pass gets one drop report in time, with the
right count for a dense pass. For a late pass it replaces the kept mask with
every late mask, and checks that a late mask only clears bits, comes only for
a late pass owed one, that no weight is dropped and no drop report or EOP
leaves while the final mask is owed, and that the EOP is taken three cycles
after the final mask at the earliest. It also counts the passes that owe a
final mask at the port and checks that there are never more than two, which is
tv_loop's rule, and that each of them is either the queued request with its
late flag set or a drop-stage record that owes the mask. It gives every
decoded sparse first pass one stream check, in pass order, and checks that the
check arrives before the pass's EOP is taken and carries the EOP's error flag.

The checker also follows the weight FIFO's two write ports and checks that
the second port writes only with the first and that pushed weights keep
stream order (output channel, then input channel, then tap, never going
back within a pass). At the drop stage it checks the invariant given under
Weight drops on the one or two steps taken from the step queue: every weight
taken is either pushed, possibly a cycle later when it was held, or dropped
and counted, and no dropped weight has a live channel. A second step may be
taken only behind a first step whose weights are all dropped. It also checks
that an undecoded dead pass is never the first of its layer and has every
input channel dead. Its cover properties are ``c_pair`` (a pair places two
weights), ``c_pair_cut`` (a step that ends its filter goes alone although
the window holds the next step), ``c_pair_discard`` (a second step
discarded behind a first step that ends the pass), ``c_dead_pass`` (an
undecoded dead pass), ``c_queue_skip`` (two steps taken in one cycle),
``c_late_stall`` (a head step waiting for a final late mask) and
``c_late_two`` (two passes owing a final mask at once).

The drop stage has a checker of its own, ``tv_wdec_drop_sva``. It keeps four
reference pass records, oldest first, pushed at each restart and popped at the
pass's end, and gives each late mask to the oldest record that still owes one.
From the taken steps and the oldest record's mask it builds the tokens the
stage owes, and checks every entry pushed into the weight FIFO: the fields,
``first`` and ``last``, the empty counts, exactly one EOP in the cycle after
the pass's last step, ``busy`` and the drop report, including the placed count
and error flag that an undecoded dead pass takes from its layer's first pass.
It checks the takes as well. The stage never takes more steps than the head
shows valid, takes a second step only behind a void one, takes nothing in the
flush cycle after a pass end, and never takes a step of a late record that
ends the pass or has a weight whose mask bit is set. A step that may go must
go in that cycle, which also holds the stage to its FIFO thresholds (a level
of 14 for a step, 13 for a pass end). The weight FIFO is never written past
its 16 entries, records are never pushed without room or while all four are
held, and no head step is seen without a record. The record count and outputs
must match the reference, a late mask must go to the stage's record at the
head plus the age of the oldest owing record, and every held record's late
flag must equal the reference's. The checker cannot know how many late passes
tv_loop sends, so it checks only that the stage owes exactly the masks it was
given, and the limit of two is checked by ``tv_wdec_sva``. The checker also
asserts the upstream rules that the proof below assumes: output channels that
never go back within a pass and stay below OUT_CH, and late masks that only
clear bits. Its cover properties are two steps taken in one cycle, also with a
pass end behind the void step, a step waiting for its final mask, a wait
released by the final mask, a second record pushed while the first pass still
has a step at the head, all four records held, a late mask to a record behind
the head and two records owing a mask at once.

The step queue's checker ``tv_wdec_steps_sva`` keeps a reference queue of
every pushed step. ``head0`` and ``head1`` must equal its two oldest entries,
or the pushed step itself on the direct path, ``level`` must equal the
reference count, and ``take`` must not exceed the valid heads, so steps
leave in push order. For each bank it keeps one flag per slot and checks
that a slot is read only after it was written and written only after it was
read, and that the banks never hold more than their 1,024 entries and the
queue never more than 1,024 steps. A read and a write of the same slot in
one cycle return the old entry, so that case counts as the read coming
first. Its cover properties are a step taken after it went through a bank,
a level above one bank (512), a level at the issue limit (1,019), a pushed
step taken in its own cycle and two steps taken in one cycle. The unit
testbench builds the banks from the strict RAM model, whose data are wrong
outside the cycle after a read.

The drop stage is proved at full width in ``formal_wdec_drop`` (prove,
k = 6), with the reference of its checker written as immediate assertions
and every property above except the covers. The harness assumes only the
upstream rules: records come with room, late masks only for a late record
and only clearing bits, head steps only with a record, each step places a
weight or ends its pass, weights lie below OUT_CH in stream order, the head
step behind a pass end belongs to the next record, and the weight FIFO level
grows only by the stage's own pushes and falls by at most one per cycle.
Induction needs the held weight, the counters and all four records tied to
the reference. The reference keeps its records oldest first, and its record
i is compared with the stage's record at the head plus i. Four records
needed no further invariant, but with Yices the induction took about six
minutes, so the proof runs on Bitwuzla, where it takes about 20 seconds.
``formal_wdec_drop_cover`` (depth 8, about 10 seconds) reaches two steps
taken in one cycle with a live weight behind the void one, a late wait
released by the final mask, a second pass's record pushed while the first
pass drains, a step of that pass right behind the first pass's end, all four
records held while a pass drains, a late mask to a record behind the head,
two records owing a mask at once, two pushes behind a held weight with a
channel dead, a failed pass whose EOP carries its last live weight, and an
undecoded dead pass after a failed first pass.

The FIFO's own checker ``tv_fifo_2w_sva`` compares every entry read with a
reference queue fed by both write ports, and checks the level and that
neither port writes without room.

INT8 passes have a testbench section of their own, which runs after the
others and writes the slot afresh. Its reference computes each weight's
non-adjacent form with the textbook digit recurrence (take d = 2 - (w mod 4)
while w is odd, subtract it, halve), so it shares nothing with the
recoder. Two FC layers from 256 inputs to 64 and to 32 outputs hold every
INT8 value in every lane, with blocks of two words and of one. FC layers
with 12, 32, 33, 64, 130, 200 and 256 outputs and GRU gate passes (x then
h, x only and h only, H of 1, 24, 40 and 64) run with x masks of none dead,
all dead, half dead and one live, crossed with h masks of none dead, all
dead, half dead and the last dead, then back to back with sparse and INT4
dense passes, under random ready and grant, slow grants, long stretches of
``loop_term_ready`` low, and resets in mid-pass. Grants are checked against
the blocks of the elements each pass runs, and every pass at full rate
against the INT8 row of the pass time table. Four gate passes of a GRU step
with I = H = 64 (384 elements) run back to back in 1,540 cycles from the
first term to the last EOP, that is 4 cycles per element and one per EOP,
and with half of x dead 288 elements take 1,156 cycles.

The bound checker ``tv_wdec_dense8_sva`` keeps each pass's x and h masks
and checks every INT8 element against the weight bytes at the head of the
element FIFO: each cycle k carries only shifts 2k and 2k + 1, no lane gets a
digit next to its digit of the previous cycle, after four cycles each lane's
digits sum to its signed weight byte, the element's tags stay put over its
four cycles with ``first`` only in cycle 0 and ``last`` only in cycle 3, and
an EOP comes only between elements. It checks that every element sent is
live, or the pass's first element in a group with nothing live, that
``first`` and ``last`` sit on the lowest and highest live elements, and that
each INT8 drop report has its count.

.. list-table:: Cycles at full rate, three passes per layer
   :header-rows: 1

   * - Layer
     - Terms
     - Cycles
     - Idle cycles
   * - 3x3 conv, 8 to 16 channels, 50% zeros
     - 2487
     - 2487
     - 0
   * - 3x3 depthwise, 64 channels, 80% zeros
     - 552
     - 552
     - 0
   * - pointwise, 64 to 64 channels, 30% zeros
     - 13308
     - 13308
     - 0
   * - 5x5 conv, 256 to 4 channels, 93% zeros, two pruned filters
     - 4137
     - 4137
     - 0
   * - 3x3 conv, 4 to 8 channels, every weight -8
     - 867
     - 867
     - 0
   * - 1x1 depthwise, 96 channels, 70% zeros
     - 102
     - 102
     - 0
   * - FC, 48 inputs to 130 outputs
     - 795
     - 797
     - 2
   * - INT8 FC, 12 inputs to 130 outputs
     - 435
     - 435
     - 0
   * - INT8 GRU R pass, I = 16, H = 40
     - 675
     - 675
     - 0
   * - INT8 GRU NH pass, H = 1
     - 15
     - 16
     - 1

.. list-table:: Cycles at full rate, three passes per layer, exactly half the input channels dead
   :header-rows: 1

   * - Layer
     - Terms
     - Decoded weights
     - Dropped
     - Cycles
   * - 3x3 conv, 8 to 16 channels, 50% zeros
     - 1251
     - 1638
     - 804
     - 1251
   * - 3x3 depthwise, 64 channels, 80% zeros
     - 321
     - 357
     - 156
     - 324
   * - pointwise, 64 to 64 channels, 30% zeros
     - 6687
     - 8688
     - 4311
     - 6687
   * - 5x5 conv, 256 to 4 channels, 93% zeros, two pruned filters
     - 2130
     - 2709
     - 1317
     - 2130
   * - 3x3 conv, 4 to 8 channels, every weight -8
     - 435
     - 864
     - 432
     - 442
   * - 1x1 depthwise, 96 channels, 70% zeros
     - 63
     - 72
     - 24
     - 85
   * - FC, 48 inputs to 130 outputs
     - 396
     - 216
     - 216
     - 398

Decoded weights counts every nonzero weight the walk places, dropped or not,
and for FC the dense words fetched. Terms include the EOPs.
