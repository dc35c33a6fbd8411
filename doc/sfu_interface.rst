Dharan-EM stateful stage interface specification
================================================

The stateful stage follows the exact-match unit in the pipeline slice. Every
clock it can take one packet with a counter index, a meter index, a byte
length, a pre-color and a tag. A fixed number of cycles later it returns the
packet's color and tag. On the way it adds the packet to its counter (64-bit
packet and byte counts) and runs it through its meter, a two-rate
three-color marker as in RFC 2698, color-blind or color-aware. Software
reads, clears and writes counters and configures and reads meters through
descriptors on the stage's own 32-bit AXI4-Lite slave, and the stage runs
these operations in idle input cycles.

Everything seen at the ports and registers is given here. The design itself
is described in the stateful stage design notes.

Sizes
-----

The stage is one design read at one of several sizes. The size is fixed when
the design is read.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full
     - Layout
     - Narrow timestamp
     - Formal
   * - Counters (C)
     - 32,768
     - 1,024
     - 1,024
     - 4
   * - Meters (M)
     - 32,768
     - 1,024
     - 1,024
     - 4
   * - Packet and byte counter bits
     - 64, 64
     - 64, 64
     - 64, 64
     - 6, 8
   * - Length bits
     - 14
     - 14
     - 14
     - 3
   * - Timestamp bits (T)
     - 32
     - 32
     - 16
     - 8
   * - Fraction bits (F)
     - 22
     - 22
     - 22
     - 2
   * - Rate bits (integer, fraction)
     - 29 (7, 22)
     - 29 (7, 22)
     - 29 (7, 22)
     - 4 (2, 2)
   * - Largest burst (B\ :sub:`max`), bytes
     - 16,777,216
     - 16,777,216
     - 16,777,216
     - 16
   * - Token bits
     - 47
     - 47
     - 47
     - 7
   * - Refresh period (P), cycles
     - 2^14
     - 2^19
     - 2^3
     - 2^3

P is 2^(T - 3) / M, so the refresh walk visits every meter once in an
eighth of the timestamp's wrap. The narrow timestamp size exists for tests
of refresh and wrap and is not shipped. Everywhere below, the figures are
those of the full size unless a size is named.

Ports
-----

There is one clock and one reset. Every port is synchronous to the rising
edge of ``clk`` except ``rst_n``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 450 MHz nominal
   * - ``rst_n``
     - in
     - 1
     - Reset, active low, asserted asynchronously, released through a
       two-stage synchronizer
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``,
       ``s_axil_r*``
     -
     -
     - AXI4-Lite slave, 12-bit address, 32-bit data, ``awprot`` and
       ``arprot`` ignored
   * - ``sfu_in_valid``
     - in
     - 1
     - A packet in this cycle. There is no ready.
   * - ``sfu_in_ctr_en``
     - in
     - 1
     - Count the packet
   * - ``sfu_in_ctr_index``
     - in
     - 15
     - Counter index
   * - ``sfu_in_mtr_en``
     - in
     - 1
     - Meter the packet
   * - ``sfu_in_mtr_index``
     - in
     - 15
     - Meter index
   * - ``sfu_in_length``
     - in
     - 14
     - Packet length in bytes, 0 to 16,383
   * - ``sfu_in_color``
     - in
     - 2
     - Pre-color: 0 green, 1 yellow, 2 red (3 is read as red by a
       color-aware meter)
   * - ``sfu_in_tag``
     - in
     - 16
     - Tag, returned with the result
   * - ``sfu_out_valid``
     - out
     - 1
     - Result valid, high for one cycle per packet
   * - ``sfu_out_color``
     - out
     - 2
     - Color of the packet
   * - ``sfu_out_tag``
     - out
     - 16
     - Tag of the packet
   * - ``sfu_out_counted``
     - out
     - 1
     - The packet was added to its counter
   * - ``sfu_out_metered``
     - out
     - 1
     - The packet's color was decided by its meter
   * - ``sfu_slot_req``
     - out
     - 1
     - Request for one idle input cycle, high for single cycles, driven
       from a flop
   * - ``irq``
     - out
     - 1
     - Interrupt, level, active high, driven from a flop

