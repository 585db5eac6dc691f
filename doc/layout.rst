Layout
======

We place and route every unit of the synthesis runs on its own with the stock OpenROAD flow
scripts for ASAP7, from the RTL to a routed and filled block. The whole design is 1,021,870 cells
in ``make synth``, far past what the flow routes in a working day, so the top level is not laid out.
The paths between units are timed by ``make sta-top`` on the synthesized netlists (see the
synthesis note).
``make pnr`` runs outside CI and needs ``FLOW_HOME`` to point to the flow directory.

Flow
----

``syn/pnr.mk`` runs the flow's ``finish`` target for each run of ``PNR_UNITS`` in
``build/pnr/<run>/``, with the same ``syn/config.mk`` and ``syn/constraint.sdc`` as ``make synth``. A
run is a whole unit of ``SYNTH_UNITS``, or, for the five units laid out in parts, one part or the
glue run of the rest of the unit (see "Reduced sizes").
At most two layouts run at once on the machine, each on ``PNR_CORES`` cores (two by default). A
unit waits for a free lock file of ``PNR_SLOTS``, so that other layout runs on the same machine
share the limit.

- Units of up to 40,000 cells are laid out at full size.
- Four units past 40,000 cells are laid out at the reduced sizes of the package, which
  ``GFH_LAYOUT_REDUCED`` selects, and five in parts at full size. ``GFH_REDUCED_UNITS`` in ``syn/config.mk`` lists them, and only
  layout runs (``GFH_LAYOUT=1``) get the define, so ``make synth`` still synthesizes the full size.
- After the flow, ``syn/pnr_check.tcl`` reads the final design, its extracted parasitics and the
  flow's logs and metrics, and writes one line per unit to ``build/pnr/summary.txt``. The check
  fails on a missing log, report or figure. The line gives the worst setup slack at each corner
  (``wns_wc_ps``, ``wns_bc_ps``), the total negative setup slack at WC, the worst hold slack at each
  corner (``hold_wc_ps``, ``hold_bc_ps``), the worst maximum and minimum delay slack of the crossing
  paths (``cross_max_ps``, ``cross_min_ps``, ``none`` in a run with one clock) and the number of open
  crossing endpoints (``cross_open``). ``make pnr`` fails if any unit misses a target.
- A unit whose flow stops is listed as failed and is taken up at the next ``make pnr``. Its folder
  keeps a hash of the sources it was started on (``sources.sha1``), and while the sources still
  match, the flow continues from its last finished stage. Otherwise the folder is cleaned and the
  run starts again. A unit that finished is not laid out again until the RTL, ``syn/config.mk`` or the SDC changes, or for a
  glue run the power grid script ``syn/pdn_glue.tcl``. A change of ``syn/pnr_check.tcl`` or
  ``syn/crossing.tcl`` repeats the check alone.

A unit passes when all of the following hold:

- every signal net has a routed wire,
- the detailed router reports no violation,
- every supply pin of a cell, RAM macro or part sits on ``VDD`` or ``VSS``, and the grid of each net
  reaches all of them from the supply pins of the run (``check_power_grid`` of OpenROAD on the final
  design, which also fails on a floating piece of the grid),
- setup and hold slack at both the slow corner (WC) and the fast corner (BC) are not negative after
  extraction of the routed design, for every clock,
- every path between the two clocks meets the maximum and minimum delay of its crossing exception at
  both corners, and no crossing endpoint is timed by the clock edges instead (synthesis note,
  "Clock crossings"),
- every port except a clock has both a minimum and a maximum delay in the constraints written by
  every stage of the flow, from synthesis to the final design,
- no pin exceeds the maximum slew or capacitance of the library after extraction.

Settings
--------

