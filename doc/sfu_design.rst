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
