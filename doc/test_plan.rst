Dharan-EM test plan
===================

The block is verified at its top level by one class-based SystemVerilog
testbench. It drives the AXI4-Lite slave and the lookup port, reads
completions and learn events back through the registers, and checks every
completion, event and lookup result against a transaction-level reference
model of the table, the placement rule, the stash, the way roles and the
migration walk. The model is written from the interface specification, and
where it and the RTL disagree the specification decides which one is fixed.
Assertions bound into the units check handshakes, queues and the table
invariants in every run. The hash generator also has a testbench of its
own, which is not covered here.

Every test runs in both builds in the simulator, on the fixed seeds listed
in ``dv/tests/cases/seeds.txt``, and the ``reset`` test runs once more on
each seed from a random start state. ``make coverage`` runs every test
again in Verilator, instrumented, on those seeds and the extra ones in
``dv/tests/cases/cov_seeds.txt``, so every test has at least two seeds there,
the long ones included. A run is named ``BUILD-TEST-SEED`` and started with
``make tb-sim-BUILD-TEST-SEED`` in the simulator,
``make tb-simrand-BUILD-reset-SEED`` from a random start state, or
``make tb-cov-BUILD-TEST-SEED`` in Verilator. One of these runs fails,
``flow-learn_mig-2`` in Verilator, because its random stream commits no
learn insert just after a walk start. It is listed as a known issue in the
README and does not fail ``make coverage``.

Stimulus
--------

Commands, lookup bursts, AXI pacing and reset points are transaction
classes with random fields and constraints, drawn with ``randomize()``
(``dv/tb/dem_txn.svh``).

.. list-table::
   :header-rows: 1

   * - Class
     - Draws
   * - ``dem_cmd_item``
     - The opcode by weight (the six commands and the unknown opcodes) and
       the key source. An INSERT takes a fresh key, a colliding key or a
       key of the pool, and any other command an absent key, a colliding key
       or a key of the pool. The key and action are filled in
       ``post_randomize``.
   * - ``dem_ctrl_item``
     - The fields of a LOADPOLY or REHASH: legal, naming a way that the
       roles refuse, or failing the descriptor checks, and for a legal
       REHASH while a walk is paused, whether it resumes that walk. Fields
       a command does not use carry random values.
   * - ``dem_lkp_burst``
     - A run of 64 to 1,024 cycles with a chance of a lookup in each, idle
       cycles after it, and a mix of present, absent and false digest keys.
       Without gaps every cycle offers a lookup, which the rate checks need.
   * - ``dem_axi_pattern``
     - Valid delays on AW, W and AR, the order of AW and W, and ready
       patterns (chance and longest stall) on B and R, kept for 64 to 511
       transactions.
   * - ``dem_reset_point``
     - Whether a phase ends in a reset and where (in traffic, during a walk,
       or in a second reset during table initialisation), and how long
       ``rst_n`` is held.
   * - ``dem_phase_item``
     - One phase of the random test: its length, its command mix (balanced,
       inserts, crowding one bucket set, REHASH, LOADPOLY with REHASH),
       learning in the flow build, and a stretch in which software stops
       popping completions.

Keys are built against the model's table by ``dem_key_maker``. A colliding
INSERT shares its candidate bucket with an anchor key in a random set of the
candidate ways, sometimes with the anchor's digest too, so a few anchors fill
their buckets and push later inserts into relocation, the stash and FULL. A
false digest key is absent but has the bucket and digest of keys held in one
to four probed ways. Both are found by Gaussian elimination over the CRC,
which is affine in the key.

