Activation buffers (tv_act)
===========================

tv_act holds the two activation buffers of the engine. Each buffer is 768
words of 64 bytes, split into an even-word bank and an odd-word bank of 384
rows each. Word ``w`` lives in bank ``w[0]`` at row ``w >> 1``. Every bank is a
one-port ``tv_ram_sp`` without a write mask, so every write is a whole word.

A layer reads one buffer and writes the other. Buffer 0 also receives the
feature copy at the start of a model.

Reads
-----

tv_loop asks for a buffer, a word ``w`` and a byte offset. tv_act reads words
``w`` and ``w+1`` in the same cycle. They always sit in different banks, so a
read never conflicts with itself. The two words form a 128-byte pair with word
``w`` in bytes 0 to 63, and lane ``j`` of the result is byte ``offset + j`` of
the pair. With ``loop_rd_bcast`` set, every lane instead gets byte ``offset``
of word ``w``, which is how the fully connected layers broadcast one input
element. The lane mask is applied last and in both modes, so a lane with its
mask bit set reads 0.

The read pipeline has four stages, and the result appears on ``act_out_*``
exactly four advancing cycles after the request was accepted.

.. list-table:: Read pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - Request accepted, both banks of the buffer enabled
   * - 1
     - RAM output valid, and copied into the hold register
   * - 2
     - Both words of the pair captured raw in flops
   * - 3
     - Pair ordered by ``w[0]`` and shifted by ``offset[5:3]`` eight-byte steps
   * - 4
     - Shifted by ``offset[2:0]`` bytes, broadcast, masked, registered on ``act_out``

We capture the RAM output before any logic touches it, because the macro's
clock-to-output delay leaves no room for the funnel in the same cycle. The tag
travels with the request and comes out unchanged.

While ``col_stall`` is 1 every stage holds and ``act_rd_ready`` is 0, so the
column sees the same term until it takes it. A cycle with ``col_stall`` at 1
does not count towards the four.

The RAM wrapper keeps its read data for one cycle only, and during a layer
overlap tv_post can write the buffer being read while the column stalls. A
stall that starts in the cycle after a read would therefore leave stage 1
without its data. To avoid this, the pair is always copied into a hold
register in that cycle, and stage 2 takes the copy instead of the RAM output
when the read has waited in stage 1. This costs no cycle.

Address range
-------------

Word addresses are 10 bits and ``w + 1`` is formed modulo 1024. Any address
above 767 reads row 383 of its own bank. The lanes that come from such a word
must be masked by tv_loop, and the clamp only keeps the access inside the
macro. This lets tv_loop pass a word of -1 as 1023. For example, a read of
word 1023 with offset 59 returns garbage in lanes 0 to 4 (masked by the loop)
and bytes 0 to 58 of word 0 in lanes 5 to 63.

Writes
------

tv_post writes whole words to either buffer through ``post_wr_*``, and tv_sched
writes the feature copy into buffer 0 through ``sched_copy_wr_*``. Writes are
always accepted. The two write ports are never active in the same cycle, and a
bound assertion checks it. If they were, the copy would win.

tv_act does not know which layer owns a buffer, and it never orders a read
against a write to the same word. That is the job of the layers. A layer
reads one buffer and writes the other, with one exception. A GRU reads its
input step and its state (the previous slot of its output ring) from the
buffer that it writes, and its one write goes to the new slot of the output
ring, a word it never reads. The engine buffer checker in ``tv_top`` asserts
both rules, and it also fails a GRU state read of a slot written in the
same hop or before the stream start.

A write occupies one bank of its buffer, but a read needs both, so a write to
buffer ``b`` forces ``act_rd_ready`` to 0 for a read of buffer ``b`` in that
cycle. The read waits and is retried by tv_loop in a later cycle. A read of
the other buffer proceeds in parallel. A write that lands after a read was
accepted does not change that read's data, even when it hits the bank that
was read while the read is held by a stall.

