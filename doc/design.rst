Dharan-EM design notes
======================

Dharan-EM answers one exact-match lookup per clock at a fixed latency while
software rewrites the table underneath it. We get there with three ideas.
The hash is a pipeline of GF(2) matrix stages whose matrices live in flops,
so a way's polynomial can be changed at run time. Every table memory is read
by lookups at its own pipeline stage, and the update engine writes it by
borrowing a pipeline slot, so an update is atomic for lookups. A fifth,
spare way lets us rehash one active way at a time under traffic.

The ports, registers and rules that software sees are in the Dharan-EM
interface specification.

Block diagram
-------------

::

          AXI4-Lite                                             lookup port
              |                                                      |
       +------v-------+   commands    +-------------+                |
       |   dem_cmd    |-------------->|   dem_upd   |   ready/slot   |
       | regs, queues |<--------------|  scheduler  |-----------+    |
       +--------------+  completions  |  placement  |           |    |
                                      |    roles    |           v    v
       +--------------+  move steps   |             |        +-----------------+
       |   dem_mig    |<------------->|             |        | accept  _a      |
       +--------------+               |             |        +-----------------+
                                      |             |        | dem_hash        |
       +--------------+ learn inserts |             |        | _h0 .. _f       |
       |   dem_lrn    |<------------->|             | writes +-----------------+
       | (flow only)  |               |             |------->| dem_bkt  _m _d  |
       +--------------+               |             |   |    +-----------------+
              ^                       |             |   +--->| dem_key         |
              |                       |             |<-------| _k _r _c _s     |
              |                       +-------------+ probe  +-----------------+
              |                                      results | result  _o      |
              |                                              +-----------------+
              |                                                       |
              +------------------- misses at _s ----------------------+

The top level (``dem_top``) holds the pipeline spine: per stage, the slot's
kind, probe mask, key and tag. The units hang off the spine at the stages
where they work.

Pipeline
--------

Every cycle one slot enters the pipeline at accept. It is a LOOKUP from the
port, an operation of the update engine (PROBE, SCAN or WRITE), or nothing.
Stage *k* below means *k* clock edges after the accept edge.

.. list-table::
   :header-rows: 1

   * - Stage
     - Suffix
     - Flow
     - Host
     - Unit
     - Work
   * - accept
     - ``_a``
     - 0
     - 0
     - top
     - key, tag, kind and probe mask registered
   * - chunk
     - ``_h0`` ..
     - 1 to 5
     - 1 to 2
     - hash
     - one 64-bit key chunk per stage, all five ways in parallel
   * - finish
     - ``_f``
     - 6
     - 3
     - hash
     - xorout, bucket index and digest per way
   * - bucket read
     - ``_m``
     - 7
     - 4
     - bucket
     - bucket memory output
   * - digest compare
     - ``_d``
     - 8
     - 5
     - bucket, key
     - candidate slot per way, key bank address, stash match vector
   * - key read
     - ``_k``
     - 9
     - 6
     - key
     - key and action bank output
   * - read register
     - ``_r``
     - 10
     - 7
     - key
     - bank words registered after the macro tiling mux
   * - key compare
     - ``_c``
     - 11
     - 8
     - key
     - five full-key compares, stash result joins
   * - select
     - ``_s``
     - 12
     - 9
     - key
     - hit, action and location, probe results to the update engine
   * - output
     - ``_o``
     - 13
     - 10
     - top
     - result port

Each slot carries its probe mask, the set of physical ways it reads, sampled
from the roles at accept. Nothing after accept looks at the roles, so a role
change at the end of a migration cannot alter a slot already in flight.

Hash generator
--------------

A CRC of a key is the remainder of ``key(x) * x^32`` by G(x), and it is
linear in the key and in the CRC register. We took the method of the paper
on a systolic array for GF(2^m) division based on the modified Stein's
algorithm: draw the dependency graph of the bit-level recurrence (one node
per key bit and register bit), pick a schedule, and project the graph onto
processing stages. Projecting the key dimension in steps of 64 bits gives
one stage per 64-bit chunk, and each stage is the same affine map
``state' = M x [state ; chunk]`` with M a 32-by-96 matrix over GF(2). As in
the paper, G(x) is an input to every stage rather than being wired in. Here
it enters through M, which sits in flops, so a new polynomial needs a new M
and no new logic.

Each physical way has its own engine: the matrix flops and one stage per
chunk, each 32 AND-XOR trees of 96 inputs (seven XOR levels). The first
stage takes the way's initial register value as its state. The finish stage
XORs in xorout and splits the result into the bucket index (low B bits) and
the 16-bit digest above it.

The matrix builder is shared by all ways. It steps a one-bit LFSR of G to
produce ``x^k mod G`` for k = 0 to 95, one power per cycle, and writes each
power into the matrix columns that need it. Reflection and the degree are
absorbed here: a reflected configuration simply gets bit-reversed columns
and a bit-reversed initial value, so the data path never shifts or reverses
anything. After reset the builder loads the five default configurations,
one way after another, while the bucket memories are being cleared.