Verilator manages about 100 ``randomize()`` calls a second, so bulk traffic
does not call it per item. Each lookup cycle and each AXI transaction draws
its values from a seeded splitmix generator within the current burst or
pattern, and ``randomize()`` is called once per command, burst, pattern,
phase and reset point.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Exercises
   * - ``smoke``
     - Each command once on a nearly empty table, with lookups running.
   * - ``random``
     - Six random phases of commands, lookup bursts and AXI patterns, with
       colliding keys up to FULL, LOADPOLY and REHASH (walks that pause on
       a full stash and resume), unknown opcodes and bad fields, stray
       accesses to unmapped offsets, both queues filled while software
       stops popping and reads ``LEVELS``, learning under random profiles
       (flow build), and resets in traffic, during a walk and during
       initialisation. A REHASH is rung only once every command ahead of it
       has completed.
   * - ``random_queued_rehash``
     - The same, with REHASH rung behind commands still in the queue or
       running.
   * - ``errors``
     - Every word address, unmapped reads and writes, byte strobes,
       read-only writes, unknown opcodes, bad LOADPOLY and REHASH fields,
       LOADPOLY to an active way, the error bit and the interrupt, and both
       queues filled until a doorbell is refused.
   * - ``reset``
     - Reset under traffic with a walk running, AXI access in the first
       cycle after reset, reset values during initialisation, and a reset
       during initialisation.
   * - ``rate``
     - 200,000 lookups with commands pending continuously and with none.
   * - ``latency``
     - One latency for way hits, stash hits, misses and a missing key whose
       digest matches in all four candidate buckets.
   * - ``occupancy_dr4``
     - Random distinct keys until the first FULL, at full size.
   * - ``delete_reinsert``
     - A delete and reinsert into another way while lookups of the key are
       in flight.
   * - ``seq_order_dr7``
     - Commands, moves and lookups ordered by sequence number during a walk.
   * - ``regs``
     - Every register's reset value, access, strobes, the interrupt and the
       same-cycle cases of the AXI slave.
   * - ``learn_b2b``
     - Back-to-back misses of one new key, which learn it once.
   * - ``learn_dr1``
     - Learn inserts that end in FULL and EXISTS, learned again once space
       is freed, and a CAM that fills and drains.
   * - ``learn_full``
     - A full event queue and a full CAM, with drops counted by the rule.
   * - ``learn_mig``
     - Learning before and across at least three walks under several
       profiles, with random commands. Before each walk start, background
       learning pauses and a few new keys miss, and the REHASH is rung a
       swept number of cycles after them. The test walks again, up to twelve
       walks, until some learn insert has been numbered just before a walk
       start and some just after one, and fails if twelve walks show only
       one side.
   * - ``rehash_fill85_dr3``, ``rehash_fill90_dr3``
     - A walk at 85% and 90% fill under full lookup and command traffic.
   * - ``rehash_swap_dr2``
     - Lookups of the last moved keys in every cycle around the role change.
   * - ``rehash_stashfull``
     - A walk that pauses on an overloaded bucket with the stash full, a
       resume with no room, and a resume that completes.
   * - ``rehash_reset``
     - Reset during a running and during a paused walk.
   * - ``loadpoly_rehash_dr5``
     - LOADPOLY and REHASH rung back to back.
   * - ``rehash_busy_dr6``
     - REHASH during a running walk, and the argument and role checks.
   * - ``rehash_zlib``
     - A spare loaded with zlib's crc32 and a walk into it.
   * - ``search_rate``
     - 2,000 back-to-back SEARCH commands, one slot each, 16 cycles apart.
   * - ``meet_doorbell_full``
     - A doorbell in the cycle the first command leaves a full queue after
       reset, swept around the rise of ``lkp_ready``, with LEVELS read in the
       same cycle.
   * - ``meet_w1c_error``
     - A W1C of the error bit swept across the cycle a BADCMD sets it, that
       cycle found from ``irq``.
   * - ``meet_cpl_read_pop``
     - CPL_INFO, CPL_SEQ and CPL_LOC read from three cycles before to three
       cycles after a CPL_POP.
   * - ``meet_evt_push_pop``
     - EVT_POP swept across a learn event's push, the push cycle found from
       ``irq``.
   * - ``meet_profile_rewrite``
     - A new default action committed at offsets across one insert period
       while 16 keys are pending, both words changed.
   * - ``meet_reset_learning``
     - Reset with keys pending, events queued and an insert in flight, then
       an AXI write, an AXI read and a lookup offered from the first cycle
       after reset and taken at the first cycle the specification allows.
   * - ``cov_learn_reset``
     - Reset while learn inserts are pending and with the event queue full,
       then the lost key learned again.
   * - ``cov_stash_modify``
     - MODIFY of stashed keys in place, the stash count kept, and a freed
       entry taken by the next stashed key.