Every run takes the same settings, except where the table names a kind of run or a unit. Parts
route no signal above M6 and glue runs add M7 to the power grid (see "Units laid out in parts").

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``CORE_UTILIZATION``
     - 40 %, 20 % in the DL section lane, 30 % in the UL section lane
     - room for buffers, hold cells and routing of the wide datapaths. A section lane holds 20 (DL)
       or 34 (UL) register-file macros, which with their halos need more than a core at 40 %
       ("Misses"). The UL lane at 20 % would take more memory in detailed routing than the build
       machine keeps free, so it takes 30 % with smaller halos.
   * - ``PLACE_DENSITY_LB_ADDON``
     - 0.20
     - density follows the size of each unit
   * - ``SETUP_SLACK_MARGIN``
     - 10 ps
     - nothing repairs timing after detailed routing, whose parasitics differ from the global-route
       estimate
   * - ``HOLD_SLACK_MARGIN``
     - 25 ps
     - detailed routing takes hold slack at RAM macros whose clock pins end long tree nets
   * - ``TNS_END_PERCENT``
     - 100
     - every failing endpoint is repaired, not only the worst
   * - routing layers
     - M2 to M7 (M2 to M6 in a part)
     - the platform's layers
   * - ``MACRO_PLACE_HALO``
     - 6 µm around RAM macros, 3 µm in the UL section lane, 2 µm around the parts of a glue run
     - the macro placer puts RAM macros against the core edge, and with 2 µm the channel between a
       macro and the pins of that edge overflows in global routing ("Misses"). The parts of a glue
       run keep 2 µm, because their channels carry only the glue.
   * - ``MACRO_ROWS_HALO_X``, ``MACRO_ROWS_HALO_Y`` of the UL section lane and the egress
     - the macro halo of the unit, 3 µm in the UL lane and 6 µm in the egress (2 µm elsewhere, the
       platform's)
     - with rows 2 µm from each macro, two macro columns set halo to halo leave a column of rows
       1.9 µm wide, and a macro against a core edge a strip of rows 4 µm wide, that no VSS stripe
       reaches ("Misses", "At the core period")
   * - ``CTS_CLUSTER_DIAMETER``, ``CTS_CLUSTER_SIZE`` of glue runs
     - 20 µm, 10 sinks
     - the few flops of a glue run sit in the channels between its parts. Small clusters give each
       group of flops a leaf buffer of its own, so that no leaf net spans the channels.
   * - ``DETAIL_PLACEMENT_ARGS`` of glue runs
     - ``-max_displacement {1000 200}``, twice the default reach
     - repair can put a buffer over a part that abuts the core edge, more than 25 µm from the
       nearest free row, where the default reach of detailed placement ends
   * - ``CTS_ARGS`` of the ingress
     - the flow's arguments with ``-no_insertion_delay``, clusters of at most 10 sinks and 50 µm
     - the flow builds RAM macros a clock tree of their own and clusters no macro clock pins when
       there are ten or fewer, so one macro of the ingress hung on a long net from a buffer near the
       root. Without insertion delays the macros join the register tree. Under the default limit on
       cluster capacitance a macro clock pin (25 fF) still stays alone on a tree net, so the clusters
       are limited by size and diameter instead, and each macro takes a leaf buffer.
   * - ``SLEW_MARGIN``
     - 20 % in the ingress, 40 % in the beamformer and combiner glue runs, none elsewhere
     - routing adds slew to long nets that the placement estimate misses. These are the operand nets
       from the ports to the chains in glue runs, and six pins of the ingress ("Misses").
   * - power grid
     - the platform's (M1 and M2 rails, M5 and M6 stripes, supply pins on M6, RAM macros connected
       from M4 to M5), with M7 stripes added in glue runs
     - the M7 stripes of a glue run reach the supply pins of its parts on M6
   * - floorplan of the section-table glue runs
     - lanes locked in two rows of four (``syn/lane_grid.tcl``), 40 µm channels, core sized to the
       grid, ports on the top and bottom edges
     - sized by utilization, the core was 800 µm square and the macro placer stopped (MPL-0045)
   * - floorplan of the beamformer and combiner glue runs
     - chains locked in two rows of two (``syn/chain_grid.tcl``), a 20 µm channel between them and
       a 15 µm band around them, core sized to the grid, ports on every edge
     - a glue run holds about 130 cells beside four chains, as few as a section table glue beside
       its lanes. The chain run places its pins on any edge, so every chain edge faces a channel,
       and each chain is mirrored so that its busier edges face the middle.

The constraint file is the one of the synthesis runs, with no change for layout. Resets keep their
ideal driver at the port, and the flow buffers them like any other high-fanout net. The check
writes the four slacks of every clock, every crossing group and the paths from every reset port to
``pnr_timing.txt``.

Port delays are counted from the clock pin of one flop of the run, as the synthesis note gives
("Constraints"). Once the tree is built, a flop that takes the clock later than that flop has less
hold margin on its input paths by the skew, as it would at the top level.

Reduced sizes
-------------

``GFH_LAYOUT_REDUCED`` sets four sizes of the package. The units keep their RTL, and only their
generate loops and derived widths follow the smaller sizes.

.. list-table::
   :header-rows: 1

   * - Size
     - Full
     - Reduced
     - Units that shrink with it
   * - ``NLAYER``, layers per carrier
     - 4
     - 2
     - section tables, jitter buffer, beamformer, combiner, UL capture
   * - ``NPRB_MAX``, PRBs per carrier
     - 273
     - 24 (a 10 MHz carrier)
     - section tables, jitter buffer, UL capture
   * - ``NBEAM``, beam IDs per carrier
     - 1,024
     - 512
     - weight stores
   * - ``CNT_W``, event counter width
     - 32
     - 12
     - CSR block

- The layer and stream widths of the package follow ``NLAYER``, so a stream is still its carrier and
  layer side by side, and lane s of a unit serves layer s mod ``NLAYER`` of carrier s / ``NLAYER``.
  The message header keeps its byte layout. Its layer field stays two bits wide, and a layer past
  ``NLAYER`` is an unknown stream. The reserved bits of the beam field take up the narrower beam
  number.
- The CSR block refuses a carrier of more than two layers, as it refuses more than four at full size.
  Counters saturate at 4,095. A per-stream counter of stream s sits where the register map puts
  it, but s is carrier × 2 + layer, so the counters of carrier 1 take the places of layers 2 and 3
  of carrier 0 in the map.
- At 24 PRBs the 28 allocation rows of a section lane (672 bits) fall below the macro limit and are
  kept in flops. The other RAMs of these units stay in macros.
