# Dharan-EM

Dharan-EM is an exact-match hash unit for a programmable packet pipeline. It
looks up one key per clock at a fixed latency in a four-way d-left hash table
with four-slot buckets and 16-bit digests, spread over five physical ways of
which one is a spare, with a 32-entry stash behind them. Software inserts,
deletes, modifies and searches keys over a 32-bit AXI4-Lite slave while
lookups run, can load a new CRC polynomial into the spare way and rehash an
active way into it under full traffic, and in the flow build the table can
learn keys that miss.

The repository also holds the stateful stage, the block that follows the
exact-match unit in the pipeline slice. It keeps a 64-bit packet and byte
counter and an RFC 2698 two-rate three-color meter for each of 32,768 flows,
updates them for one packet per clock at a fixed latency, and runs
software's counter and meter operations in idle input cycles (see Stateful
stage below).

The exact-match unit is hand-written Verilog-2005 and ships in two builds:

| Build | Key | Action | Buckets per way | Capacity | Learning | Latency |
|---|---|---|---|---|---|---|
| flow | 320 bits | 64 bits | 2,048 | 32,768 | yes | 13 cycles |
| host | 128 bits | 32 bits | 4,096 | 65,536 | no | 10 cycles |

## Release 1.1

Release 1.1 holds both blocks. The stateful stage has every feature of its
interface specification (`doc/sfu_interface.rst`), and its ID register reads
0x44534611, version 1.1. The exact-match unit is the unit of release 1.0,
with every feature of its interface specification (`doc/interface.rst`),
and its ID register still reads 0x44454D10, version 1.0, because its logic
has not changed. Its RTL has changed only in form since release 1.0: the
AXI4-Lite front end takes its widths from `rtl/include/dem_axil.vh`, which
the stage shares, the register decode turns word indices into byte offsets
through one function there, the hash generator's boot ways and builder
states are named, and long statements are wrapped at 100 columns. Yosys
proved every changed module equal to its release 1.0 RTL in both builds,
and synthesis and layout of both builds on the new RTL gave the same
figures as at release 1.0.

For the release, `make ci` was run from a clean clone, and `make synth`,
`make pnr` (both builds and the stage, with the equivalence check of each
routed netlist) and `make gls` on the release RTL. Every figure below comes
from those runs unless it says otherwise. No data corruption or hang is
known. What was not met, proved or run is in the known issues at the end.

## Exact-match unit: block diagram

```
             AXI4-Lite                                lookup (valid/ready, key, tag)
                 |                                          |
          +------v------+  commands   +----------+  ready   |
          |   dem_cmd   |------------>| dem_upd  |--------+ |
          | registers,  |<------------| sequencer|        | |
          | queues, irq | completions | placement|        v v
          +------+------+             | roles    |   +-------------+  _a
                 |                    +----------+   | dem_hash    |  _h0.._f
          +------v------+  move steps   ^   |        +-------------+
          |   dem_mig   |<------------->|   | writes | dem_bkt     |  _m _d
          +-------------+               |   +------->+-------------+
          +-------------+  learn inserts|            | dem_key     |  _k _r _c _s
          |   dem_lrn   |<------------->+<-- probe --+-------------+
          | (flow only) |<------- misses at _s ------|  result     |  _o
          +-------------+                            +-------------+
                                                            |
                                         result (hit, action, way, bucket, slot,
                                                  stash, stash index, tag)
```

## Exact-match unit: features

- One lookup per clock. The update engine borrows at most one slot in any 16
  cycles, and only while it has work.
- One fixed latency for hits, misses, false digest matches, stash hits and
  lookups during a migration.
- Per-way CRC of degree up to 32 with run-time polynomial, init, xorout and
  reflection, computed by one 32-by-96 GF(2) matrix stage per 64-bit key chunk.
- Placement in the least-loaded candidate bucket, one relocation try per way,
  then the stash.
- Updates are atomic for lookups: every write of an operation happens in one
  pipeline slot.
- Back-to-back SEARCH at one per 16 cycles, INSERT, DELETE and MODIFY at one
  per 32.
- REHASH of an active way into the spare under traffic, with pause on a full
  stash and resume.
- Learning of missed keys through 16 tag profiles, each with a default action
  that is committed atomically, and an event queue (flow build).
- Sequence numbers on every committed operation and on the start of every
  REHASH walk, so software and the testbench can order commands, moves and
  learn inserts.

## Stateful stage

The stateful stage follows the exact-match unit in the pipeline slice. Each
clock it takes one packet with a counter index, a meter index, a byte length,
a pre-color and a tag, and eight cycles later it returns the packet's color
and tag. On the way it adds the packet to its counter and runs it through its
meter. Software reads, clears and writes counters and configures and reads
meters with descriptors on the stage's own AXI4-Lite slave, and the stage
runs these operations in idle input cycles, so each one takes a place among
the packets that its completion's cycle stamp gives. The ports, registers and
rules are in `doc/sfu_interface.rst`, the pipeline in `doc/sfu_design.rst`,
and the register header in `sw/dem_sfu_regs.h`.

