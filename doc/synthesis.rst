Synthesis and timing
====================

We synthesize the full-size design for the ASAP7 PDK with the OpenROAD flow scripts and time the
netlist with OpenSTA, setup and hold at both the slow corner (WC) and the fast corner (BC).
``make synth`` runs it outside CI. It needs ``FLOW_HOME`` to point to the flow directory, takes one
to two hours on two cores, and writes one folder per unit under ``build/synth/`` with the combined figures in
``build/synth/summary.txt``. ``make sta-top`` then links the unit netlists under the top level and
times the paths between units.

Flow
----

A whole-design run of ``gfh_top`` was stopped after 25 minutes on one core, still in the ABC mapping
step, so every unit top of ``rtl/gfh.f`` is synthesized and timed on its own. All units share one flow
configuration (``syn/config.mk``) and one constraint file (``syn/constraint.sdc``). ``syn/synth.mk``
runs the steps below for each unit, two units at a time.

- The flow's ``synth`` step reads every file of ``rtl/gfh.f`` through the slang front end with
  ``SYNTHESIS`` and ``GFH_ASAP7_MACROS`` defined, flattens the unit and maps it to the RVT cells of the
  slow-corner Liberty. ``SYNTH_ARGS = -noabc`` leaves the mapping to the flow's own ABC step, which
  aims at the 1,627.604 ps period.
- ``syn/sta.tcl`` loads the netlist into OpenROAD with both corners and buffers the high-fanout nets
  with ``repair_design -pre_placement``. Yosys leaves wide address and enable nets unbuffered, and
  without buffer trees their delay says nothing about the design.
- OpenSTA then reports setup and hold at WC and at BC for each clock, with the three worst paths of
  each in ``synth_paths.txt`` beside the unit's ``synth_timing.txt``. A unit with both clocks also
  gets the paths between them, by group (see "Clock crossings").

The timing has no wire parasitics and ideal clocks, so it measures the logic depth that the RTL sets.
The section table and the weight store are instantiated twice with different parameters, and each
instance has its own run. ``gfh_sect_table`` is the uplink table (``UL = 1``) and ``gfh_sect_table_dl``
the downlink one. ``gfh_weight_store`` takes the play-out boundary latency and ``gfh_weight_store_ul``
the capture one, both from the package.

RAM macros
----------

With ``GFH_ASAP7_MACROS`` defined, ``gfh_ram_sp`` and ``gfh_ram_1r1w`` put every array above 4,096 bits
into ASAP7 fakeram macros and keep smaller ones in flops. Simulation and lint do not define it and use
the behavioural model. The single-port wrapper tiles onto ``fakeram7_256x256``, ``fakeram_256x128``
and ``fakeram_256x64``, and the 1R1W wrapper onto the register files ``fakeregfile_128x64``,
``fakeregfile_64x64`` and ``fakeregfile_32x46``. Both wrappers call one function of ``gfh_ram_pkg``,
which picks the shape that needs the least macro area (LEF outline), and the one with fewer macros on a
tie. A generate then places rows by the upper address bits and columns across the word. The macros' Liberty gives their timing (218 ps clock to output,
50 ps setup and hold).

A macro output is defined only in the cycle after a read, so the wrapper holds the read word in flops
until the next read, as the behavioural model does. The 1R1W path also relies on the register file
returning the old word when one address is read and written in the same cycle.

