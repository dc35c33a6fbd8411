Dharan-EM interface specification
==================================

Dharan-EM is an exact-match table. A parser offers a key and a 16-bit tag on
the lookup port, and a fixed number of cycles later the block returns hit,
action, location and tag on the result port. Software changes the table
through command descriptors written over a 32-bit AXI4-Lite slave and reads
the answers from a completion queue. The table is four-way d-left hashed
over five physical ways, one of them a spare, with four-slot buckets and
16-bit digests, and a 32-entry stash behind them.

Everything a user sees at the ports and registers is given here. The design
itself is described in the design notes.

Builds
------

The block ships in two builds. A build is fixed when the design is read and
cannot be changed at run time.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Flow build
     - Host build
   * - Key bits (K)
     - 320
     - 128
   * - Action bits (A)
     - 64
     - 32
   * - Buckets per way
     - 2,048
     - 4,096
   * - Bucket index bits (B)
     - 11
     - 12
   * - Physical ways
     - 5
     - 5
   * - Slots per bucket
     - 4
     - 4
   * - Stash entries
     - 32
     - 32
   * - Lookup latency (L, cycles)
     - 13
     - 10
   * - Capacity of the four active ways
     - 32,768
     - 65,536

The same RTL can also be read at two reduced sizes, for the layout (256
buckets per way, B = 8) and for formal proofs (three physical ways, 8-bit
keys, 4-bit actions, four buckets, four stash entries). The latency is
always the number of 64-bit key chunks plus 8.

Ports
-----

There is one clock and one reset. All ports are synchronous to the rising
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
   * - ``lkp_valid``
     - in
     - 1
     - Lookup request valid
   * - ``lkp_ready``
     - out
     - 1
     - Lookup request ready, driven from a flop
   * - ``lkp_key``
     - in
     - K
     - Key
   * - ``lkp_tag``
     - in
     - 16
     - Tag, returned with the result
   * - ``res_valid``
     - out
     - 1
     - Result valid, high for one cycle per accepted lookup
   * - ``res_hit``
     - out
     - 1
     - The key is in the table
   * - ``res_action``
     - out
     - A
     - Action of the key
   * - ``res_way``
     - out
     - 3
     - Physical way of the hit
   * - ``res_bucket``
     - out
     - B
     - Bucket of the hit
   * - ``res_slot``
     - out
     - 2
     - Slot of the hit
   * - ``res_stash``
     - out
     - 1
     - The hit is in the stash
   * - ``res_stash_index``
     - out
     - 5
     - Stash entry of the hit
   * - ``res_tag``
     - out
     - 16
     - Tag of the lookup
   * - ``irq``
     - out
     - 1
     - Interrupt, level, active high, driven from a flop

Lookup port
-----------

A lookup is accepted at a rising edge where ``lkp_valid`` and ``lkp_ready``
are both high. The source may change or drop ``lkp_valid``, ``lkp_key`` and
``lkp_tag`` at any time. Unlike AXI, a request need not be held until it
is accepted.

The result of a lookup accepted at edge *e* is on the result port in the
cycle that follows edge *e* + L, with ``res_valid`` high for that one cycle.
Results leave in acceptance order and the port has no ready. ``res_valid``
is never high in any other cycle. The latency is the same for a hit, a miss,
a false digest match, a stash hit, and a lookup during a migration.

On a hit, ``res_action`` is the key's action. A hit in a way gives
``res_way``, ``res_bucket`` and ``res_slot`` with ``res_stash`` and
``res_stash_index`` zero. A hit in the stash gives ``res_stash`` high and
``res_stash_index``, with way, bucket and slot zero. On a miss every result
field but ``res_tag`` is zero. ``res_tag`` always returns the lookup's tag.

A lookup sees the table as it stood at one instant between its acceptance
and its result. Every table change is made in one update slot, and a lookup
sees either all of it or none of it. A present key yields exactly one hit.

``lkp_ready`` is low while the block is in reset or initialising (see
below). After that, the update engine lowers it for single cycles to take
pipeline slots for its own reads and writes. It does so only while it has
work in progress or waiting, and never in two cycles that are fewer than 16
cycles apart, so any 16 consecutive cycles hold at least 15 with
``lkp_ready`` high. With no work pending, ``lkp_ready`` stays high.

Hash function
-------------