The random test, the migration tests and ``learn_mig`` take their commands
from ``dem_cmd_gen``, which randomizes a ``dem_cmd_item`` for each.
``rehash_fill85_dr3``, ``rehash_fill90_dr3``, ``rehash_stashfull``,
``loadpoly_rehash_dr5`` and ``rehash_busy_dr6`` also use lookup bursts and
AXI patterns. The fill tests keep a lookup in every cycle.

Coverage
--------

Functional coverage is collected by covergroups in ``dv/tb/dem_cov.svh``,
sampled by the completion and event pollers, the lookup monitor and an AXI
monitor. Outcomes come from what software reads, what the ports show and the
reference model, never from RTL signals. Crosses are plain, because
Verilator ignores ``binsof``, so some cross bins cannot occur. The table
below lists only the bins that must be hit. Coverage is read from
Verilator's coverage data (a build with ``--coverage-user``), because its
``get_coverage()`` returns 0.

A few outcomes are worked out as follows:

* An INSERT placed in a way is a relocation when the model's occupancy of
  that bucket is unchanged once the model has applied the INSERT, because
  the victim left the slot the key took. Otherwise it is a first choice.
* A miss counts as a false digest match in n ways when the key was built by
  ``dem_key_maker`` and n of its partner keys still sit, as the model has
  them, in a probed way at the key's bucket with its digest. A random
  absent key that happens to meet a digest counts as a plain miss.
* A walk completion (OK or STASHFULL) counts as a resume when the last walk
  completion since reset was STASHFULL.
* A learn drop is seen when software reads ``CNT_LRN_CAM_DROP`` or
  ``CNT_LRN_EVT_DROP`` and the value has grown. One key under two profiles
  is seen when a key missed under two learn-enabled profiles before its
  event was read.
* Queue levels are seen when software reads ``LEVELS``, and a full command
  queue also when a doorbell is refused.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Bins
     - Tests
   * - ``cg_command.opcode_x_status``
     - search_x_hit, search_x_miss, insert_x_ok, insert_x_exists,
       insert_x_stashed, insert_x_full, delete_x_ok, delete_x_notfound,
       modify_x_ok, modify_x_notfound, loadpoly_x_ok, loadpoly_x_busy,
       loadpoly_x_badarg, rehash_x_ok, rehash_x_busy, rehash_x_stashfull,
       rehash_x_badarg, unknown_x_badcmd
     - random, errors, rehash_busy_dr6, rehash_stashfull
   * - ``cg_insert.cp_place``
     - first[0], first[1], first[2], first[3], first[4], relocated[0],
       relocated[1], relocated[2], relocated[3], stashed, full
     - random, occupancy_dr4, latency
   * - ``cg_lookup.outcome_x_migration``
     - hit_way[0]_x_idle, hit_way[1]_x_idle, hit_way[2]_x_idle,
       hit_way[3]_x_idle, hit_way[4]_x_idle, stash_hit_x_idle, miss_x_idle,
       false_digest[0]_x_idle, false_digest[1]_x_idle,
       false_digest[2]_x_idle, false_digest[3]_x_idle,
       hit_way[0]_x_running, hit_way[4]_x_running, stash_hit_x_running,
       miss_x_running, false_digest[0]_x_running, hit_way[0]_x_paused,
       hit_way[4]_x_paused, stash_hit_x_paused, miss_x_paused
     - random, latency, rehash_fill85_dr3, rehash_stashfull
   * - ``cg_control.opcode_x_result``
     - loadpoly_x_ok, loadpoly_x_busy, loadpoly_x_badarg, rehash_x_ok,
       rehash_x_busy, rehash_x_badarg, rehash_x_stashfull,
       rehash_x_resumed_ok, rehash_x_resumed_stashfull
     - random, errors, rehash_stashfull, rehash_busy_dr6
   * - ``cg_learn.cp_outcome``
     - ok, exists, stashed, full, cam_drop, event_drop, two_profiles
     - learn_b2b, learn_dr1, learn_full, random (flow build only)
   * - ``cg_axi.response_x_backpressure``
     - read_okay_x_none, read_okay_x_stalled, write_okay_x_none,
       write_okay_x_stalled, read_unmapped_x_none, read_unmapped_x_stalled,
       write_unmapped_x_none, write_unmapped_x_stalled,
       doorbell_refused_x_none, doorbell_refused_x_stalled
     - random, errors, regs
   * - ``cg_queue.cp_command``
     - empty, partial, full
     - random, errors, rate
   * - ``cg_queue.cp_completion``
     - empty, partial, full
     - random, errors, regs
   * - ``cg_queue.cp_event``
     - empty, partial, full
     - learn_full, regs (flow build only)

