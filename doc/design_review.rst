Design review
=============

The architecture plan was reviewed before any RTL was written. Each finding
is a fault shown by a concrete case worked through the plan (operations
meeting on the same state, full queues, errors and resets in mid-operation,
or a budget that did not add up), and the plan was fixed before the RTL
followed it. DR9 and DR10 came up after the RTL was written, and both the
specification and the RTL were changed for them.

The last column names what covers each finding. Test names are the
``+TEST`` names of the top-level testbench, which ``make test`` runs in both
builds on the seeds of ``dv/tests/cases/seeds.txt``. The host build has no
learn unit, so there the learning tests only check that nothing is learned.

.. list-table::
   :header-rows: 1
   :widths: 5 8 35 30 22

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR1
     - High
     - A learn insert that ends in EXISTS (software inserted the key first)
       or FULL has no WRITE slot, so its pending-key entry was never freed.
       After 16 such keys learning stopped until reset, and a deleted key
       could never be learned again.
     - The entry is released when the insert's last slot (the WRITE, or the
       PROBE for EXISTS and FULL) reaches the select stage.
     - ``learn_dr1``
   * - DR2
     - High
     - REHASH 1 to 4: the last move clears way 1 while a lookup of that key,
       accepted one cycle earlier, is between the bucket and select stages.
       The roles then change, and a later stage that read the live roles
       dropped the way-1 match, so a present key returned a miss.
     - Every slot carries its probe mask, sampled at accept, and no stage
       after accept reads the roles.
     - ``rehash_swap_dr2``
   * - DR3
     - High
     - Moving every entry into the spare alone gives each entry one hash
       choice. The spare's buckets overflow and the stash is full after
       about 2,800 moves at any load, so REHASH pauses and cannot complete
       at normal occupancy.
     - A moved entry is placed by the insert rule over the three other
       active ways and the spare, with relocation, before the stash.
     - ``rehash_fill85_dr3``, ``rehash_fill90_dr3``
   * - DR4
     - Medium
     - Random keys with the plain placement rule reach the first FULL at 87
       to 89% of the active slots, below the 90% target. At 256 buckets per
       way the same rule reaches 93%, so a reduced-size test would hide the
       shortfall.
     - One relocation try per candidate way before the stash.
     - ``occupancy_dr4`` at full size in both builds
   * - DR5
     - High
     - LOADPOLY to the spare followed at once by REHASH: the walk's first
       probe hashed a key with a half-written matrix and placed it where it
       does not hash once the build ended, so the key was lost.
     - LOADPOLY completes only when the builder has written the whole
       matrix, and the update engine starts nothing else meanwhile.
     - ``loadpoly_rehash_dr5``
   * - DR6
     - Medium
     - A driver resends REHASH while the first walk runs. It passed as a
       resume, two completions were owed with one entry reserved, and one
       was lost.
     - A matching REHASH resumes only a paused walk. While a walk runs,
       REHASH answers BUSY.
     - ``rehash_busy_dr6``
   * - DR7
     - Medium
     - During a migration and with learning on, an insert's location
       depends on whether a move or a learn insert ran first, which the
       testbench cannot see. A scoreboard stepped only by completions either
       fails a correct design or stops checking locations.
     - Every committed operation takes a sequence number, carried by
       completions and learn events. Moves are the gaps, and the reference
       model replays the walk in order.
     - ``seq_order_dr7``, ``learn_mig``
   * - DR8
     - Low
     - The layout size of 256 buckets per way cuts only the memories. The
       flow build's hash trees alone are about 168,000 cells, far past a
       whole-block layout of 40,000 cells.
     - The plan states the cell counts, and the layout is taken whole if
       the flow manages it, otherwise unit by unit.
     - ``make pnr``, which took both builds whole
   * - DR9
     - Medium
     - With learning on, a learn insert committed in the cycles around the
       start of a REHASH walk is placed over the candidate ways before or
       after the start, whichever the update engine ran first. The start
       took no sequence number, so the reference model could not tell which
       and the insert's location went unchecked.
     - The start and each resume of a walk take a sequence number, which
       the REHASH completion reports in CPL_WALK_SEQ, and the model applies
       the start at that number.
     - ``learn_mig``, which walks again until a learn insert has landed
       on each side of a walk start (seed 1 in ``make test``, seeds 1 and 2
       in ``make coverage``)
   * - DR10
     - High
     - Profile 5 holds 0x11111111_22222222 and the event queue is full, so
       key K waits in the pending-key CAM. Software writes 0x33333333 to
       LRN_ACTION5_0 and then pops an event, so K's insert is issued and
       reads the action, and only then writes 0x44444444 to LRN_ACTION5_1.
       K is learned with 0x11111111_33333333, a value software never set.
     - A write of LRN_ACTION\ *p*\ _0 is staged per profile, and a write of
       LRN_ACTION\ *p*\ _1 commits both words in one cycle. Inserts read only
       the committed action.
     - ``meet_profile_rewrite``, and the learn checker's assertions that the
       committed action changes only at a commit, with both words, and is
       what each insert takes

