Formal proofs
=============

The formal jobs prove with SymbiYosys what simulation covers least well:
ordering, nothing lost or duplicated, and bounds on stalls. They run on the
real RTL at the formal size of the include files (``DEM_SIZE_FORMAL``):
three physical ways (two active and the spare), 8-bit keys, 4-bit actions,
four buckets per way and four stash entries. ``make formal`` runs every
``.sby`` file in ``dv/formal``, four at a time, each in its own folder under
``build/formal``, and passes only if every task of every job ends PASS. A
job that cannot start, crashes, times out or ends undecided (UNKNOWN, or a
k-induction that does not close) fails. ``make formal-JOB`` runs one job,
and ``make formal-long`` runs the jobs listed in ``FORMAL_LONG``, which
``make formal`` leaves out.

The proof tools take only immediate assertions, so every property is
written twice: as an immediate assertion in a formal harness, and as
concurrent SVA in a checker bound into the design, which runs in every
top-level test in the simulator and in Verilator.

Every harness starts in reset and lets reset be asserted again in any later
cycle. Each assumption is commented in its harness with the reason it is a
fair restriction. Cover tasks show that the interesting cases are
reachable under those assumptions.

Table invariants
----------------

Every table property is written twice: once as an immediate assertion in a
formal harness, because the proof tools take no SVA implications or
sequences, and once as concurrent SVA in a bound checker
(``dem_table_sva``) that runs in every top-level test.

The harness ``dem_table_formal`` instantiates the real top level with all its
units and memories, the RAM wrapper's behavioural model standing in for
every memory. Two units are replaced by formal stand-ins with the same
ports, kept beside the harness:

* The hash generator. A set of six free keys is fixed at the start of a
  run, and each way's bucket index and digest are free, fixed values for each
  key of the set and one more value shared by all other keys. The hash is
  therefore a fixed but unconstrained function of the key wherever the table
  can tell, and it can put any keys of the set in one bucket with one digest.
  The stand-in is ready one cycle after reset, because it has no matrix to
  build, and LOADPOLY completes without changing the function. That loses
  nothing, because only the spare takes a configuration, the spare is empty
  whenever it does, and its function is unconstrained from the start.
* The command unit. The update engine's command port is driven from free
  inputs, so the engine sees any sequence of SEARCH, INSERT, DELETE, MODIFY,
  LOADPOLY and REHASH with any action and ways and a key of the set, one at
  a time and held until taken. This is a superset of what the command queue
  can hand it. The AXI4-Lite slave itself is left idle in these jobs.

The lookup port is driven from free inputs in every cycle, and reset can be
asserted in any cycle after the first, which is in reset.

The first key of the set is tracked. Because it can take any value, a
property stated for the tracked key holds for every key, and a count of its
copies stands for a comparison of every pair of entries. Drawing the command
keys from six values loses nothing in the runs below: every command that
uses its key (SEARCH, INSERT, DELETE, MODIFY) takes at least one update slot,
the first slot comes about 23 cycles after reset and slots are 16 cycles
apart, so even the depth-80 jobs see at most four such commands.

The table is read as lookups see it: in the two cycles between a WRITE
slot's bucket write and its key bank write, the key bank words and the stash
entry are taken from the update engine's write port.

With free commands the solver reaches one or two table writes, but the cases
that move a key need more slots than that. A relocation is done by the
seventh update slot (two INSERTs and a third that probes a victim), a stash
entry by the eighth, and a role swap by the ninth (an INSERT, a SCAN, PROBE
and WRITE for the move, and a SCAN of every bucket to find the old way
empty). The scenario jobs therefore run the same harness with the commands
held to one sequence, chosen by a define, while keys, actions, ways, the
hash and the lookups of the tracked key stay free. A scenario proof covers
only its own scenario.

* Placement (``DEM_FORMAL_SCENARIO_PLACE``): INSERTs only, over the set
  of six keys. The free hash can give keys the same buckets and digests in
  both active ways, so a third INSERT can find no eligible candidate. It
  then relocates a victim into the victim's other way, or goes to the stash
  when no victim can move.
* Migration (``DEM_FORMAL_SCENARIO_MOVE``): one INSERT, then a LOADPOLY of
  the spare or none, then a REHASH of either active way into the spare, and
  no command after it, over a set of two keys. The walk moves the key and
  swaps the roles, and lookups of the key run across both. The key is the
  only entry, so its move goes to the other active way, which ties with the
  empty spare and has the lower number. The spare scenario adds the second
  INSERT that sends it to the spare instead.
* Swap (``DEM_FORMAL_SCENARIO_SWAP``): a REHASH of either active way into
  the spare first, then one INSERT while the walk runs, and no command
  after it, over a set of two keys. The old way is empty, so the walk only
  scans its four buckets and the roles swap 48 cycles sooner than after a
  move, while lookups of the key, placed in the other active way, run
  across the swap.
* Spare (``DEM_FORMAL_SCENARIO_SPARE``): two INSERTs, then a REHASH of
  either active way into the spare, and no command after it, over a set of
  two keys. The second key can fill the moving key's candidate bucket in
  the other active way, or hold its digest there, so the walk places the
  moving key in the spare. For example, when both keys have the same bucket
  in way 0, the second INSERT goes to way 1, and a REHASH of way 1 finds
  way 0's bucket fuller than the spare's. LOADPOLY is left out, because the
  stand-in's LOADPOLY changes nothing and the spare's hash is free anyway.
* Pause (``DEM_FORMAL_SCENARIO_PAUSE``): six INSERTs, a REHASH of either
  active way into the spare, one INSERT while the walk runs, then a DELETE,
  the same REHASH again to resume, and no command after them. The DELETE
  waits until the walk has paused or ended, because a DELETE between moves
  is another case. With one bucket and digest per way for every key, the
  first key goes to way 0 and the second to way 1, and the next four find
  no eligible bucket and no victim that can move, so they fill the stash.
  The INSERT during the walk can only go to the spare, where it takes the
  first key's digest, so the move of the first key finds no room and the
  walk pauses with STASHFULL. The DELETE of that spare entry makes room, and
  the resumed walk moves the first key into the spare and swaps the roles.

The scenario jobs also restrict the rest of the run, each restriction
commented in the harness with its reason:

* Reset is asserted in the first cycle only. A later reset leaves every
  register at its reset value or at a value it could have started with, so
  the run after it is a shorter run from the start, which the job checks
  anyway.
* The next command is offered as soon as the update engine is free. A later
  command only moves its slots, and lookups stay free in every cycle, so
  every offset between a slot and a lookup is still seen.
* Lookups are of the tracked key only, with tag 0, or there are none in the
  jobs that check only the table. At the formal size there is no learn
  unit, and every memory is read by the slot at one stage and written only
  by a WRITE slot, so lookups cannot change the table.