- Verilator ``-Wall``, slang and the elaboration checks of ``make elab`` are clean with the define.
  ``make test`` runs three top-level tests at these sizes ("Top-level test plan", section "Reduced
  layout sizes"). The unit testbenches are not run at them.

The cells below are from the synthesis step of ``make pnr`` at the reduced sizes, the mapped count
with macros and before the fan-out buffers. They name no commit, and the cells of the reduced runs
after layout are in "Results". The full-size counts are in the synthesis note.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells, reduced
     - Macros, reduced
   * - ``gfh_csr``
     - 33,745
     - 0
   * - ``gfh_weight_store``
     - 32,891
     - 8
   * - ``gfh_weight_store_ul``
     - 30,646
     - 8
   * - ``gfh_dl_jb``
     - 35,312
     - 8

The other five units past 40,000 cells stay above it at the reduced sizes. The UL capture keeps one
compressor per layer, the section tables keep per-lane logic that does not shrink with the PRB
count, and the beamformer and combiner keep eight multiply-accumulate cells each. One layer per
carrier would halve them again, but it leaves the layer field without a bit, and the stream
numbering and the lane index would then disagree.

Units laid out in parts
~~~~~~~~~~~~~~~~~~~~~~~

We lay out these five units in parts instead, at full size, in runs well below 40,000 cells. A
part is a module of the unit's own RTL laid out on its own. The glue run of the unit lays out the
rest of it with the parts as black boxes.

- A part run ends with the flow's abstract views of its layout, a LEF and one timing model per
  corner. The glue run places the parts as macros and times the paths through them with those
  models, so a path from one part to another is checked in the glue run.
- Identical instances are laid out once. The eight lanes of a section table are one run, and the
  four chains of the beamformer and of the combiner are one run each. Every chain registers its
  inputs and outputs, so a glue run has no flop between a port and a part. The lanes of the two
  section tables differ in ``UL``, so each table has its own lane run.
- ``GFH_PARTS_<glue run>`` in ``syn/config.mk`` lists the parts of each glue run. ``make pnr`` lays
  out the parts ahead of their glue runs, in place of the five whole units.
- Every part and glue run fits at full size, so none of them takes the reduced sizes, and the five
  units are not in ``GFH_REDUCED_UNITS``.
- The UL capture keeps its capture buffer in the glue run, which still fits. Its 112 RAM macros
  then stay on the power grid of an ordinary unit.
- The constraint file is the same. A part constrains its own ports like any unit, and in the glue
  run the pins of the parts are internal pins.
- A part keeps the platform's power grid, so its supply pins are its M6 stripes, and it routes no
  signal above M6. Its abstract view then blocks M1 to M6 and leaves M7 free. A glue run takes
  ``syn/pdn_glue.tcl``, the platform grid with M7 stripes added (pairs of 0.288 µm at a pitch of
  10.8 µm, connected to M6) and a macro grid for the parts that places vias from these stripes onto
  the M6 pins of each part. The RAM macros of a glue run keep the platform's M4 to M5 connection,
  and the whole units keep the platform grid unchanged.
- The platform's own grid for hierarchical blocks stops at M5 and leaves M6 to the parent. We keep M6 for the
  signals of the parts instead, because the parts are the largest runs and carry the wide datapaths.

The cells are counted as in the table above, from the flow's synthesis step at full size. A glue
run counts one cell for each black box.

.. list-table::
   :header-rows: 1

   * - Unit
     - Run
     - Module laid out
     - Instances in the unit
     - Cells
     - Macros
   * - ``gfh_dl_beamformer``
     - ``gfh_bf_chain``
     - ``gfh_bf_chain``
     - 4
     - 29,040
     - 0
   * -
     - ``gfh_dl_beamformer_glue``
     - ``gfh_dl_beamformer``
     - 1
     - 103
     - 0
   * - ``gfh_ul_combiner``
     - ``gfh_comb_chain``
     - ``gfh_comb_chain``
     - 4
     - 30,183
     - 0
   * -
     - ``gfh_ul_combiner_glue``
     - ``gfh_ul_combiner``
     - 1
     - 132
     - 0
   * - ``gfh_sect_table``
     - ``gfh_sect_lane_ul``
     - ``gfh_sect_lane``, ``UL`` = 1
     - 8
     - 15,066
     - 34
   * -
     - ``gfh_sect_table_glue``
     - ``gfh_sect_table``, ``UL`` = 1
     - 1
     - 6,582
     - 0
   * - ``gfh_sect_table_dl``
     - ``gfh_sect_lane_dl``
     - ``gfh_sect_lane``, ``UL`` = 0
     - 8
     - 12,782
     - 20
   * -
     - ``gfh_sect_table_dl_glue``
     - ``gfh_sect_table``, ``UL`` = 0
     - 1
     - 6,643
     - 0
   * - ``gfh_ul_capture``
     - ``gfh_bfp_comp``
     - ``gfh_bfp_comp``
     - 4
     - 19,478
     - 0
   * -
     - ``gfh_ul_capture_glue``
     - ``gfh_ul_capture``
     - 1
     - 30,496
     - 112

For the parts and glue runs, the following was run.

- The counts above are from the flow's synthesis step on commit 5ef33b0, except those of the
  beamformer and combiner, which are from commit ad821d5, the first built of four chain modules.
- A glue run was synthesized up to the netlist of Yosys, because the next step of the flow links
  the netlist to the abstract views, which only a finished part run writes.
- The five glue netlists were linked to timing models written from the synthesized netlists of the
  four parts, with a stand-in LEF for each, and timed at both corners. Every port of the glue runs
  and of the parts has a minimum and a maximum delay, and the paths through the black boxes are
  timed. Before placement the UL section table glue missed setup by 187 ps at the list inputs of
  its lanes, on unbuffered nets that fanned out to all eight lanes, and the other four met setup and
  hold. Each UL lane has had list request registers of its own since commit 92df76b, and this
  timing was not repeated.
- The grid of ``syn/pdn_glue.tcl`` connects every part supply pin in the beamformer and combiner
  glue runs of ``make pnr`` ("Results"). Both chain parts, the DL section lane and ``gfh_bfp_comp``
  pass on the platform grid.

Results
-------

At the core period
~~~~~~~~~~~~~~~~~~

These runs took the core clock at 1,627.604 ps (614.4 MHz), the crossing bounds of the synthesis
note, and the check of setup and hold at both corners. Slacks are in picoseconds after extraction of
the routed design with propagated clocks, and the crossing columns give the worst maximum and
minimum delay slack of the paths between the clocks (none in a run with one clock).

.. list-table::
   :header-rows: 1

   * - Run
     - Commit
     - Cells
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Crossing max, min
     - Run time
     - Peak memory
     - Verdict
   * - ``gfh_time_base``
     - 2de838e
     - 6,565
     - 771.6
     - 1,085.6
     - 59.2
     - 28.4
     - none
     - 30 min
     - 2.4 GB
     - pass
   * - ``gfh_dl_jb`` (reduced)
     - 2de838e
     - 42,488 placed
     - –
     - –
     - –
     - –
     - –
     - stopped after 59 min of detailed routing, in its 2nd iteration
     - 19.0 GB
     - not finished
   * - ``gfh_weight_store`` (reduced)
     - 2de838e
     - 43,104 placed
     - –
     - –
     - –
     - –
     - –
     - stopped in the 1st iteration of detailed routing
     - over 14.9 GB
     - not finished
   * - ``gfh_egress``
     - 96463e3
     - 30,017
     - 265.1
     - 740.2
     - 56.5
     - 12.0
     - 1,460.6, 49.6
     - 90 min
     - 10.9 GB
     - pass
   * - ``gfh_sect_lane_ul`` (part)
     - 8130402
     - 25,048
     - 121.7
     - 696.7
     - 67.6
     - 31.5
     - none
     - 84 min
     - 13.8 GB
     - pass
   * - ``gfh_csr`` (reduced)
     - 8130402
     - 35,210
     - 189.6
     - 617.4
     - 44.2
     - 28.5
     - none
     - 83 min
     - 10.9 GB
     - pass
   * - ``gfh_ingress``
     - 8130402
     - 31,240
     - 522.0
     - 938.7
     - 34.8
     - 23.8
     - 1,463.2, 51.0
     - 74 min
     - 11.7 GB
     - pass
   * - ``gfh_bf_chain`` (part)
     - b40d560
     - 29,038
     - 590.6
     - 1,136.7
     - 21.4
     - 25.5
     - none
     - 41 min
     - 9.3 GB
     - pass
   * - ``gfh_comb_chain`` (part)
     - b40d560
     - 30,461
     - 602.9
     - 1,136.0
     - 21.8
     - 24.4
     - none
     - 42 min
     - 9.9 GB
     - pass
   * - ``gfh_dl_beamformer_glue``
     - b40d560
     - 7,327
     - 640.7
     - 786.8
     - 65.5
     - 20.8
     - none
     - 18 min
     - 8.9 GB
     - pass
   * - ``gfh_ul_combiner_glue``
     - b40d560
     - 7,137
     - 520.4
     - 724.1
     - 66.4
     - 29.6
     - none
     - 19 min
     - 10.7 GB
     - pass
   * - ``gfh_bfp_comp`` (part)
     - c9394fa
     - 19,047
     - 265.1
     - 912.1
     - 71.2
     - 44.0
     - none
     - 53 min
     - 6.7 GB
     - pass
   * - ``gfh_sect_lane_dl`` (part)
     - c9394fa
     - 23,824
     - 242.9
     - 750.0
     - 70.4
     - 36.4
     - none
     - 40 min
     - 13.0 GB
     - pass
   * - ``gfh_ingress``
     - c9394fa
     - 31,059
     - 404.0
     - 876.0
     - 31.5
     - 28.1
     - 683.8, 36.5
     - 48 min
     - 11.2 GB
     - pass
   * - ``gfh_egress``
     - c9394fa
     - –
     - –
     - –
     - –
     - –
     - –
     - routed, stopped in the final report
     - –
     - fails the VSS connectivity check (first attempt at this commit)
   * - ``gfh_bfp_decomp``
     - e0e15a2
     - 13,009
     - 454.4
     - 833.7
     - 54.1
     - 39.9
     - none
     - 34 min
     - 5.2 GB
     - pass
   * - ``gfh_egress``
     - e0e15a2
     - 27,070
     - 361.1
     - 808.1
     - 55.3
     - 4.3
     - 680.5, 37.1
     - 39 min
     - 10.0 GB
     - pass
   * - ``gfh_ul_capture_glue``
     - e0e15a2
     - 109,322 after clock-tree synthesis
     - −448.5 after clock-tree synthesis
     - –
     - –
     - –
     - –
     - stopped in the timing repair of global routing
     - –
     - misses setup (first attempt at this RTL)
   * - ``gfh_playout``
     - e0e15a2
     - 25,636
     - 462.3
     - 813.8
     - 41.0
     - 8.5
     - none
     - 46 min
     - 7.9 GB
     - pass
   * - ``gfh_tx_sched``
     - e0e15a2
     - 37,423
     - 306.1
     - 844.1
     - 25.3
     - 26.6
     - none
     - 53 min
     - 11.9 GB
     - pass
   * - ``gfh_sect_table_dl_glue``
     - e0e15a2
     - 27,654 after clock-tree synthesis
     - −421.2 after global routing
     - –
     - –
     - –
     - –
     - stopped in detailed routing
     - –
     - misses setup (first attempt at this RTL)

- ``gfh_time_base`` ran on two cores of its own. Commit 2de838e has the core period and not yet the
  crossing bounds, which do not apply to a run with one clock, and its check is that of commit
  96463e3.
- The detailed router of ``gfh_dl_jb`` ended its first iteration with 8,501 violations after
  35 minutes on four threads, and the run was stopped in its second iteration, at a peak of
  19.0 GB, to free the memory for the other runs. Global routing had no overflow.
- ``gfh_weight_store`` reached 14.9 GB at a tenth of its first router iteration, with no violation
  so far, while ``gfh_dl_jb`` was routing beside it, and the machine stopped it for lack of memory.
  The two reduced stores and the jitter buffer each need a machine of their own for detailed
  routing.
- The egress run includes 8 minutes in which its detailed routing was held back while another run
  routed. Its five crossing groups (the FIFO storage, both Gray pointers and the two registers of
  the completion count) meet their bounds at both corners, and no crossing endpoint is open.
- The UL section lane, the CSR block and the ingress of commit 8130402 ran two at a time on four
  cores each, beside a CI run, test builds and ``make synth``, with detailed routing one run at a
  time. The UL lane ended its first router iteration with 6,409 violations, as on commit e1ffe83,
  and routed clean in its later iterations. Its RTL and that of the CSR block are unchanged since.
  The ingress has a new crossing FIFO since (commit c9394fa) and was laid out again (next item).
- The ingress of commit c9394fa ran beside the runs above, its detailed routing held back about
  40 minutes until its memory was free, so it took 116 minutes of wall time for 48 minutes of flow
  steps. The reset flags and echoes of its crossing FIFO are now crossing groups of their own, and
  the closest maximum delay is the read side's flag into the MAC domain (683.8 ps within its
  813.802 ps bound), the closest minimum delay the read side's echo (36.5 ps at BC). Every group
  meets both delays at both corners and no crossing endpoint is open.