.. list-table::
   :header-rows: 1

   * - RAM
     - Array
     - Macro
     - Macros per array
   * - ``gfh_ing_store`` frame store, ``gfh_egr_store``
     - 1,024 × 128, single port
     - ``fakeram_256x128``
     - 4
   * - ``gfh_ing_store`` side FIFO
     - 256 × 55, 1R1W
     - ``fakeregfile_128x64``
     - 2
   * - ``gfh_sect_lane`` rows (8 lanes)
     - 28 × 273, 1R1W
     - ``fakeregfile_32x46``
     - 6
   * - ``gfh_sect_lane`` map (8 lanes)
     - 504 × 176, 1R1W
     - ``fakeregfile_128x64``
     - 12
   * - ``gfh_sect_lane`` UL list (8 lanes)
     - 1,792 × 40, 1R1W
     - ``fakeregfile_128x64``
     - 14
   * - ``gfh_sect_queue`` (8 lanes)
     - 128 × 70, 1R1W
     - ``fakeregfile_128x64``
     - 2
   * - ``gfh_jb_bank`` (8 banks)
     - 4,914 × 128, single port
     - ``fakeram_256x128``
     - 20
   * - ``gfh_weight_store``
     - 4,096 × 256, single port
     - ``fakeram7_256x256``
     - 16
   * - ``gfh_playout_fifo``
     - 64 × 137, 1R1W
     - ``fakeregfile_32x46``
     - 6
   * - ``gfh_ul_capbuf`` (16 banks)
     - 1,638 × 64, single port
     - ``fakeram_256x64``
     - 7
   * - ``gfh_tx_queue`` (8 streams)
     - 128 × 83, 1R1W
     - ``fakeregfile_128x64``
     - 2

Constraints
-----------

One SDC serves every unit. It finds the clock and port groups by name, so a unit without the MAC
clock gets only the core clock.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
     - Reason
   * - core clock ``i_clk``
     - 1,627.604 ps (614.4 MHz)
     - specification
   * - MAC clock ``i_mac_clk``
     - 2,560 ps (390.625 MHz)
     - specification
   * - input delay, maximum
     - 20 % of the port's clock period
     - budget of the driving unit or device
   * - input delay, minimum
     - 30 ps
     - below the 44 ps fast-corner clock-to-output delay of the ASAP7 flops, so hold is checked
       with margin
   * - output delay, maximum and minimum
     - 20 % of the period, 0 ps
     - budget of the receiving logic, receiving hold taken as zero
   * - port clock
     - ``i_mac_*`` and ``o_mac_*`` on the MAC clock, every other port on the core clock
     - port table of the specification
   * - port delay reference
     - clock pin of one flop of the unit in that clock domain (``-reference_pin``)
     - the flops beyond a unit's ports take the clock through the same balanced tree, so a delay
       counted from the tree's end is that of the flop that drives or takes the port
   * - input drive and output load
     - ``BUFx2`` driver on data inputs, 2 fF on outputs
     - resets keep an ideal driver until the layout builds their trees
   * - false path from ``i_tod``
     - into the ``gfh_bus_capture`` register of the time base
     - the bus is captured only while it is stable around the PPS edge

Apart from the clock crossings below, no other exception is set, and the clocks are those of the
specification. A failing path is fixed in the RTL.

The reference pin adds the insertion delay of the clock tree once the layout has built it. With the
ideal clocks of ``make synth`` and ``make sta-top`` its clock arrives at 0 ps, so the port delays are
the same as when they were counted from the clock edge.

Clock crossings
~~~~~~~~~~~~~~~

The core and MAC clocks have no phase relation, so no path between them is timed by the clock edges.
Every crossing path takes a maximum delay and a minimum delay of 0 ps on its data path alone
(``-ignore_clock_latency``, which leaves out the clock tree of both ends). OpenSTA has no
``set_bus_skew``, so the skew of a Gray bus is bounded by its maximum delay, with the minimum of 0 ps
as the other side. The constraint file finds the crossing registers by their names in the wrappers
and by the clock of each register, so it applies to the ingress, the egress and the top level alike.