* The key set still covers every choice of keys, although the runs pass
  six slots. An INSERT of a key that is not present takes a PROBE and a
  WRITE at least (FULL without a WRITE needs a full stash), so the eight
  slots of a placement run use at most four keys. The migration jobs have
  a set of two keys, one for their INSERT and one that the tracked key may
  be instead, and the spare jobs a set of two keys for their two INSERTs.
* The pause jobs fix every value as in the example above
  (``DEM_FORMAL_PAUSE_FIXED``): key n of the set is n + 1, every key has
  bucket 1 in way 0, 2 in way 1 and 3 in the spare, with one digest per
  way, the commands use the keys in order, the REHASH moves way 0 and every
  action is 0. Only the lookups of the first key stay free. The pause lies
  past cycle 450, and even with the hash pattern fixed and its values free,
  the cover search took 13 seconds a step by step 146. These jobs therefore
  check one command and hash trace, in which the table properties amount to
  a simulation, while the lookups are checked in every pattern of cycles.

A cover job under the same assumptions shows that each scenario reaches its
events (the write of a relocation, of a stash entry and of a move landing in
the key banks, the role swap, and a lookup of the moved key accepted before
the swap that hits after it) and the cycle at which each is first reached.
For the spare scenario these are a move landing in the spare, a lookup of
the key accepted before that move that hits after it, the role swap after
the move and a lookup of the moved key across the swap. For the pause
scenario they are a full stash, the pause, the resume, the move landing
after the resume, a lookup of the moving key accepted before that move that
hits after it, and the role swap, each in its own task, because a task
searches only a few steps before its event.
The results below give each proof's depth and the events within it.

.. list-table::
   :header-rows: 1

   * - Property
     - Harness check
     - Checker in simulation
   * - Digests are unique within each bucket of every way
     - every bucket word, every cycle after the init sweep
     - every bucket word written, and the touched buckets after every WRITE
   * - Occupancy equals the number of valid slots
     - every bucket word, every cycle after the init sweep
     - as above
   * - No key is held twice across the ways and the stash, so a move never
       leaves a second copy
     - copies of the tracked key, every cycle
     - copies of every key touched by a WRITE, once its writes have landed
   * - A valid slot holds a key that hashes to its bucket and digest
     - the tracked key, every cycle, and every slot in ``table_induct``
     - not checked (simulation runs the real hash)
   * - The spare holds nothing outside a migration
     - every bucket of the spare, every cycle
     - every bucket of the spare, every cycle
   * - The old way's buckets behind a running or paused walk are empty
     - every bucket, every cycle (``table_induct`` only)
     - every bucket, every cycle
   * - A WRITE changes at most one slot of each bucket word in memory, because
       no other write lands between its PROBE and its WRITE
     - the stronger lemmas of ``table_induct`` (see Unbounded proof)
     - every bucket word written
   * - A lookup reports at most one hit
     - every lookup at the select stage, ways and stash together
     - every lookup at the select stage
   * - A lookup of a present key hits exactly once, across a role swap too
     - the tracked key, present once an INSERT of it completed OK, STASHED
       or EXISTS and until a DELETE of it is taken
     - every key in the table from acceptance to result
   * - The update engine finishes an operation within 124 cycles, and a
       running walk moves an entry or ends within 3 x 2,048 x 126 cycles
       (flow build)
     - not on this harness: ``upd_progress`` and ``walk_progress`` prove
       both unbounded on the update and migration engines (see Progress
       bounds)
     - counters of busy cycles and of walk cycles without a move, leaving
       out cycles in which LOADPOLY waits for the matrix builder

The progress bounds and the formula behind them are described under
Progress bounds below.

Unbounded proof
~~~~~~~~~~~~~~~

``table_induct`` is an attempt to prove the bucket and key properties for
every command sequence and every run length, by k-induction. It does not
close yet, and the bounded jobs above remain the proof of record. It runs
the harness with free commands and reset in any cycle, and the command keys
are free as well (``DEM_FORMAL_ANY_KEY``), because the bound on runs that
lets the bounded jobs draw keys from the set of six does not apply here.
Keys outside the set share one hash entry per way, so the hash is still a
fixed but free function. There are no lookups (``DEM_FORMAL_NO_LOOKUPS``),
which loses nothing for the table, as explained for the scenario jobs. The
job asserts the properties of ``table_buckets`` and ``table_keys``, no key
held twice for every pair of entries rather than for the tracked key, and
the lemmas below. Each lemma is an assertion of the same job and none is
assumed.

The lemmas were found by reading the induction trace that sby writes when
the step fails, finding the unreachable state it starts from, and stating
the fact that rules it out:

* Engine control. The slot scheduler's gap count, and the slot kinds, masks,
  keys and scan addresses on the spine, follow from the age of the engine's
  last granted slot. The request flags, the phase and the opcode agree with
  the sequencer state (a DELETE or MODIFY never reaches a victim PROBE, a
  SEARCH never reaches the decide state, a move is an INSERT of the walk).
  The walk runs exactly while the roles say so. These hold because the
  engine runs one operation at a time and each register is loaded only in
  the state that the lemma names. ``upd_progress`` proves the same kind of
  facts on the engine alone.
* Reset and the sweep. The reset synchronizer holds the units in reset for
  the first three cycles, the spine is empty during a reset, the stash is
  empty until the sweep is done, and the sweep leaves every bucket behind it
  empty.
* Stage registers. The hash of each way, and the bucket and digest at
  ``_m`` and ``_d``, are those of the key at that stage, and a PROBE's or
  SCAN's bucket word at ``_m`` and ``_d`` equals the memory. A PROBE of a
  key that a probed way or the stash holds is flagged as a match or hit at
  every stage from ``_d`` to ``_s``, and every hit names a valid slot or
  stash entry that holds the key, so there is at most one. A move's SCAN
  reads the lowest valid slot of its bucket.
* The write plan agrees with what it was planned from. In the WRITE state
  the plan registers equal the placement choice, the first PROBE's victim
  fields, the cleared word of a DELETE, the vacated word of a move or the
  stash entry, whichever the decide state chose, and once spread, the write
  registers of every way equal the plan. Only a PROBE or a SCAN loads these
  sources, and none comes between the decide state and the WRITE.
* No table write happens between an operation's PROBE and its own WRITE.
  Until the bucket write of the operation's WRITE lands, the captured bucket
  words equal the memory, the first PROBE's words equal it except for the
  digest planned for the victim slot, the victim slot is valid and holds the
  captured victim key, the bucket scanned by a move still holds the move's
  key in its lowest valid slot, and a DELETE or MODIFY still finds its key
  where it hit. Slots are 16 cycles apart, only WRITE slots write, and the
  spine lemma shows that the only WRITE on the spine is the operation's own.