Index widths are those of the size (10 at the layout size, 2 at the formal
size), and so is the length width.

Timing
------

Edges are counted from reset: the first rising edge of ``clk`` at which
``rst_n`` is sampled high is edge 1, and the internal reset releases after
edge 2. From edge 3 on, every rising edge is an accept edge and makes one
slot of the stage's pipeline. Accept edge *e* has the cycle stamp
``(e - 3) mod 2^32``, so edge 3 has stamp 0.

At an accept edge where ``sfu_in_valid`` is sampled high, the slot is a
packet. At one where it is sampled low (an idle input cycle), the stage
uses the slot for one of its own operations, if it has one waiting, or
leaves it empty. A slot's order among the slots is its order against every
other packet and operation, so an operation sees exactly the packets and
operations with a lower stamp.

The result of a packet sampled at edge *e* is on the output port in the
cycle that follows edge *e* + 8, with ``sfu_out_valid`` high for that one
cycle. The latency is 8 at every size and for every packet, whatever its
indices, its color, its meter's mode or the operations around it. Results
leave in order and the output port has no ready. ``sfu_out_valid`` is never
high in any other cycle.

Packets sampled while the internal reset is asserted are dropped without a
result. Reset also drops every packet in flight, so no result is returned
for a packet sampled before a reset.

Packets
-------

A packet is an init-time packet if it is sampled before initialisation
ends, which is at the accept edges with stamps 0 to I - 1 after a reset (I
is the init length, the larger of C and M, see Reset and initialisation).
Every later packet is a normal packet, also after the stamp wraps.

A normal packet with ``sfu_in_ctr_en`` high adds 1 to the packet count and
its length to the byte count of counter ``sfu_in_ctr_index``, both modulo
2^64, and returns ``sfu_out_counted`` high.

A normal packet with ``sfu_in_mtr_en`` high updates meter
``sfu_in_mtr_index`` as given under Meters. If that meter is enabled, the
packet returns the meter's color with ``sfu_out_metered`` high. If the
meter is disabled, or ``sfu_in_mtr_en`` is low, the packet returns its
pre-color unchanged (3 included) with ``sfu_out_metered`` low.

An init-time packet changes no counter and no meter, returns its pre-color
with ``sfu_out_counted`` and ``sfu_out_metered`` low, and counts in
CNT_INIT.

Counters
--------

Each counter holds a 64-bit packet count and a 64-bit byte count, both 0
after initialisation. At the formal size the widths are 6 and 8 bits.

Meters
------

Formats
~~~~~~~

Rates are in bytes per cycle and tokens in bytes, both as unsigned fixed
point numbers with F = 22 fraction bits. A rate unit is therefore 2^-22
bytes per cycle, which is 858.3 b/s at 450 MHz. A rate field holds 0 to
2^29 - 1 (up to 460.8 Gb/s at 450 MHz). Burst sizes are whole bytes, 0 to
2^24 (16 MiB). A token count is 47 bits and never exceeds its burst times
2^22. To set a rate of *r* bits per second at a clock of *f* Hz, software
writes round(*r* * 2^22 / (8 * *f*)):

.. list-table::
   :header-rows: 1

   * - Rate at 450 MHz
     - Field value
     - Rate it gives
   * - 1 Mb/s
     - 1,165
     - 0.99993 Mb/s
   * - 10 Mb/s
     - 11,651
     - 10.0001 Mb/s
   * - 1 Gb/s
     - 1,165,084
     - 1.00000 Gb/s
   * - 10 Gb/s
     - 11,650,844
     - 10.0000 Gb/s
   * - 100 Gb/s
     - 116,508,444
     - 100.000 Gb/s
   * - 400 Gb/s
     - 466,033,778
     - 400.0000 Gb/s

Rounding to the nearest unit puts any rate of 1 Mb/s or more within 0.05%.

Each meter holds a configuration and a state. The configuration is the
committed information rate CIR, the peak information rate PIR, the
committed and peak burst sizes CBS and PBS, an enable bit and a color-aware
bit. The state is the committed bucket Tc, the peak bucket Tp, a T-bit
timestamp and an enabled flag (the enable last written by MTR_SET). After
initialisation every field of both is 0, so every meter is disabled.