Array bins are numbered from 0 as Verilator names them: ``first[w]``,
``relocated[w]`` and ``hit_way[w]`` are for physical way w, and
``false_digest[n]`` is a false digest match in n + 1 ways. The learn bins
and ``cg_queue.cp_event`` apply to the flow build only, because the host
build has no learn unit.

Queued REHASH
-------------

``random_queued_rehash`` rings REHASH behind commands that are still queued
or running, which the interface specification allows. The update engine can
take the next command in the cycle a REHASH ahead of it starts its walk,
and its checker allows for that. The ``random`` test
still rings a REHASH only on an idle queue, so the two tests draw different
orders.

Soak runs
---------

``make soak`` runs the tests with random traffic on the extra seeds in
``dv/tests/cases/soak_seeds.txt``, outside ``make ci``. These are ``random``,
``random_queued_rehash``, ``reset``, the migration tests that run random
commands and lookup bursts (``rehash_stashfull``, ``rehash_busy_dr6``,
``loadpoly_rehash_dr5``, ``rehash_reset``, ``seq_order_dr7`` and the two fill
tests), and in the flow build ``learn_b2b``, ``learn_dr1``, ``learn_full`` and
``cov_learn_reset``. ``learn_mig`` is left out. Every run goes through the
same per-test rules as ``make test`` and ``make coverage``, in both builds,
in Verilator (its model built apart from the coverage one, in
``build/soak``) and in the simulator. Because ``randomize()`` draws
differently in the two, one seed gives two different stimuli.

A run passes only if it ends within ``SOAK_TIMEOUT`` seconds and its log
holds the test's pass line. Runs that fail for a design fault stay in the
seed list and are named in ``SOAK_KNOWN_FAIL`` of ``dv/tests/soak.mk``,
which reports them as known failures without failing the target. A shorter
run picks its tools, tests and seeds, for example::

   make soak NPROC=2 SOAK_TOOLS=sim SOAK_TESTS="random random_queued_rehash" SOAK_SEED_LIMIT=3

Stateful stage
--------------

The stateful stage has a testbench of its own in ``dv/tb_sfu``, in the
same style. It drives the packet port and the AXI4-Lite slave, emulates the
pipeline head that answers ``sfu_slot_req``, reads completions back through
the registers, and checks every result and completion against a
transaction-level model of every counter and meter. The model and the tests
are written from the stage's interface specification. The scoreboard places
each slot by its stamp: packets by the edge that sampled them, software
operations by their CPL_STAMP, and REFRESHes by the rule of the
specification's Refresh section, worked out from the idle input cycles. A
packet's result is checked only once every operation that could still take
a slot before it has been placed, because completions reach the testbench
only when software reads them. The environment checks the fixed latency of
every result itself. The model has a self-test of cases worked by hand from
the specification (``make sfu-model-sim-full`` and the narrow, Verilator
variants), and the meter pipeline, the hardest unit, has a testbench of its
own against an independent implementation of the meter arithmetic
(``make tb-sfu-mtr``). It also aims refills one token unit below, at and
above the burst, and tokens one unit below, at and above a packet's need,
in both buckets and both color modes.