Only the spare way takes a new configuration (LOADPOLY), because nothing
probes the spare outside a migration. Its matrix can therefore change under
full traffic.

Bucket stage
------------

Each physical way has a bucket memory of 2^B words. A word holds four valid
bits, four 16-bit digests and the occupancy (71 bits). The occupancy is
stored rather than counted from the valid bits, which keeps the least-loaded
choice small, and a checker compares the two on every read and write.

In the ``_m`` cycle each masked way compares the key's digest with its four
valid digests. By the table invariant at most one slot matches, and that
slot becomes the way's key bank address. A lookup reads the key bank only
where a digest matched. A PROBE also reads it where none matched, at slot
``digest[1:0]``, because that slot is the relocation victim if the insert
needs one. A SCAN reads the lowest valid slot of the bucket it was sent to.

After reset the bucket stage writes an empty word to every address of all
five memories at once, one address per cycle. The key and action banks are
never cleared, because a word there only counts where its valid bit is set.

Key resolution
--------------

Per way there is a key bank and an action bank of 2^B x 4 words, addressed
by ``{bucket, slot}``. The read words are registered once more after the
memories (``_r``), since a full-size bank is tiled from several macros and
the tiling mux sits in front of a 320-bit compare. Five compares run in
parallel, so a false digest match in every way still costs no extra cycle:
the slot simply reports a miss at the same latency.

The stash is 32 entries of valid, key and action in flops. Its compare runs
in the ``_m`` cycle against the key and is registered as a match vector
before it is encoded, since every key bit fans out to 32 comparators. The
select stage picks the one hit (a way or the stash) and builds the result.

Update engine
-------------

The update engine runs one operation at a time, from its first slot to its
last write, and it is the only writer of the table, the stash and the roles.
Its probe data is therefore always current when it writes. It serves three
sources round-robin: the command queue, the migration engine and (in the
flow build) the learn unit.

The sequencer (``dem_upd_seq``) holds the arbitration, the operation state
machine and the slot requests, and makes the decision after each PROBE.
``dem_upd`` holds the operation's data and the selects of the scanned entry
and of the victims, and ties the sequencer to the slot scheduler
(``dem_upd_sched``), placement (``dem_upd_place``), the write registers
(``dem_upd_write``), the roles (``dem_upd_roles``) and the completions
(``dem_upd_cpl``).

The engine takes a pipeline slot by holding lookup ready low for one
cycle. The slot scheduler allows that only when at least 15 lookup cycles
have passed since the previous taken slot, and only while there is work,
which gives the 15-in-16 lookup rate.

.. list-table::
   :header-rows: 1

   * - Operation
     - Slots
   * - SEARCH
     - PROBE
   * - INSERT
     - PROBE, up to four victim PROBEs, WRITE unless EXISTS or FULL
   * - DELETE, MODIFY
     - PROBE, WRITE if found
   * - move
     - SCAN, PROBE, victim PROBEs, WRITE
   * - LOADPOLY
     - none, the engine waits for the builder

A WRITE slot makes each write as it passes that memory's stage: bucket
words at ``_f`` (so the memory holds them from ``_m``), the stash at
``_m``, key and action words at ``_d``. A lookup ahead of the WRITE slot
reads every memory before the write, and a lookup behind it reads every
memory after it, so each lookup sees the whole update or none of it. One
WRITE can carry a bucket word per way, a key and action entry per way and
one stash entry. That is enough for a relocation (the victim moves to its
new bucket and the new key takes its slot) and for a migration move (the
entry lands in its new place and leaves the old way) to happen at once.

Placement follows the rule in the interface specification (Placement). A
key goes to the least-loaded eligible candidate bucket, ties to the lowest
way. Failing that, one relocation is tried per candidate way, and only then
the stash. Without relocation, random keys reach the first FULL at about
88% of the slots, short of the 90% target (Design review, DR4). One victim
per way lifts that to 95.2 to 96.2% on seeds 1 and 2 of both builds, as
measured by ``make tb-sim-BUILD-occupancy_dr4-SEED``.

A PROBE's results arrive over three stages: the bucket words and digests at
``_d``, the victim keys and actions at ``_r``, and the hit and stash results
at ``_s``. The placement choice is registered before the WRITE slot is
requested, and the WRITE usually takes the next allowed slot, 16 cycles
after its PROBE.

The decision that follows a PROBE is the deepest logic in the engine, so
no wide register waits for it. In the decide cycle the write plan, the
result fields and the next victim's key are registered whatever the
outcome. Only when a WRITE was decided does the write block spread the plan
over the five ways, one cycle later, which is still before the WRITE slot
can be granted. The source's key and action are taken in every idle cycle
for the same reason, and a slot's key is then the operation's key, or the
victim's key during a victim PROBE.

Every operation the engine commits takes the next sequence number. The
numbers let the testbench's reference model replay the exact order of
commands and migration moves, which decides where keys land. The start and
each resume of a REHASH walk take a number as well, in the cycle the
REHASH is found to start or resume the walk, and the completion block keeps
it for the REHASH completion. The model can therefore tell whether a learn
insert or a command ran before the walk began, and so which candidate ways
it was placed under.