Each physical way hashes the key with its own CRC configuration: a
polynomial P of degree d (1 to 32), an initial value I, an output XOR value
X and a reflect flag R. P holds the coefficients of x^0 to x^(d-1), the
x^d term being implied. Only the d low bits of P, I and X are used.

The message is the key zero-extended to a multiple of 64 bits. Byte *i* of
the message is ``key[8i+7:8i]``, and bytes are hashed in the order 0, 1,
2 and so on. The CRC is then, bit-serially:

* R = 0: a d-bit register r starts at I. For each byte, for its bits 7 down
  to 0, ``fb = r[d-1] ^ bit``, ``r = (r << 1)`` kept to d bits, and if fb
  is set ``r ^= P``.
* R = 1: r starts at I with its d bits reversed. For each byte, for its bits
  0 up to 7, ``fb = r[0] ^ bit``, ``r = r >> 1``, and if fb is set r is
  XORed with P with its d bits reversed.

The result is ``crc = r ^ X``. These are the usual catalogue semantics, so
P = 0x04C11DB7, d = 32, I = X = 0xFFFFFFFF and R = 1 give zlib's crc32 of
the key's bytes. The way's bucket index is ``crc[B-1:0]`` and its digest is
``crc[B+15:B]``, which is why d must be at least B + 16.

After reset the five ways hold these configurations, all of degree 32:

.. list-table::
   :header-rows: 1

   * - Way
     - Catalogue name
     - P
     - I
     - X
     - R
   * - 0
     - CRC-32/ISO-HDLC
     - 0x04C11DB7
     - 0xFFFFFFFF
     - 0xFFFFFFFF
     - 1
   * - 1
     - CRC-32/ISCSI
     - 0x1EDC6F41
     - 0xFFFFFFFF
     - 0xFFFFFFFF
     - 1
   * - 2
     - CRC-32/BASE91-D
     - 0xA833982B
     - 0xFFFFFFFF
     - 0xFFFFFFFF
     - 1
   * - 3
     - CRC-32/AIXM
     - 0x814141AB
     - 0x00000000
     - 0x00000000
     - 0
   * - 4
     - CRC-32/AUTOSAR
     - 0xF4ACFB13
     - 0xFFFFFFFF
     - 0xFFFFFFFF
     - 1

At the formal size the first three rows apply.

Table
-----

Each physical way holds 2^B buckets of four slots. A slot holds a key, its
action and, in the bucket, a valid bit and the key's 16-bit digest in that
way. Every bucket also stores its occupancy, the number of valid slots. The
table keeps these invariants at all times:

* a key is held at most once in the ways and the stash together;
* within one bucket no two valid slots hold the same digest;
* a bucket's occupancy equals its number of valid slots.

The stash holds up to 32 entries of key and action, for keys that found no
place in their buckets. Entries stay in the stash until they are deleted.

Way roles
~~~~~~~~~

Four ways are active and one is the spare. After reset ways 0 to 3 are
active and way 4 is the spare (at the formal size, ways 0 and 1 and spare
way 2). Lookups and commands probe the active ways and the stash. During a
migration (a REHASH of way f into the spare s, running or paused) they
probe the spare as well,
and placements use the three other active ways and the spare instead of
the four active ways. When the walk has emptied way f, s becomes active in
its place and f becomes the spare.

Placement
~~~~~~~~~

An INSERT (and each move of a migration) places a key by this rule. The
candidate ways are the four active ways, or during a migration the three
other active ways and the spare. In candidate way w the key's candidate
bucket is its bucket index in w.

1. A candidate bucket is eligible if its occupancy is below four and none
   of its valid slots holds the key's digest in that way.
2. If any candidate bucket is eligible, the key goes to the eligible bucket
   with the lowest occupancy, ties going to the lowest physical way number,
   into its lowest free slot.
3. Otherwise one relocation is tried per candidate way, in increasing
   physical way order. In way w the victim is the slot of the key's
   candidate bucket that holds the key's digest, if there is one, and
   otherwise slot ``digest[1:0]`` of the key's digest in w. The victim can
   move if one of its own candidate buckets in the other candidate ways
   (ways other than w) is eligible for it under rule 1. For the first
   victim that can move, the victim goes to its eligible bucket with the
   lowest occupancy (ties to the lowest way), into its lowest free slot,
   and the new key takes the victim's slot in w. Both changes are made in
   one update slot.