- The egress of commit c9394fa routed with no router violation, and the flow's final report then
  stopped on its check of supply connectivity (PSM-0069). Fourteen M1 rail segments of VSS, from x =
  147.15 µm to the core's right edge at 151.15 µm near the bottom (y = 5.4 to 7.0 µm) and the top
  (y = 91.8 to 92.9 µm) of the core, reach no VSS stripe, and 101 cells sit on them: 65 fillers, 28
  edge cells and 8 other cells. The macro placer put the RAM macros elsewhere than on commit 96463e3,
  where the egress passed. The run wrote no final metrics, so ``syn/pnr_check.tcl`` stopped as well and
  the run has no timing figures.
- On commit e0e15a2 the egress rows keep the 6 µm macro halo. The supply check of the floorplan
  (``check_power_grid -floorplanning``, run outside ``make pnr``) finds the fourteen segments on the
  floorplan of commit c9394fa and none on this one, and the egress passes, its second attempt. Its
  closest crossing maximum delay is the write side's flag into the MAC domain (680.5 ps within its
  813.802 ps bound) and its closest minimum delay the write side's echo (37.1 ps at BC). Its hold at
  BC is 4.3 ps, at the core clock.
- The ingress and the play-out meet hold at the fast corner after layout (28.1 ps and 8.5 ps), where
  ``make synth`` misses it by 6.6 ps at their register-file write ports (the side FIFO of the
  ingress, ``i_bf_y`` of the play-out) before clock-tree synthesis and repair.