* Every bucket word the engine holds is well formed: the captured words of
  the candidate ways, the insert words, the chosen word, the victim words,
  the cleared and vacated words, and the words of the plan and the write
  port. A candidate way without a digest match does not hold the probed
  digest. Each is read from memory and changes one slot in a way that keeps
  its digests unique and its occupancy exact.
* Every valid slot's key hashes to its bucket and digest, for every slot.
  The buckets and digests an operation captured are those of the key it
  probed, and the victim slot's new digest is that of the operation's key.
* An INSERT that found no copy of its key at its first PROBE finds none
  until its WRITE lands.
* The old way's buckets behind the walk are empty (except in the cycle a new
  walk starts, when the walk's bucket number is still the old one), and a
  SCAN that reports an empty bucket, and a walk end that is not a pause,
  see empty buckets. Outside a migration no operation writes into the spare.

The simulation checker holds three of these lemmas as well (see the table
above). Every run of ``table_induct`` passed its base case, which checks the
lemmas only to its own depth from reset, and none of them was shown false.
The results are under Results below.

Slot scheduler, queues and AXI4-Lite
------------------------------------

.. list-table::
   :header-rows: 1

   * - Property
     - Job
     - Harness and assumptions
     - Checker in simulation
   * - After initialisation, lookup ready is low at most one cycle in any
       16, and only while the update engine has a request pending
     - ``upd_sched``
     - ``dem_upd_sched`` alone, with free request inputs. Table ready may
       rise at any time but never falls, as the bucket sweep's done flag and
       the hash boot state both hold until reset.
     - ``dem_upd_sched_sva``, which also checks that table ready never
       falls
   * - The same, at the top's ``lkp_ready`` port
     - ``top_ready``
     - the whole ``dem_top`` with free AXI4-Lite and lookup inputs and no
       assumption
     - ``dem_upd_sched_sva`` and the existing ``dem_top_sva``
   * - A queue loses, repeats and changes nothing: the level equals pushes
       less pops, and a freely chosen tagged entry reaches the head intact
       after exactly the entries pushed before it and shows once
     - ``fifo`` (depths 8 and 16)
     - ``dem_fifo`` with free data. Pushes only with room and pops only
       when not empty, which the two jobs below prove of the command and
       learn units.
     - ``dem_fifo_sva``, on every instance, against a reference queue
   * - The command unit never rings a doorbell into a full command queue,
       never offers a command without one at the queue head, always has
       completion
       room, and queues every answer of the update engine once under the
       tag of the command it answers
     - ``cmd_queues``
     - ``dem_cmd`` with free AXI4-Lite inputs and a model of the update
       engine that takes one command at a time and answers each once, a
       REHASH either at once or when its walk ends, with one walk at a
       time. It may take the next command in the cycle it answers the
       last. When and how it answers is free.
     - ``dem_fifo_sva`` on both queues, and the existing ``dem_cmd_sva``
       and ``dem_upd_sva``
   * - The learn unit always has an event entry for an insert's outcome,
       never overflows its allocation order, has one insert in flight at a
       time, and holds every pending key either in the allocation order or
       as the insert in flight
     - ``lrn_queues``
     - ``dem_lrn`` with free lookups at the select stage, free register
       writes and a model of the update engine that answers each insert
       once with its outcome and once with its release, in either order
     - ``dem_fifo_sva`` on both queues, and the existing ``dem_lrn_sva``
   * - AXI4-Lite: B and R are held unchanged until taken, and every write
       and read is taken one at a time, performed exactly once in the cycle
       after it is complete, and answered once with its own status and data
     - ``cmd_axil``
     - ``dem_cmd_axil`` with free register file answers. The master keeps
       each valid with its address or data until it is taken, as AXI
       requires.
     - ``dem_cmd_axil_sva``

The formal size has no learn unit, so ``lrn_queues`` reads ``dem_lrn`` on
its own with the formal widths. With abc pdr it did not finish in ten
minutes. It closes by k-induction with lemmas that tie the allocation order
to the CAM's valid bits and the issue pipeline to the owed answers.

The two models of the update engine stand for its rules of answering,
which the engine's own checker holds in simulation but no proof does. A
completion's status, location and sequence number come straight from the
engine, so ``cmd_queues`` checks only its tag and opcode. The top-level
proof of lookup ready has no cover task (see below), and the scheduler's
job covers a taken slot instead.

Progress bounds
---------------

The update engine holds one operation at a time, and each of its slots waits
for the slot scheduler's gap, so an operation must end within a fixed number
of cycles. A running walk must move an entry or end within a fixed number of
cycles too, even though the engine serves the command queue and the learn
unit in between. Both bounds come from one formula in the shared include
file, which the bound checker in simulation and the proofs both read:

.. list-table::
   :header-rows: 1

   * - Bound
     - Formula
     - Formal size
     - Flow build
     - Host build
   * - Busy cycles of one operation (``DEM_OP_CYCLES_MAX``)
     - (ways + 2) x 16 + select stage
     - 5 x 16 + 8 = 88
     - 7 x 16 + 12 = 124
     - 7 x 16 + 9 = 121
   * - Cycles of a running walk without a move (``DEM_WALK_CYCLES_MAX``)
     - buckets x 3 x (operation bound + 2)
     - 4 x 3 x 90 = 1,080
     - 2,048 x 3 x 126 = 774,144
     - 4,096 x 3 x 123 = 1,511,424

An operation takes at most ways + 2 slots: a SCAN for a move, the first
PROBE, one victim PROBE per candidate way (every physical way but one), and
a WRITE. Each slot comes at most one slot gap (16 cycles) after the previous
one, and the operation has ended once its last slot reaches the select
stage. A walk step waits for at most one operation from each of the other
two sources, so it holds at most three operations, and a walk that moves
nothing takes one step per bucket. The two cycles added to each operation
cover its accept cycle and the cycle in which a step result is passed back
to the migration engine. Busy cycles are counted from the cycle
after an operation is taken, and cycles in which LOADPOLY waits for the
matrix builder are left out. Walk cycles are counted while the roles say
running, and they restart at every move.

The harness ``dem_upd_progress_formal`` holds ``dem_upd`` with all its
blocks and ``dem_mig``. The rest of the block is replaced by free inputs and
two small models:

* The probe results at ``_d``, ``_r`` and ``_s`` are free in every cycle,
  which covers whatever the memories and the stash can return.
* The command and learn ports may offer any request in any cycle and need
  not hold it until it is taken. This covers the command queue and the learn
  unit. The formal size has no learn unit, so the free third source stands
  for the flow build's.
* The harness keeps the top level's pipeline of slot kinds, the only part of
  the spine the engine reads, with lookups accepted freely.
* A matrix build lasts any number of cycles, and done follows its last
  cycle as in the hash generator. LOADPOLY's polynomial, initial value and
  xorout only pass through to the builder, so they are tied to one value.
* Table ready may rise at any time but never falls, and reset may be
  asserted in any cycle after the first, which is in reset.