4. Otherwise the key goes to the lowest free stash entry.
5. With the stash full too, nothing changes.

For example, a key whose candidate buckets in ways 0 to 3 have occupancies
4, 2, 2 and 3 goes to way 1, provided its digest is not already in that
bucket.

Commands
--------

Software writes a descriptor into the staging registers and then writes the
doorbell, which copies the descriptor into the 8-entry command queue. The
staging registers keep their values, so a descriptor can be reused. Commands
run one at a time in queue order, and each completion is pushed into the
8-entry completion queue no later than the cycle in which the next command
starts, except for REHASH (see below). Because the command unit answers
BADCMD and BADARG itself, such a completion can overtake the immediate
answer (BUSY or BADARG) of a REHASH just ahead of it, so software should
match completions to commands by their software tag. One completion entry is
held for a REHASH from the cycle it starts until its completion is pushed,
which for a walk is when the walk ends or pauses. A command starts only when
an entry beyond the held one is free, so with a walk running and 7
completions unread the next command waits until software pops one, and the
REHASH's own completion can become the eighth. Commands wait in the queue
until the table is ready after reset.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Name
     - Arguments
     - Results
   * - 1
     - SEARCH
     - key
     - HIT with action and location, MISS
   * - 2
     - INSERT
     - key, action
     - OK with location, EXISTS with location, STASHED with stash index,
       FULL
   * - 3
     - DELETE
     - key
     - OK with the location it had, NOTFOUND
   * - 4
     - MODIFY
     - key, action
     - OK with location, NOTFOUND
   * - 5
     - LOADPOLY
     - way, degree, polynomial, init, xorout, reflect
     - OK, BUSY
   * - 6
     - REHASH
     - from, to
     - OK with move count, STASHFULL with move count, BUSY

Opcodes 0 and 7 to 15 are answered with BADCMD.

SEARCH, DELETE and MODIFY find a key in every probed way and the stash.
MODIFY changes only the action. INSERT of a key that is present returns
EXISTS with its location and changes nothing. Otherwise it places the key
by the rule above and returns OK with the new key's location, STASHED with
its stash entry, or FULL.

LOADPOLY loads a new hash configuration into one way. Only the spare takes
one, because the spare is not probed by lookups outside a migration. It
returns BUSY for an active way and while a migration is running or paused.
It completes only once the way's matrix is fully written, and the block
starts nothing else in the meantime.

REHASH from=f to=s moves every entry of active way f into the spare s under
the spare's configuration, placing each one by the placement rule, and then
swaps the two roles. It starts the walk and completes only when the walk
ends, so commands behind it run and complete while it works. The walk visits
every bucket of f in order and moves the entries of a bucket lowest slot
first. A move clears the entry from f in the same update slot that places
it, so no lookup ever sees the key in both ways or in neither. When f is
empty the roles swap and REHASH completes with OK and the number of entries
moved. If an entry finds no place and the stash is full, the walk pauses at
that entry and REHASH completes with STASHFULL and the moves so far. The
pause is decided when the walk step that probes that entry finds no place.
At most one command or learn insert can start after that step and before the
REHASH completes, and it takes a lower number than the REHASH, so a stash
entry can be free when STASHFULL is read. Software then sends the REHASH
again. The move count always runs from the start of the walk, across
resumes, and the completion of a resumed walk carries the software tag of
the REHASH that resumed it. A resume with no room freed pauses again at once
and completes with STASHFULL and the same move count. Nothing is lost, and
lookups keep probing both ways. Software frees space (for example by
deleting stashed keys) and sends the same REHASH again to resume. While a
walk runs, any REHASH returns BUSY. While one is paused, a REHASH naming the
same f and s resumes it, and any other returns BUSY. With no migration, a
REHASH whose f is the spare or whose s is not the spare returns BADARG.

Argument checks
~~~~~~~~~~~~~~~

Fields of DESC_ARG that a command does not use are ignored. The command
unit checks the descriptor alone before a command starts and answers
BADARG without running it when:

* LOADPOLY names a way of 5 or more, or a degree below B + 16 or above 32;
* REHASH names a from or to way of 5 or more, or the same way twice.

At the formal size the way limit is 3.

Sequence numbers
~~~~~~~~~~~~~~~~