.. list-table::
   :header-rows: 1

   * - Paths
     - Bound
     - Reason
   * - Gray pointers of ``gfh_async_fifo`` and the completion count of egress, into the first flop of
       ``gfh_sync2_bus``
     - maximum one period of the clock that writes them (1,627.604 ps from the core, 2,560 ps from
       the MAC side), minimum 0 ps
     - a Gray value read in the other domain is a value of the sequence only while its bits arrive
       less than one step apart, and the writer may step every cycle
   * - storage flops of ``gfh_async_fifo`` into the read domain
     - maximum three read periods (7,680 ps in egress, 4,882.812 ps in ingress), minimum 0 ps
     - a word is written at the edge that moves the write pointer, and the read side passes the
       pointer through two synchronizer flops and one register before it raises valid and reads the
       word combinationally
   * - reset flags and echoes of ``gfh_async_fifo``, into the first flop of their ``gfh_sync2``
     - maximum half a period of the launching clock (813.802 ps from the core, 1,280 ps from the MAC
       side), minimum 0 ps
     - a side zeroes its Gray pointer one period after its flag rises, and the pointer's minimum is
       0 ps, so a flag must arrive within that period less the clock skew of the two launching flops
       to reach the peer no later than the jump it announces. Half a period leaves the other half for
       the skew.
   * - toggle of ``gfh_pulse_sync``, into the first flop of its ``gfh_sync2``
     - false path from the other clock
     - a two-flop synchronizer takes a level at any time, and no other crossing depends on when

``syn/sta.tcl``, ``syn/sta_top.tcl`` and the layout check report every crossing group (the start
register without bit indices) with its worst maximum and minimum delay slack at WC and at BC, and
leave the crossing paths out of the figures of each clock. A crossing endpoint that is timed by the
clock edges has no bound, and is listed and counted as open, as is a flag or echo flop of a crossing
FIFO that no bounded path reaches. ``make synth`` and ``make sta-top``
report these figures, and the layout check fails on a negative slack or an open endpoint.

Results
-------

The figures below are from ``make synth`` at the 1,627.604 ps core period, with the crossing bounds
and both corners. Thirteen runs are on commit b40d560, and the ingress and egress, whose crossing FIFO
and constraints changed after it, on commit c9394fa. The RTL of the other thirteen units is the same
at both commits. The runs took 67 minutes, one or two at a time beside layout runs and test builds.
The 15 runs add up to 1,021,870 cells and 768 macros, one run for every unit instance of the top level.

Every unit meets setup at both corners, the closest the CSR block with 334.5 ps at WC. Two units fail
hold at BC by 6.6 ps, both at input ports that write a register file directly:

- ``gfh_ingress``, 62 endpoints, from ``i_tb`` into the side FIFO of ``gfh_ing_store``
- ``gfh_playout``, 274 endpoints, from ``i_bf_y`` into the play-out FIFO

The port arrives at 43 ps at BC against the macro's 50 ps hold. In the design both ports are driven by
flops of another unit, and ``make sta-top`` times them with those drivers (next section). Every other
hold slack is positive at both corners.

A slack is the worst over the unit in picoseconds, with the MAC clock in parentheses where a unit has
one, and the crossing paths are left out (below). Cells are the mapped Yosys count, macros included,
before the fan-out buffers. The last column counts failing endpoints over both corners.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Failing endpoints (setup, hold)
   * - ``gfh_time_base``
     - 6,231
     - 0
     - 707.3
     - 1,122.5
     - 35.9
     - 33.2
     - 0, 0
   * - ``gfh_csr``
     - 54,100
     - 0
     - 334.5
     - 671.8
     - 42.2
     - 35.7
     - 0, 0
   * - ``gfh_ingress``
     - 24,413
     - 6
     - 532.5 (MAC 1,505.9)
     - 935.8 (MAC 1,784.6)
     - 7.8 (MAC 15.9)
     - −6.6 (MAC 23.7)
     - 0, 62
   * - ``gfh_bfp_decomp``
     - 12,833
     - 0
     - 739.3
     - 941.8
     - 31.2
     - 31.1
     - 0, 0
   * - ``gfh_sect_table``
     - 131,409
     - 272
     - 555.8
     - 938.3
     - 15.9
     - 10.4
     - 0, 0
   * - ``gfh_sect_table_dl``
     - 109,816
     - 160
     - 567.6
     - 951.8
     - 15.9
     - 10.4
     - 0, 0
   * - ``gfh_dl_jb``
     - 151,094
     - 160
     - 450.8
     - 953.5
     - 12.6
     - 22.1
     - 0, 0
   * - ``gfh_weight_store``
     - 56,395
     - 16
     - 474.8
     - 910.8
     - 18.1
     - 24.5
     - 0, 0
   * - ``gfh_weight_store_ul``
     - 58,825
     - 16
     - 495.4
     - 918.6
     - 18.1
     - 24.5
     - 0, 0
   * - ``gfh_dl_beamformer``
     - 112,532
     - 0
     - 509.7
     - 1,100.8
     - 15.9
     - 23.7
     - 0, 0
   * - ``gfh_ul_combiner``
     - 114,977
     - 0
     - 607.9
     - 1,143.6
     - 15.9
     - 23.7
     - 0, 0
   * - ``gfh_playout``
     - 22,302
     - 6
     - 422.3
     - 951.7
     - 7.8
     - −6.6
     - 0, 274
   * - ``gfh_ul_capture``
     - 112,034
     - 112
     - 432.9
     - 848.7
     - 15.9
     - 15.4
     - 0, 0
   * - ``gfh_tx_sched``
     - 29,463
     - 16
     - 339.3
     - 845.3
     - 15.9
     - 9.4
     - 0, 0
   * - ``gfh_egress``
     - 25,446
     - 4
     - 548.3 (MAC 1,626.3)
     - 888.1 (MAC 1,851.7)
     - 12.6 (MAC 49.7)
     - 22.1 (MAC 36.7)
     - 0, 0

