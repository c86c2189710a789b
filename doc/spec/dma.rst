tv_dma
======

tv_dma loads model images over AXI4 into the three weight slots and serves the
engine's slot reads. A load reads the image in INCR bursts with up to four
bursts in flight, runs CRC-32 over the beats as they arrive, packs four beats
into each 256-bit slot word and writes the words into its own slot. The slot
turns valid only after the last beat, and only when every beat came back OKAY
and the trailer matches the CRC. Each slot is a 1024 x 256 one-port RAM
(``tv_ram_sp``). A fixed-priority arbiter gives the engine's three readers one
read per cycle from the slot that tv_sched selects. Everything runs on ``clk``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 32 8 10 50

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``arvalid``, ``arready``, ``araddr``, ``arlen``
     - out, in, out, out
     - 1, 1, 32, 8
     - AXI read address.
   * - ``arid``, ``arsize``, ``arburst``, ``arlock``, ``arcache``, ``arprot``
     - out
     - 4, 3, 2, 1, 4, 3
     - Constant: 0, 3 (8 bytes), INCR, 0, ``TV_AXI_CACHE`` (0b0011),
       ``TV_AXI_PROT`` (0).
   * - ``rvalid``, ``rready``, ``rdata``, ``rresp``, ``rlast``, ``rid``
     - in, out, in, in, in, in
     - 1, 1, 64, 2, 1, 4
     - AXI read data. ``rid`` is not used.
   * - ``reg_load_valid``, ``reg_load_slot``, ``reg_load_src``,
       ``reg_load_bytes``
     - in
     - 1, 2, 32, 16
     - Load request from tv_reg, one cycle, fields already checked.
   * - ``dma_load_done``, ``dma_load_status``
     - out
     - 1, 4
     - One-cycle completion with 0, ``LOAD_AXI`` (3) or ``LOAD_CRC`` (4).
   * - ``dma_slot_valid``
     - out
     - 3
     - Slot valid flags.
   * - ``sched_slot_sel``
     - in
     - 2
     - Slot the engine reads. 3 selects none.
   * - ``rd_req``, ``rd_addr``
     - in
     - 3, 30
     - Read requests and word addresses, packed {post, wdec, sched}, so
       reader 0 is tv_sched, 1 tv_wdec and 2 tv_post.
   * - ``dma_rd_gnt``, ``dma_rd_rvalid``, ``dma_rd_rdata``
     - out
     - 3, 3, 256
     - Grant, data valid per reader, and the shared read data.

Loads
-----

tv_reg sends a load only while no load runs. In the cycle after
``reg_load_valid`` the slot's valid flag is 0, and the first address is
presented one cycle after that. Addresses run from ``SRC`` upwards in bursts
of at most 16 beats. A burst also ends at the next 4 KB boundary, so it never
crosses one. For example, a 32768-byte image at 0x1FD0 starts with a 6-beat
burst to 0x1FFF and continues with 16-beat bursts from 0x2000.

A burst counts as in flight from the cycle its address is presented until the
cycle its ``rlast`` beat is taken. A new address is presented only while fewer
than four bursts are in flight, so at most four are ever accepted and
unfinished. ``araddr`` and ``arlen`` do not change while ``arvalid`` waits for
``arready``. ``rready`` is 0 in reset and 1 from the first rising edge after
reset on, so beats are never stalled.

Beat k of the image (bytes 8k to 8k+7) is registered in the cycle after it is
taken. In that cycle it updates the CRC, unless it is the last beat, and it is
placed in lane k mod 4 (bits 64(k mod 4)+63 to 64(k mod 4)) of slot word
k / 4. The word is written in the next cycle, after lane 3 or after the last
beat. Lanes after the last beat of a short final word are written as 0. Words
past the image keep their old contents.

The CRC is IEEE 802.3 CRC-32 (reflected, polynomial 0xEDB88320, initial value
and final XOR 0xFFFFFFFF) over bytes 0 to ``BYTES`` - 9, one 8-byte beat per
cycle, byte 0 of a beat first. The last beat is the trailer. Its bits 31:0 are
compared with the CRC, and bits 63:32 are not checked. Each of the 32 next-state
bits is an XOR of fixed state and data bits. The sets are computed at
elaboration from the serial definition, so synthesis sees flat XOR trees.

