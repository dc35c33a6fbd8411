Layout
======

``make pnr`` takes both builds through synthesis, placement and routing on
the ASAP7 PDK at 450 MHz, with the slow (WC) and fast (BC) corners, and
proves each routed netlist equal to its RTL. The layout is done at 256
buckets per way (``DEM_SIZE_LAYOUT``) to keep the memories small, and each
build is taken whole, not unit by unit. The hash trees, the stash and the
learn unit are the same as at full size, so the logic that sets the clock is
all there. ``make gls`` runs the layout-size netlist of each build in the
simulator. Both targets also take the stateful stage, at its own layout
size (see Stateful stage below), and both run outside CI. The notes in the
tools folder (Tools, Steps) say which tool runs each step.

Flow
----

For each build ``make pnr-BUILD`` runs four steps:

#. Synthesis of the build at 256 buckets per way with the layout
   constraints (``pnr/dem.sdc``), the same libraries, cell restrictions and
   kept units as ``make synth``. The netlist lands in
   ``build/pnr/BUILD/syn/``.
#. The stock OpenROAD-flow-scripts flow on that netlist, from floorplan to
   the final report, with ``pnr/config.mk``. It runs in a fresh folder,
   ``build/pnr/BUILD/flow/``, every time.
#. ``pnr/check_layout.py`` reads the flow's reports and prints the figures
   below.
#. The equivalence check of the routed netlist (``6_final.v``) against the
   RTL at the same size.