``upd_progress`` proves the operation bound by k-induction. Its lemmas tie
the sequencer's request flags and the slot scheduler's gap count to the age
of the last granted slot and to the slot kinds on the spine, bound the busy
cycles by the slots taken so far, and count the slots an operation has left
(one victim PROBE per bit left in its victim mask). ``walk_progress`` assumes
those lemmas and the operation bound, which ``upd_progress`` proves on the
same harness, and proves the walk bound with lemmas on the walk's steps:
the round-robin order allows one operation from each other source per step,
the cycles of a step are its idle cycles plus the cycles of its operations,
and no more steps have found their bucket empty than the walk has buckets
behind it.

The proofs hold at the formal size. At full size the same formula gives the
flow and host figures above, and the bound checker checks them in every
top-level test. The checker's walk counter leaves out the LOADPOLY cycles as
well, though LOADPOLY is refused while a walk runs.

Results
-------

Table invariants
~~~~~~~~~~~~~~~~

Each job is bounded model checking from reset, or a cover search for the
reach jobs, and states its depth and run time in its own file. The first
four jobs take any command sequence. Their depths are what two CI cores
allow within the job time limit: the first operation takes its PROBE slot at
about cycle 23 and its WRITE lands at about cycle 42, so they cover every
command sequence with one table write, and lookups accepted before and after
it. Run times were measured with two or three jobs side by side on a shared
machine, about nine minutes for the four that ``make formal`` runs. The
other jobs run outside CI, by ``make formal-long``: two deeper ones with
any commands, which reach the second table write (about cycle 74), and the
scenario jobs, whose events are shown by their reach jobs at the cycles
given. Every job listed passed except ``table_induct``, which is described
below the table.

.. list-table::
   :header-rows: 1

   * - Job
     - Properties
     - Scenario
     - Kind and depth
     - Events reached (cycle)
     - Run time
   * - ``table_buckets``
     - digests unique, occupancy, empty spare
     - any commands
     - BMC, depth 56
     - one table write (42)
     - 5 min (306 s)
   * - ``table_keys``
     - one copy of every key, keys in their own bucket with their digest
     - any commands
     - BMC, depth 52
     - one table write (42)
     - 4 min (252 s)
   * - ``table_lookup``
     - at most one hit, exactly one for a present key
     - any commands
     - BMC, depth 60
     - lookups after one table write
     - 2 to 4 min (137 s alone, 219 s beside another job)
   * - ``table_reach``
     - cover of the events
     - any commands
     - cover, depth 60
     - a present key's lookup hits (57)
     - 4 min (226 s)
   * - ``table_buckets_long``
     - as ``table_buckets``
     - any commands
     - BMC, depth 80
     - two table writes (74)
     - 18 min (1,088 s)
   * - ``table_keys_long``
     - as ``table_keys``
     - any commands
     - BMC, depth 80
     - two table writes (74)
     - 24 min (1,432 s)
   * - ``table_place``
     - as ``table_buckets`` and ``table_keys``
     - placement
     - BMC, depth 140
     - relocation (125)
     - 42 min (2,508 s)
   * - ``table_place_reach``
     - cover of the events
     - placement
     - cover, depth 110 to 150
     - relocation (125), stash entry (141)
     - 3 min (207 s)
   * - ``table_move``
     - as ``table_buckets`` and ``table_keys``
     - migration
     - BMC, depth 142
     - move (93)
     - 41 min (2,480 s)
   * - ``table_move_lookup``
     - as ``table_lookup``
     - migration
     - BMC, depth 140
     - move (93)
     - 42 min (2,490 s)
   * - ``table_move_reach``
     - cover of the events
     - migration
     - cover, depth 85 to 110 and 150 to 180
     - move (93), role swap (161), lookup of the moved key across the swap
       (163)
     - 11 min (58 s and 611 s)
   * - ``table_swap``
     - all of the above
     - swap
     - BMC, depth 115
     - role swap (113)
     - 31 min (1,865 s)
   * - ``table_swap_lookup``
     - as ``table_lookup``
     - swap
     - BMC, depth 125
     - role swap (113), lookups of the key across the swap (first at 115)
     - 19 min (1,139 s)
   * - ``table_swap_reach``
     - cover of the events
     - swap
     - cover, depth 95 to 130
     - role swap (113), lookup of the key across the swap (115)
     - 2 min (115 s)
   * - ``table_spare``
     - as ``table_buckets`` and ``table_keys``
     - spare
     - BMC, depth 135
     - move into the spare (125)
     - 32 min (1,941 s)
   * - ``table_spare_lookup``
     - as ``table_lookup``
     - spare
     - BMC, depth 135
     - move into the spare (125), lookup of the key across it (126)
     - 10 min (613 s)
   * - ``table_spare_reach``
     - cover of the events
     - spare
     - cover, depth 100 to 140 and 180 to 215
     - move into the spare (125), lookup of the key across it (126), role
       swap after it (193), lookup of the moved key across the swap (195)
     - 9 min (132 s and 435 s)
   * - ``table_pause_lookup``
     - as ``table_lookup``
     - pause, one fixed trace
     - BMC, depth 590
     - full stash (333), pause (453), resume (479), move into the spare
       (525), role swap (577)
     - 6 min (332 s)
   * - ``table_pause_reach``
     - cover of the events
     - pause, one fixed trace
     - cover, six tasks, each from five or six steps before its event
     - full stash (333), pause (453), resume (479), move into the spare
       after the resume (525), lookup of the key across that move (526),
       role swap (577)
     - 17 min (104 s to 210 s a task)
   * - ``table_induct``
     - as ``table_buckets`` and ``table_keys``, no key held twice for every
       pair of entries, and the lemmas
     - any commands and keys, no lookups
     - k-induction, depth 3
     - base case passed, induction step fails (UNKNOWN)
     - 2 min (140 s)

The cycle of a relocation, stash entry or move is the one in which its key
bank write lands, and the lookup across the swap is counted at its result.
The scenario proofs get slower with every step, and their last steps took up
to several minutes each (step 140 of ``table_place`` ran for nine minutes
without an answer). The depths of ``table_place``, ``table_move``,
``table_move_lookup`` and ``table_swap`` are therefore steps that a deeper
run passed within about 45 minutes on the shared machine, and their run
times are the times at which it passed them, before it was stopped. Only
``table_swap_lookup`` ran to its own depth. So the stash entry, and the role
swap after a move, are reached by the reach jobs but lie past the proofs'
depths. The swap scenario exists to bring a role swap, with a present key
looked up across it, within a proof's depth. The spare and pause jobs ran to
their own depths, one or two at a time beside other work. The pause proof
uses ``abc bmc3``, which went through the fixed trace in under a second a
step with its three lookup assertions. With the table properties as well
(196 assertions, each solved on its own in every step) it took 9 seconds a
step by step 44, and without lookups 8.5 seconds a step by step 63, and both
runs were stopped. The spare proofs use ``abc bmc3`` too, because with yices
``table_spare`` sat in step 59 for over four minutes.

