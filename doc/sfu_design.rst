Dharan-EM stateful stage design notes
=====================================

The stateful stage keeps a packet and a byte counter and an RFC 2698 meter
per flow, and updates them for one packet per clock. The state lives in
two-port memories that are read early in the pipeline and written late, so
a packet can meet older slots on the same index that have not written yet.
We close that gap with forwarding from a short history of loop results,
chosen by a distance that the read stage works out, so the only logic that
must close in one cycle is the loop stage itself. Software operations and
the meters' refresh ride in idle input cycles as ordinary slots, which
orders them against packets for free.

The ports, registers and rules that software and the pipeline head see are
in the stateful stage interface specification.

Block diagram
-------------

::

          AXI4-Lite                          packet in (valid, indices,
              |                              length, color, tag)
       +------v--------+  op offer, take           |
       | dem_sfu_cmd   |--------------+            |
       | regs, queues, |              v            v
       | refresh walk, |        +--------------------------+  _a
       | slot request  |        | dem_sfu_top: accept mux, |
       +------^--------+        | stamp, init sweep, spine |
              |                 +-----+--------------+-----+
              | completions,          |              |
              | colors                v              v
              |                 +-----------+  +-----------+
              |                 |dem_sfu_ctr|  |dem_sfu_mtr|  _r _q _m1.._m3 _l _w
              |                 | counters  |  | config,   |
              |                 |           |  | state,    |
              |                 |           |  | refill,   |
              |                 |           |  | tokens    |
              |                 +-----+-----+  +-----+-----+
              |                       |              |
              |                 +-----v--------------v-----+  _o
              +-----------------| output registers         |---> result
                                +--------------------------+

Pipeline
--------

Every accept edge makes one slot. Stage *k* below means *k* clock edges
after the accept edge, and a signal with a stage suffix belongs to the
slot that is in that stage in the current cycle.

.. list-table::
   :header-rows: 1

   * - Stage
     - Suffix
     - Edge
     - Work
   * - accept
     - ``_a``
     - 0
     - input registered, or an offered operation injected; stamp sampled
   * - read
     - ``_r``
     - 1
     - state memory read addresses; configuration read, or written by
       MTR_SET; index compare against the slots in ``_q`` to ``_w``
   * - data
     - ``_q``
     - 2
     - read data; meter timestamp chosen (forwarded or from memory);
       elapsed time
   * - multiply
     - ``_m1`` to ``_m3``
     - 3 to 5
     - refill products CIR * elapsed and PIR * elapsed, saturated; in
       ``_m3`` also A - N, A - burst and burst < N
   * - loop
     - ``_l``
     - 6
     - state chosen from the loop history or the memory data; counter
       adds; refill, color and debit
   * - write
     - ``_w``
     - 7
     - counter and meter state written back; completion handed to the
       command unit
   * - output
     - ``_o``
     - 8
     - result port registers

The stage numbers are ``SFU_STAGE_*`` in ``rtl/include/dem_sfu_defs.vh``.

Forwarding
~~~~~~~~~~

A slot reads its state at ``_r`` and writes it at ``_w``, six edges later.
A slot at ``_r`` therefore compares its index with the slots at ``_q``,
``_m1`` to ``_m3``, ``_l`` and ``_w`` (distances 1 to 6) that touch the
same counter or meter, and keeps the distance of the youngest match. The
slot at ``_w`` is included because the memory returns the old word when it
is read at the address being written. At ``_l`` the state comes from the
history entry at that distance, or from the memory word when there was no
match. The history is a shift register of the last six loop results, so the
loop is the history mux, the adds and one select.

The meter's timestamp needs no loop. Every slot that touches a meter sets
its timestamp to its own *now*, so when the youngest match is at distance
*d*, the elapsed time is simply *d*. The multipliers then sit wholly
outside the loop.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - top
     - ``dem_sfu_top``
     - reset synchronizer, accept mux and input registers, cycle stamp,
       init sweep, the spine (kind, tag, pre-color, init flag and stamp
       per stage), output registers
   * - counter pipeline
     - ``dem_sfu_ctr``
     - counter memory, index compare and distance, loop history, +1 and
       +length, CTR_READ with and without clear, CTR_WRITE
   * - meter pipeline
     - ``dem_sfu_mtr``
     - configuration memory, state memory, index compare, timestamp
       forward, refill multipliers, token loop, color
   * - command unit
     - ``dem_sfu_cmd``
     - AXI4-Lite registers through ``dem_cmd_axil``, command and
       completion queues, issue register, refresh walk, slot requests,
       global counts, interrupt
   * - two-port RAM
     - ``dem_ram_tp``
     - one read and one write port, behavioural model, or 1R1W register
       file macros in synthesis