Refill
~~~~~~

Every slot that touches a meter (a normal packet with ``sfu_in_mtr_en``
high, whether the meter is enabled or not, a REFRESH, an MTR_SET and an
MTR_READ) first refills the meter's buckets to the slot's time. With *now*
the low T bits of the slot's stamp and *ts* the meter's timestamp, all
quantities in units of 2^-22 bytes:

* elapsed = (*now* - *ts*) mod 2^T
* Tc1 = min(Tc + CIR * elapsed, CBS * 2^22)
* Tp1 = min(Tp + PIR * elapsed, PBS * 2^22)

The products and sums are exact. The slot then sets *ts* to *now*. If no
slot touches a meter for 2^T cycles or more, elapsed wraps and the refill
comes out short; the refresh walk below prevents this while the stage gets
idle cycles.

Decision and debit
~~~~~~~~~~~~~~~~~~

A normal packet of length *n* bytes on an enabled meter is then colored as
in RFC 2698, with N = *n* * 2^22:

* Color-blind: red if Tp1 < N, else yellow if Tc1 < N, else green.
* Color-aware: red if the pre-color is red (2 or 3) or Tp1 < N, else
  yellow if the pre-color is yellow or Tc1 < N, else green.

A green packet takes N from both buckets, a yellow packet takes N from Tp
only, and a red packet takes nothing. The buckets after the debit are the
meter's new state. A packet on a disabled meter keeps Tc1 and Tp1 with no
debit.

For example, a color-blind meter with CIR = 1,165 (1 Mb/s), PIR = 2,330,
CBS = 3,000 and PBS = 6,000, refilled to Tc1 = 2,000 * 2^22 and
Tp1 = 6,000 * 2^22, colors a 1,500-byte packet green and leaves Tc = 500 *
2^22 and Tp = 4,500 * 2^22. A second 1,500-byte packet four cycles later
gains 4,660 and 9,320 units, far less than a byte, so it is yellow and
leaves Tp = 3,000 * 2^22 + 9,320.

Software operations
-------------------

Software writes a descriptor into the staging registers and then writes
DOORBELL, which copies the descriptor into the 8-entry command queue. The
staging registers keep their values. Operations leave the queue in order
and each gets exactly one completion in the 8-entry completion queue.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Name
     - Arguments
     - Result
   * - 1
     - CTR_READ
     - index, clear
     - OK with the packet and byte counts as of the operation's slot. With
       clear, the counter is 0 for every later slot.
   * - 2
     - CTR_WRITE
     - index, packets, bytes
     - OK. The counter holds the written counts for every later slot.
   * - 3
     - MTR_SET
     - index, CIR, PIR, CBS, PBS, enable, color-aware, fill
     - OK. The new configuration applies to every later slot.
   * - 4
     - MTR_READ
     - index
     - OK with the configuration and both buckets refilled to the
       operation's slot

Opcodes 0 and 5 to 15 are answered with BADCMD.

MTR_SET writes the configuration and then sets the state, with
*now* and *ts* as under Refill and every new value from the descriptor:

* With fill, or when the new enable is 1 and the meter's enabled flag is 0
  (it enables a disabled meter): Tc = CBS * 2^22 and Tp = PBS * 2^22.
* Otherwise, refilled at the new rates and clamped to the new bursts, with
  no debit: Tc = min(Tc + CIR * elapsed, CBS * 2^22) and likewise Tp with
  PIR and PBS.

In both cases *ts* becomes *now* and the enabled flag becomes the new
enable. Without fill, retuning an empty meter therefore leaves it empty
apart from the refill, so a controller that retunes often gains nothing.

MTR_READ refills the meter like any other slot (the refilled buckets are
written back with *ts* set to *now*) and returns the configuration and the
refilled Tc and Tp. On a disabled meter the refill uses the configured
rates as they are.

Argument checks
~~~~~~~~~~~~~~~

Fields of the descriptor that an operation does not use are ignored. Before
an operation runs, the command unit checks its descriptor and answers
BADARG without running it when:

* the index is C or more (CTR_READ, CTR_WRITE) or M or more (MTR_SET,
  MTR_READ);
* MTR_SET has CIR or PIR of 2^29 or more, CBS or PBS above 2^24, or PIR
  below CIR.

At the formal size the limits are those of its widths (rates below 2^4,
bursts up to 16). CTR_WRITE keeps the low bits of the written counts that
fit the counter widths.

Status codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Returned when
   * - 0
     - OK
     - The operation ran
   * - 9
     - BADCMD
     - Unknown opcode
   * - 10
     - BADARG
     - A field failed the argument checks

Placement of operations
~~~~~~~~~~~~~~~~~~~~~~~

Operations run in idle input cycles. The stage has two kinds of its own
work: software operations and REFRESH.

A software operation at the head of the command queue moves to the issue
register once initialisation has ended, the issue register is free or is
emptied in that cycle, and a completion entry is free for it (the completion
queue's entries plus the operations in the issue register, in flight or
answered and not yet queued are fewer than 8, counted at the start of the
cycle, so an entry that a CPL_POP performed in that cycle removes is free
from the next cycle). An operation that fails the checks leaves the queue
under the same conditions but is answered without a slot: the error bit of
IRQ_STATUS is set at that edge, and its completion enters the completion
queue at the same edge, or at a later one if a slot's completion enters at
that edge. Its completion has stamp 0 and can overtake the completions of
operations still in flight, so software should match completions to
descriptors by their software tag.

An operation in the issue register is injectable. It takes the slot of the
first idle input cycle in which no REFRESH is due. An operation whose
doorbell is performed in the cycle before edge *d*, with the queue ahead of
it empty, a completion entry free and initialisation over, is injectable
from the cycle after edge *d* + 1, so its slot is edge *d* + 2 at the
earliest. An operation doorbelled during initialisation moves to the issue
register at the edge with stamp I, so its slot is edge I + 1 at the
earliest.

The completion of an operation whose slot is edge *e* enters the completion
queue at edge *e* + 8, and a CPL register read performed in the cycle after
that edge sees it if it is at the head. Its CPL_STAMP is the stamp of edge
*e*, so software and a testbench can place it among the packets.

Refresh
~~~~~~~

A refresh walk keeps every meter's timestamp less than 2^T cycles old. At
every accept edge after initialisation (stamp I or later, also after the
stamp wraps) whose stamp is a multiple of P, a REFRESH falls due. A due REFRESH takes the slot of the first idle input
cycle at or after the edge at which it fell due, ahead of any software
operation. A REFRESH touches meter *k* mod M, where *k* counts the
REFRESHes run since reset, starting at 0. If a REFRESH falls due at an edge
while the previous one is still waiting from an earlier edge, the new one is
dropped and counted in CNT_REFRESH_DROP at that edge, even when the edge is
idle and the waiting one takes its slot. The waiting one keeps its meter.

A REFRESH refills its meter as under Refill, with no debit, and has no
completion. A refresh made in time changes no later color, because refills
add and saturate. As long as every interval of P cycles holds an idle input
cycle, no REFRESH is dropped and each runs less than P cycles after it falls
due. A walk over the M meters then takes M * P = 2^(T - 3) cycles, and a
meter goes at most (M + 1) * P - 1 cycles between two REFRESHes, because
each REFRESH can run anywhere in its period. With fewer idle cycles, REFRESHes are delayed or dropped, and a meter that
no slot touches for 2^T cycles refills short when next touched (see
Refill), exactly as the rules above predict.

Slot requests
~~~~~~~~~~~~~

The stage asks the pipeline head for idle input cycles with
``sfu_slot_req``. One request asks for exactly one idle cycle, which may
arrive many cycles later. ``sfu_slot_req`` is high in cycle *t* exactly
when both of these hold:

* in cycle *t* - 1, a REFRESH was waiting or fell due at the edge that ends
  that cycle, or a software operation was in the issue register;
* in cycles *t* - 15 to *t* - 1, ``sfu_slot_req`` was low and every input
  cycle held a packet (``sfu_in_valid`` high). Cycles before edge 3 count as
  idle input cycles.