| Size | Counters | Meters | Timestamp | Use |
|---|---|---|---|---|
| full | 32,768 | 32,768 | 32 bits | the product, `make synth-sfu` |
| layout | 1,024 | 1,024 | 32 bits | layout and gate-level run, `make pnr-sfu`, `make gls-sfu` |
| narrow timestamp | 1,024 | 1,024 | 16 bits | tests of refresh, wrap and starvation |
| formal | 4 | 4 | 8 bits | reduced widths for proofs, `make formal` |

```
          AXI4-Lite                       packet in (valid, indices, length,
              |                           pre-color, tag), no ready
       +------v--------+  offer, take          |
       | dem_sfu_cmd   |---------------+       |
       | registers,    |               v       v
       | queues, issue |        +--------------------------+  _a
       | register,     |        | dem_sfu_top: accept mux, |
       | refresh walk, |        | stamp, init sweep, spine |
       | slot requests |        +------+-------------+-----+
       +------^--------+               |             |
              | completions,    +------v-----+ +-----v------+
              | colors          | dem_sfu_ctr| | dem_sfu_mtr|  _r _q _m1.._m3 _l _w
              |                 | counters   | | config,    |
              |                 |            | | buckets,   |
              |                 |            | | refill,    |
              |                 |            | | color      |
              |                 +------+-----+ +-----+------+
              |                        |             |
              |                 +------v-------------v-----+  _o
              +-----------------| result registers         |---> color, tag,
                                +--------------------------+     counted, metered
        sfu_slot_req <--- dem_sfu_cmd
```

Features:

- One packet per clock with no ready, one fixed latency of 8 cycles for every
  packet, whatever its indices, color, meter mode or the operations around it.
- 64-bit packet and byte counters. CTR_READ with or without clear and
  CTR_WRITE, each ordered exactly among the packets.
- RFC 2698 meters, color-blind and color-aware, with rates up to 460 Gb/s
  in steps of 858 b/s at 450 MHz and bursts up to 16 MiB. MTR_SET
  with and without fill, and MTR_READ of the configuration and both buckets.
- Same-index forwarding from a six-deep history of loop results, so packets
  on one counter or meter in consecutive cycles see each other's updates.
- A refresh walk that keeps every meter's timestamp in range, placed by a
  rule that the ports show, and slot requests that ask the pipeline head for
  at most one idle cycle in 16 and only when an operation can run at once.
- Global 64-bit counts of green, yellow and red packets and of packets taken
  during initialisation, read without tearing.

The stage takes the exact-match unit's result port as its packet input. In
our example the action's bits [14:0] are the counter index, bit 15 the counter
enable, bits [30:16] the meter index and bit 31 the meter enable, and the
parser's length and pre-color are delayed by the exact-match latency to line
up with the result. The pipeline head honors `sfu_slot_req` by holding
`lkp_valid` low for one cycle, which reaches the stage as an idle input cycle
14 cycles later in the flow build. The interface specification's section
"Integration with the exact-match unit" gives the details.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file; `flow.f` and `host.f` list each build of the exact-match unit and `sfu.f` the stateful stage; `include/` holds the shared localparams (`dem_sfu_defs.vh` for the stage) |
| `rtl/macros/` | Simulation models of the ASAP7 memory and register file macros used in synthesis |
| `dv/` | Testbench: reference model, scoreboard, stimulus classes, covergroups, environment and tests (`tb/`), bound checkers (`sva/`), the hash generator's own testbench (`hash/`), formal harnesses and jobs (`formal/`), coverage (`coverage/`), gate-level runs (`gls/`), mutation testing (`mutants/`), test inputs (`tests/cases/`); the stateful stage's testbench and reference model (`tb_sfu/`), the meter pipeline's own testbench (`tb_sfu_mtr/`) and the two-port RAM wrapper's testbench (`tb_ram_tp/`); the pipeline slice's testbench (`tb_slice/`) |
| `doc/` | Interface specifications and design notes of both blocks, design review, test plan, formal proofs, layout |
| `sw/` | Register headers for software, one per block |
| `syn/` | Constraints and notes for synthesis |
| `pnr/` | Layout configuration, constraints and report checker |
| `tools/` | Everything that names the EDA tools, with the synthesis report checker; see `tools/README.rst` |

## Building and testing

The test command is

```
make ci
```