- The UL section table glue run of commit 1b33bec stopped before synthesis, because the lane run
  had not written its abstract views (the ``generate_abstract`` step of ``make pnr``), so it has no
  row and counts as no attempt.
- Both chain parts and both glue runs of commit b40d560 ran with ``make pnr``, two at a time on four
  cores each, beside ``make synth`` and test builds. Their RTL is unchanged since. The glue runs
  placed the four chains of their part's abstract views on ``syn/pdn_glue.tcl``, and every supply
  pin of the chains is connected.
- ``gfh_bfp_comp`` and ``gfh_sect_lane_dl`` of commit c9394fa ran with the flow commands of ``make pnr`` outside it, three at a
  time on three cores each, beside ``make sta-top``, ``make gate`` and a CI run, with detailed routing
  started only when its memory was free. Their RTL is unchanged since commit b40d560, and both wrote
  their abstract views. The UL capture glue run was started on the same commit and stopped in
  placement for lack of time, and the DL section table glue run was not started, so neither has a
  row or counts as an attempt.
- The runs of commit e0e15a2 ran with the flow commands of ``make pnr`` outside it, three at a
  time on two or three cores each, with at most two in detailed routing and a detailed routing
  started only when its memory was free. Their RTL is that of commit c9394fa, and the commit adds
  the row halo of the egress. ``gfh_bfp_comp`` was laid out again on it, for the abstract views of
  the UL capture glue run, and gave the figures of its row above to the tenth of a picosecond in
  38 minutes. ``gfh_sect_lane_dl`` was laid out again on it for the DL section table glue run, with
  the same slacks and cells in 37 minutes at a peak of 13.3 GB.
