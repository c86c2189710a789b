Multiplier column (tv_col)
==========================

tv_col has 64 lanes and two banks of 64 accumulators of 24 bits. A term from
tv_act carries one CSD digit (sign and shift) and 64 INT8 activations, one per
lane. Every lane shifts its activation left by the digit's shift, negates it
for a negative digit and adds it to its accumulator in the active bank. The
first term of a filter loads the accumulator instead of adding:

.. code-block:: text

   first term:  acc = +-(a << s)
   later terms: acc = acc +-(a << s)

Masked lanes arrive as 0 from tv_act. Pooling uses synthetic terms of +1 with
``s = 0``, and global pooling simply spans the whole plane between its first
and last term. The arithmetic is exact, and a bound assertion checks that no
accumulator leaves the 24-bit range.

In dense mode (``TV_TAG_DENSE``, fully connected and GRU layers) the
activation is broadcast and each lane takes its own digit from the tag
(``lane_nz``, ``lane_neg``, ``lane_shift``). A lane whose ``lane_nz`` bit is 0
adds nothing, or loads 0 on the first term. The term-wide sign and shift are
ignored.

The lane shift is 3 bits wide, from ``TV_TAG_LANE_SHIFT_LSB`` with lane ``j``
at bits ``3j`` to ``3j + 2``. INT4 dense terms use shifts 0 to 3 and INT8
dense terms 0 to 7, where cycle ``k`` of an element carries the digit of bit
pair ``k`` (shift ``2k`` or ``2k + 1``). Each lane forms its term in 16 bits
(``TV_COL_TERM_W``) before sign extension, because -128 << 7 = -16384 and its
negation both fit. For example, a lane with weight 107 = 2^7 - 2^4 - 2^2 -
2^0 and input -3 receives -(-3 << 0), -(-3 << 2), -(-3 << 4) and +(-3 << 7)
in the four cycles and ends the element at 107 x -3 = -321.

Accumulator bound
-----------------

No legal layer leaves the 24-bit range. A sparse or INT4 dense term adds at
most 128 x 8 per weight. An INT8 pass has at most 320 elements (I + H of a
GRU gate pass, and an INT8 fully connected layer has at most 256), each
adding at most 128 x 128 = 2^14 in magnitude, so a lane stays within 320 x
2^14 = 5,242,880, below 2^23 = 8,388,608. The bound checker recomputes every
lane in 32 bits and asserts that it stays inside 24 bits, and it also asserts
the INT8 bound of 5,242,880 on every dense bank.

A term is taken in every cycle where ``act_out_valid`` is 1 and ``col_stall``
is 0, and ``col_retire`` is 1 in exactly those cycles unless the item is an
end-of-pass token.

Banks and hand-off
------------------

Banks alternate per filter. When the last term of a filter is taken, that bank
is marked full, its token (bank, ``oc``, ``tile``, ``empty``) joins the hand-off
queue, and the next filter starts in the other bank in the next cycle. An
end-of-pass token joins the same queue, so tv_post sees banks and tokens in
the order the column finished them. ``empty`` is taken from the first term of
the filter.

The queue has four entries and holds at most two banks and two end-of-pass
tokens. Its head is offered on ``col_out_*`` and leaves when tv_post takes it
(``post_in_ready``). ``col_out_tile`` is the tag's tile field of the
filter's last term. In a GRU layer that field holds the pass number
(``TV_GRU_PASS_STATE`` to ``TV_GRU_PASS_NX``), so every GRU bank reaches
tv_post with its pass. ``col_out_acc`` is the bank itself, so it is stable until
the bank is taken.

Stall rule
----------

.. code-block:: text

   leaving   = col_out_valid && post_in_ready
   col_stall = act_out_valid &&
               (eop ? eop_tokens_queued == 2 && !(leaving && head is a token)
                    : first && bank_full[next_bank] &&
                      !(leaving && head is bank next_bank))

A bank that tv_post takes in cycle ``n`` can therefore receive a first term in
the same cycle. tv_post copies the old contents at the edge where the first
term is written. Every input of the rule comes straight from flops
(``post_in_ready`` from the staging flags of tv_post), because ``col_stall``
fans out to every enable of the tv_act read pipeline and to tv_loop.

With two banks a filter of two terms gives tv_post two cycles per bank, which
matches its rate, so a stream of two-term filters runs without a stall. A
stream of one-term filters, or empty filters that cost tv_post bias-only
tiles, stalls the column until tv_post catches up.

Reset
-----

``rst_n`` marks both banks free, empties the hand-off queue and selects bank 0
for the next filter. Accumulator contents are not reset, because a first term
always loads its bank.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``act_out_valid``, ``act_out_data``, ``act_out_tag``
     - in
     - 1, 512, 354
     - Term with its activations
   * - ``col_stall``
     - out
     - 1
     - Term at the input cannot be taken this cycle
   * - ``col_retire``
     - out
     - 1
     - A term (not an end-of-pass token) was accumulated
   * - ``col_out_valid``, ``post_in_ready``
     - out, in
     - 1
     - Hand-off handshake
   * - ``col_out_eop``
     - out
     - 1
     - The item is an end-of-pass token
   * - ``col_out_oc``, ``col_out_tile``, ``col_out_empty``
     - out
     - 8, 10, 9
     - Tag of the finished filter, or ``empty`` of the token
   * - ``col_out_acc``
     - out
     - 1536
     - Lane ``j`` in bits ``24j+23:24j``

Verification
------------

tv_col is tested together with tv_post (``make test-colpost``), see the
tv_post section. Its INT8 dense layers and GRU steps send every lane shift
from 0 to 7, and weights of -128 and 127 at 320 elements per pass. The bound
checker asserts the accumulator range and the INT8 bound, that filters
never interleave and that end-of-pass tokens come between filters, that a
first term never enters a full bank, the queue bounds, and the held hand-off.