Against the runs of commit 8130402, nine units keep their cells and slacks. The other six have new
figures:

- ``gfh_sect_table`` (131,409 cells, 555.8 ps) has its worst path from ``i_cons_slot`` into
  ``list1_valid_r``, and ``gfh_sect_table_dl`` (109,816 cells, 567.6 ps) from ``i_cons_slot`` into
  ``cons_old_r``, with the list entry and the count requests registered beside each lane.
- ``gfh_ul_capture`` (112,034 cells, 432.9 ps) has its worst path from ``i_buf_word`` into a capture
  buffer macro, with the read word registered beside each bank.
- ``gfh_tx_sched`` (29,463 cells, 339.3 ps) keeps its worst path from the shaper settings
  (``i_cfg``) into ``cap_threshold_r`` of ``gfh_shaper``.
- ``gfh_ingress`` (24,413 cells, 532.5 ps) and ``gfh_egress`` (25,446 cells, 548.3 ps) have the new
  crossing FIFO, and the ingress keeps its hold miss at the side FIFO.

``gfh_csr`` (54,100 cells, 334.5 ps) has its worst path from the time base (``i_tb``) straight
through to ``o_car_load``. The path has no register in the unit, so it takes the 20 % budget on both
sides, and ``make sta-top`` times it with its real ends.

The flow warns 28 times per run (STA-1111) that the fast-corner library of the platform has a
non-unate arc on its XOR, XNOR and half-adder cells that the slow-corner library lacks. Their unate arcs
are in both libraries, so these cells are still timed at BC.

Crossing groups
~~~~~~~~~~~~~~~

Only the ingress and the egress hold both clocks. Every crossing path of both takes its bound, no
crossing endpoint is open, and every group meets both delays at both corners. Slacks are in
picoseconds.