Every operation that the update engine commits takes the next value of a
16-bit sequence number, which starts at 0 after reset (so the first
operation takes 1) and wraps. These operations are the commands it runs,
whatever their status (except BADCMD and BADARG), each learn insert and
each move of a migration walk, and the start and each resume of a walk
(below). Moves and walk starts have no completion of their own, so they
show as gaps between the numbers of completions and events. A
REHASH takes its number when its walk ends or pauses. BADCMD and BADARG
completions take no number and report 0, also where the update engine
finds the BADARG of a REHASH from the roles. A completion is queued no
earlier than the update slot that makes its change visible to lookups, so
a lookup accepted after software has read a completion sees that command's
effect. The SEQ register gives the last number taken, and a number is taken
no later than the slot that makes its operation visible to lookups.

The start of a REHASH walk, and each resume of a paused walk, also takes
the next number. It is taken when the update engine accepts the REHASH,
before the walk's first slot, so every move of that part of the walk has a
higher number, and SEQ shows it as the last number taken. The REHASH
completion that ends or pauses that part of the walk reports it in
CPL_WALK_SEQ, which reads 0 for every other completion. A REHASH answered
BUSY or BADARG takes no walk number. For example, a REHASH from=1 to=4
accepted while SEQ reads 41 takes 42 for the start of its walk, its moves
and the operations that run beside them take 43 onward, and its completion
carries CPL_WALK_SEQ 42 and, in CPL_SEQ, the number it takes when the walk
ends.

Round-robin gives the walk at most one command and one learn insert between
two of its steps, where a step either moves one entry or finds the walk's
bucket empty and goes on to the next, so one part of a walk spans fewer than
65,536 numbers in both builds, and CPL_WALK_SEQ is read as the latest number
at or below the same completion's CPL_SEQ.

Because the walk order is fixed, the table after any sequence number can be
worked out by applying the completed commands and the moves in number
order.

Status codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Returned when
   * - 0
     - OK
     - INSERT placed the key, DELETE or MODIFY found it, LOADPOLY loaded,
       REHASH finished
   * - 1
     - EXISTS
     - INSERT found the key present
   * - 2
     - STASHED
     - INSERT placed the key in the stash
   * - 3
     - FULL
     - INSERT found no bucket, no relocation and no free stash entry
   * - 4
     - NOTFOUND
     - DELETE or MODIFY did not find the key
   * - 5
     - HIT
     - SEARCH found the key
   * - 6
     - MISS
     - SEARCH did not find the key
   * - 7
     - BUSY
     - LOADPOLY to a way that is not the spare or during a migration;
       REHASH during a running walk, or during a paused one with other ways
   * - 8
     - STASHFULL
     - REHASH paused because an entry found no place with the stash full
   * - 9
     - BADCMD
     - Unknown opcode
   * - 10
     - BADARG
     - A field failed the argument checks, or a REHASH with no migration
       named a from way that is the spare or a to way that is not

Completion fields
~~~~~~~~~~~~~~~~~

Every completion carries the descriptor's software tag and opcode, its
status and its sequence number. The location is given for OK of INSERT,
DELETE and MODIFY, for EXISTS and for HIT: way, bucket and slot for a key
in a way, or the stash flag and index for a key in the stash (also for
STASHED). The action is given for HIT only. REHASH gives the move count
and, in CPL_WALK_SEQ, the number taken by the start or resume of the walk.
Fields that do not apply read 0.

Learning (flow build)
---------------------

In the flow build a lookup that misses can teach the table its key. The
tag's bits [15:12] select one of 16 learn profiles, each with an enable
bit and a default action. A lookup that misses under an enabled profile
offers its key to the learn unit as its result leaves the select stage.
The enable is read in the cycle the miss is at the select stage, so a
write of LRN_PROFILE performed in an earlier cycle applies to that miss and
one performed in that cycle does not.

The learn unit holds up to 16 pending keys. A key that is already pending
is dropped without a count, also when all 16 entries are in use, so
back-to-back misses of one new key learn it once. A miss counts as a
duplicate if its key was pending in the cycle its result was at the select
stage (also when that entry was released in the same cycle) or was taken
by the miss one cycle ahead of it. The test for 16 entries in use is made
one cycle later. It counts the entries in use at the start of that cycle,
so an entry taken by the miss one cycle ahead counts as in use and one
released in that cycle does not count as free. A new key is queued for an
INSERT with its profile's default action, which the update engine runs
like any other INSERT and which takes a sequence number. Before the insert
is issued, an entry of the 16-entry event queue is reserved for its
outcome. The key stays pending until the insert's last slot has passed the
select stage, whatever the outcome, so a miss of the same key that was
accepted before the insert's write cannot learn it twice, and no outcome
leaves a key pending.

