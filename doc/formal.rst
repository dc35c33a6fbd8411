Formal proofs
=============

The formal jobs check, with SymbiYosys, the kinds of property that simulation
covers least easily: ordering, single ownership of every key, nothing lost or
duplicated, and progress within a bound. They run at the formal size of the
include files (``DEM_SIZE_FORMAL``): three physical ways (two active and the
spare), 8-bit keys, 4-bit actions, four buckets per way and four stash
entries. ``make formal`` runs every job in ``dv/formal`` in its own folder
under ``build/formal`` and passes only if every task ends PASS. A job that
cannot run, times out or ends undecided fails.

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
     - the tracked key, every cycle
     - not checked (simulation runs the real hash)
   * - The spare holds nothing outside a migration
     - every bucket of the spare, every cycle
     - not checked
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
     - not proved (see below)
     - counters of busy cycles and of walk cycles without a move, leaving
       out cycles in which LOADPOLY waits for the matrix builder

The busy bound is one slot gap for each of the at most seven slots of one
operation at full size (SCAN, PROBE, a victim PROBE per other candidate way,
WRITE) plus the stages to select. The walk bound allows two other operations
before each step and one step per empty bucket.

Results
-------

Each job is bounded model checking from reset (``abc bmc3``, or a cover
search for the reach job) and states its depth in its own file. The depths
are what two CI cores allow within the job time limit: the first operation
takes its PROBE slot at about cycle 23 and its WRITE lands at about cycle 42,
so the jobs cover every command sequence with one table write, and lookups
accepted before and after it. The reach job shows that a lookup of a freshly
inserted key returns its hit at cycle 57. Run times were measured with two
jobs side by side on a shared machine, about nine minutes for the four that
``make formal`` runs. Two deeper jobs run outside CI, by ``make
formal-long``, and reach the second table write (about cycle 74).

.. list-table::
   :header-rows: 1

   * - Job
     - Properties
     - Kind
     - Run time
   * - ``table_buckets``
     - digests unique, occupancy, empty spare
     - bounded, BMC to depth 56
     - 5 min (306 s)
   * - ``table_keys``
     - one copy of every key, keys in their own bucket with their digest
     - bounded, BMC to depth 52
     - 4 min (252 s)
   * - ``table_lookup``
     - at most one hit, exactly one for a present key
     - bounded, BMC to depth 60
     - 2 to 4 min (137 s alone, 219 s beside another job)
   * - ``table_reach``
     - a present key's lookup hits within the depth (cover)
     - cover to depth 60
     - 4 min (226 s)
   * - ``table_buckets_long``
     - as ``table_buckets``, over two table writes
     - bounded, BMC to depth 80, ``make formal-long``
     - 18 min (1,088 s)
   * - ``table_keys_long``
     - as ``table_keys``, over two table writes
     - bounded, BMC to depth 80, ``make formal-long``
     - 24 min (1,432 s)

Not proved
----------

None of the table properties is proved unbounded. k-induction would need
invariants on the update engine's internal registers, which the harness
leaves alone so that it depends only on the units' ports and the memories.
Property-directed reachability (``abc pdr``) did not close the progress
bounds in 15 minutes, so they are checked in simulation only. Within these
depths no relocation, stash entry, migration move or REHASH role swap is
reached: a move needs an entry in the old way first
and lands at about cycle 90, and a role swap after one move at about cycle
175. These cases, DR2 among them, are covered by the simulation checker in
the migration tests (``rehash_swap_dr2``, ``rehash_stashfull``,
``rehash_fill85_dr3``, ``rehash_fill90_dr3``) and not by a proof. The
AXI4-Lite slave and the command unit's own checks are outside these jobs.