Unit ports
~~~~~~~~~~

Inputs with the suffix ``_a`` come from the top's input registers and are
the slot in its accept cycle. Outputs with ``_w`` belong to the slot in its
write cycle and come from flops. Widths are given at full size. Each is a
localparam of ``dem_sfu_defs.vh`` (CI and MI are the index widths, T the
timestamp width), so the counters, for example, are 6 and 8 bits wide at the
formal size.

``dem_sfu_ctr``:

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``ctr_init_en``, ``ctr_init_index``
     - in
     - 1, CI
     - init sweep: write a zero counter at this index at the edge ending
       this cycle
   * - ``ctr_op_a``
     - in
     - 3
     - ``SFU_CTR_OP_*``: NONE, ADD (normal packet with counting), READ,
       CLEAR (read and clear), WRITE
   * - ``ctr_index_a``
     - in
     - CI
     - counter index
   * - ``ctr_length_a``
     - in
     - 14
     - packet length
   * - ``ctr_packets_a``, ``ctr_bytes_a``
     - in
     - 64, 64
     - counts for WRITE
   * - ``ctr_packets_w``, ``ctr_bytes_w``
     - out
     - 64, 64
     - counts before the slot's own change (the result of READ and
       CLEAR)

``dem_sfu_mtr``:

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``mtr_init_en``, ``mtr_init_index``
     - in
     - 1, MI
     - init sweep: write a zero configuration and state at this index at
       the edge ending this cycle
   * - ``mtr_op_a``
     - in
     - 3
     - ``SFU_MTR_OP_*``: NONE, PACKET (normal packet with metering),
       REFRESH, SET, READ
   * - ``mtr_index_a``
     - in
     - MI
     - meter index
   * - ``mtr_length_a``, ``mtr_color_a``
     - in
     - 14, 2
     - packet length and pre-color
   * - ``mtr_now_a``
     - in
     - T
     - low T bits of the slot's stamp
   * - ``mtr_fill_a``, ``mtr_cfg_a``
     - in
     - 1, 110
     - fill flag and new configuration for SET
   * - ``mtr_metered_w``
     - out
     - 1
     - PACKET on an enabled meter
   * - ``mtr_color_w``
     - out
     - 2
     - the meter's color, valid with ``mtr_metered_w``
   * - ``mtr_cfg_w``, ``mtr_tc_w``, ``mtr_tp_w``
     - out
     - 110, 47, 47
     - configuration and refilled buckets (the result of READ)

``dem_sfu_cmd``, besides the AXI4-Lite slave and ``irq``:

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``cmd_init_done``
     - in
     - 1
     - initialisation has ended
   * - ``cmd_stamp``
     - in
     - 32
     - stamp of the accept edge that ends this cycle
   * - ``cmd_in_idle``
     - in
     - 1
     - the accept edge that ends this cycle samples ``sfu_in_valid`` low
   * - ``cmd_slot_req``
     - out
     - 1
     - ``sfu_slot_req``, from a flop
   * - ``cmd_op_valid``
     - out
     - 1
     - an operation is offered for the accept edge that ends this cycle
   * - ``cmd_op_kind``
     - out
     - 3
     - ``SFU_KIND_REFRESH`` or the kind of a software operation
   * - ``cmd_op_tag``, ``cmd_op_index``
     - out
     - 16, 16
     - software tag and index (the meter index for REFRESH)
   * - ``cmd_op_clear``, ``cmd_op_fill``
     - out
     - 1, 1
     - flags of CTR_READ and MTR_SET
   * - ``cmd_op_packets``, ``cmd_op_bytes``, ``cmd_op_cfg``
     - out
     - 64, 64, 110
     - data of CTR_WRITE and MTR_SET
   * - ``cmd_op_take``
     - in
     - 1
     - the offered operation takes the slot of the edge that ends this
       cycle
   * - ``cmd_cpl_valid``
     - in
     - 1
     - a software operation is in its write cycle
   * - ``cmd_cpl_kind``, ``cmd_cpl_tag``, ``cmd_cpl_stamp``
     - in
     - 3, 16, 32
     - its kind, software tag and stamp
   * - ``cmd_cpl_packets``, ``cmd_cpl_bytes``
     - in
     - 64, 64
     - CTR_READ result
   * - ``cmd_cpl_cfg``, ``cmd_cpl_tc``, ``cmd_cpl_tp``
     - in
     - 110, 47, 47
     - MTR_READ result
   * - ``cmd_out_valid``, ``cmd_out_color``, ``cmd_out_metered``,
       ``cmd_out_init``
     - in
     - 1, 2, 1, 1
     - the output port's result and whether it is an init-time packet