- The UL capture glue run of commit e0e15a2 misses setup on the capture buffer's paths across its
  core ("Misses").
- The DL section table glue run of commit e0e15a2 misses setup at the map lookup inputs of its
  lanes ("Misses").
- ``gfh_sect_lane_ul`` was started on commit e0e15a2 for the abstract views of the UL section table
  glue run and stopped before detailed routing for lack of time, so it has no row and counts as no
  attempt, and the UL table glue run was not started.
- No other run has been made at this period. The rows below are the runs at the former period.

At the former period
~~~~~~~~~~~~~~~~~~~~

These runs took the core clock at 1,628 ps, the two clocks in an asynchronous group, and the check
of setup at WC and hold at BC only.

Slacks are in picoseconds, setup at WC and hold at BC, after extraction of the routed design with
propagated clocks. Cells are the standard cells of the final design without fillers, and the area
and utilization are theirs, macros included. The four chains of a glue run are its macros. The run
time is the sum of the flow steps and the memory the largest peak of any step. Every row has no
router violation, no unrouted net, no open supply pin, a minimum and a maximum delay on every port,
no slew or capacitance violation and no TNS, except where the verdict says otherwise, as
``syn/pnr_check.tcl`` found. A run that stopped gives the figures of its last step.

.. list-table::
   :header-rows: 1

   * - Run
     - Commit
     - Cells
     - Area (µm²)
     - Utilization
     - WNS WC
     - Worst hold BC
     - Run time
     - Peak memory
     - Verdict
   * - ``gfh_time_base``
     - 97098bb
     - 6,562
     - 806
     - 39.6 %
     - 764.9
     - 31.0
     - 43 min
     - 2.8 GB
     - pass
   * - ``gfh_bfp_decomp``
     - 97098bb
     - 13,013
     - 1,671
     - 41.0 %
     - 467.6
     - 37.5
     - 69 min
     - 4.9 GB
     - pass
   * - ``gfh_bfp_comp`` (part)
     - 75657f7
     - 19,050
     - 2,521
     - 39.9 %
     - 308.0
     - 46.1
     - 40 min
     - 6.8 GB
     - pass
   * - ``gfh_playout``
     - 156cc9e
     - 25,807
     - 4,179
     - 42.7 %
     - 495.5
     - 9.3
     - 69 min
     - 8.1 GB
     - pass
   * - ``gfh_egress``
     - e740ace
     - 30,008
     - 9,236
     - 41.1 %
     - 307.4
     - 13.8
     - 39 min
     - 10.9 GB
     - pass
   * - ``gfh_tx_sched``
     - e740ace
     - 37,469
     - 9,166
     - 42.0 %
     - 219.6
     - 27.0
     - 48 min
     - 12.3 GB
     - pass
   * - ``gfh_ingress``
     - e740ace
     - 31,234
     - 10,109
     - 42.1 %
     - 498.4
     - 11.5
     - 29 min
     - 11.6 GB
     - pass
   * - ``gfh_sect_lane_dl`` (part)
     - c477e24
     - 23,087
     - 6,701
     - 21.5 %
     - 228.3
     - 37.6
     - 26 min
     - 12.6 GB
     - pass
   * - ``gfh_sect_lane_ul`` (part)
     - 75657f7
     - 24,715
     - 11,038
     - 31.9 %
     - 90.6
     - 37.7
     - 47 min
     - 12.2 GB
     - pass
   * - ``gfh_csr`` (reduced)
     - 988593b
     - 35,202
     - 4,886
     - 42.1 %
     - 206.8
     - 26.7
     - 37 min
     - 10.9 GB
     - pass
   * - ``gfh_ul_capture_glue``
     - c477e24
     - –
     - –
     - –
     - –
     - –
     - 33 min to clock-tree synthesis
     - 2.1 GB
     - stopped in clock-tree synthesis
   * - ``gfh_sect_table_glue``
     - 5a15c3e
     - –
     - –
     - –
     - −647 before routing
     - –
     - 27 min to global routing
     - 3.5 GB
     - misses setup at ``o_list_sect``, stopped in global routing
   * - ``gfh_ul_capture_glue`` (second run)
     - 988593b
     - –
     - –
     - –
     - −356.9 after clock-tree synthesis
     - –
     - over 100 min, still in global routing
     - –
     - misses setup at the capture buffer's read data, not finished
   * - ``gfh_sect_table_dl_glue``
     - 5a15c3e
     - –
     - –
     - –
     - −510.8 in global routing
     - –
     - over 6 min of steps, still in global routing
     - 1.9 GB
     - misses setup at the lanes' list request and hold inputs, not finished
   * - ``gfh_bf_chain`` (part)
     - 05b65b8
     - 29,120
     - 4,002
     - 40.5 %
     - 574.7
     - 23.5
     - 40 min
     - 9.2 GB
     - pass
   * - ``gfh_comb_chain`` (part)
     - 05b65b8
     - 30,357
     - 4,157
     - 40.5 %
     - 573.3
     - 26.4
     - 41 min
     - 9.4 GB
     - pass
   * - ``gfh_dl_beamformer_glue``
     - 05b65b8
     - 7,162
     - 41,551
     - 65.0 %
     - 642.2
     - 22.5
     - 16 min
     - 9.3 GB
     - pass
   * - ``gfh_ul_combiner_glue``
     - 05b65b8
     - 7,236
     - 43,068
     - 65.4 %
     - 545.0
     - 30.6
     - 15 min
     - 10.4 GB
     - pass