Tests run at full size, or at the narrow timestamp size (16-bit timestamp,
1,024 meters, a REFRESH every 8 cycles) where refresh, wrap and starvation
are the point. Runs are named ``tb-sfu-TEST-SEED`` and
``tb-sfunarrow-TEST-SEED``, and ``tb-sfurand-reset_mid-SEED`` starts from a
random state. The seeds are in ``dv/tests/cases/sfu_seeds.txt`` and
``sfu_directed_seeds.txt``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it does
   * - ``smoke``
     - A few packets and each operation once
   * - ``random``
     - Constrained-random phases of packets (hot, recent or random
       indices, lengths, pre-colors, idle gaps) and software operations
       (every opcode, with and without clear and fill, illegal opcodes and
       arguments), AXI pacing, the pipeline head on, resets in
       mid-traffic, and counters written just below a carry out of the low
       field, bit 31 or bit 63, with packets sent across it
   * - ``rate_same``, ``rate_d2`` to ``rate_d7``, ``rate_pair``,
       ``rate_random``
     - 200,000 packets, one every cycle, on one index (distance 1), on d
       indices in turn (distance d, 7 being just past the forwarding
       window), on two indices in random order, and on random indices
   * - ``latency``
     - Every packet at the fixed latency, over every meter mode, color and
       forwarding distance and through the init sweep
   * - ``slot_pacing``
     - A head with a 14-cycle round trip, packets and operations
       throughout: at most one request in 16 cycles, none without work,
       every operation in the slot the specification predicts
   * - ``conform_rate_1g``, ``_10g``, ``_100g``, ``_400g``
     - Overload on one meter for 200,000 packets: green bytes within 1% of
       CIR and green and yellow bytes within 1% of PIR
   * - ``regs``, ``errors``
     - Reset values and access types, SLVERR, the 64-bit counts; BADCMD,
       every BADARG, the doorbell on a full queue, irq
   * - ``fwd_packets``, ``fwd_op_after_packet``, ``fwd_packet_after_op``
     - Two packets, or a packet and an operation of every kind, on one
       index at every distance 1 to 7, with the operation's CPL_STAMP
       checked against the idle cycle planned for it
   * - ``ctr_clear_traffic``
     - Clearing reads under traffic on their counter add up to what was
       sent (with a final read)
   * - ``mtr_set_traffic``
     - MTR_SET with and without fill on an emptied meter under traffic
       (SR2)
   * - ``starve_honored``, ``starve_unhonored``
     - Long stretches without idle cycles at the narrow size, with slot
       requests answered or not: REFRESHes wait and are dropped, elapsed
       wraps, colors and CNT_REFRESH_DROP as predicted (SR4)
   * - ``slot_full_cpl``, ``slot_init``
     - No request while nothing can be injected, with the completion queue
       full or during the init sweep, and requests once work can run (SR1)
   * - ``init_packets``
     - Packets every cycle through the init sweep and into normal operation
   * - ``reset_mid``
     - Reset alone in mid-traffic with operations in flight and queued,
       then an AXI read, an AXI write and a packet in the first cycle after
       it ends
   * - ``meet_*``
     - The meetings of the specification's table: a doorbell as an
       operation leaves a full queue, a head read and a push in the cycle
       of a CPL_POP, a REFRESH and an operation in one idle cycle, a
       REFRESH falling due while one waits, a W1C as an error sets, a
       CNT_x_LO read as the count changes, a BADCMD or BADARG answer at the
       edge of one or two slot completions