Stateful stage
--------------

The stateful stage's plan had the same kind of review before its RTL was
written, by a reviewer who had no part in it. The four findings below were
fixed in the plan, and the interface specification of the stage carries
each fix. Test names are the ``+TEST`` names of the stage's testbench,
which ``make test`` runs on the seeds of ``dv/tests/cases/sfu_seeds.txt``.

.. list-table::
   :header-rows: 1
   :widths: 5 8 35 30 22

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - SR1
     - High
     - The slot request was a level held until an operation was injected
       and then held low for 15 cycles. An idle cycle made at the pipeline
       head reaches the stage 14 or more cycles later, so a head that
       answered every request gave up about 15 cycles per operation. With
       the completion queue full, or a doorbell rung during the init sweep,
       the request stayed high and a compliant head stopped all traffic.
     - The request is a one-cycle pulse that asks for one idle cycle. It is
       raised only for an operation that can be injected at once, and at
       most once in 16 cycles counted from the last request or the last
       idle input cycle.
     - ``slot_pacing`` (14-cycle round trip), ``slot_full_cpl``,
       ``slot_init``, the pacing assertions of the top's and the command
       unit's checkers, the proofs ``sfu_slot`` and ``sfu_slot_top``, and
       the pipeline slice's ``rate`` test
   * - SR2
     - Medium
     - A meter at 10/20 Mb/s with 1 MiB bursts is empty under a 100 Gb/s
       flow. An MTR_SET that raised PIR to 21 Mb/s refilled both buckets,
       and about 700 packets of 1,500 bytes went green. A controller
       retuning every millisecond let about 8.4 Gb/s through as green.
     - MTR_SET fills the buckets only with its fill flag or when it enables
       a disabled meter. Otherwise it refills them to its own slot at the
       new rates and clamps them to the new bursts.
     - ``mtr_set_traffic``
   * - SR3
     - Medium
     - The token loop with a three-input add of about 50 bits, the
       saturation select and the color fan-out came to 2.1 to 2.2 ns
       against a 2.22 ns cycle at the slow corner.
     - The last multiply stage forms A - N, A - burst and burst < N, and
       the compare with N uses min(x, B) < N exactly when x < N or B < N.
       The loop is a history mux, two-input adds and one four-way select.
     - ``make synth-sfu`` (full size, 450 MHz), ``make pnr-sfu`` (layout
       size, 450 MHz)
   * - SR4
     - Medium
     - At a reduced timestamp width with idle cycles starved, a meter's
       refresh came late and elapsed wrapped (300 cycles seen as 44). The
       RTL marked a packet red where a model that ignored refreshes said
       green. Refreshes have no completion, so no model could know when
       they ran.
     - When a REFRESH runs is fixed by the visible idle cycles (due every P
       cycles, first idle cycle at or after the due edge, ahead of
       software operations, at most one waiting). The model applies
       refreshes at those slots, and completions carry a 32-bit cycle
       stamp that does not depend on the timestamp width.
     - ``starve_honored`` and ``starve_unhonored`` at the narrow timestamp
       size, and the proof ``sfu_progress``