.. list-table::
   :header-rows: 1

   * - Unit
     - From, to
     - Group (start register)
     - Max WC
     - Max BC
     - Min WC
     - Min BC
     - Endpoints
   * - ``gfh_ingress``
     - core, MAC
     - ``u_cross_fifo.rd_ack_r``
     - 695.2
     - 761.4
     - 73.8
     - 36.7
     - 1
   * - ``gfh_ingress``
     - core, MAC
     - ``u_cross_fifo.rd_gray_r``
     - 1,447.9
     - 1,545.2
     - 104.3
     - 51.5
     - 5
   * - ``gfh_ingress``
     - core, MAC
     - ``u_cross_fifo.rd_req_r``
     - 655.4
     - 738.6
     - 112.3
     - 53.7
     - 1
   * - ``gfh_ingress``
     - MAC, core
     - ``u_cross_fifo.mem_r``
     - 4,539.6
     - 4,722.1
     - 228.0
     - 110.7
     - 74
   * - ``gfh_ingress``
     - MAC, core
     - ``u_cross_fifo.wr_ack_r``
     - 1,161.4
     - 1,227.6
     - 73.8
     - 36.7
     - 1
   * - ``gfh_ingress``
     - MAC, core
     - ``u_cross_fifo.wr_gray_r``
     - 2,412.7
     - 2,493.3
     - 102.4
     - 50.5
     - 5
   * - ``gfh_ingress``
     - MAC, core
     - ``u_cross_fifo.wr_req_r``
     - 1,126.6
     - 1,209.2
     - 108.9
     - 52.3
     - 1
   * - ``gfh_egress``
     - core, MAC
     - ``u_crossing.mem_r``
     - 7,096.6
     - 7,409.1
     - 212.1
     - 103.6
     - 77
   * - ``gfh_egress``
     - core, MAC
     - ``u_crossing.wr_ack_r``
     - 695.2
     - 761.4
     - 73.8
     - 36.7
     - 1
   * - ``gfh_egress``
     - core, MAC
     - ``u_crossing.wr_gray_r``
     - 1,478.1
     - 1,560.0
     - 102.4
     - 50.5
     - 5
   * - ``gfh_egress``
     - core, MAC
     - ``u_crossing.wr_req_r``
     - 652.7
     - 736.2
     - 113.3
     - 54.3
     - 1
   * - ``gfh_egress``
     - MAC, core
     - ``u_crossing.rd_ack_r``
     - 1,161.4
     - 1,227.6
     - 73.8
     - 36.7
     - 1
   * - ``gfh_egress``
     - MAC, core
     - ``u_crossing.rd_gray_r``
     - 2,379.9
     - 2,477.4
     - 104.3
     - 51.5
     - 5
   * - ``gfh_egress``
     - MAC, core
     - ``u_crossing.rd_req_r``
     - 1,123.8
     - 1,206.7
     - 111.2
     - 53.2
     - 1
   * - ``gfh_egress``
     - MAC, core
     - ``u_mac_side.done_bin_r``
     - 2,377.2
     - 2,476.2
     - 136.4
     - 66.8
     - 1
   * - ``gfh_egress``
     - MAC, core
     - ``u_mac_side.o_done_gray``
     - 2,414.3
     - 2,494.2
     - 100.2
     - 48.9
     - 1

Each FIFO now has four flag and echo groups (``wr_req_r``, ``wr_ack_r``, ``rd_req_r``, ``rd_ack_r``),
each bounded at half a period of its launching clock. The tightest maximum delay is the reset flag of
the egress write side into the MAC domain, 652.7 ps within its 813.802 ps bound, and the tightest
minimum delay is that of the echoes of both FIFOs, 36.7 ps at BC.

Multiplier stages
~~~~~~~~~~~~~~~~~

The beamformer and combiner build each multiply of ``gfh_cmac`` from radix-4 Booth partial products
and a carry-save tree. Their worst paths are the stage-2 add of sum and carry into ``prod_r``, with
the same start and end points as at the former period. Stage 1, from the operand registers through the
partial products and the compressor tree to ``partial_sum_r`` and ``partial_carry_r``, is not among
the three worst paths of ``make synth``. Synthesis merges the equal sample registers of the four
chains, so a stage-1 path can start in one chain and end in another.

.. list-table::
   :header-rows: 1

   * - Unit
     - Start point
     - End point
     - Setup WC (ps)
     - Run
   * - ``gfh_dl_beamformer``
     - ``g_lane[0].u_chain.g_stage[1].u_cmac.partial_sum_r[1][2]``
     - ``g_lane[0].u_chain.g_stage[1].u_cmac.prod_r[1][30]``
     - 509.7
     - ``make synth``, b40d560
   * - ``gfh_ul_combiner``
     - ``g_layer[3].u_chain.g_stage[2].u_cmac.partial_sum_r[2][2]``
     - ``g_layer[3].u_chain.g_stage[2].u_cmac.prod_r[2][31]``
     - 607.9
     - ``make synth``, b40d560