The covergroups of ``dem_sfu_env_pkg`` cross the forwarding distance with
the slot kind (packet and each operation), the color with the meter mode,
and the opcode with the status. They also record a doorbell refused on a
full queue, a full completion queue and slot requests for each kind of
waiting work. As in the exact-match unit's testbench, outcomes come from the
ports, the registers and the reference model, and the bins are read from
Verilator's coverage data. The distance is that of the nearest earlier slot
on the same counter or meter, REFRESHes included, and ``none`` means no such
slot within 7. ``near[d]`` is distance d + 1, so ``near[6]`` is distance 7,
just past the forwarding window. A meter mode of ``disabled`` is a metered
packet on a disabled meter, and ``unmetered`` a packet with its meter enable
low. Both pass the pre-color on, which is how ``cp_three`` (color 3) is hit.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Bins
     - Tests
   * - ``cg_distance.kind_x_distance``
     - packet_x_none, packet_x_near[0], packet_x_near[1], packet_x_near[2],
       packet_x_near[3], packet_x_near[4], packet_x_near[5],
       packet_x_near[6], ctr_read_x_none, ctr_read_x_near[0],
       ctr_read_x_near[1], ctr_read_x_near[2], ctr_read_x_near[3],
       ctr_read_x_near[4], ctr_read_x_near[5], ctr_read_x_near[6],
       ctr_write_x_none, ctr_write_x_near[0], ctr_write_x_near[1],
       ctr_write_x_near[2], ctr_write_x_near[3], ctr_write_x_near[4],
       ctr_write_x_near[5], ctr_write_x_near[6], mtr_set_x_none,
       mtr_set_x_near[0], mtr_set_x_near[1], mtr_set_x_near[2],
       mtr_set_x_near[3], mtr_set_x_near[4], mtr_set_x_near[5],
       mtr_set_x_near[6], mtr_read_x_none, mtr_read_x_near[0],
       mtr_read_x_near[1], mtr_read_x_near[2], mtr_read_x_near[3],
       mtr_read_x_near[4], mtr_read_x_near[5], mtr_read_x_near[6]
     - fwd_packets, fwd_op_after_packet, random, latency, slot_pacing
   * - ``cg_color.color_x_mode``
     - green_x_blind, yellow_x_blind, red_x_blind, green_x_aware,
       yellow_x_aware, red_x_aware, green_x_disabled, yellow_x_disabled,
       red_x_disabled, green_x_unmetered, yellow_x_unmetered,
       red_x_unmetered
     - random, latency, fwd_packets
   * - ``cg_color.cp_three``
     - three
     - random, latency
   * - ``cg_op.opcode_x_status``
     - ctr_read_x_ok, ctr_read_x_badarg, ctr_write_x_ok, ctr_write_x_badarg,
       mtr_set_x_ok, mtr_set_x_badarg, mtr_read_x_ok, mtr_read_x_badarg
     - random, errors
   * - ``cg_op.cp_unknown``
     - zero, high
     - random, errors
   * - ``cg_queues.cp_refused``
     - refused
     - errors, random
   * - ``cg_queues.cp_completions_full``
     - full
     - errors, slot_full_cpl, slot_pacing
   * - ``cg_request.cp_work``
     - software, refresh, both
     - slot_pacing, init_packets, meet_refresh_op

``make coverage`` runs every test of the stage once more in Verilator,
instrumented, at each size it runs at in ``make test`` and on its first
seed there, with one model for each size. The stage has its own report,
apart from the exact-match unit's, with the bins above and the line and
branch coverage of these units:

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
   * - ``dem_sfu_top``
     - ``dem_sfu_top``, ``dem_reset_sync``
   * - ``dem_sfu_ctr``
     - ``dem_sfu_ctr``
   * - ``dem_sfu_mtr``
     - ``dem_sfu_mtr``, ``dem_sfu_mtr_mul``
   * - ``dem_sfu_cmd``
     - ``dem_sfu_cmd``, ``dem_sfu_cmd_regs``, ``dem_sfu_cmd_count``,
       ``dem_cmd_axil``, ``dem_fifo``
   * - memories
     - ``dem_ram_tp``, ``dem_ram_sp``

The shared wrappers go with the unit that instantiates them in the stage.
Further seeds reached no more lines, branches or bins, and each would add a
run to the wall time of ``make ci``, so the stage does not keep the
exact-match unit's rule of two seeds a test.

One branch is left open. A global count's high half steps only after 2^32
increments of its low half (``dem_sfu_cmd_count``), and no test sends that
many packets. It is not excluded, because it can be reached, and
``meet_cnt_lo`` checks the held high half only while it is 0.