which runs, in order:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each build and on the stateful stage (at full and formal size, with its checkers), waivers in `lint/verilator.vlt`, each with its reason |
| `make elab` | The synthesis tool's lint: no latch, combinational loop, undriven or multiply driven net |
| `make test` | The hash generator's testbench and the reference model's self-test (in the simulator and Verilator), and every top-level test in both builds in the simulator on the seeds of `dv/tests/cases/seeds.txt`, with the `reset` test also from a random start state; for the stateful stage, its model's self-test, the meter pipeline's and the two-port RAM's own testbenches, and every top-level test on the seeds of `dv/tests/cases/sfu_seeds.txt` and `sfu_directed_seeds.txt`, with `reset_mid` also from a random start state; the pipeline slice's tests on the seeds of `dv/tests/cases/slice_seeds.txt`; a test that fails as listed in the known issues is counted as a known failure and does not fail the target |
| `make coverage` | Every top-level test of the exact-match unit again in Verilator, instrumented, on at least two seeds, and every top-level test of the stateful stage on its first seed at each size it runs at, each block merged and checked on its own against 90% of lines and branches per unit and its test plan's cover points |
| `make formal` | The SymbiYosys jobs of `dv/formal` at the formal sizes of the exact-match unit and the stateful stage, except those of `make formal-long` (see `doc/formal.rst`) |
| `make mutants` | The 90 one-line faults of `dv/mutants/mutants.tsv` (deliberate test bugs; m61 to m90 are the stateful stage's), each applied to a copy of the RTL and run against the test or proof named for it; a survivor with an eqy proof in `dv/mutants/eqy` counts only if that proof passes in both builds (for the stateful stage's rows, at its full, narrow and formal sizes), and a survivor listed in `dv/mutants/open.tsv` is reported without failing the run |

`.ci/run` installs the Python package it needs (galois) and runs the same
command. Outside CI: `make synth` (full-size synthesis of both builds and
of the stateful stage at 450 MHz; `make synth-sfu` for the stage alone), `make pnr` (layout of both builds at 256 buckets per way and of the
stateful stage at 1,024 counters and meters, with the equivalence check of
each routed netlist), `make gls` (gate-level runs of the three),
`make formal-long` (the deeper table proofs and the scenario proofs),
`make mutants-eqy` (the equivalence proofs of mutants alone; `make mutants`
also runs them) and `make soak` (the random-traffic tests on the extra seeds
of `dv/tests/cases/soak_seeds.txt`). Which tool runs each step, and its
version, is in `tools/README.rst`.