Paths between units
-------------------

The unit runs give every unit port 20 % of the period on each side, which adds up only where a flop
drives the port. ``make sta-top`` times the paths between units once at full size, on the unit
netlists of ``make synth``, and runs outside CI.

- The flow synthesizes ``gfh_top`` with every unit as a black box (``SYNTH_BLACKBOXES``). What is left
  is the glue of the top level, 3,497 cells: the OR trees that merge the counter and interrupt events,
  and the split of the C-plane record valid by direction.
- ``syn/sta_top.tcl`` links the glue and the 15 unit netlists (``1_2_yosys.v`` of each run) under
  ``gfh_top`` in OpenROAD, flat. Every instance takes the run with its own
  parameters, so ``u_dl_sect_table`` and ``u_ul_weights`` take the ``gfh_sect_table_dl`` and
  ``gfh_weight_store_ul`` netlists, renamed. The Verilog reader takes no parameter lists, so
  ``syn/synth.mk`` strips them from the glue netlist.
- ``syn/constraint.sdc`` is read at the top ports, so both clocks and all port delays are those of the
  block. ``repair_design -pre_placement`` then buffers the whole design as in the unit runs.
- Every top-level net is traced from the unit pins that it reaches, back through the glue cells, to
  the unit pins or input ports that drive it. For every pair of driving and receiving unit, OpenSTA
  reports the paths through the driving pins and then the receiving pins, setup and hold at WC and
  at BC.
  A path that passes a unit without a register counts for both of its crossings.

The figures of every pair go to ``top_timing.txt`` and the worst setup and hold path of every pair to
``top_paths.txt``, in ``build/synth/gfh_top_glue/reports/asap7/gfh_top_glue/base/``. The crossing
groups and the worst setup and hold slack of the whole design follow the pairs.

At the current period
~~~~~~~~~~~~~~~~~~~~~

``make sta-top`` ran to its end on the 15 unit netlists of the table above (13 of commit b40d560, the
ingress and egress of commit c9394fa) and the glue of commit b40d560 (3,497 cells), whose RTL is the
same at c9394fa. The linked design held 1,196,895 cells once buffered. The run took 42 minutes on the
shared machine, at most 7.2 GB.

Every one of the 76 pairs of driving and receiving unit, input ports and output ports included, meets
setup and hold at both corners, with no failing endpoint. All 16 crossing groups of the ingress and
egress meet their bounds at both corners, the same figures as in the unit runs (the closest 652.7 ps
of maximum delay at WC and 36.7 ps of minimum delay at BC), and no crossing endpoint is open. Over
the whole linked design the worst slacks are 422.3 ps of setup at WC, 736.2 ps of setup at BC,
12.6 ps of hold at WC and 9.4 ps of hold at BC.

The two input ports that miss hold in their unit runs meet it with the flops that drive them. The
beamformer chain output register into the play-out FIFO's write data has 9.8 ps of hold at BC, the
closest pair of the run, and the time base's ``now_r`` into the side FIFO of the ingress 23.7 ps.
The capture buffer's read word, which now reaches the egress through the bank mux, meets setup
with 591.5 ps at WC.

The closest pairs of each check, slacks in picoseconds:

.. list-table::
   :header-rows: 1

   * - Check
     - Driving
     - Receiving
     - Slack
   * - setup WC
     - ``u_csr``
     - ``u_tx_sched``
     - 548.9
   * - setup WC
     - input ports
     - ``u_egress``
     - 561.1
   * - setup BC
     - input ports
     - ``u_egress``
     - 948.4
   * - hold WC
     - input ports (``i_rst_n``)
     - ``u_dl_jb``, ``u_egress``
     - 12.6
   * - hold BC
     - ``u_dl_beamformer``
     - ``u_playout``
     - 9.8
   * - hold BC
     - input ports (``i_rst_n``)
     - ``u_dl_jb``, ``u_egress``
     - 22.1
   * - hold BC
     - ``u_time_base``
     - ``u_ingress``
     - 23.7