``dem_ram_tp`` (parameters ``DEPTH``, ``WIDTH``):

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - reset, active low, asynchronous; the read data is zero until the
       next read, and a write in the cycle before it or while it is
       asserted may be lost
   * - ``ram_rd_en``, ``ram_rd_addr``
     - in
     - 1, log2 DEPTH
     - read at the edge ending this cycle
   * - ``ram_rd_data``
     - out
     - WIDTH
     - read data, from the cycle after the read until the next read
   * - ``ram_wr_en``, ``ram_wr_addr``, ``ram_wr_data``
     - in
     - 1, log2 DEPTH, WIDTH
     - write at the edge ending this cycle

A read of the address being written in the same cycle returns the old word.

In synthesis a memory over 4,096 bits is tiled from the platform's 1R1W
register file macros (``fakeregfile_128x64`` for the state memories, 512 of
them per memory at full size and 16 at the layout size). The macros do not
define a read and a write of the same word at one edge, so every write waits
a cycle in a register before it reaches its macro, and a read of that word
is answered from the register. A read enables one row of macros, and a
one-hot row register, copied for each 32-bit slice of the word, steers the
read data through an AND-OR tree.

Counter pipeline
----------------

At ``_l`` the state comes through a seven-input AND-OR mux whose one-hot
select was decoded at ``_m3`` from the distance found at ``_r``. Bit 0 picks
the memory word, carried along from ``_q``, and bit *d* the history entry of
the slot *d* ahead. The packet count adds 1 and the byte count the length in
a low field as wide as the length (14 bits). The 50 bits above are
incremented at the same time and chosen by the low carry, so no 64-bit carry
chain follows the mux. A one-hot op select then forms the loop result: the
sum for ADD, the state for READ, the written counts for WRITE and zero for
CLEAR. The loop result is history entry 1 and the write data at ``_w``.

Meter pipeline
--------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - ``_q``
     - elapsed is the distance of the youngest older slot on the meter, or
       (*now* - *ts*) mod 2^T from the state word, subtracted in halves
       with carry select; the configuration is the SET's own word or the
       memory word
   * - ``_m1``
     - rate (29 bits) and elapsed (32 bits) cut into 8-bit chunks, with one
       operand copy per chunk product, and the 16 products of 8 by 8 bits
       formed for each bucket
   * - ``_m2``
     - the products summed at their weights into one word
   * - ``_m3``
     - the clamp (a product that reaches the largest burst in token units
       fills any bucket) and one subtract each for A - N and A - B, and
       B - N and B < N
   * - ``_l``
     - one-hot history mux, then T + A, T + (A - N) and T + (A - B) per
       bucket, compares that decide capped (T + A >= B) and short (T + A < N
       or B < N), the color from these, the mode and the pre-color, and one
       four-way select per bucket among T + A, T + A - N, B and B - N
   * - ``_w``
     - the loop result, which is history entry 1, written back

An MTR_SET that fills, or that enables a meter whose state says disabled,
forces both buckets to their bursts. The enable last written by MTR_SET is
kept in the state word, so this decision uses forwarded state and needs no
read of the configuration memory, which MTR_SET writes in its own slot.

Command unit
------------

The descriptor checks run on the staging registers at the doorbell and are
queued with the descriptor as two bits, which keeps them off the issue
path. The queue head moves at an edge when initialisation is done, the
completion queue's level plus the reservation count is below 8, and the
issue register is empty or its operation is taken in that cycle. A failing
head moves under the same conditions and is answered instead of entering the
register. The reservation count rises at every move and falls at every push
into the completion queue, so it covers the issue register, the operations
in flight and the answers not yet pushed.

A BADCMD or BADARG answer is pushed at its move edge unless a slot's
completion arrives in that cycle. It then waits in an 8-entry answer queue
that drains in cycles without one. Every entry holds a reservation, so the
answer queue cannot overflow.

The offer on ``cmd_op_*`` is a 2:1 mux between the REFRESH (the waiting
flag, or a tick decoded from the low bits of the stamp) and the issue
register. ``sfu_slot_req`` is a flop, set when work is offered, the cycle
holds no request and no idle input, and a 4-bit count of such cycles has
reached 14. Any other cycle clears the count. Each global count is two
32-bit incrementers, and the high half steps on an all-ones flag of the low
half that is kept a cycle ahead, so the pair always reads as one value.

Synthesis
---------

``make synth-sfu`` synthesizes the stage at full size. It is built for a
2,020 ps period, so that the tool keeps 200 ps of the 2,220 ps clock rather
than trade it for area, and it keeps the register copies that the RTL makes
to share out heavy loads. Its timing report times against the SDC's
2,220 ps clock. The figures are in the README.