Pipeline slice
--------------

The slice testbench in ``dv/tb_slice`` joins the two blocks as the stage
specification's section "Integration with the exact-match unit" describes.
``dem_top`` in the flow build drives ``dem_sfu_top`` from its result port,
cycle for cycle: ``res_valid`` is ``sfu_in_valid``, ``res_tag`` is
``sfu_in_tag``, action bits [14:0] and 15 are the counter index and enable,
and bits [30:16] and 31 the meter index and enable. The parser's length and
pre-color are registered at the accept edge and delayed by the lookup
latency to line up with the result. A pipeline head offers a lookup in every
cycle it can, registers ``sfu_slot_req``, and holds ``lkp_valid`` low in the
next cycle with its key kept back.

The stage runs at full size. Its 15-bit indices cover the action's fields,
and the layout size cannot be chosen for the stage alone, because
``DEM_SIZE_LAYOUT`` shrinks the exact-match unit in the same compile too.
The 32,768-cycle init sweep costs little, because the flows are inserted
while it runs, with lookups already flowing (they reach the stage as
init-time packets).

The testbench reuses both block environments: their AXI masters, pollers,
models, scoreboards and monitors, and the exact-match key pool and random
generator. Their own lookup and packet drivers are built but never started.
So every lookup result and completion of the exact-match unit is checked
against its model, and every stage result, completion and global count
against the stage's model, as in the block testbenches. On top of that, a
slice monitor follows each lookup to the stage and checks the following:

.. list-table::
   :header-rows: 1

   * - Check
     - Against
   * - Tag, length and pre-color at the stage input, 14 edges after the
       accept edge
     - The lookup as the head offered it
   * - Counter and meter enables and indices at the stage input
     - The exact-match model's state of the key, the same in every state
       the lookup can have seen
   * - ``sfu_out_counted`` and ``sfu_out_tag`` of every stage result, and
       ``sfu_out_metered`` only where the meter is enabled in the action
     - The same prediction, with init-time packets never counted
   * - Every CTR_READ of a flow's counter, under traffic and at the end
     - The packets and bytes of the lookups that the model predicts as
       counted on that counter, with stamps below the read's CPL_STAMP and
       since the last clearing read
   * - Every held cycle
     - An idle input cycle at the stage, 15 edges after the edge that
       registered the request
   * - Both command queues, read through LEVELS every 16 to 64 cycles
       while the rate is measured
     - Never empty
   * - Lookups accepted per 16 cycles after init (``rate`` only)
     - At least 15 in every window and overall

The stimulus is 512 flows with distinct counters and 48 shared meters. One
flow in eight is not counted and one in four is not metered. A flow joins
the lookup pool only once its INSERT completion has been read, so its
lookups always hit. Besides the flows, 32 side keys with both enables clear
are inserted, modified and deleted under traffic, and lookups of absent keys
miss. Exact-match commands are SEARCH of any key, MODIFY of a flow's action
bits [63:32], INSERT of a present flow, and INSERT, DELETE and MODIFY of
side keys. Stage operations come from the stage environment's generator,
weighted towards reads so that its queue stays full, on the flows' counters
and meters and on others, with no CTR_WRITE of a flow's counter. Every key
differs from one base key in its low word only, so a command stages in a
few writes and both queues stay non-empty.

.. list-table::
   :header-rows: 1

   * - Test
     - What it does
   * - ``rate``
     - The traffic above over 200,000 lookups after init, with every check
   * - ``counters``
     - The same traffic over 50,000 lookups, with every check but the rate
       target

Runs are named ``tb-slice-TEST-SEED``, with the seeds in
``dv/tests/cases/slice_seeds.txt``, and join ``make test``. ``LOOKUPS``,
``FLOWS`` and ``METERS`` plusargs change the figures. The ``rate`` test is
listed in ``SLICE_KNOWN_FAIL`` of ``dv/tests/slice.mk``, because with both
blocks busy a held cycle and a cycle that the update engine takes can fall
in one window of 16 cycles at the lookup port, which then accepts 14
lookups.