At the former period
~~~~~~~~~~~~~~~~~~~~

The run below is ``make sta-top`` on commit e09af04, at the former 1,628 ps period with setup at WC
and hold at BC only, on the netlists of that commit and the glue synthesized on it (3,497 cells). It
took 16 min 41 s on one job, with at most 7.1 GB, and linked 1,186,368 cells once buffered.

Every crossing meets setup at WC and hold at BC, and no endpoint fails. Slacks are in picoseconds, and
the last two rows take the ports of the top level together.

===================  ===================  =============  ============  =======================
Driving unit         Receiving unit       Setup WC (ps)  Hold BC (ps)  Failing (setup, hold)
===================  ===================  =============  ============  =======================
``u_bfp_decomp``     ``u_dl_jb``          1,259.0        62.5          0, 0
``u_bfp_decomp``     ``u_ingress``        768.6          73.5          0, 0
``u_csr``            ``u_dl_jb``          881.4          89.3          0, 0
``u_csr``            ``u_dl_sect_table``  681.6          50.7          0, 0
``u_csr``            ``u_dl_weights``     1,018.0        63.1          0, 0
``u_csr``            ``u_egress``         977.6          50.8          0, 0
``u_csr``            ``u_ingress``        788.9          79.3          0, 0
``u_csr``            ``u_playout``        767.6          65.7          0, 0
``u_csr``            ``u_tx_sched``       463.2          37.8          0, 0
``u_csr``            ``u_ul_capture``     677.9          63.5          0, 0
``u_csr``            ``u_ul_sect_table``  681.6          49.6          0, 0
``u_csr``            ``u_ul_weights``     1,010.8        63.1          0, 0
``u_dl_beamformer``  ``u_playout``        1,213.8        9.8           0, 0
``u_dl_jb``          ``u_bfp_decomp``     616.1          128.1         0, 0
``u_dl_jb``          ``u_csr``            1,391.0        79.3          0, 0
``u_dl_jb``          ``u_playout``        975.1          50.5          0, 0
``u_dl_sect_table``  ``u_csr``            1,387.6        71.2          0, 0
``u_dl_sect_table``  ``u_playout``        1,035.2        60.1          0, 0
``u_dl_weights``     ``u_csr``            1,193.3        74.7          0, 0
``u_dl_weights``     ``u_playout``        1,425.7        75.9          0, 0
``u_egress``         ``u_csr``            1,202.7        78.9          0, 0
``u_egress``         ``u_tx_sched``       732.7          48.9          0, 0
``u_egress``         ``u_ul_capture``     577.5          38.7          0, 0
``u_ingress``        ``u_bfp_decomp``     1,011.0        66.3          0, 0
``u_ingress``        ``u_csr``            1,383.3        69.0          0, 0
``u_ingress``        ``u_dl_sect_table``  1,289.9        62.0          0, 0
``u_ingress``        ``u_ul_sect_table``  1,307.8        62.0          0, 0
``u_playout``        ``u_csr``            1,120.0        78.8          0, 0
``u_playout``        ``u_dl_beamformer``  1,482.3        36.7          0, 0
``u_playout``        ``u_dl_jb``          725.9          51.8          0, 0
``u_playout``        ``u_dl_sect_table``  654.8          37.2          0, 0
``u_playout``        ``u_dl_weights``     636.2          52.6          0, 0
``u_time_base``      ``u_csr``            681.6          80.8          0, 0
``u_time_base``      ``u_dl_jb``          1,326.1        106.9         0, 0
``u_time_base``      ``u_dl_sect_table``  1,416.2        80.7          0, 0
``u_time_base``      ``u_egress``         735.6          71.9          0, 0
``u_time_base``      ``u_ingress``        1,362.0        23.6          0, 0
``u_time_base``      ``u_playout``        751.7          67.7          0, 0
``u_time_base``      ``u_tx_sched``       968.5          63.7          0, 0
``u_time_base``      ``u_ul_capture``     776.0          66.6          0, 0
``u_time_base``      ``u_ul_sect_table``  1,416.2        66.6          0, 0
``u_tx_sched``       ``u_csr``            1,094.1        93.1          0, 0
``u_tx_sched``       ``u_egress``         1,153.0        62.5          0, 0
``u_tx_sched``       ``u_ul_sect_table``  999.9          77.4          0, 0
``u_ul_capture``     ``u_csr``            1,373.7        91.3          0, 0
``u_ul_capture``     ``u_egress``         577.5          97.7          0, 0
``u_ul_capture``     ``u_tx_sched``       744.8          64.6          0, 0
``u_ul_capture``     ``u_ul_combiner``    1,264.6        36.7          0, 0
``u_ul_capture``     ``u_ul_sect_table``  727.4          37.0          0, 0
``u_ul_capture``     ``u_ul_weights``     700.7          37.6          0, 0
``u_ul_combiner``    ``u_ul_capture``     1,263.4        36.7          0, 0
``u_ul_sect_table``  ``u_csr``            1,388.7        70.7          0, 0
``u_ul_sect_table``  ``u_tx_sched``       149.4          84.2          0, 0
``u_ul_sect_table``  ``u_ul_capture``     1,450.0        60.9          0, 0
``u_ul_weights``     ``u_csr``            1,165.5        85.4          0, 0
``u_ul_weights``     ``u_ul_capture``     1,427.4        77.8          0, 0
input ports          every unit           435.3          22.1          0, 0
every unit           output ports         947.5          42.2          0, 0
===================  ===================  =============  ============  =======================