Each learn insert posts one event with the key, the INSERT's status (OK,
EXISTS, STASHED or FULL), the location as for an INSERT completion, the
profile and the sequence number. A miss that finds all 16 pending entries
in use is dropped and counted: in CNT_LRN_EVT_DROP if every event entry
holds an event or is reserved at that moment, otherwise in
CNT_LRN_CAM_DROP. A full event queue
therefore stops learning until software pops events, and lookups are
never held up by learning.

A profile's default action is changed as a whole. A write of
LRN_ACTION\ *p*\ _0 goes to a staging register of profile p and has no effect
on learning. A write of LRN_ACTION\ *p*\ _1 commits both words to the profile
in one cycle, the staged bits [31:0] together with its own data as bits
[63:32]. It commits whatever its byte strobes, which select only the bytes
of bits [63:32] that take the new data. A read of LRN_ACTION\ *p*\ _0 returns
the staged value (the last value written), and a read of LRN_ACTION\ *p*\ _1
returns the committed bits [63:32]. To change an action, software writes
LRN_ACTION\ *p*\ _0 and then LRN_ACTION\ *p*\ _1. For example, with profile 5
holding 0x11111111_22222222, a write of 0x33333333 to LRN_ACTION5_0 leaves
0x11111111_22222222 in use, and a following write of 0x44444444 to
LRN_ACTION5_1 puts 0x44444444_33333333 in use from the next cycle. No insert
is ever issued with a mix of the two.

The default action is read from the profile when the insert is issued, so
a commit while keys are pending changes the action they are learned with.
The cycle in which an insert is issued is not visible at the ports, so a
key that is pending when its profile's action is committed is learned with
either the whole old action or the whole new one. A key that becomes
pending in the cycle of the commit (its miss is at the select stage in the
cycle the LRN_ACTION\ *p*\ _1 write is performed) or later is learned with
the new action.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x300 + 16p
     - LRN_PROFILE\ *p*
     - RW
     - 0
     - [0] learn enable of profile p (p from 0 to 15)
   * - 0x304 + 16p
     - LRN_ACTION\ *p*\ _0
     - RW
     - 0
     - Default action bits [31:0] of profile p, held in a staging register
       until LRN_ACTION\ *p*\ _1 is written. Reads return the staged value.
   * - 0x308 + 16p
     - LRN_ACTION\ *p*\ _1
     - RW
     - 0
     - Default action bits [63:32] of profile p. A write commits them
       together with the staged bits [31:0].
   * - 0x400
     - EVT_INFO
     - RO
     - 0
     - Head of the event queue: [3:0] status, [11:8] profile, [31] valid
       (the queue is not empty)
   * - 0x404
     - EVT_SEQ
     - RO
     - 0
     - [15:0] sequence number of the learn insert
   * - 0x408
     - EVT_LOC
     - RO
     - 0
     - Location, in the format of CPL_LOC
   * - 0x40C
     - CNT_LRN_CAM_DROP
     - RO
     - 0
     - Misses dropped with every pending entry in use and an event entry
       free
   * - 0x410
     - CNT_LRN_EVT_DROP
     - RO
     - 0
     - Misses dropped with every pending entry in use and every event
       entry holding an event or reserved
   * - 0x41C
     - EVT_POP
     - WO
     - 
     - Any write removes the head. It is ignored when the queue is empty.
   * - 0x440 + 4n
     - EVT_KEY\ *n*
     - RO
     - 0
     - Key bits [32n+31:32n] of the head event, n below 10

The head registers read 0 while the event queue is empty. In the host
build there is no learn unit: offsets 0x300 to 0x4FF answer SLVERR,
BUILD bit 25 reads 0, the event queue fields of GEOMETRY and LEVELS read 0
and IRQ_STATUS bit 1 stays 0. In the flow build BUILD bit 25 reads 1 and
GEOMETRY gives an event queue depth of 16.

