Layout
======

We place and route every unit of the synthesis runs on its own with the stock OpenROAD flow scripts
for ASAP7, from the RTL to a routed and filled block. The whole design is about 1,040,000 cells, far
past what the flow routes in a working day, so the top level is not laid out. The paths between
units are timed by ``make sta-top`` on the synthesized netlists (see the synthesis note). ``make pnr``
runs outside CI and needs ``FLOW_HOME`` to point to the flow directory.

Flow
----

``syn/pnr.mk`` runs the flow's ``finish`` target for each unit of ``SYNTH_UNITS`` in
``build/pnr/<unit>/``, with the same ``syn/config.mk`` and ``syn/constraint.sdc`` as ``make synth``.
At most two layouts run at once on the machine, each on two cores. A unit waits for one of the two
lock files ``/tmp/gfh_pnr_slot1`` and ``/tmp/gfh_pnr_slot2``, so that other layout runs on the same
machine share the limit.

- Units of up to 40,000 cells are laid out at full size.
- Units past 40,000 cells are laid out at the reduced sizes of the package, which ``GFH_LAYOUT_REDUCED``
  selects. ``GFH_REDUCED_UNITS`` in ``syn/config.mk`` lists them, and only layout runs
  (``GFH_LAYOUT=1``) get the define, so ``make synth`` still synthesizes the full size.
- After the flow, ``syn/pnr_check.tcl`` reads the final design, its extracted parasitics and the
  flow's logs and metrics, and writes one line per unit to ``build/pnr/summary.txt``. The check fails
  on a missing log, report or figure. ``make pnr`` fails if any unit misses a target.

A unit passes when all of the following hold:

- every signal net has a routed wire,
- the detailed router reports no violation,
- setup slack at the slow corner (WC) and hold slack at the fast corner (BC) are not negative after
  extraction of the routed design, for every clock,
- every port except a clock has both a minimum and a maximum delay in the constraints written by every
  stage of the flow, from synthesis to the final design.

Settings
--------

Every unit takes the same settings.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``CORE_UTILIZATION``
     - 40 %
     - room for buffers, hold cells and routing of the wide datapaths
   * - ``PLACE_DENSITY_LB_ADDON``
     - 0.20
     - density follows the size of each unit
   * - ``SETUP_SLACK_MARGIN``, ``HOLD_SLACK_MARGIN``
     - 10 ps
     - nothing repairs timing after detailed routing, whose parasitics differ from the global-route
       estimate
   * - ``TNS_END_PERCENT``
     - 100
     - every failing endpoint is repaired, not only the worst
   * - routing layers, macro halo
     - flow and project defaults (M2 to M7, 2 µm)
     -

The constraint file is the one of the synthesis runs, with no change for layout. Resets keep their
ideal driver at the port, and the flow buffers them like any other high-fanout net. The check reports
the setup and hold slack of the paths from every reset port apart, in ``pnr_timing.txt``.

Results
-------

Slacks are in picoseconds, setup at WC and hold at BC, after extraction of the routed design with
propagated clocks. Cells are the standard cells of the final design without fillers, and the area
and utilization are theirs, macros included. The run time is the sum of the flow steps, on two cores
of a machine shared with other builds, so it is longer than on an idle machine. The memory is the
largest peak of any step.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Cells
     - Area (µm²)
     - Utilization
     - WNS WC
     - TNS WC
     - Worst hold BC
     - Router violations
     - Unrouted nets
     - Run time
     - Peak memory
   * - ``gfh_time_base``
     - full
     - 6,568
     - 806
     - 39.6 %
     - 762.9
     - 0
     - 25.5
     - 0
     - 0
     - 53 min
     - 3.3 GB

``gfh_time_base`` meets every target. The worst hold path starts at ``i_rst_n``, and the reset tree
meets setup with 945.1 ps to spare. Detailed routing takes 40 of the 53 minutes and sets the memory
peak. The run was made on commit 7ee049e.