``table_induct`` does not close. Its last run, at depth 3, fails the
induction step from a move just past its SCAN whose scanned bucket is empty
in memory: the SCAN's result at ``_d`` is not yet tied to the bucket word by
a lemma. Each lemma added so far has moved the counterexample to another
stage of the pipeline, and none has been found false. Runs at depth 6 and
10, with fewer lemmas for the short pipeline stages, got no answer from the
solver on their last step: at depth 6 it ran 10 minutes with yices and 16
and 30 minutes in two runs with bitwuzla, and at depth 10 it ran 13 minutes
with yices, before they were stopped. abc pdr on the bucket properties
alone, without the lemmas, reached frame 80 in 12 minutes with no answer and
was stopped. The bounded jobs above are therefore still the proof of the
table invariants, and the deepest bound reached with any command sequence is
80 (``table_buckets_long`` and ``table_keys_long``).

The engines were compared on the placement proof. With reset and command
timing free, ``abc bmc3`` and ``smtbmc`` with yices both slowed to 30 to 100
seconds a step before step 60, far too slow for depth 145. With the
scenario restrictions, yices passed step 54 in 70 seconds but then spent
over five minutes on single steps, while ``abc bmc3`` stayed under 40
seconds a step, so the placement proof uses ``abc bmc3``. The migration
jobs use ``smtbmc`` with yices (without the presat check), which stayed
under about 40 seconds a step there. Keeping the memories as arrays instead of
``memory_map`` made yices take 20 seconds a step by step 9, and ``btor
btormc`` took one to two minutes a bound near bound 90 in a cover search
with reset and command timing free.

Slot scheduler, queues and AXI4-Lite
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These six jobs took 56 s of wall-clock time together, two at a time on the
shared machine, and every one passed.

.. list-table::
   :header-rows: 1

   * - Job
     - Engine
     - Kind
     - Time
   * - ``upd_sched``
     - smtbmc with yices
     - k-induction, depth 20, and covers
     - 3 s
   * - ``top_ready``
     - smtbmc with yices
     - k-induction, depth 3
     - 28 s
   * - ``fifo``
     - smtbmc with yices
     - k-induction, depth 20, at depths 8 and 16, and covers
     - 32 s
   * - ``cmd_queues``
     - abc pdr
     - unbounded, and covers
     - 18 s
   * - ``lrn_queues``
     - smtbmc with bitwuzla
     - k-induction, depth 2, and covers
     - 20 s
   * - ``cmd_axil``
     - smtbmc with yices
     - k-induction, depth 8, and covers
     - 4 s

``top_ready`` has no cover task, because the table is ready only after the
bucket sweep and the loading of three hash matrices, several hundred cycles
after reset. The scheduler job covers a taken slot instead.

Progress bounds
~~~~~~~~~~~~~~~

Both bounds are proved unbounded at the formal size: an operation ends
within 88 busy cycles, and a running walk moves an entry or ends within
1,080 cycles. The times below were measured on the machine shared with
other work, each job alone and the two side by side.

.. list-table::
   :header-rows: 1

   * - Job
     - Engine
     - Kind
     - Time
   * - ``upd_progress``
     - smtbmc with yices, covers with bitwuzla
     - k-induction, depth 8, and covers to depth 100
     - 72 s alone, 88 s beside ``walk_progress``
   * - ``walk_progress``
     - smtbmc with yices, covers with bitwuzla
     - k-induction, depth 8, assuming the lemmas of ``upd_progress``, and
       covers to depth 80
     - 127 s alone, 159 s beside ``upd_progress``

The covers reach a LOADPOLY that waits for the builder (step 5), a move
with both victim PROBEs and its WRITE, five slots in all (step 81), and a
move of at least 80 busy cycles, the bound less the select stage (step
87). For the walk they
reach a step that follows one operation from each other source, with four
slots between the two (step 71), and a walk that passes all four buckets
without a move (step 73). The cover tasks hold the table ready and reset
off after the first cycle, and fix the data inputs that the engine only
carries, which shortens the search. The bucket cover also keeps the other
sources quiet during the walk. Every trace found this way is still a trace
of the free harness.

Not proved
----------

None of the table properties is proved unbounded. ``table_induct`` states
the invariants on the update engine's internal registers that k-induction
needs, but its induction step does not close yet (see Results).
The progress bounds are proved at the formal size only, on the update and
migration engines with free neighbours (see Progress bounds). The flow and
host figures rest on the same formula and on the bound checker in
simulation, and no proof runs at full size.

With any command sequence the table proofs reach two table writes.
Relocation, a migration move and a role swap are proved only in the
scenarios above, to their depths: a relocation by ``table_place``, the move
of a lone key by ``table_move`` and ``table_move_lookup``, a move that can
land in the spare by ``table_spare`` and ``table_spare_lookup``, and a role
swap with a present key looked up across it by ``table_swap`` and
``table_swap_lookup``, whose walk moved nothing. With free keys and hash, a
stash entry and the swap after a move with the moved key looked up across
it (the case of DR2) are reached by the reach jobs but lie past every
proof's depth. In the spare scenario the swap comes at cycle 193, and a run
of ``table_spare_lookup`` to depth 205 passed step 137 in 14 minutes, took
five minutes for step 135 alone, and was stopped in step 138. Note that
the walk scans the old bucket once more after its last move, so the swap
comes more than 16 cycles after that move's WRITE slot, and no lookup is in
flight across both.

A walk that pauses with STASHFULL and resumes is checked only along the one
fixed trace of the pause jobs, and only for lookups: ``table_pause_lookup``
shows at most one hit, and exactly one for the moving key, in every pattern
of lookups across the full stash, the pause, the DELETE, the resume, the
move into the spare and the role swap 52 cycles after it, so along this
one trace the moved key is also looked up across the swap (DR2). The table
properties along that trace (digests, occupancy, one copy of every key) were
run only to step 63 of 590 before the run was stopped, and along one trace
they would only repeat a simulation. No proof has a relocation or stash
entry during a migration, a pause with free keys or hash, a DELETE or
MODIFY between the moves of a running walk, or a lookup across a
relocation. These cases are covered by the simulation checker in the
migration tests (``rehash_swap_dr2``, ``rehash_stashfull``,
``rehash_fill85_dr3``, ``rehash_fill90_dr3``). The AXI4-Lite slave and the
command unit's own checks are outside these jobs.

Stateful stage
--------------

The stage's jobs run at the formal size of ``dem_sfu_defs.vh``: four
counters and four meters, 6-bit packet and 8-bit byte counts, 3-bit
lengths, an 8-bit timestamp with a refresh period P of 8 cycles, 4-bit
rates and 7-bit token counts with two fraction bits, and bursts of up to 16
bytes. Every memory is the RAM wrappers' behavioural model, and reset may be
asserted in any cycle after the first, which is in reset.

