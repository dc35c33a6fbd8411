Formal proofs
=============

The formal jobs prove with SymbiYosys what simulation covers least well:
ordering, nothing lost or duplicated, and bounds on stalls. They run on the
real RTL at the formal size of the include files (``DEM_SIZE_FORMAL``):
three physical ways (two active and the spare), 8-bit keys, 4-bit actions,
four buckets per way and four stash entries. ``make formal`` runs every
``.sby`` file in ``dv/formal``, two at a time, each in its own folder under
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
  empty spare and has the lower number. A second INSERT could send it to the
  spare instead, but adds five slots and puts the swap past the depth.
* Swap (``DEM_FORMAL_SCENARIO_SWAP``): a REHASH of either active way into
  the spare first, then one INSERT while the walk runs, and no command
  after it, over a set of two keys. The old way is empty, so the walk only
  scans its four buckets and the roles swap 48 cycles sooner than after a
  move, while lookups of the key, placed in the other active way, run
  across the swap.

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
  be instead.

A cover job under the same assumptions shows that each scenario reaches its
events (the write of a relocation, of a stash entry and of a move landing in
the key banks, the role swap, and a lookup of the moved key accepted before
the swap that hits after it) and the cycle at which each is first reached.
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
   * - ``table_induct``
     - as ``table_buckets`` and ``table_keys``, no key held twice for every
       pair of entries, and the lemmas
     - any commands and keys, no lookups
     - k-induction, depth 3
     - base case passed, induction step fails (UNKNOWN)
     - 2 min (140 s)

The cycle of a relocation, stash entry or move is the one in which its key
bank write lands, and the lookup across the swap is counted at its result.
The scenario proofs get slower with every step, and their last steps took
up to several minutes each (step 140 of ``table_place`` ran for nine
minutes without an answer). The depths of ``table_place``, ``table_move``,
``table_move_lookup`` and ``table_swap`` are therefore steps that a deeper
run passed within about 45 minutes on the shared machine, and their run
times are the times at which it passed them, before it was stopped. Only
``table_swap_lookup`` ran to its own depth. So the stash entry, and the
role swap after a move, are reached by the reach jobs but lie past the
proofs' depths. The swap scenario exists to
bring a role swap, with a present key looked up across it, within a
proof's depth.
``table_induct`` does not close. Its last run, at depth 3, fails the
induction step from a move just past its SCAN whose scanned bucket is empty
in memory: the SCAN's result at ``_d`` is not yet tied to the bucket word by
a lemma. Each lemma added so far has moved the counterexample to another
stage of the pipeline, and none has been found false. Runs at depth 6
and 10, with fewer lemmas for the short pipeline stages, got no answer from
the solver on their last step: at depth 6 it ran 10 minutes with yices and 16
and 30 minutes in two runs with bitwuzla, and at depth 10 it ran 13 minutes
with yices, before they were stopped. abc pdr on the bucket properties alone, without the lemmas, reached
frame 80 in 12 minutes with no answer and was stopped. The bounded jobs
above are therefore still the proof of the table invariants, and the deepest
bound reached with any command sequence is 80 (``table_buckets_long`` and
``table_keys_long``).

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
of a lone key by ``table_move`` and ``table_move_lookup``, and a role swap
with a present key looked up across it by ``table_swap`` and
``table_swap_lookup``, whose walk moved nothing. A stash entry, and the swap
after a move with the moved key looked up across it (the case of DR2), are
reached by the reach jobs but lie past every proof's depth. Note that the
walk scans the old bucket once more after its last move, so the swap comes
more than 16 cycles after that move's WRITE slot, and no lookup is in flight
across both. No proof has a move into the spare (a lone key moves to the
other active way), a relocation or stash entry during a migration, a walk
that pauses with STASHFULL or resumes, a DELETE or MODIFY between moves, or
a lookup across a relocation. These cases are covered by the simulation
checker in the migration tests (``rehash_swap_dr2``, ``rehash_stashfull``,
``rehash_fill85_dr3``, ``rehash_fill90_dr3``). The AXI4-Lite slave and the
command unit's own checks are outside these jobs.