One configuration serves both builds. ``DEM_BUILD`` picks the design's name
and the macros. At this size the RAM wrapper builds every memory from
``fakeram7_256x32`` and one wider macro (see Synthesis, Memories), so the
flow build places 135 macros and the host build 55. Their LEF and Liberty
files are the ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` of the
configuration.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
     - Setup at the slow corner, hold at both
   * - ``CORE_UTILIZATION``
     - 40%
     - Room for the macros' halos, the repair buffers and the routes of the
       hash trees
   * - ``PLACE_DENSITY``
     - 0.60
     - The platform's default
   * - ``MACRO_PLACE_HALO``
     - 2 um by 2 um
     - The halo that the RAM wrapper's footprint counts
   * - ``TNS_END_PERCENT``
     - 100
     - Every failing end is repaired, not only the worst
   * - ``HOLD_SLACK_MARGIN``
     - 10 ps
     - Hold is repaired before routing, so we keep a little room for the
       routed wires
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - The macros have no GDS of their own

Constraints
-----------

``pnr/dem.sdc`` has the clock, the port delays and the ``rst_n`` false
path of synthesis (see Synthesis, Constraints): a 2,220 ps clock, input
delays of 740 ps (maximum) and 30 ps (minimum), and output delays of 740 ps
and 0 ps.

It adds one exception for the synchronized reset. Until placement that reset
is a single unbuffered net to some 1,400 clear pins and a few data pins, so
its paths show up several nanoseconds late and would steer floorplan repair
and timing-driven placement for no reason. The constraints therefore
false-path everything that starts at the synchronizer's output register. The
resizer buffers the net after global placement, and the hook
``pnr/reset_timing.tcl``, which runs before clock tree synthesis, takes the
exception back. From then on recovery, removal and the reset's data paths are
timed and repaired like every other path, and they are part of the sign-off
figures.

Sign-off checks
---------------

A hook at the end of the flow (``pnr/signoff.tcl``) writes the figures per
corner after extraction of the routed wires, and ``pnr/check_layout.py``
checks them. It fails a build when:

- a setup or hold slack, or a total negative slack, is below zero at either
  corner,
- the router's DRC report lists any violation,
- a signal net of two pins or more has no wire,
- the number of macros is not the one the build needs,
- a report, a figure or a corner is missing, or a line cannot be parsed.

Power is the timing tool's estimate at 450 MHz with its default switching
activity, not one measured in simulation.

Equivalence check
-----------------

The routed netlist is proved against a reference written from the RTL at
the same size, with the macros kept as boxes and compared at their pins.
Registers are matched by function, not one to one, because synthesis merges
and removes some of them and layout resizes, buffers and restructures the
logic between them. The check uses the synthesis stages as hints and must
end with a proof: any other outcome fails ``make pnr``.

The checker's rule against glitches on clocks and resets is turned off.
With it on, the checker stops without an answer, because it finds no
partner of its own for the reset synchronizer's output register in the
reference. The proof therefore covers the logic of the netlist, and the
reset net is covered only by the gate-level run from X below and by timing.

Gate-level runs
---------------

``make gls`` runs the top-level ``smoke`` test (commands and lookups, with
the scoreboard checking every result) on the synthesized netlist of each
build at 256 buckets per way. The netlist uses the PDK's cell models without
their timing, so every register starts at X. The bound checkers of the RTL
reach into its modules and are left out. In their place a checker bound to
the top's ports (``dv/gls/dem_gls_known.sv``) fails the run if ``lkp_ready``,
``res_valid``, any AXI valid or ready, or ``irq`` is X or Z in any cycle
after ``rst_n`` is released.

Results
-------

Both builds meet every sign-off rule at both corners. ``make pnr-flow``
and ``make pnr-host`` were run on the release 1.1 RTL, and the equivalence
check proved each routed netlist equal to that RTL. Their figures are given
in the README under Measured results of the exact-match unit. Slacks there
are after extraction of the routed wires, and cells exclude taps and
fillers.

Most of the power is in the macros. In an earlier run of the flow build the
key banks' read row select, which drives the read mux of a 320-bit word
across four rows of macros, was at about -350 ps after placement, and repair
at clock tree synthesis and global routing brought it back to positive
slack, so its margin depends on where the macros land.

``make gls`` on the release 1.1 RTL (seed 1) passed in both builds. The
README gives the cycles in which every control output was known, and the
netlists and checks were these:

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Lookups checked
     - Completions checked
   * - flow
     - 357,379
     - 2,101
     - 15
   * - host
     - 158,481
     - 1,600
     - 15

Stateful stage
--------------

``make pnr-sfu`` takes the stateful stage (``dem_sfu_top`` from
``rtl/sfu.f``) whole through the same four steps, and ``make pnr`` runs it
after the two builds. The layout size is 1,024 counters and 1,024 meters with
a 32-bit timestamp (``DEM_SIZE_LAYOUT``). The pipelines, the multipliers and
the command unit are the same as at full size, and only the memories are
shallower, so every path that sets the clock is in the layout.

The stage uses the same ``pnr/config.mk`` and ``pnr/dem.sdc`` as the builds.
``DEM_BUILD=sfu`` sets the design name to ``dem_sfu_top`` and lists the
stage's macros in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``. The
constraints apply as they are, because the stage has the same clock and
reset ports and its reset synchronizer has the same instance name. Synthesis
takes the arguments of ``make synth-sfu``, so the cells are built for
2,020 ps inside the 2,220 ps clock and the register copies of the RTL are
kept (see Synthesis, Stateful stage). The netlist lands in
``build/pnr/sfu/``, like those of the builds.

The two-port wrapper tiles the counter and meter state memories from the
1R1W register file macros, and the single-port wrapper tiles the meter
configuration memory from SRAM macros:

.. list-table::
   :header-rows: 1

   * - Memory
     - Wrapper
     - Words x bits
     - Macro
     - Rows x columns
     - Macros
   * - Counter memory
     - ``dem_ram_tp``
     - 1,024 x 128
     - ``fakeregfile_128x64``
     - 8 x 2
     - 16
   * - Meter state memory
     - ``dem_ram_tp``
     - 1,024 x 127
     - ``fakeregfile_128x64``
     - 8 x 2
     - 16
   * - Meter configuration memory
     - ``dem_ram_sp``
     - 1,024 x 110
     - ``fakeram_256x128``
     - 4 x 1
     - 4

The floorplan is the builds' one: a square core at 40% utilization, here
228.8 um on a side (232.9 um die), with the macros placed by the flow's macro
placer and a 2 um halo. It puts the counter memory in three rows at the lower
right, the meter state memory in two rows above it, one at the right and one
in the middle of the die, and the four configuration SRAMs along the lower
left edge.

The register file macros need one change to route clean. Their LEF
obstructs M4 only from 0.1 um inside either edge, while their M4 power rails
start 0.048 um from the pin edge, level with 52 of the 210 pins. In the
first layout the router landed those pins from inside the open strip and
still had 3,666 violations after its 11th optimization iteration, nearly all
M4 spacing between its wires and the rails. A route blockage over the strip
made it worse (20,391 after the second), because pin access then ran into
the blockage. The hook ``pnr/regfile_access.tcl``, which runs after macro
placement, widens the macros' M4 obstruction to the whole macro in the
design's copy of the library, which is how the SRAM macros' LEF already
reads, with the same 0.024 um from pin to rail. The router then reaches
every pin from outside, as it does on the SRAM macros, and has no violation
left after its fifth optimization iteration. The PDK's files are not
changed, and the hook does nothing in the builds, which have no register
file macros. Note that the router's check is the only one that looks at
these pins.

The equivalence check is the builds' one, with the register file macros'
Liberty files added. With the checker's glitch rule on, it ends without an
answer on the reset synchronizer's output register, as in the builds, so
the rule stays off for the stage too.

Stage results
~~~~~~~~~~~~~

The stage meets every sign-off rule at both corners, and its routed netlist
is equivalent to the RTL. The figures of ``make pnr-sfu`` and ``make
gls-sfu`` on the release 1.1 RTL are given in the README under Measured
results of the stateful stage, counted as for the builds.

The worst setup path at WC is the committed-rate multiplier's sum of chunk
products (``mul_parts_m2`` to ``mul_high_m3``), which is also the latest
path of the synthesis timing report at this size (+208 ps). The worst hold
path at BC runs from the counter memory's held write word to its macro's
data pins. The macros take 91% of the power. The flow's final report gives
a setup skew of 46 ps and a minimum period of 1,786 ps at WC.

``make gls-sfu``, part of ``make gls``, runs the stage's ``smoke`` test on
the synthesized netlist at the layout size, from ``dv/gls/gls_sfu.f``. That
list defines ``DEM_SIZE_LAYOUT`` for the stage's testbench, which sizes its
model from it, and leaves out the stage's bound checkers, since they reach
into its modules. The test sweeps all 1,024 counters and meters at init,
then sends packets and software operations, and the scoreboard checks every
result and completion against the reference model. The bound checker
``dv/gls/dem_gls_sfu_known.sv`` fails the run if ``sfu_out_valid``,
``sfu_slot_req``, any AXI valid or ready, or ``irq`` is X or Z in any cycle
after ``rst_n`` is released. On seed 1 it checks 24 packets and 11
operations, and the same test passes on the RTL at this size.

Not run
-------

The flow's own checks are the only DRC, since the PDK ships no sign-off
deck for KLayout beyond it, and no LVS is run. The IR drop figures that the
flow's final report prints are not checked. The netlist is simulated without
timing (no SDF), and only the synthesized netlist is simulated, not the
routed one. Full-size memories are synthesized and timed by ``make synth``
but never placed. Of the stateful stage's tests only ``smoke`` runs on its
netlist, and the stage is laid out only at 1,024 counters and meters, not at
full size with its 1,024 register file macros.