Three harnesses share the work. ``dem_sfu_order_formal`` holds the real top
level with both pipelines and a stand-in for the command unit, for the slot
order and the token bounds. ``dem_sfu_cmd_unit_formal`` holds the real
command unit with a stand-in for the top, for slot requests, queues,
AXI4-Lite and progress. ``dem_sfu_top_formal`` holds the whole stage and
proves at the ports what the command unit's harness takes from its
stand-in.

Slot order and token bounds
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The order harness holds ``dem_sfu_top`` with the counter pipeline, the
meter pipeline and both refill multipliers. The packet port is free in
every cycle and the AXI4-Lite port is idle.

The command unit is replaced by a stand-in with the same ports
(``dem_sfu_cmd_formal.v``). Once the init sweep is done it may offer any
operation in any cycle, with any index, tag, clear and fill bits, counts
and configuration, and it need not hold an offer until it is taken. The
pipelines therefore see every mix of packets, CTR_READ with and without
clear, CTR_WRITE, MTR_SET with and without fill, MTR_READ, REFRESH and idle
cycles on any indices, which covers whatever the command queue and the
refresh walk can inject. The real unit's queue order, pacing and refresh
timing are not part of these jobs.

The harness ``dem_sfu_order_formal`` copies every slot as it enters the two
units (the ``_a`` registers) and keeps a shadow of every counter, meter
state, meter timestamp and meter configuration. The init sweep clears a
shadow entry when it clears the memory word, and each slot steps its own
entry when it leaves ``_l``, in slot order, from the shadow alone. The
steps are the specification's arithmetic in wide integers: packet and byte
adds that wrap at the counter widths, CLEAR and CTR_WRITE, the refill
clamped to the burst, the RFC 2698 color and debit, and the MTR_SET rule.
Because the shadow never reads the unit's state, a wrong loop result shows
up at the next slot on that index, wherever it falls.

Two assumptions restrict the stand-in, each because the real command unit
never does otherwise:

* Nothing is offered before the init sweep is done. The real unit moves a
  command to its issue register and ticks the refresh walk only after it.
* An MTR_SET has CBS and PBS of at most 16 bytes, the largest burst at this
  size. The real unit answers a larger burst with BADARG without running it
  (see Argument checks in the stateful stage specification). PIR below CIR
  is refused too, but the pipelines do not depend on it, so it stays free.

The command unit's checker holds the real unit to both in every top-level
test (``a_no_offer_in_init`` and ``a_issue_set_bursts``), but no proof in
these jobs does.

.. list-table::
   :header-rows: 1

   * - Property
     - Harness check (at ``_l``, every slot)
     - Checker in simulation
   * - The counter state that a slot takes equals the shadow, whether it
       comes from memory or from the history at any distance
     - ``a_ctr_order``
     - ``a_state_order`` against the counter model, and
       ``a_forward_state``, ``a_result_model``
   * - The meter's Tc, Tp and enabled flag equal the shadow
     - ``a_mtr_order``
     - ``a_state_forwarded``
   * - The elapsed time is the slot's now less the shadow timestamp
     - ``a_mtr_elapsed``
     - ``a_elapsed`` (at ``_q``)
   * - The configuration is the shadow's, or the slot's own for MTR_SET
     - ``a_mtr_cfg``
     - ``a_cfg_order``
   * - No bucket leaves the loop above its burst
     - ``a_tc_burst``, ``a_tp_burst``
     - ``a_tc_bound``, ``a_tp_bound``
   * - No bucket goes below zero: it leaves the loop at its refill clamped
       to the burst, or that less the length for a packet, in unwrapped
       sums, or full after an MTR_SET
     - ``a_tc_floor``, ``a_tp_floor``
     - ``a_tc_floor``, ``a_tp_floor``

The token checks take the unit's own state, configuration and elapsed time
at ``_l``, so they hold for every slot independently of the order proof.
The simulation checkers keep their model at ``_a`` and carry each slot's
state before and after its step down the pipeline, while the harness steps
its shadow at ``_l``. Both follow slot order, so they state the same
property.

Both jobs are k-induction at depth 12. The order job needs lemmas that tie
the memories and the loop history to the shadows. Each is asserted, and so
proved, in the same run:

* The init sweep's run bits are the complement of its done flag, the stamp
  stays below the last index while it runs, and no slot enters or is in
  flight until it is done. Reset sets the run bits and clears the flag,
  and both change on the same edge, while packets get no counter or meter
  operation and the stand-in offers nothing before the sweep is done.
* The units' operation and index registers at every stage equal the
  harness's copies, since both are shifted from the same ``_a`` registers
  and cleared by the same reset.
* A slot s stages past ``_a`` carries the low bits of the stamp less
  s + 1, because the stamp counts every edge and a reset empties the spine.
* The slot d stages past ``_l`` (d from 1 to 6) left its loop result in
  history entry d. Unless a younger slot on the same index has passed
  ``_l`` since, that entry equals its index's shadow and the shadow
  timestamp equals the slot's now. This holds because the loop result is
  the shadow step, which the order property itself states one step
  earlier, and the history shifts every cycle.
* Once the sweep is done, every state word equals its shadow, except the
  one that the slot at ``_w`` is writing. Every configuration word equals
  its shadow, except while an MTR_SET on it lies between ``_q`` and
  ``_l``, because MTR_SET writes it at ``_r`` and the shadow takes it at
  ``_l``. While the sweep runs, every index below the stamp has been
  cleared since reset in the memories and the shadows alike.
* Every shadow configuration has bursts of at most 16 bytes, which the
  sweep and the second assumption keep.

The token job needs only the first three lemmas and one more: every
configuration word, and the configuration of every MTR_SET in flight, has
bursts of at most 16 bytes. The registers that carry a slot's read word,
refill products and differences from ``_r`` to ``_l`` have no lemmas, and
the depth covers them instead. The order job did not close at depths 4 and
7 and closes at 12.

To see that the checks can fail, we ran the jobs and two simulation tests
on copies of the RTL with a planted fault. With the counter's compare
window cut to five stages, the induction step of the order job fails on
``a_ctr_order`` and ``fwd_packets`` fails on ``a_state_order``, among
others. With Tc debited without its shortfall check, the induction step of
the token job fails on ``a_tc_burst`` and ``a_tc_floor``, and the meter
testbench fails on ``a_tc_floor``. Their base cases passed, since depth 12
ends before the first slot reaches ``_l``, and both jobs ended UNKNOWN,
which ``make formal`` counts as a failure. Neither copy is kept.

Order and token results
~~~~~~~~~~~~~~~~~~~~~~~

