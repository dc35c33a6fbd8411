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
       never offers a command from an empty one, always has completion
       room, and queues every answer of the update engine once under the
       tag of the command it answers
     - ``cmd_queues``
     - ``dem_cmd`` with free AXI4-Lite inputs and a model of the update
       engine that takes one command at a time and answers each once, a
       REHASH either at once or when its walk ends, with one walk at a
       time. When and how it answers is free.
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

Results
-------

Run times with ``make formal`` (two jobs at a time on the shared machine),
6 jobs in 2 minutes of wall-clock time. Every job passed.

.. list-table::
   :header-rows: 1

   * - Job
     - Engine
     - Kind
     - Time
   * - ``upd_sched``
     - smtbmc with yices
     - k-induction, depth 20, and covers
     - 8 s
   * - ``top_ready``
     - smtbmc with yices
     - k-induction, depth 3
     - 63 s
   * - ``fifo``
     - smtbmc with yices
     - k-induction, depth 20, at depths 8 and 16, and covers
     - 40 s
   * - ``cmd_queues``
     - abc pdr
     - unbounded, and covers
     - 54 s
   * - ``lrn_queues``
     - smtbmc with bitwuzla
     - k-induction, depth 2, and covers
     - 53 s
   * - ``cmd_axil``
     - smtbmc with yices
     - k-induction, depth 8, and covers
     - 8 s

``top_ready`` has no cover task, because the table is ready only after the
bucket sweep and the loading of three hash matrices, several hundred cycles
after reset. The scheduler job covers a taken slot instead.
