Layout
======

``make pnr`` takes both builds through synthesis, placement and routing on
the ASAP7 PDK at 450 MHz, with the slow (WC) and fast (BC) corners, and
proves each routed netlist equal to its RTL. The layout is done at 256
buckets per way (``DEM_SIZE_LAYOUT``) to keep the memories small, and each
build is taken whole, not unit by unit. The hash trees, the stash and the
learn unit are the same as at full size, so the logic that sets the clock is
all there. ``make gls`` runs the layout-size netlist of each build in the
simulator. Both targets run outside CI. The notes in the tools folder
(Tools, Steps) say which tool runs each step.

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

Both builds meet every sign-off rule at both corners. The figures below
were measured by ``make pnr-flow PNR_CORES=3`` and ``make pnr-host
PNR_CORES=2``, run side by side on a machine shared with other jobs, and the
equivalence check proved each routed netlist against the RTL it was built
from, the RTL of release 1.0. The only later RTL change adds unused
localparams to the shared include file, and ``make pnr-equiv-flow`` and
``make pnr-equiv-host`` proved both routed netlists equivalent to the
changed RTL as well. Slacks are after extraction of the routed wires. Cells
exclude taps and fillers.

.. list-table::
   :header-rows: 1

   * - Figure
     - Flow
     - Host
   * - Setup worst slack, WC / BC
     - +261.0 ps / +870.6 ps
     - +572.3 ps / +1,067.2 ps
   * - Setup TNS, WC / BC
     - 0 / 0
     - 0 / 0
   * - Hold worst slack, WC / BC
     - +45.5 ps / +15.6 ps
     - +30.7 ps / +16.9 ps
   * - Hold TNS, WC / BC
     - 0 / 0
     - 0 / 0
   * - Router DRC violations
     - 0
     - 0
   * - Nets routed
     - 423,043 of 423,043
     - 177,949 of 177,949
   * - Standard cells
     - 414,596
     - 174,172
   * - Macros
     - 135
     - 55
   * - Design area (cells and macros)
     - 144,387 um2
     - 64,517 um2
   * - Core area
     - 345,910 um2
     - 156,332 um2
   * - Utilization
     - 41.7%
     - 41.3%
   * - Power at 450 MHz, WC / BC
     - 224.0 mW / 251.0 mW
     - 96.4 mW / 110.0 mW
   * - Layout, floorplan to final report
     - 32.3 min on 3 cores
     - 19.5 min on 2 cores
   * - Equivalence of the routed netlist
     - Equivalent, 135 macros compared at their pins
     - Equivalent, 55 macros compared at their pins

Most of the power is in the macros. In an earlier run of the flow build the
key banks' read row select, which drives the read mux of a 320-bit word
across four rows of macros, was at about -350 ps after placement, and repair
at clock tree synthesis and global routing brought it back to positive
slack, so its margin depends on where the macros land.

Gate-level runs, measured by ``make gls`` (seed 1):

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Test
     - Lookups checked
     - Completions checked
     - Cycles after reset with every control output known
   * - flow
     - 357,379
     - ``smoke`` passed
     - 2,101
     - 15
     - 2,660 of 2,660
   * - host
     - 158,481
     - ``smoke`` passed
     - 1,600
     - 15
     - 2,156 of 2,156

Not run
-------

The flow's own checks are the only DRC, since the PDK ships no sign-off
deck for KLayout beyond it, and no LVS is run. The IR drop figures that the
flow's final report prints are not checked. The netlist is simulated without
timing (no SDF), and only the synthesized netlist is simulated, not the
routed one. Full-size memories are synthesized and timed by ``make synth``
but never placed.