Setup is tightest from the uplink section table into the transmit scheduler, at 149.4 ps. The path
starts at the row-select register of the section-list RAM wrapper and runs through its buffer tree
and the macro read multiplexer out of the table, and in ``gfh_tx_copy`` on through a carry chain and
a compare into ``discard_r``. The next closest crossings are the shaper settings of the CSR block into
the transmit scheduler (463.2 ps), the worst path of that unit's own run, and the input ports into
egress (435.3 ps, the core reset).

Five crossings have a combinational path through a unit:

- the symbol slot of the time base through the CSR block (``o_car_load``) into the lane hold of both
  section tables (681.6 ps, listed for the CSR block and the time base as drivers)
- the buffer request of egress through the bank-conflict check of the uplink capture buffer to its
  grant and back into egress (577.5 ps, listed for both directions)
- the core reset through ``o_ready`` of the decompressor into ingress (768.6 ps)
- the core reset through egress into the shaper of the transmit scheduler (732.7 ps)
- the core reset through the uplink capture to ``o_rrx_tready`` (948.9 ps)

Hold is tightest where a flop of one unit writes a register file of another. The beamformer output
register reaches the play-out FIFO with 9.8 ps to spare over the macro's 50 ps hold time, and the time
base reaches the ingress side FIFO with 23.6 ps. These are the two hold failures of the unit runs,
which go away with their real drivers. No input port of the top level misses hold, the closest being
at 22.1 ps. Over the whole linked design the worst setup slack is 149.4 ps, the crossing above, and
the worst hold slack is 9.4 ps, the figure of the transmit scheduler's own run.

Hold is checked with ideal clocks and no clock uncertainty, before clock-tree synthesis and hold
repair. Margins of 10 to 25 ps can be smaller than the clock skew of the placed design, so the
layout's hold repair must still be expected to buffer these paths.

Limits
------

- The timing is taken before placement, with no wire load, ideal clocks and no clock uncertainty. It
  bounds the logic depth only, and the layout run (``make pnr``) gives the signed-off figures.
- In the unit runs, unit ports carry the 20 % budget of the SDC. The paths between units are timed
  only by ``make sta-top``, on the same netlists, because the whole design does not synthesize in one
  run.
- Hold is checked before clock-tree synthesis and hold repair.
- The fakeram macros are timing and layout views only. A gate-level simulation with them needs
  simulation models of our own, because the flow's models return X while a macro is not read and
  merge written data into the old word.