Every row is from ``make pnr``. The rows of commit 05b65b8 ran two at a time on three cores each on
an otherwise idle machine, and those of commit e740ace two at a time on four cores each beside a
coverage run and a few test builds. The others ran on two or three cores of a machine shared with
other builds and tests, so they took longer. The RTL of both chains and both glue runs is the same on
commit 05b65b8 as on commit e740ace, so the beamformer and combiner pass layout. The chain parts
were laid out on commit 758dfac before, with the same cells, area, slacks and check results, in 122
and 126 minutes. Their abstract views were not kept, so the glue runs take those of commit 05b65b8.

The rows of commit 97098bb were made in a clone of that commit and checked with the
``syn/pnr_check.tcl`` of commit 74d3646, which also fails a run on a slew or capacitance violation.
The RTL of the time base and the decompressor has not changed since. The reset ports of the time base, the decompressor, the play-out
and the DL section lane keep at least 485.8 ps of setup and 52.5 ps of hold slack. The DL section
lane, at 20 % utilization, peaked at 12.2 GB in detailed routing.

Misses
~~~~~~

The ingress passes on commit e740ace, its third run, with the ``CTS_ARGS`` and ``SLEW_MARGIN`` of
"Settings". Its earlier runs (commit 55fd50c) failed hold at the fast corner by 1.2 ps at the write
enables of one register-file macro and had 6 max-slew violations of up to 13.1 ps (the RAM macros
allow 227 ps, the cells 320 ps), because the flow gave the RAM macros a clock tree of their own that
reached one macro over a long net from near the root. With the cluster limits each macro clock pin
hangs on a leaf buffer beside it. In its first run, with a hold margin of 10 ps, detailed routing
took 15.5 ps of hold slack at the RAM macros and left it 5.6 ps short, so the margin is 25 ps.

On commit 509e1d6 the play-out, with 2 µm macro halos, overflowed in global routing at 33 edges
within 8 µm of the left die edge, in the channel between its RAM macros and the pins of that edge.
With 6 µm halos it routes (commit 156cc9e). Its run on commit 09a71ec, with the ideal clock edge at
the ports, failed hold on 2,848 input paths by up to 276 ps once its tree was built, and its input
paths passed setup by the whole insertion delay. Port delays are now counted from a flop of the run.

An earlier glue run with the default clock-tree clusters had one leaf buffer drive flops spread
across the channels between its parts, and clocked them about 245 ps late, more than hold repair
could make up. An earlier beamformer glue run stopped in detailed placement, because repair had put
a buffer over a part that abuts the core edge, more than 25 µm from the nearest free row. In the
first layout of the beamformer and combiner glue runs (commit 758dfac, grid settings of commit
7018fe1), the buffers of the operand nets from the ports to the chains were sized for the slew of
the placement estimate, and after routing these nets crossed the channels at up to 430 ps against
the limit of 320 ps (18 pins of the beamformer glue and 10 of the combiner glue). Setup, hold,
routing and the chain supplies passed. With the 40 % slew margin (commit 05b65b8) both glue runs
pass.

On commit 156cc9e both section lanes stopped in macro placement (MPL-0065), because their RAM
macros with 6 µm halos needed more than the core, 16,100 µm² of 15,600 µm² in the DL lane and
29,100 µm² of 26,000 µm² in the UL lane. The utilization and halos of "Settings" follow from it.

On commit 0171113 the UL section lane was routed with no violation and stopped in the final report
step, whose power grid check found the VSS grid open (PSM-0069). The open shapes are the M1 VSS
rails of a column of cell rows 1.9 µm wide, from 12.2 to 14.1 µm, between a column of
``fakeregfile_32x46`` macros (4.0 to 10.1 µm) and a column of ``fakeregfile_128x64`` macros (from
16.1 µm). The macro placer set the two columns 6 µm apart, their two 3 µm halos, and the platform
keeps cell rows 2 µm from a macro (``MACRO_ROWS_HALO_X``), so a column of rows remained between
them that no VSS stripe or via reaches. The placer had put hold buffers and fillers on it (more
than 1,000 instances listed), and VDD is connected throughout. The rows of the UL lane now keep
3 µm from a macro. On a copy of the macro placement of that run, the cell row step then leaves no
row narrower than 3 µm (724 rows), where 2 µm left 4,335 of 5,085 rows narrower than that. Its run
on commit e740ace, beside the transmit scheduler, was stopped in the first iteration of detailed
routing when the machine ran out of memory (12.4 GB in that step), so the new rows have no routed
figures. On commit 75657f7, on four cores beside ``gfh_bfp_comp`` alone, it passes with a peak of
12.2 GB.

On commit c477e24 the UL capture glue stopped in the detailed placement of clock-tree synthesis
(DPL-0036). Hold repair had put a buffer on the input port ``i_rrx_tdata[1]`` at the top edge of the
core, 1.2 µm above a column of ``fakeram_256x64`` macros that the macro placer had set against that
edge with 2 µm halos, and no free row lay within the reach of that step (500 sites, 100 rows),
which takes no arguments from the flow's settings. The glue run now keeps the 6 µm halo of the
whole units, which leaves rows between the edge and the macros.