So there is at most one request in any 16 cycles, counted from the last
request or the last idle input cycle, whichever is later, and none while
nothing is injectable: during initialisation, with the completion queue
full or with only invalid operations queued. A head that honors every
request gives up at most one cycle in 16. Idle cycles made upstream for
other reasons serve the stage just as well. Software progress depends on
idle input cycles: with none, no operation runs.

At the narrow timestamp and formal sizes P is 8 cycles, shorter than the
request gap. There a REFRESH is due at nearly every requested idle cycle and
takes it, so software operations run only in idle cycles made upstream for
other reasons. Tests at those sizes make such cycles.

Register map
------------

Registers are 32 bits wide at word-aligned offsets, and address bits [1:0]
are ignored. Bits not listed read 0 and ignore writes. A read or write of an
offset not in the map answers SLVERR, reads returning 0. Writes to
read-only registers are ignored and answer OKAY, and reads of write-only
registers return 0 with OKAY. Byte strobes apply to read-write registers
and to the write-one-to-clear bit of IRQ_STATUS. A write to DOORBELL or
CPL_POP acts whatever its strobes.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x44534611
     - [31:8] block identifier 0x445346 ("DSF" in ASCII), [7:4] major
       version, [3:0] minor version
   * - 0x004
     - BUILD
     - RO
     - size
     - [4:0] counter index bits, [12:8] meter index bits, [21:16]
       timestamp bits T, [28:24] refresh period exponent (P = 2^value)
   * - 0x008
     - GEOMETRY
     - RO
     - size
     - [4:0] latency, [11:8] command queue depth, [19:12] completion
       queue depth
   * - 0x010
     - STATUS
     - RO
     - 0
     - [0] initialisation done, [1] a REFRESH is waiting or falls due at
       the edge that ends the read's perform cycle, [31:16] meter of the
       next REFRESH
   * - 0x014
     - LEVELS
     - RO
     - 0
     - [3:0] command queue entries, [11:8] completion queue entries
   * - 0x018
     - IRQ_STATUS
     - RO, W1C
     - 0
     - [0] completion queue not empty (read only), [1] error, sticky,
       cleared by writing 1
   * - 0x01C
     - IRQ_ENABLE
     - RW
     - 0
     - [1:0] enables for the IRQ_STATUS bits
   * - 0x020
     - CNT_REFUSED
     - RO
     - 0
     - Doorbells refused on a full command queue
   * - 0x024
     - CNT_REFRESH_DROP
     - RO
     - 0
     - REFRESHes dropped because the previous one was still waiting
   * - 0x040, 0x044
     - CNT_GREEN_LO, CNT_GREEN_HI
     - RO
     - 0
     - Metered packets colored green, bits [31:0] and [63:32]
   * - 0x048, 0x04C
     - CNT_YELLOW_LO, CNT_YELLOW_HI
     - RO
     - 0
     - Metered packets colored yellow
   * - 0x050, 0x054
     - CNT_RED_LO, CNT_RED_HI
     - RO
     - 0
     - Metered packets colored red
   * - 0x058, 0x05C
     - CNT_INIT_LO, CNT_INIT_HI
     - RO
     - 0
     - Init-time packets
   * - 0x100
     - DESC_OP
     - RW
     - 0
     - [3:0] opcode, [31:16] software tag
   * - 0x104
     - DESC_INDEX
     - RW
     - 0
     - [15:0] index, [16] clear (CTR_READ), [17] fill (MTR_SET), [18]
       enable (MTR_SET), [19] color-aware (MTR_SET)
   * - 0x108, 0x10C
     - DESC_PKTS_LO, DESC_PKTS_HI
     - RW
     - 0
     - Packet count for CTR_WRITE, bits [31:0] and [63:32]
   * - 0x110, 0x114
     - DESC_BYTES_LO, DESC_BYTES_HI
     - RW
     - 0
     - Byte count for CTR_WRITE
   * - 0x118
     - DESC_CIR
     - RW
     - 0
     - [31:0] CIR for MTR_SET, rate units
       (every bit is held, so the argument checks see values out of
       range)
   * - 0x11C
     - DESC_PIR
     - RW
     - 0
     - [31:0] PIR for MTR_SET, rate units
       (every bit is held, so the argument checks see values out of
       range)
   * - 0x120
     - DESC_CBS
     - RW
     - 0
     - [31:0] CBS for MTR_SET, bytes
       (every bit is held, so the argument checks see values out of
       range)
   * - 0x124
     - DESC_PBS
     - RW
     - 0
     - [31:0] PBS for MTR_SET, bytes
       (every bit is held, so the argument checks see values out of
       range)
   * - 0x180
     - DOORBELL
     - WO
     -
     - Any write queues the staged descriptor
   * - 0x200
     - CPL_INFO
     - RO
     - 0
     - Head of the completion queue: [15:0] software tag, [19:16] opcode,
       [27:24] status, [31] valid (the queue is not empty)
   * - 0x204
     - CPL_STAMP
     - RO
     - 0
     - Cycle stamp of the operation's slot, 0 for BADCMD and BADARG
   * - 0x208, 0x20C
     - CPL_PKTS_LO, CPL_PKTS_HI
     - RO
     - 0
     - CTR_READ packet count
   * - 0x210, 0x214
     - CPL_BYTES_LO, CPL_BYTES_HI
     - RO
     - 0
     - CTR_READ byte count
   * - 0x218
     - CPL_CIR
     - RO
     - 0
     - MTR_READ CIR
   * - 0x21C
     - CPL_PIR
     - RO
     - 0
     - MTR_READ PIR
   * - 0x220
     - CPL_CBS
     - RO
     - 0
     - MTR_READ CBS
   * - 0x224
     - CPL_PBS
     - RO
     - 0
     - MTR_READ PBS
   * - 0x228
     - CPL_MTR_FLAGS
     - RO
     - 0
     - MTR_READ [0] enable, [1] color-aware
   * - 0x22C, 0x230
     - CPL_TC_LO, CPL_TC_HI
     - RO
     - 0
     - MTR_READ Tc in units of 2^-22 bytes, bits [31:0] and [46:32]
   * - 0x234, 0x238
     - CPL_TP_LO, CPL_TP_HI
     - RO
     - 0
     - MTR_READ Tp, likewise
   * - 0x23C
     - CPL_POP
     - WO
     -
     - Any write removes the head. It is ignored when the queue is empty
       at the start of the cycle in which it is performed, even if a
       completion enters the queue at the end of that cycle.

