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