Migration
---------

The roles register names the spare and the migration state (idle, running
or paused) with its from way. A REHASH of way f into the spare s makes the
migration engine walk f bucket by bucket. For each bucket it asks the
update engine for a move step. The step scans the bucket, and if an entry
is left it probes the entry's key and places it by the insert rule over the
three other active ways and the spare. The same WRITE clears the entry in
f. When a bucket is empty the walk goes on to the next one, and when f is
empty the roles swap.

The SCAN result is taken in two steps. The bucket word is selected at
``_d`` and the key and action at ``_r``, each by a one-hot copy of the from
way, and both are registered before they are used. The empty check and the
PROBE request therefore come one cycle later than the stages would allow,
which still leaves the PROBE well inside the 16-cycle gap after the SCAN.

While the walk runs, lookups probe f and s both, and every entry is in
exactly one of them. Most entries go to the spare because it starts empty,
but sending every entry there alone would give each one a single hash
choice and overflow the stash long before the walk ends.

If an entry finds no place and the stash is full, the walk pauses, REHASH
completes with STASHFULL and nothing is lost. Software frees space and
sends the same REHASH again to resume.

Learn unit
----------

The flow build can learn keys from the traffic itself. At the select stage
the learn unit sees every lookup that misses. If the tag's profile (its top
four bits) has learning enabled, the key is compared with the 16 pending
keys of a small CAM. The match vector is registered, and a bypass compares
against the key taken one cycle earlier, so two back-to-back misses of one
key still allocate a single entry.

Pending keys are issued in order as INSERTs with the profile's default
action, one at a time through the update engine. Before an insert is
issued, an entry of the 16-entry event queue is reserved for its outcome,
so a full event queue simply stops learning and lookups are never held.
The CAM entry is freed when the insert's last slot passes the select
stage, whatever the outcome. Every lookup accepted before that slot has
then left the tap, so a miss already in flight cannot learn the key a
second time, and an insert that ends EXISTS or FULL does not keep its
entry.

The insert takes its action from the profile in the cycle after its key
leaves the order queue. Each profile therefore keeps two things: the
committed action that inserts read, and a 32-bit staging register for the
low word. A low-word write only fills the staging register. A high-word
write loads the staging register and its own data into the committed action
together, so an insert always sees one whole action, old or new. Register
reads of the low word come from the staging register and reads of the high
word from the committed action, so the read mux stays a 16-to-1 select
per word. The bound checker keeps its own copy of both and checks that the
committed action changes only in a commit cycle.

Command unit
------------

Software stages a descriptor in registers and rings the doorbell, which
copies it into the 8-entry command queue. The command unit checks the
descriptor's opcode and fields, hands it to the update engine, and pushes
the completion into the 8-entry completion queue that software reads and
pops. A command starts only when a completion entry is free, with one
entry kept back while a REHASH walk is running, so a completion always has
room.

The opcode and argument checks are made on the staging registers when the
doorbell is written, and their result is queued with the descriptor. The
command queue is a 7-entry FIFO followed by a one-entry slice that holds the
head. The slice is the eighth entry, so LEVELS and the full test count it,
and it is refilled in the cycle after it empties. The update engine
therefore captures a command straight from flops, with no FIFO read mux in
front of it. The completion room flag is registered too: it is worked out
one cycle ahead from the queue level and the REHASH answers still owed,
since it gates the command handshake.

The next command is offered in the same cycle as the completion of the one
before it, with the entry that completion takes counted against the room.
The update engine is idle from that cycle on, so back-to-back SEARCH
commands can run at one every 16 cycles, and INSERT, DELETE and MODIFY
that write at one every 32 (a PROBE and a WRITE slot).

The register file decodes each AXI address in the cycle it is accepted,
one cycle before the access is performed. A read then selects its word
with a flat AND-OR of registered selects, and the doorbell, CPL_POP, the
learn window and unmapped offsets of a write come from flops. This keeps
the address decode out of the read data path and out of the carry chain of
CNT_REFUSED.

The learn unit decodes the address of a read in the same way, from the
accepted address, and holds its own selects. A read is performed in the
cycle after its address is accepted, and both units register the word they
select in that cycle. One cycle later the register file picks the learn
word or its own and the slave registers the R response, so ``rvalid``
first rises in the third cycle after the address is accepted. The values
are those of the perform cycle, as the specification requires, and the
specification leaves the cycle of R free.

Reset
-----

``rst_n`` asserts the internal reset at once and is released through a
two-stage synchronizer. Reset clears the control state of every unit,
the stash and the queues, and returns the roles to their defaults. The
bucket sweep and the default hash loads then run side by side, and lookup
ready rises when both are done (2,048 or 4,096 cycles).

Sizes
-----

The memories dominate the area: about 16.5 Mbit in the flow build and
14.6 Mbit in the host build, each behind the single-port RAM wrapper. Of
the logic, the hash trees are the largest part (five ways of up to five
chunk stages of 32 trees of 96 inputs), with about 15,000 matrix flops and
12,000 stash flops in the flow build.