Sequence numbers of learn inserts show as gaps between completions, like
migration moves, and the events give them. An event is queued no earlier
than the slot that makes its insert visible to lookups, and before the
completion or event of any higher-numbered operation. An event entry is
reserved when the insert is issued, not when its key becomes pending. A
key that is pending counts as a duplicate whatever profile its new miss
came under, and its event shows the profile of the miss that made it
pending.


Registers
---------

Registers are 32 bits wide at word-aligned offsets, and address bits [1:0]
are ignored. Bits not listed read 0 and ignore writes. A read or write of an
offset not in the map answers SLVERR, reads returning 0. Writes to
read-only registers are ignored and answer OKAY, and reads of write-only
registers return 0 with OKAY. Byte strobes apply to read-write registers
and to the write-one-to-clear bits of IRQ_STATUS. A write to DOORBELL,
CPL_POP or EVT_POP acts whatever its strobes.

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
     - 0x44454D10
     - [31:8] block identifier 0x44454D ("DEM" in ASCII), [7:4] major
       version, [3:0] minor version (1.0 in this release)
   * - 0x004
     - BUILD
     - RO
     - build
     - [9:0] key bits, [17:10] action bits, [21:18] bucket index bits,
       [24:22] physical ways, [25] learn unit present, [31:26] stash
       entries
   * - 0x008
     - GEOMETRY
     - RO
     - build
     - [4:0] lookup latency, [11:8] command queue depth, [19:12]
       completion queue depth, [27:20] event queue depth (0 where there is
       no event queue)
   * - 0x010
     - STATUS
     - RO
     - 0x00000040
     - [0] table ready, [1] update engine busy: running a command, a
       learn insert or one step of a walk, including a LOADPOLY's wait for
       its matrix (it reads 0 for at least one cycle between two of these,
       so also between the steps of a running walk), [6:4] spare way, [9:8]
       migration state (0 idle, 1 running, 2 paused), [14:12] migration
       from way (kept after the walk ends), [21:16] stash entries in use
   * - 0x014
     - LEVELS
     - RO
     - 0
     - [3:0] command queue entries, [11:8] completion queue entries,
       [20:16] event queue entries
   * - 0x018
     - IRQ_STATUS
     - RO, W1C
     - 0
     - [0] completion queue not empty (read only), [1] event queue not
       empty (read only), [2] error, sticky, cleared by writing 1
   * - 0x01C
     - IRQ_ENABLE
     - RW
     - 0
     - [2:0] enables for the IRQ_STATUS bits
   * - 0x020
     - CNT_LOOKUP
     - RO
     - 0
     - Lookup results returned
   * - 0x024
     - CNT_HIT
     - RO
     - 0
     - Lookup results with hit
   * - 0x028
     - CNT_MISS
     - RO
     - 0
     - Lookup results with miss
   * - 0x02C
     - CNT_REFUSED
     - RO
     - 0
     - Doorbells refused on a full command queue
   * - 0x030
     - SEQ
     - RO
     - 0
     - [15:0] last sequence number taken
   * - 0x100
     - DESC_OP
     - RW
     - 0
     - [3:0] opcode, [31:16] software tag
   * - 0x104
     - DESC_ARG
     - RW
     - 0
     - [2:0] way (LOADPOLY) or from way (REHASH), [6:4] to way (REHASH),
       [13:8] degree, [16] reflect
   * - 0x108
     - DESC_POLY
     - RW
     - 0
     - Polynomial
   * - 0x10C
     - DESC_INIT
     - RW
     - 0
     - Initial value
   * - 0x110
     - DESC_XOROUT
     - RW
     - 0
     - Output XOR value
   * - 0x120 + 4n
     - DESC_ACTION\ *n*
     - RW
     - 0
     - Action bits [32n+31:32n], n below A/32 rounded up
   * - 0x140 + 4n
     - DESC_KEY\ *n*
     - RW
     - 0
     - Key bits [32n+31:32n], n below K/32 rounded up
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
     - CPL_SEQ
     - RO
     - 0
     - [15:0] sequence number
   * - 0x208
     - CPL_LOC
     - RO
     - 0
     - [11:0] bucket, [18:16] way, [21:20] slot, [28:24] stash index, [31]
       in the stash
   * - 0x20C
     - CPL_MOVES
     - RO
     - 0
     - REHASH move count
   * - 0x210 + 4n
     - CPL_ACTION\ *n*
     - RO
     - 0
     - Action bits [32n+31:32n], n below A/32 rounded up
   * - 0x218
     - CPL_WALK_SEQ
     - RO
     - 0
     - [15:0] for a REHASH that ends or pauses a walk, the sequence number
       taken when that part of the walk started or resumed, and 0 for
       every other completion
   * - 0x21C
     - CPL_POP
     - WO
     - 
     - Any write removes the head. It is ignored when the queue is empty.