Both jobs run in ``make formal`` and passed. Each has a cover task from
reset, depth 30, whose events are listed with the first cycle at which they
are reached. The first slot reaches ``_l`` at cycle 14, after the reset
synchronizer, the four-cycle sweep and the pipeline. The base case at depth
12 therefore sees no slot at ``_l``, which does not weaken the proof,
because the induction step starts from any state in which the properties
and lemmas held for 12 cycles. Times are the range of five runs on the shared
machine, with the two jobs side by side.

.. list-table::
   :header-rows: 1

   * - Job
     - Property
     - Kind
     - Events reached (cycle)
     - Run time
   * - ``sfu_order``
     - slot order of counter and meter state, elapsed time and
       configuration
     - k-induction, depth 12 (smtbmc with yices), and covers
     - memory path (14), forwarding at distance 1 to 6 for counters and
       meters (15 to 20), CLEAR and CTR_READ on forwarded state, an ADD
       after a CTR_WRITE, a packet after MTR_SET and a forwarded REFRESH
       (15), the memory path with the last slot on the index at distance 7,
       just past the history, and MTR_READ from memory (21)
     - 64 to 78 s (prove 42 to 57 s, cover 18 to 23 s)
   * - ``sfu_tokens``
     - Tc and Tp never above the burst or below zero
     - k-induction, depth 12 (smtbmc with yices), and covers
     - MTR_SET filling (14) or clamping to a lower burst (15), a saturated
       refill product (14), a refill clamped at the burst, a debit to
       zero, green, yellow and red by the buckets (15)
     - 12 to 15 s (prove 4 to 5 s, cover 6 to 8 s)

The proofs hold at the formal size only. The completion data at ``_w``, the
result port and the real command unit's own order are outside these jobs,
and the mapping from the ports to the units' operations at ``_a`` is taken
as the top level makes it.

Slot requests, queues and AXI4-Lite
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness ``dem_sfu_cmd_unit_formal`` holds the real command unit
``dem_sfu_cmd`` with its AXI4-Lite slave ``dem_cmd_axil``, its register
file, its global counts and its three ``dem_fifo`` queues (command, answer
and completion). The AXI4-Lite master, the packet port and the data of every
completion are free inputs. The top level is replaced by a stand-in with the
top's rules: the stamp counts accept edges from reset, an idle input cycle
takes whatever the unit offers, and a software operation is handed back as a
completion eight edges after its slot, as on the spine. The job
``sfu_slot_top`` proves these rules on the real top (below).

Next to the design the harness keeps a reference model written from the
interface specification's "Placement of operations", "Refresh" and "Slot
requests". It holds counts only: the entries of each queue, the issue
register, the operations on the spine and the answers waiting, plus the
verdict of the argument checks for every queued operation. One doorbell,
chosen freely, is then followed from the command queue through the issue
register and the spine, or the answer queue, into the completion queue and
out by its CPL_POP. Its tag, opcode, status and stamp must stay intact
wherever it is, and it must leave each queue after exactly the entries
ahead of it. Because the pick is free, this stands for every operation, as
in ``fifo``.

Assumptions, each with its reason:

* The run starts in reset, and reset may be asserted again in any later
  cycle. Nothing else is assumed about reset.
* The AXI4-Lite master keeps each valid, with its address or data, until it
  is taken, as AXI requires of every master. A reset may drop it.
* Init may end at any edge and then stays done until reset. The top's init
  flag is a sticky flop, and an arbitrary end covers the init length of
  every size.
* ``sfu_progress`` in its ``supply`` task: no run of P packets in a row,
  which is the idle-cycle supply under which the specification states the
  refresh bound. Every other task leaves the packet port free.

The model and the design are tied by lemmas, which every job checks as
assertions:

* The queue levels, the issue register and the completions owed equal the
  model's counts, and the pointers of each queue are its level apart.
* Every held command queue entry carries the model's verdict, and one that
  passed the checks has a software opcode, as has the issue register.
* The refresh flags and the walk's meter match the model.
* The request gap counter equals the run of quiet cycles, up to 14.
* The AXI4-Lite slave's held flags, perform and reply cycles match the
  history of the port, and the register file's write select agrees with
  the write address.
* The tracked operation is where the model says: the queue entry at its
  position, or the spine stage that carries it, holds its fields, and its
  stamp is zero until it is taken.

.. list-table::
   :header-rows: 1

   * - Property
     - Job
     - Checker in simulation
   * - ``sfu_slot_req`` is high exactly when the specification's rule says:
       an injectable operation in the cycle before, and the 15 cycles before
       free of requests and idle input cycles. So there is at most one
       request in any 16 cycles, counted from the last request or idle
       input cycle, and none without an injectable operation.
     - ``sfu_slot`` on the command unit, ``sfu_slot_top`` at the port
     - ``a_slot_rule``, ``a_slot_pacing``, ``a_slot_injectable`` in
       ``dem_sfu_cmd_sva``, and ``a_slot_req_due``, ``a_slot_req_gap`` in
       ``dem_sfu_top_sva``
   * - An issued operation is injectable: init is done and its completion
       entry is reserved (queued completions, the issue register, the spine
       and waiting answers at most 8)
     - ``sfu_slot``
     - ``a_owed_parts``, ``a_owed_total``, ``a_move_room``,
       ``a_no_offer_in_init``
   * - No queue is pushed when full or popped when empty, every accepted
       doorbell is counted once until its completion is popped, and the
       tracked operation reaches the completion head intact, in order, and
       leaves once
     - ``sfu_queues``
     - ``a_outstanding``, the queue model (``a_cmdq_level``,
       ``a_cplq_level``, ``a_cpl_push_slot``, ``a_cpl_push_answer``,
       ``a_cpl_head``), ``a_cplq_push``, ``a_ansq_push`` and
       ``dem_fifo_sva`` on the three queues
   * - A software operation taken in an idle input cycle is handed to the
       command unit as a completion eight edges later, with its kind, tag
       and slot stamp, and nothing else is
     - ``sfu_slot_top``
     - ``a_completion_for_op``, ``a_no_stray_completion`` in
       ``dem_sfu_top_sva``, and ``a_cpl_handover``
   * - B and R are held unchanged until taken, one write and one read are
       taken at a time, every write is answered two cycles after its last
       half and every read three cycles after its address, no response
       comes without a request, and a doorbell to a full command queue is
       answered SLVERR
     - ``sfu_axil``
     - ``a_write_response_held``, ``a_read_response_held``,
       ``a_write_answered``, ``a_write_response_owed``, ``a_read_answered``,
       ``a_read_response_owed``, ``a_one_request_at_a_time`` in
       ``dem_sfu_top_sva``, and ``a_doorbell_refused``

``dem_fifo`` itself is proved by ``fifo`` at depth 8, the depth of all three
queues here, and the shared slave ``dem_cmd_axil`` by ``cmd_axil`` with free
register answers. ``sfu_queues`` and ``sfu_axil`` reuse both results only as
far as the lemmas restate them (pointers and levels, held flags), and they
check the queues and the slave again with the stage's own register file and
reservation logic around them.