The second run of the UL capture glue, on commit 988593b, passed clock-tree synthesis with the
6 µm halos and was globally routed with no overflow (66 minutes of global routing). Its setup slack
after clock-tree synthesis was −356.9 ps, at 315 endpoints led by the read-data register of the
capture buffer, whose 112 RAM macros spread over a core of 525 µm. The register takes the read
mux of every macro in one cycle, so the fix is a pipeline stage in that mux in the RTL. The run had
not finished when these figures were taken. The RTL now registers the word beside its bank, and
the run has not been repeated.

The UL capture glue of commit e0e15a2, on the RTL that registers the read word beside each bank,
was 448.5 ps short of setup after clock-tree synthesis, at 1,161 endpoints, and was stopped in the
timing repair of global routing, which had no overflow. Its core is 525 µm square, and three kinds
of path cross it to the 112 RAM macros of the capture buffer in one cycle. The words of the
compressor parts reach the write data of the macros (451.5 ps short), the row select of a bank
reaches its word register through the bank's row mux (430.0 ps short), and the address reaches
the address pins (410.2 ps short). These three figures come from a timing report of the run's
clock-tree database with placement parasitics, made outside ``make pnr``. The capture
buffer needs register stages on its write word, its address and its row mux between the macros
and the glue, which add to the write and read latency of the buffer and have not been made.

The DL section table glue of commit e0e15a2, on the RTL that registers the list request, count
request and hold of each lane, was 470.1 ps short of setup after clock-tree synthesis, at 26
endpoints, and 421.2 ps short at 35 endpoints after the timing repair of global routing, which had
no overflow. It was stopped in detailed routing for lack of time. The worst path runs from the
glue's lookup symbol register (``lk1_sym_r``) to the lookup symbol input of a lane (``i_lk_sym``).
The glue's clock tree reaches that flop 1,913 ps after the clock source, while the lane's clock pin
sees the edge at 1,080 ps, and the lane's timing model asks 536 ps of setup at the input, which
feeds the row address of the lane's map RAM. The glue registers the lookup request once for all
eight lanes, where the list request has a register per lane. A lookup register beside each lane,
or a glue clock tree balanced against the lanes' clock pins, has not been made. The core of this
run is 605 µm square, and the slack of the lookup result path was not read out.

On commit 5a15c3e the DL section table glue missed setup by 510.8 ps in the repair of global
routing, at 135 endpoints on the list request (``i_ls_sym``) and hold inputs of the lanes. These
come from the ports and fan out across the lane grid (842 µm wide) in one cycle. The UL table
registers its list request per lane, and the DL table needs the same register in its glue. The
RTL now has it for the count request and the hold, and the run has not been repeated.

On commit 5a15c3e the UL section table glue missed setup at its 109 list outputs
(``o_list_sect``). Clock-tree synthesis left it 804.6 ps short, and the repair of global routing
brought it to 647.3 ps, where the run was stopped to free its slot. The list memory of a lane
drives the lane's list output in the cycle that it is read, and the glue's list mux carries it to
the port in the same cycle, so the fix is a register on that path in the RTL. The RTL now
registers the entry beside each lane, which makes the list latency 3 cycles, and the run has not
been repeated.

On commit ecf5184 the DL section table glue stopped in macro placement (MPL-0045), with eight lanes
of 178.5 × 178.5 µm in a core of 800 × 800 µm. The glue runs now place the lanes in the floorplan
(see "Settings").

What was run
------------

- ``make pnr`` on commit 97098bb, two runs at a time on three cores each, for the time base, the
  decompressor and ``gfh_bfp_comp``.
- ``make pnr`` on commit 156cc9e for the play-out and both section lanes, two runs at a time on
  three cores each.
- ``make pnr`` on commit ecf5184 for the DL section lane and its glue run, and on commit 0171113 for
  the UL section lane, two runs at a time on three cores each. The DL lane passed, the DL glue
  stopped in macro placement and the UL lane in its final report.
- ``make pnr`` on commit 05b65b8 for both chain parts and then both glue runs, two runs at a time on
  three cores each on an otherwise idle machine. All four pass.
- ``make pnr`` on commit e740ace for the egress, the transmit scheduler, the ingress and the UL
  section lane, two runs at a time on four cores each. The first three pass. The UL lane was
  stopped by the machine's memory in detailed routing.
- ``make pnr`` on commit 75657f7 for the UL section lane and ``gfh_bfp_comp``, two runs at a time
  on four cores each on an otherwise idle machine. Both pass.
- ``make pnr`` on commit c477e24 for the DL section lane and the UL capture glue, on commit 988593b
  for the CSR block and the UL capture glue again, and on commit 5a15c3e for both section-table glue
  runs, two runs at a time on four cores each beside tests and synthesis. The glue runs took the
  abstract views of the lane and part runs above, whose RTL is unchanged.
- ``make pnr`` on commit 2de838e for the jitter buffer and the weight store, two runs at a time on
  four cores each beside tests and builds, and for the time base on two cores. Neither store
  finished (see "At the core period"). The egress on commit 96463e3 and the UL section lane on
  commit e1ffe83, which was stopped in detailed routing, ran with the flow commands of
  ``make pnr``, one detailed routing at a time. No run of the UL weight store has been made. The
  top level is not laid out. Gate-level simulation is not part of ``make pnr``.

Earlier runs that explain a setting are described in "Misses".