For release 1.1, `.ci/run` was run twice from a clean clone with an empty
HOME on this team's 8-core machine. Both runs passed `make lint`, `make
elab` and `make test` (205 tests: 113 of the exact-match unit, 90 of the
stateful stage and 2 of the pipeline slice, with `tb-slice-rate-1` a known
failure) and all 173 coverage runs, and both failed in the coverage report,
which found the AXI include file's offset function counted in many modules.
With that fixed, the whole `.ci/run` was run in one go from a clean clone
with an empty HOME on the same machine, on a commit whose later commits
change only the README. It passed in 2,826 s (`make test`: 204 passed and
`tb-slice-rate-1` a known failure), so `make ci` takes about 47 minutes,
under the hour that CI allows but over the half hour it aims at.
For release 1.0 alone it took 2,196 s.

## Measured results of the exact-match unit

Every figure below was measured by the make target named beside it, on the
fixed seeds in `dv/tests/cases/seeds.txt`. The targets are the requirements'
figures.

| Target | Required | Flow | Host | Measured by |
|---|---|---|---|---|
| Lookups accepted, commands pending (200,000 lookups) | at least 15 in every 16 cycles | 15 (213,333 cycles) | 15 (213,333 cycles) | `make tb-sim-flow-rate-1`, `tb-sim-host-rate-1` |
| Lookups accepted, no commands (200,000 lookups) | one per cycle | 200,000 in 200,000 cycles | 200,000 in 200,000 cycles | same |
| Lookup latency: hits, stash hits, misses, false digest matches | one fixed value, at most 20 | 13 | 10 | `make tb-sim-flow-latency-1`, `tb-sim-host-latency-1` |
| Active slots filled at the first FULL, seeds 1 and 2 | at least 90% | 96.04%, 96.24% | 95.39%, 95.21% | `make tb-sim-flow-occupancy_dr4-1` and `-2`, host likewise |
| Back-to-back SEARCH (2,000 commands) | one per 16 cycles (plan) | 16.00 cycles each | 16.00 cycles each | `make tb-sim-flow-search_rate-1`, `tb-sim-host-search_rate-1` |

REHASH of way 0 into the spare under full traffic, with INSERT, DELETE,
MODIFY and SEARCH running and a lookup offered every cycle, measured by
`make tb-sim-BUILD-rehash_fill85_dr3-1` and `tb-sim-BUILD-rehash_fill90_dr3-1`:

| Fill | Build | Moves | Cycles of the walk | Lookups accepted per 16 cycles (minimum) | Latency | Keys found once afterwards |
|---|---|---|---|---|---|---|
| 85% | flow | 7,703 | 491,385 | 15 | 13 | 27,428 of 27,428 |
| 90% | flow | 7,924 | 507,241 | 15 | 13 | 29,046 of 29,046 |
| 85% | host | 15,364 | 1,017,510 | 15 | 10 | 54,714 of 54,714 |
| 90% | host | 15,759 | 1,046,491 | 15 | 10 | 57,970 of 57,970 |

Full-size synthesis at 450 MHz (2.22 ns) on ASAP7 at the slow corner, all
memories mapped to `fakeram7_2048x39` macros, measured by `make synth-flow`
and `make synth-host` on the release 1.1 RTL (22 s and 10 s on four
threads), which gave the same figures as at release 1.0:

| Unit | Flow cells | Host cells |
|---|---|---|
| `dem_hash` | 184,555 | 100,942 |
| `dem_bkt` | 2,418 (10 macros) | 2,841 (20 macros) |
| `dem_key` | 63,896 (220 macros) | 29,223 (200 macros) |
| `dem_upd` | 23,741 | 15,392 |
| `dem_cmd` | 20,736 | 14,249 |
| `dem_mig` | 248 | 244 |
| `dem_lrn` | 54,891 | |
| top level | 9,642 | 2,894 |
| Total | 360,127 | 165,785 |
| Worst setup slack, timing report | +378.9 ps | +565.7 ps |
| Worst setup slack, with estimated wires and clock tree (required: 200 ps) | +245.5 ps | +275.7 ps |

The slack with estimated wires comes from the synthesis tool's own layout
estimate, and it moves by 50 to 90 ps between runs of the same RTL (see the
known issues).

Layout at 256 buckets per way, 450 MHz, ASAP7, each build taken whole,
measured by `make pnr-flow` (3 cores) and `make pnr-host` (2 cores), run side
by side on the release 1.1 RTL, which gave the same slacks, cells and
routes as at release 1.0; see `doc/layout.rst`:

| Figure | Flow | Host |
|---|---|---|
| Setup WNS, WC / BC | +261.0 / +870.6 ps | +572.3 / +1,067.2 ps |
| Setup TNS, WC / BC | 0 / 0 | 0 / 0 |
| Hold WNS, WC / BC | +45.5 / +15.6 ps | +30.7 / +16.9 ps |
| Hold TNS, WC / BC | 0 / 0 | 0 / 0 |
| Router DRC violations | 0 | 0 |
| Nets routed | 423,043 of 423,043 | 177,949 of 177,949 |
| Standard cells, macros | 414,596, 135 | 174,172, 55 |
| Design area, utilization | 144,387 um2, 41.7% | 64,517 um2, 41.3% |
| Power at 450 MHz, WC / BC | 224.0 / 251.0 mW | 96.4 / 110.0 mW |
| Layout run time | 23.5 min | 14.7 min |
| Routed netlist equivalent to the RTL | yes (184 s) | yes (81 s) |

`make gls` ran the `smoke` test on each build's synthesized netlist at the
layout size from an unknown start state, on the release 1.1 RTL: it passed in both
builds, and every control output was known in every cycle after reset (2,660
cycles checked in the flow build, 2,156 in the host build).

For release 1.0, `make soak`, run in parts on at most two cores, ran the random-traffic
tests (`random`, `random_queued_rehash`, the REHASH, LOADPOLY, reset and
learning tests) on the seeds of `dv/tests/cases/soak_seeds.txt`: 214 runs in
Verilator and 152 in the simulator, all passed with no time-out. The
simulator part left out seeds 21 to 30 of the random tests, some learning
seeds, `seq_order_dr7` and the fill tests, and `make soak` has not been run
whole in one command.

Line and branch coverage of the RTL, merged over every top-level test in
both builds, measured by `make coverage` (the testbench, checkers and
macro models are not counted; exclusions in `dv/coverage/exclusions.tsv`):

| Unit | Lines | Branches |
|---|---|---|
| `dem_hash` | 67 of 67 (100%) | 66 of 66 (100%) |
| `dem_bkt` | 22 of 22 (100%) | 22 of 22 (100%) |
| `dem_key` | 62 of 62 (100%) | 30 of 30 (100%) |
| `dem_upd` | 375 of 375 (100%) | 212 of 212 (100%) |
| `dem_cmd` | 248 of 248 (100%) | 129 of 129 (100%) |
| `dem_mig` | 15 of 15 (100%) | 23 of 23 (100%) |
| `dem_lrn` | 113 of 113 (100%) | 53 of 53 (100%) |
| wrappers | 13 of 13 (100%) | 21 of 21 (100%) |
| `dem_top` | 27 of 27 (100%) | 10 of 10 (100%) |
| overall | 942 of 942 (100%) | 566 of 566 (100%) |

Four source lines are excluded, each with its reason, and the register
offset function of the AXI include file is not instrumented, because it is
compiled into every module that includes the file and most never call it
(a pragma in `rtl/include/dem_axil.vh`). Every bin listed in
the test plan (`doc/test_plan.rst`) was hit: 84 bins over the nine cover
points. The 173 instrumented runs of both blocks took 852 s with 8 jobs in
the release 1.1 run of `make coverage`.

Formal proofs at the formal size (two active ways and the spare, 8-bit keys,
4 buckets, 4 stash entries), measured by `make formal` and
`make formal-long`, with their harnesses and assumptions in
`doc/formal.rst`. The run times of the `make formal` jobs are from the
release run of `make ci` (two jobs at a time), and those of the
`make formal-long` jobs from their own runs on a shared machine:

| Job | Properties | Kind | Run time |
|---|---|---|---|
| `upd_sched` | lookup ready low at most one cycle in 16, only with work pending | unbounded, k-induction | 2 s |
| `top_ready` | the same at the top's `lkp_ready` port | unbounded, k-induction | 16 s |
| `fifo` | a queue loses, repeats and changes nothing | unbounded, k-induction | 17 s |
| `cmd_queues` | command and completion queues, each answer queued once under its tag | unbounded, abc pdr | 11 s |
| `lrn_queues` | learn unit's event reservation, allocation order, one insert in flight | unbounded, k-induction | 11 s |
| `cmd_axil` | AXI4-Lite responses held until taken, one per request | unbounded, k-induction | 2 s |
| `table_buckets` | digests unique per bucket, occupancy equals valid slots | bounded, depth 56 | 162 s |
| `table_keys` | no key held twice across the ways and the stash | bounded, depth 52 | 98 s |
| `table_lookup` | at most one hit, exactly one for a present key | bounded, depth 60 | 109 s |
| `table_reach` | cover: a present key's lookup hits | cover, depth 60 | 151 s |
| `upd_progress` | an update engine operation ends within `DEM_OP_CYCLES_MAX` busy cycles (88 at this size, 124 flow, 121 host) | unbounded, k-induction, and covers | 66 s |
| `walk_progress` | a running walk moves an entry or ends within `DEM_WALK_CYCLES_MAX` cycles (1,080 at this size, 774,144 flow) | unbounded, k-induction on the lemmas `upd_progress` proves, and covers | 139 s |
| `table_buckets_long`, `table_keys_long` | as above | bounded, depth 80 (`make formal-long`) | 1,088 s, 1,432 s |
| `table_place` | digests unique, occupancy, one copy of every key, across a relocation (cycle 125); scenario: INSERTs only | bounded, depth 140 (`make formal-long`) | 2,508 s |
| `table_move`, `table_move_lookup` | the same, and at most one hit and exactly one for a present key, across a move (cycle 93); scenario: one INSERT, then REHASH | bounded, depths 142 and 140 (`make formal-long`) | 2,480 s, 2,490 s |
| `table_swap`, `table_swap_lookup` | every table property across a REHASH role swap (cycle 113) with a present key looked up across it; scenario: REHASH, then one INSERT | bounded, depths 115 and 125 (`make formal-long`) | 1,865 s, 1,139 s |
| `table_place_reach`, `table_move_reach`, `table_swap_reach` | cover: relocation, stash entry (cycle 141), move, swap after a move (161) with the moved key looked up across it (163), swap (113) | cover (`make formal-long`) | 207 s, 669 s, 115 s |
| `table_spare`, `table_spare_lookup` | every table property across a move into the spare (cycle 125); scenario: two INSERTs, then REHASH | bounded, depth 135 (`make formal-long`) | 1,941 s, 613 s |
| `table_pause_lookup` | at most one hit and exactly one for a present key across a full stash (333), a pause (453), the resume (479), a move into the spare (525) and the swap (577), along one fixed trace with free lookups | bounded, depth 590 (`make formal-long`) | 332 s |
| `table_spare_reach`, `table_pause_reach` | cover: move into the spare (125) and the swap after it (193) with the moved key looked up across it (195); the events of the pause trace | cover (`make formal-long`) | 567 s, 1,017 s |
| `table_induct` | digests unique, occupancy, no key held twice for every pair of entries, with 120 lemmas; any commands and keys | k-induction, depth 3 (`make formal-long`): fails, UNKNOWN | 140 s |

Mutation testing (`make mutants`, 60 rows in two draws): 55 of the 60 faults
are killed, three of them by formal jobs (m35 by `cmd_axil`, m50 and m60 by
`fifo`) and the rest by their tests. Of the five survivors, m17, m53 and m58
are proved equivalent by eqy, and m43 and m57 are waived with their reasons
in `dv/mutants/waivers.tsv`. `make mutants` runs a survivor's proof once its
test passes and counts the row only if the proof passes in both builds
(m17 207 s and 180 s for flow and host, m53 127 s and 60 s, m58 5 s and 5 s,
measured by `make mutants MUTANT_IDS=m17,m53,m58 MUTANT_EQY_JOBS=2`). Every
unit has all its rows killed or proved equivalent except `dem_bkt` (m43) and
the top level (m57), each with one waived row.

The stateful stage's 30 rows (m61 to m90, a third draw from the stage's RTL,
15 control and 15 data: 7 in the top level, 7 in the counter pipeline, 9 in
the meter pipeline and 7 in the command unit) were run by
`make mutants MUTANT_UNITS=sfu_top,sfu_ctr,sfu_mtr,sfu_cmd`: 27 are killed by
their tests. m77, m85 and m87 change no port and are proved equivalent by
eqy at the stage's full, narrow and formal sizes (`make mutants
MUTANT_IDS=m77,m85,m87`, see `dv/mutants/README.rst`). None of the stage's
rows is waived. Three rows (m65, m67 and m71) survived the first run,
and the `random` test and the meter pipeline's testbench gained stimulus
that kills them, with their test column unchanged.

## Measured results of the stateful stage

Every figure below was measured at full size by the make target named beside
it, on the seeds in `dv/tests/cases/sfu_seeds.txt` and
`sfu_directed_seeds.txt`, with every color, count and completion checked
against the reference model. The targets are those of the stage's
requirements.

| Target | Required | Measured | Measured by |
|---|---|---|---|
| Packets accepted and processed, 200,000 per pattern: one index every cycle, distances 2 to 6, distance 7 (just past the forwarding window), two indices in random order, random indices | one per cycle | 200,000 in 200,000 cycles in each of the nine patterns | `make tb-sfu-rate_same-1`, `tb-sfu-rate_d2-1` to `tb-sfu-rate_d7-1`, `tb-sfu-rate_pair-1`, `tb-sfu-rate_random-1` |
| Latency of every packet, whatever its indices, color, meter mode or meeting | one fixed value, at most 16 | 8 cycles (100,078 packets, 31,795 of them during the init sweep) | `make tb-sfu-latency-1` |
| Slot requests with a head that answers after a 14-cycle round trip | at most one in 16 cycles, none without an injectable operation | never two within 16 cycles, none without work; 319 requests for 314 operations and 5 REFRESHes; 15.949 packets accepted per 16 cycles (15 to 16 in every window) | `make tb-sfu-slot_pacing-1` |
| A software operation's completion after its slot | stated by the specification (edge *e* + 8) | every operation in the slot that the specification predicts, each at most 17 cycles after its doorbell | `make tb-sfu-slot_pacing-1` |
| Conforming rate under overload, 200,000 packets each | within 1% of CIR (green) and of PIR (green and yellow) | 1 Gb/s: +0.062% and +0.052%; 10 Gb/s: +0.028% and +0.014%; 100 Gb/s: +0.216% and +0.106%; 400 Gb/s: +0.052% and +0.045% (PIR 460.8 Gb/s, the largest rate) | `make tb-sfu-conform_rate_1g-1`, `_10g-1`, `_100g-1`, `_400g-1` |

Full-size synthesis of the stage at 450 MHz (2.22 ns) on ASAP7 at the slow
corner, measured by `make synth-sfu` (16 s on four threads) on the release
RTL. The stage is built for a 2,020 ps period, so that the tool keeps 200 ps
of the clock rather than trading it for area, and is reported against the
2,220 ps clock (see `syn/README.rst`):

| Unit | Cells | Macros |
|---|---|---|
| `dem_sfu_ctr` | 27,539 | 512 `fakeregfile_128x64` |
| `dem_sfu_mtr` | 35,719 | 512 `fakeregfile_128x64`, 48 `fakeram7_2048x39` |
| `dem_sfu_cmd` | 17,115 | |
| top level | 1,983 | |
| Total | 82,356 | 1,072 |
| Worst setup slack, timing report | +181.2 ps | |
| Worst setup slack, with estimated wires and clock tree (required: 200 ps) | +283.8 ps | |

The worst path of the estimate is the counter's loop (history select to
history), then the meter's token loop (+296.7 ps). The timing report's worst
path is the committed-rate multiplier's sum at `_m2`, on which the estimate
is more hopeful. The layout estimate reports its slack against the 2,020 ps
it was built for (+83.8 ps), which is +283.8 ps against the clock.

Layout of the stage at 1,024 counters and 1,024 meters, 450 MHz, ASAP7,
taken whole from the same layout configuration and constraints as the
builds, with its two-port memories tiled from `fakeregfile_128x64` macros
and its configuration memory in `fakeram_256x128` macros, measured by
`make pnr-sfu` (3 cores) on the release RTL; see `doc/layout.rst`:

| Figure | Stage |
|---|---|
| Setup WNS, WC / BC | +434.5 / +1,072.6 ps |
| Setup TNS, WC / BC | 0 / 0 |
| Hold WNS, WC / BC | +42.7 / +12.9 ps |
| Hold TNS, WC / BC | 0 / 0 |
| Router DRC violations | 0 |
| Nets routed | 51,311 of 51,311 |
| Standard cells, macros | 47,088, 36 (32 `fakeregfile_128x64`, 4 `fakeram_256x128`) |
| Design area, utilization | 21,683 um2, 41.4% |
| Power at 450 MHz, WC / BC | 95.9 / 101.0 mW |
| Layout run time | 1.6 min |
| Routed netlist equivalent to the RTL | yes (14 s) |

`make gls-sfu` ran the stage's `smoke` test at the layout size on its
synthesized netlist from an unknown start state: it passed, and
`sfu_out_valid`, `sfu_slot_req`, the AXI4-Lite valids and readies and `irq`
were known in every cycle after reset (1,991 cycles checked).

Line and branch coverage of the stage's RTL, merged over every top-level
test of the stage on its first seed at each size it runs at (41 runs),
measured by `make coverage` (the testbench, checkers and macro models are
not counted; the shared wrappers count with the stage unit that
instantiates them):

| Unit | Lines | Branches |
|---|---|---|
| `dem_sfu_top` (with `dem_reset_sync`) | 47 of 47 (100%) | 44 of 44 (100%) |
| `dem_sfu_ctr` | 36 of 36 (100%) | 8 of 8 (100%) |
| `dem_sfu_mtr` (with `dem_sfu_mtr_mul`) | 146 of 146 (100%) | 48 of 48 (100%) |
| `dem_sfu_cmd` (with its register file, counts, `dem_cmd_axil` and `dem_fifo`) | 193 of 193 (100%) | 125 of 126 (99.2%) |
| memories (`dem_ram_tp`, `dem_ram_sp`) | 5 of 5 (100%) | 9 of 9 (100%) |
| overall | 427 of 427 (100%) | 234 of 235 (99.6%) |

One line is excluded with its reason (the default arm of the top's slot
kind case, which the command unit never offers). The open branch is a
global count's carry into its high half, which needs 2^32 packets. Every
bin listed in the stage's section of the test plan was hit: 68 bins over
eight cover points.

Formal proofs at the stage's formal size (four counters and four meters,
8-bit timestamp), measured by `make formal`, with their harnesses,
stand-ins, assumptions and lemmas in `doc/formal.rst`, with run times from
one run of `make formal` on the release RTL, four jobs at a time. Every job
is unbounded, by k-induction with lemmas proved in the same run, and each
property is also a concurrent assertion in the stage's bound checkers:

| Job | Properties | Kind | Run time |
|---|---|---|---|
| `sfu_order` | every slot's counter state, meter buckets, elapsed time and configuration at `_l` equal a shadow stepped in slot order | k-induction, depth 12, and covers | 66 s |
| `sfu_tokens` | no bucket above its burst or below zero | k-induction, depth 12, and covers | 11 s |
| `sfu_slot` | slot requests exactly by the specification's rule (at most one in 16 cycles, only with an injectable operation), on the command unit | k-induction, depth 6, and covers | 15 s |
| `sfu_slot_top` | the same rule at the port, the first idle input cycle taken, and each operation's completion handed back with its kind, tag and stamp | k-induction, depth 4, and covers | 19 s |
| `sfu_queues` | command, answer and completion queues lose, repeat and change nothing | k-induction, depth 6 | 50 s |
| `sfu_axil` | AXI4-Lite responses held until taken, one per request, SLVERR on a doorbell to a full queue | k-induction, depth 6 | 7 s |
| `sfu_progress` | a due REFRESH and then a software operation take the first idle input cycle, a REFRESH is dropped only after P packets in a row, and with an idle cycle in every P cycles each meter is refreshed within (M + 1) x P - 1 cycles | k-induction, depth 6, and covers | 20 s |

The stage's 30 mutant rows (m61 to m90): 27 are killed by their tests and
m77, m85 and m87 are proved equivalent (see Mutation testing above). None is
waived.

## Pipeline slice

The slice test joins the two blocks as the integration example above
describes: the flow build's results drive the stage's packet input cycle for
cycle, and a pipeline head honors each slot request by holding `lkp_valid`
low for one cycle. Both blocks have commands pending on their own AXI4-Lite
slaves throughout, every result and completion of each block is checked
against its own model, and every counter read of a flow equals the packets
and bytes of that flow's hits that the exact-match model predicts. The
testbench is in `dv/tb_slice` and the test plan describes it.

| Figure | Required | Measured | Measured by |
|---|---|---|---|
| Lookups accepted with commands pending in both blocks and slot requests honored, 200,000 lookups | at least 15 in every 16 cycles | 200,000 in 218,533 cycles (14.64 per 16), 14 in the worst window: missed, see the known issues | `make tb-slice-rate-1` |
| Counter reads of flows equal to the predicted hits | every read | 3,453 reads (739 clearing, 512 final) of 512 flows, all equal | `make tb-slice-rate-1` |

`make tb-slice-counters-2` runs the same traffic over 50,000 lookups with
every check but the rate target, so that the checks fail CI while the rate
test is a known failure.

## Known issues

- The flow build's slack with estimated wires is not a secure margin. The
  release run of `make synth-flow` gives +245.5 ps against the 200 ps
  required, but an earlier run of nearly the same RTL gave +199.0 ps on hash
  chunk stage 0, and the estimate moves by 50 to 90 ps between runs of the
  same RTL. Two attempts were made at that path (a registered scan key select
  and a command queue slice, then a pipelined register read). The timing
  report gives +378.9 ps, and the routed flow build has +261.0 ps at WC.
- The table invariants (unique digests, occupancy, one copy of every key, at
  most one hit and exactly one for a present key) are proved only by bounded
  model checking from reset. With any command sequence the proofs reach two
  table writes (depth 52 to 60 in `make formal`, 80 in `make formal-long`).
  Relocation, a move into the other active way, a move into the spare and
  the REHASH role swap are proved only in fixed command scenarios in `make
  formal-long` (see `doc/formal.rst`), and a paused and resumed walk only
  along one fixed trace and only for lookups (`table_pause_lookup`). A stash
  entry, the swap right after a move (DR2) and the swap after a move into
  the spare are reached by cover jobs but lie past every proof's depth. They,
  relocation or stash entry during a walk and commands between moves are
  checked by `dem_table_sva` in simulation only.
- The unbounded proof of the bucket and key invariants (`table_induct`, in
  `make formal-long`) does not close after two attempts (some 20 runs that
  each added lemmas, at depths 3 to 10, and abc pdr). Its k-induction step
  at depth 3 still fails on a move's SCAN result, which no lemma ties to the
  bucket word yet, and runs at depth 6 and 10 gave no answer within 10 to 30
  minutes. It ends UNKNOWN, so `make formal-long` fails. Its 120 lemmas are
  checked only by its base cases from reset.
- The depths of the scenario jobs are the last step each passed in a deeper
  run that was stopped, and `make formal-long` was not run as a whole for
  the release.
- The progress bounds are proved only at the formal size, on the update and
  migration engines with their neighbours free (`upd_progress`,
  `walk_progress`). At full size the bound checker checks them in every
  simulation.
- The table proofs replace the hash generator and the command unit with
  formal stand-ins (a fixed but free hash over a small set of keys, and free
  commands at the update engine's port). `lrn_queues` proves the learn unit
  on its own, because the formal size has no learn unit, and the update
  engine's answers that `cmd_queues` and `lrn_queues` assume are checked in
  simulation only.
- Mutant m58 is proved equivalent only at the formal size. The test column
  of rows m32 and m36 was changed after their first run to name the tests
  that kill them.
- The equivalence checker runs with its control rule off, because with it on
  it gives no answer on the reset synchronizer's output register. Glitches
  on the reset net are therefore not checked.
- The layout has no DRC beyond the router's own and no LVS. The netlist is
  simulated without timing and before layout, not the routed one, and the
  full-size memories are synthesized but never placed.
- The `random` test rings a REHASH only on an idle command queue.
  `random_queued_rehash` rings it behind queued commands.
- `make ci` takes about 47 minutes on this machine with both blocks, over
  the half hour it aims at, though under the hour that CI allows (see
  Building and testing).
- The pipeline slice misses the lookup rate: with commands pending in both
  blocks and every slot request honored, the lookup port accepts 200,000
  lookups in 218,533 cycles, 14.64 per 16 and 14 in the worst window
  (`make tb-slice-rate-1`, listed in `SLICE_KNOWN_FAIL`). The exact-match
  unit takes a slot in up to one cycle in 16 at its own phase, and the stage
  learns of that idle cycle only when it arrives 14 cycles later, so a
  request that it raised meanwhile adds a second held cycle to the same
  window. Neither block can see the other's next cycle, so the miss stays
  while both keep their released ports.
- The stage's proofs hold at its formal size only. The order and token jobs
  use a stand-in for the command unit, whose two assumptions (nothing
  offered during the init sweep, bursts of MTR_SET within range) the
  command unit's checker holds in simulation only. The command unit's jobs
  take completion data from free inputs, so they prove it passed on, not
  right. No formal cover reaches a doorbell refused on a full queue or all
  eight completions reserved; simulation covers both.
- The stage's coverage runs each test on its first seed only, not on two
  seeds as the exact-match unit's does, because further seeds reached
  nothing more. One branch is open: a global count's carry into its high
  half, which needs 2^32 packets.
- The stage's timing report gives +181.2 ps on the committed-rate
  multiplier's sum at `_m2`, below the 200 ps that the estimate with wires
  meets (+283.8 ps). The requirement names the estimate, one reworking of
  the meter pipeline was made for these figures, and the routed stage has
  +434.5 ps at WC.
- The layout widens the register file macros' M4 obstruction to the whole
  macro in its own copy of the library, because their abstract leaves a
  strip along each edge where the router lands pins too close to the
  macros' power rails. The router's own check is the only DRC on those
  pins.
- The equivalence proofs of mutants m77 and m87 start the control registers
  that they cannot pair at their reset values, so they cover the states
  reached after a reset. m87's proof takes about ten minutes of `make
  mutants`.
- The global 64-bit counts read without tearing only as far as simulation
  shows: no test counts 2^32 packets, so CNT_x_HI is checked only while the
  high word is 0. A per-flow counter's carry across 2^32 is checked after a
  CTR_WRITE.
- At the narrow timestamp and formal sizes a REFRESH falls due every 8
  cycles, so a head that makes idle cycles only on request gives every one
  to a REFRESH and software operations wait, as the specification says. The
  tests at those sizes make idle cycles upstream.
- The stage's init sweep enables its memory writes while the reset is still
  asserted, so counter and meter 0 are written with zeros during reset. The
  sweep writes them again after the release, so nothing is seen at the
  ports.