The load completes 4 cycles after its last beat is taken. In that cycle
``dma_load_done`` pulses, ``dma_load_status`` holds the outcome until the next
completion, and a successful load's valid flag rises. The status is

* ``LOAD_AXI`` if any beat came back with ``rresp[1]`` set (SLVERR or
  DECERR), whatever the CRC,
* otherwise ``LOAD_CRC`` if the trailer does not match,
* otherwise 0.

A failed load leaves its slot invalid. The other slots and their flags are
never touched by a load.

Bus errors
----------

No new address is presented after the cycle in which a beat with
``rresp[1]`` set is taken. An address that is already on the bus stays there
until it is accepted, as AXI requires. Every beat of every accepted burst is
still taken, and the load completes only once all of them have arrived, so no
beat of a failed load can reach a later one. A load of 32 KB that fails on its
first beat therefore still takes in up to four bursts.

Slot reads
----------

A reader raises its ``rd_req`` bit with its address. ``dma_rd_gnt`` is
combinational on the requests. Of the requesting readers, tv_wdec wins, then
tv_post, then tv_sched, and at most one bit is granted per cycle. The granted
address is read from slot ``sched_slot_sel`` in the grant cycle.
``dma_rd_rvalid`` of that reader pulses exactly 2 cycles after the grant, with
the word on ``dma_rd_rdata``. ``dma_rd_rdata`` holds its value until the next
read returns. With ``sched_slot_sel`` = 3 a grant still returns, with data 0.

The slot RAM has one port, so no grant is given in a cycle in which the running
load writes a word into the selected slot, which is at most one cycle in four.
A bound or running slot cannot be loaded (the load ends with ``LOAD_BUSY``), so
in normal operation the engine never waits for a load. Reads of other slots go
on while a load runs.

.. list-table:: Example: tv_wdec and tv_post request in cycle 10
   :header-rows: 1

   * - Cycle
     - ``rd_req``
     - ``dma_rd_gnt``
     - ``dma_rd_rvalid``
   * - 10
     - 110
     - 010 (wdec)
     - 000
   * - 11
     - 100
     - 100 (post)
     - 000
   * - 12
     - 000
     - 000
     - 010 (wdec data)
   * - 13
     - 000
     - 000
     - 100 (post data)

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - An engine read of the selected slot in a cycle in which the load writes
       that slot.
     - No grant in that cycle. The reader keeps requesting.
   * - SLVERR or DECERR on the trailer beat.
     - ``LOAD_AXI``.
   * - A bus error and a CRC mismatch in one load.
     - ``LOAD_AXI``.
   * - A reload of a valid slot.
     - The flag falls when the load starts and rises only if it succeeds.
   * - Reset with bursts in flight.
     - Every flag and counter clears, ``arvalid`` and ``rready`` go low and the
       slot contents stay. The interconnect must be reset with ``rst_n``. A
       load may start in the first cycle after reset.

Reset
-----

``rst_n`` clears ``dma_slot_valid``, ends any load without a completion and
holds ``arvalid``, ``rready``, ``dma_load_done`` and ``dma_rd_rvalid`` at 0.
The slot RAMs are not cleared.

Verification
------------

The unit testbench (``make test-dma``) contains an AXI memory model with random
``arready`` and ``rvalid`` delays, in-order data for the single ID, SLVERR and
DECERR injection at a chosen beat, and a reset input. Image trailers come from
a table-driven CRC-32 written in C. Three engine readers issue random requests
throughout, and every returned word is compared with the image the testbench
loaded. The run covers 72-byte and 32768-byte images, images crossing 4 KB
boundaries from unaligned starts, four bursts in flight, CRC mismatches in the
payload and in the trailer, bus errors on the first, a middle and the trailer
beat with bursts outstanding, reloads of a valid slot, reads held off by load
writes, and a reset with four bursts in flight followed by a load in the first
cycle after reset. The bound checker ``tv_dma_sva`` checks address stability,
the 4 KB rule, at most four bursts in flight, ``rready`` around reset, beat
accounting at completion, the grant rules and the read latency.