Zero flags
----------

tv_act keeps one zero flag for every word of both buffers, in flops. A write
through either port sets the flag of its word when all 64 bytes are 0 and
clears it otherwise, at the same clock edge as the RAM write. A write above
the last word lands in the last row of its bank, and the flag of that word
follows the same rule (a write to word 1023 sets or clears the flag of word
767). tv_loop uses the flags to find input channels that are zero over a
whole tile, and they are kept whether skipping is enabled or not.

tv_loop reads the flags through a window of 64 that always answers. It
presents ``loop_zf_buf`` and ``loop_zf_word`` in cycle n, and in cycle n + 1
bit ``k`` of ``act_zf_flags`` is the flag of word ``loop_zf_word + k`` as it
stood at the start of cycle n, so a write in cycle n is not seen. Bits that
fall past the last word are 0, and the window never wraps. For example, a
window at word 740 returns the flags of words 740 to 767 in bits 0 to 27 and
0 in bits 28 to 63. We select the buffer's flags and shift them with a
ten-stage log shifter that drops at each stage the bits no later stage can
bring into the window.

A fully connected layer needs to know which bytes of its input vector are 0,
which a word flag cannot tell. For this tv_loop makes a byte-zero read of a
word through ``loop_zb_*``. A request accepted in cycle n gives
``act_zb_valid`` for exactly one cycle in n + 3, with bit ``j`` of
``act_zb_zero`` set when byte ``j`` of the word is 0. Beside it,
``act_zb_bits`` carries bits 255:0 of the word as stored. tv_loop reads the
bitmap word of a streaming ring slot this way, where bit c is bit c & 7 of
byte c >> 3.

.. list-table:: Byte-zero pipeline
   :header-rows: 1

   * - Cycle
     - Work
   * - n
     - Request accepted, the word's bank enabled
   * - n + 1
     - RAM output captured raw in flops
   * - n + 2
     - One zero test per byte, registered
   * - n + 3
     - ``act_zb_valid``, ``act_zb_zero`` and ``act_zb_bits`` on the port

The read takes one bank in a cycle that the term reads and writes leave free.
``act_zb_ready`` is 0 in a cycle in which a term read is accepted
(``loop_rd_valid`` and ``act_rd_ready`` both 1) or a write goes to buffer
``loop_zb_buf``, and 1 in every other cycle. ``col_stall`` does not hold this
port, and its result is not frozen by a stall. An address above the last word
reads the last row of its bank, as a term read does.

A byte-zero read can hit a bank in the cycles in which a stall holds a term
read in stage 1. The term read has its pair in the hold register by then, so
its data does not change, just as under a write to the same bank.

Size
----

The parameter ``WORDS`` sets the words per buffer: an even number from 4 to
768, 768 by default, which is what the block uses. Each bank then has
``WORDS / 2`` rows and each buffer ``WORDS`` zero flags, and every rule above
holds with ``WORDS - 1`` in place of 767 and ``WORDS / 2 - 1`` in place of
383: any address above ``WORDS - 1`` reads or writes the last row of its bank,
and the flag window reads 0 past word ``WORDS - 1``. The ports keep their widths. Only
the layout run ``tv_act128`` uses another size (128 words, so each bank is
one pair of ``fakeram7_64x256`` macros and the unit holds eight instead of
sixteen), because the detailed routing of the full size does not fit beside
any other work in the machine's memory.

Reset
-----