The head registers read 0 while the completion queue is empty, and fields
that do not apply to the head's operation read 0. The register header
``sw/dem_sfu_regs.h`` gives the same map.

A read of a CNT\_\ *x*\ _LO register returns bits [31:0] of the count and
latches bits [63:32] of the same count into a holding register, which
CNT\_\ *x*\ _HI returns, so a read of LO then HI never tears. Each count has
its own holding register. A packet whose result leaves in the cycle after
edge *e* + 8 is counted at edge *e* + 9.

The error bit of IRQ_STATUS is set by a refused doorbell and by a BADCMD or
BADARG completion. ``irq`` is high in the cycle after any IRQ_STATUS bit
and its enable are both set.

AXI4-Lite behaviour
~~~~~~~~~~~~~~~~~~~

The slave takes one write and one read at a time. AW and W may arrive in
either order or together. Each is accepted as it arrives, and neither
channel takes a second transfer until the B response of the first has been
accepted. A read address is not accepted while an R response is waiting.
B and R wait for ``bready`` and ``rready`` as long as needed.

A write is performed in the cycle after both its address and its data have
been accepted, and takes effect at the edge that ends that cycle. A read is
performed in the cycle after its address has been accepted. A read sees
every write performed in an earlier cycle and none performed in the same
cycle.

A doorbell to a full command queue answers SLVERR, queues nothing, counts
in CNT_REFUSED and sets the error bit. The queue is full when it holds 8
entries at the start of the cycle in which the doorbell is performed, even
if an operation leaves it in that cycle.

Reset and initialisation
------------------------