``sfu_slot_top`` holds the real ``dem_sfu_top`` with all its units, the RAM
wrappers' behavioural model standing in for every memory, and free inputs
on every port. It counts edges from the reset as the specification does
(the internal reset releases after edge 2, and cycles before edge 3 count as
idle input cycles) and rebuilds the refresh walk from that count alone, so
the slot request rule is checked against the port's own history. It also
proves the hand-over that the command unit's harness models: every software
operation taken in an idle input cycle reaches the command unit as a
completion eight edges later with its kind, tag and slot stamp, and nothing
else does. Its lemmas tie the reset synchronizer, the stamp, the init flag,
the refresh flags and the request gap counter to that history, the spine's
kind, tag and stamp registers to the operations in flight, and the command
queue entries that passed the checks to a software opcode.

Progress
~~~~~~~~

``sfu_progress`` runs on the same harness and model. Its ``prove`` task
leaves the packet port free and proves the placement rules exactly: a due
REFRESH is offered ahead of any software operation, with the next meter of
the walk, and takes the first idle input cycle; an issued operation is
offered whenever no REFRESH is due and so takes the first idle input cycle
with none due; and a REFRESH waits only through packets, so one is dropped
only after P cycles without an idle input cycle. ``sfu_slot_top`` proves
the same injection at the top: the cycle after an idle input cycle holds
the due REFRESH on the walk's meter, or else the issued operation, and a
packet whenever the input is valid.

The ``supply`` task adds the specification's supply (an idle input cycle in
every P cycles) and proves the bound that follows from it: no REFRESH is
dropped, each one runs fewer than P cycles after it falls due, and no meter
goes more than (M + 1) x P - 1 cycles without a REFRESH, counted from the
end of init for its first one. That is 39 cycles at the formal size, far
below the 2^T = 256 cycles at which elapsed time wraps, and 2^29 + 2^14 - 1
cycles at full size. The walk of M REFRESHes therefore still takes M x P
cycles as the specification says, but a single meter can wait up to P - 1
cycles longer than that between two visits, because each REFRESH may run
anywhere in its period. The ``supply_cover`` task reaches a gap of exactly 39
cycles, so the bound is tight.

Its lemmas:

* A waiting REFRESH fell due at a tick after init, so the stamp less its
  wait is a multiple of P.
* With the supply, the run of packets stays below P.
* For every meter, its age plus the latest cycle at which its next REFRESH
  can run stays within the bound. That latest cycle is its place in the
  walk in periods, plus the time to the next tick or what is left of the
  current wait.

.. list-table::
   :header-rows: 1

   * - Property
     - Job
     - Checker in simulation
   * - A due REFRESH takes the first idle input cycle, ahead of software,
       on the next meter of the walk
     - ``sfu_progress`` (prove), ``sfu_slot_top``
     - ``a_refresh_offer``, ``a_refresh_take`` in ``dem_sfu_cmd_sva``,
       ``a_refresh_injected`` in ``dem_sfu_top_sva``
   * - An issued operation takes the first idle input cycle with no REFRESH
       due
     - ``sfu_progress`` (prove), ``sfu_slot_top``
     - ``a_issue_order``, ``a_issue_take``, ``a_take_every_idle``
   * - A REFRESH is dropped only after P cycles without an idle input cycle
     - ``sfu_progress`` (prove)
     - ``a_refresh_wait_starved``, ``a_refresh_drop_starved``
   * - With an idle input cycle in every P cycles, no REFRESH is dropped or
       waits P cycles, and every meter is refreshed within (M + 1) x P - 1
       cycles
     - ``sfu_progress`` (supply)
     - ``a_refresh_supplied`` and ``a_refresh_visit``, while the test has
       had no run of P packets since reset (the gap is checked at each
       REFRESH)

Slot, queue and progress results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every job below passed. Each proof is unbounded, by k-induction with the
lemmas above; no job is bounded. The cover tasks run to the depth given,
from reset. The times are wall-clock times on the shared machine, two jobs
at a time, from one run of ``dv/formal/run_formal.py`` on these five jobs,
which took 80 seconds in all.

As a check that the proofs can fail, three jobs were also run on copies of
the command unit with one line changed: ``sfu_slot`` with a request gap one
cycle short, ``sfu_queues`` with the answer queue popped in a cycle that
also pushes a slot's completion, and ``sfu_progress`` with a waiting REFRESH
forgotten after one cycle. Each ended UNKNOWN, because its induction step
failed at depth 6, and the runner counts that as a failure.

.. list-table::
   :header-rows: 1

   * - Job
     - Property
     - Kind
     - Run time
   * - ``sfu_slot``
     - slot request rule on the command unit, issued operations injectable
     - k-induction, depth 6 (smtbmc with yices), and covers to depth 24
     - 19 s
   * - ``sfu_slot_top``
     - slot request rule at the port, injection at the first idle input
       cycle, completion hand-over
     - k-induction, depth 4, and covers to depth 40
     - 21 s
   * - ``sfu_queues``
     - nothing lost, repeated or changed in the command, answer and
       completion queues
     - k-induction, depth 6
     - 68 s
   * - ``sfu_axil``
     - AXI4-Lite responses held, one response per request, SLVERR on a full
       command queue
     - k-induction, depth 6
     - 11 s
   * - ``sfu_progress``
     - placement of REFRESH and software operations, drops only when
       starved, and the refresh bound under the supply
     - k-induction, depth 6, in both tasks, and covers to depth 56
     - 28 s

The covers of ``sfu_slot`` reach a slot request for a software operation
alone and one for a waiting REFRESH (both at step 16), an operation
completed OK (step 16) and one answered BADARG (step 11), each popped by
CPL_POP, an answer that waited in the answer queue (step 16), a dropped
REFRESH (step 17) and a REFRESH taken while a software operation waits
(step 9). Under the supply, ``sfu_progress`` reaches a REFRESH that waits
P - 1 cycles (step 16) and a meter gap of exactly 39 cycles (step 48). At
the top, ``sfu_slot_top`` reaches a software operation injected (step 10),
a REFRESH and a software operation waiting in one idle input cycle (step
11), and the first slot request at step 18, which is edge 18, the earliest
the rule allows.

Not proved for the stateful stage
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A command queue full enough to refuse a doorbell, and a completion queue
with all 8 entries reserved, need about nine AXI4-Lite writes. The cover
search did not reach them within about 25 steps in ten minutes, so they are
not formal covers; the simulation covers ``c_meet_doorbell_full`` and
``c_owed_full`` show them instead, and the proofs hold for them regardless.
The data of a completion (counts, configuration and buckets) comes from free
inputs here, so these jobs prove only that it is passed through at the head
of the queue, not that it is right, which the counter and meter checkers do
in simulation. Everything is proved at the formal size only.