``rst_n`` empties the read pipeline and the byte-zero pipeline, so
``act_out_valid`` and ``act_zb_valid`` are 0 during and right after reset, and
a request can be accepted in the first cycle after it. The buffers keep their
contents. Reset clears every zero flag and ``act_zf_flags``, because a cleared
flag only means that the word is not known to be zero.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``loop_rd_valid``, ``act_rd_ready``
     - in, out
     - 1
     - Read handshake. ``act_rd_ready = !col_stall && !(write to loop_rd_buf)``
   * - ``loop_rd_buf``
     - in
     - 1
     - Buffer to read
   * - ``loop_rd_word``
     - in
     - 10
     - First word of the pair
   * - ``loop_rd_offset``
     - in
     - 6
     - First byte of the result within the pair
   * - ``loop_rd_mask``
     - in
     - 64
     - 1 forces the lane to 0
   * - ``loop_rd_bcast``
     - in
     - 1
     - Broadcast byte ``offset`` of word ``w`` to every lane
   * - ``loop_rd_tag``
     - in
     - 290
     - Term tag, returned with the data
   * - ``col_stall``
     - in
     - 1
     - Freezes the read pipeline
   * - ``act_out_valid``, ``act_out_data``, ``act_out_tag``
     - out
     - 1, 512, 290
     - Result, byte ``j`` of ``act_out_data`` is lane ``j``
   * - ``post_wr_valid``, ``post_wr_buf``, ``post_wr_word``, ``post_wr_data``
     - in
     - 1, 1, 10, 512
     - Output word from tv_post
   * - ``sched_copy_wr_valid``, ``sched_copy_wr_word``, ``sched_copy_wr_data``
     - in
     - 1, 10, 512
     - Feature copy into buffer 0
   * - ``loop_zf_buf``, ``loop_zf_word``
     - in
     - 1, 10
     - Buffer and first word of the flag window
   * - ``act_zf_flags``
     - out
     - 64
     - Flag window, bit ``k`` is the flag of word ``loop_zf_word + k`` one
       cycle earlier, 0 past the last word
   * - ``loop_zb_valid``, ``act_zb_ready``
     - in, out
     - 1
     - Byte-zero handshake. ``act_zb_ready = !(term read accepted) && !(write
       to loop_zb_buf)``
   * - ``loop_zb_buf``, ``loop_zb_word``
     - in
     - 1, 10
     - Buffer and word of the byte-zero read
   * - ``act_zb_valid``, ``act_zb_zero``
     - out
     - 1, 64
     - Byte-zero result, bit ``j`` is 1 when byte ``j`` of the word is 0
   * - ``act_zb_bits``
     - out
     - 256
     - Bits 255:0 of the same word, valid with ``act_zb_valid``

Verification
------------

The unit test (``make test-act``) runs at 768 and at 128 words per buffer. It
drives random reads with random offsets, masks, broadcasts and tags, addresses
of the last word, 1023 and above the last word, random post
and copy writes to both buffers and random stalls, and compares every result
against a memory model. It also checks ``act_rd_ready`` every cycle and the
four-cycle latency of every read. Its banks use a strict RAM model with the
same module name as the behavioural one, whose output is right only in the
cycle after a read and inverted in every other cycle, so a stage that samples
the RAM late fails the compare. The test requires at least 1,000 reads that
stall in the cycle after their RAM read.

Its memory model also keeps the zero flags. About 30% of the written words are
all zero and 25% have a single nonzero byte. Every cycle the test asks for a
window at a random word, a quarter of them at or past the last word, and
checks ``act_zf_flags`` in the next cycle. Byte-zero reads, some of them above
the last word, are mixed with the term reads, writes and stalls, and the test
checks ``act_zb_ready`` every cycle and the result (``act_zb_zero`` and
``act_zb_bits``) and three-cycle latency of every read. It requires at least 1,000 byte-zero reads of the buffer of a term
read that a stall holds in stage 1, whose data must still be right.

The bound checker asserts the exclusive write ports, the ready rule, the held
request and output, and the latency. For the zero flags it asserts that every
write leaves its word's flag equal to the test of its data for zero, that
reset clears the flags, and the window, and for the byte-zero port the ready
rule, the exact three-cycle latency, and that bytes 0 to 31 of
``act_zb_bits`` are zero exactly where ``act_zb_zero`` says so.