``rst_n`` asserts the internal reset at once and releases it after edge 2.
While the internal reset is asserted, every AXI ready, ``bvalid``,
``rvalid``, ``sfu_out_valid``, ``sfu_slot_req`` and ``irq`` is low, and no
packet is accepted.

Reset empties both queues and the issue register, drops every slot in
flight and every waiting REFRESH, and clears every register to its reset
value. After the internal reset releases, the stage writes a zero counter,
a zero meter configuration and a zero meter state at every index, one index
per cycle, at the accept edges with stamps 0 to I - 1, where the init
length I is the larger of C and M (32,768 at full size). STATUS bit 0 rises
in the cycle after the last of these edges. Packets sampled meanwhile are
init-time packets (see Packets). The AXI slave answers from edge 3 on, and
operations doorbelled meanwhile wait in the command queue. The first
REFRESH falls due at the first edge after initialisation whose stamp is a
multiple of P (stamp 32,768 at full size).

Meeting requests
----------------

Everything the stage does is ordered by slot. An operation runs in one slot
and sees, on its index, exactly the packets and operations of earlier
slots.

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Packets on one counter or meter in consecutive cycles, or at any
       distance
     - Each sees the state left by all earlier packets, as if the stage
       handled one packet at a time
   * - A CTR_READ and packets on one counter
     - The CTR_READ returns the counts of every packet with a lower stamp
       and none with a higher one
   * - A CTR_READ with clear under traffic on its counter
     - Packets with a lower stamp are in the returned counts, packets with
       a higher stamp count from zero, so the sum of every clearing read and
       a final read equals what was sent
   * - A CTR_WRITE under traffic
     - Packets with a higher stamp add to the written counts
   * - An MTR_SET under traffic on its meter
     - Packets with a lower stamp use the old configuration and state, and
       packets with a higher stamp the new configuration and the state that
       MTR_SET set
   * - An MTR_READ under traffic
     - The buckets as refilled to the operation's slot, after every packet
       with a lower stamp
   * - A REFRESH and a software operation both waiting in an idle cycle
     - The REFRESH takes the slot and the operation the next idle cycle
   * - A REFRESH falling due while one is waiting
     - The new one is dropped and counted
   * - A doorbell in the cycle an operation leaves a full command queue
     - The doorbell is refused
   * - A read of a completion head register in the cycle its CPL_POP is
       performed
     - The read returns the old head
   * - A completion push and a CPL_POP in the same cycle
     - Both take effect
   * - A BADCMD or BADARG answer at the edge where a slot's completion
       enters the completion queue
     - The slot's completion enters first, and the answer at the next edge
       that has no slot completion
   * - An AXI read and an AXI write performed in the same cycle
     - The read sees the state before the write
   * - An IRQ_STATUS write of 1 to the error bit in the cycle a new error
       sets it
     - The error bit stays set
   * - A read of CNT\_\ *x*\ _LO in the cycle the count changes
     - LO and the latched HI are those of the count before the change

Integration with the exact-match unit
-------------------------------------

The stage takes the exact-match unit's result port as its packet input,
cycle for cycle, so ``res_valid`` drives ``sfu_in_valid`` and ``res_tag``
drives ``sfu_in_tag``. Which action bits carry the indices is the
integrator's choice. In our example, in either build, the action's bits
[14:0] are the counter index, bit 15 the counter enable, bits [30:16] the
meter index and bit 31 the meter enable. A miss returns an action of 0, so
it is neither counted nor metered and keeps its pre-color. The packet length
and pre-color come from the parser. The exact-match latency is fixed, so the
parser's length and color are simply delayed by that many cycles (13 in the
flow build, 10 in the host build) to line up with the result.

The pipeline head honors a slot request by holding ``lkp_valid`` low for one
cycle at the exact-match unit's lookup port, so the parser must be able to
hold one key back. That cycle leaves the exact-match unit as a result cycle
with ``res_valid`` low, which is an idle input cycle for the stage. With the
request registered at the head, the round trip in the flow build is 14
cycles. The cycles in which the exact-match unit lowers ``lkp_ready`` for
its own updates reach the stage as idle cycles too and serve it without a
request.