A result is counted in CNT_LOOKUP and in CNT_HIT or CNT_MISS at the edge
that ends the cycle in which it is on the result port (edge *e* + L + 1 for
a lookup accepted at edge *e*). The counters are 32 bits wide and wrap.

The head registers read 0 while the completion queue is empty. The error
bit of IRQ_STATUS is set by a refused doorbell and by a BADCMD or BADARG
completion. ``irq`` is high in the cycle after any IRQ_STATUS bit and its
enable are both set.

The software header (``sw/dem_regs.h``) gives the same map.

AXI4-Lite behaviour
~~~~~~~~~~~~~~~~~~~

The slave takes one write and one read at a time. AW and W may arrive in
either order or together. Each is accepted as it arrives, and neither
channel takes a second transfer until the B response of the first has been
accepted. A read address is not accepted while an R response is waiting.
B and R wait for ``bready`` and ``rready`` as long as needed.

A write is performed in the cycle after both its address and its data have
been accepted. A read is performed in the cycle after its address has been
accepted. A read sees every write performed in an earlier cycle and none
performed in the same cycle.

A doorbell to a full command queue answers SLVERR, queues nothing, counts
in CNT_REFUSED and sets the error bit. The queue is full when it holds 8
entries at the start of the cycle in which the doorbell is performed, even
if a command leaves it in that cycle. The cycle in which a command leaves
the queue is not visible at the ports, so a doorbell sent while the queue may
hold 8 entries can be accepted or refused, and software must read the
response.

Reset and initialisation
------------------------

``rst_n`` asserts the internal reset at once and releases it on the second
rising edge of ``clk`` after ``rst_n`` rises. While the internal reset is
asserted, every AXI ready, ``lkp_ready``, ``res_valid``, ``bvalid``,
``rvalid`` and ``irq`` is low.

Reset empties the table, the stash and every queue, clears every register
to its reset value, returns the roles to their defaults and stops any
migration, so a REHASH that was running is forgotten with its completion.
After the internal reset releases, the block writes an empty bucket word
to every bucket of every way, one bucket per cycle in all ways at once
(2^B cycles), and loads the five default hash configurations in parallel
with that. STATUS bit 0 then goes high and ``lkp_ready`` rises. The AXI
slave answers from the first cycle after the internal reset releases, and
commands doorbelled meanwhile wait in the queue. Counting the first rising
edge at which ``rst_n`` is sampled high as edge 1, the AXI ready signals
are first sampled high at edge 3 and ``lkp_ready`` at edge 2^B + 5.

Meeting requests
----------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Two misses of one new key in consecutive cycles
     - One learn insert and one event
   * - An AXI read and an AXI write performed in the same cycle
     - The read sees the state before the write
   * - A read of a completion head register in the cycle its pop is
       performed
     - The read returns the old head
   * - A doorbell in the cycle a command leaves a full queue
     - The doorbell is refused
   * - Two commands on one key
     - They run in queue order, the second seeing the first's result
   * - A lookup in flight while a command writes its key
     - The lookup sees the table entirely before or entirely after the
       write, by the order of the lookup's acceptance and the write's slot
   * - A REHASH in the queue behind a running walk
     - BUSY, and the running walk still completes once
   * - A completion push and a pop in the same cycle
     - Both take effect
   * - An event push and an EVT_POP in the same cycle
     - Both take effect
   * - A commit of LRN_ACTION (a write of LRN_ACTION\ *p*\ _1) while a key of
       that profile is pending
     - The key is learned with the whole old or the whole new action
   * - A commit of LRN_ACTION in the cycle a miss of that profile is at the
       select stage
     - The missed key, if it becomes pending, is learned with the new action
   * - An IRQ_STATUS write of 1 to the error bit in the cycle a new error
       sets it
     - The error bit stays set
