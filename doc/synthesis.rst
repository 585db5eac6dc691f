Synthesis and timing
====================

We synthesize the full-size design for the ASAP7 PDK with the OpenROAD flow scripts and time the
netlist with OpenSTA, setup at the slow corner (WC) and hold at the fast corner (BC). ``make synth``
runs it outside CI. It needs ``FLOW_HOME`` to point to the flow directory, takes about an hour on two
cores, and writes one folder per unit under ``build/synth/`` with the combined figures in
``build/synth/summary.txt``.

Flow
----

A whole-design run of ``gfh_top`` was stopped after 25 minutes on one core, still in the ABC mapping
step, so every unit top of ``rtl/gfh.f`` is synthesized and timed on its own. All units share one flow
configuration (``syn/config.mk``) and one constraint file (``syn/constraint.sdc``). ``syn/synth.mk``
runs the steps below for each unit, two units at a time.

- The flow's ``synth`` step reads every file of ``rtl/gfh.f`` through the slang front end with
  ``SYNTHESIS`` and ``GFH_ASAP7_MACROS`` defined, flattens the unit and maps it to the RVT cells of the
  slow-corner Liberty. ``SYNTH_ARGS = -noabc`` leaves the mapping to the flow's own ABC step, which
  aims at the 1,628 ps period.
- ``syn/sta.tcl`` loads the netlist into OpenROAD with both corners and buffers the high-fanout nets
  with ``repair_design -pre_placement``. Yosys leaves wide address and enable nets unbuffered, and
  without buffer trees their delay says nothing about the design.
- OpenSTA then reports setup at WC and hold at BC for each clock, with the three worst paths of each
  in ``synth_paths.txt`` beside the unit's ``synth_timing.txt``.

The timing has no wire parasitics and ideal clocks, so it measures the logic depth that the RTL sets.
The section table is run with ``UL = 1``, the larger of its two instances because it adds the section
lists. The two weight stores are identical, so one run covers both.

RAM macros
----------

With ``GFH_ASAP7_MACROS`` defined, ``gfh_ram_sp`` and ``gfh_ram_1r1w`` put every array above 4,096 bits
into ASAP7 fakeram macros and keep smaller ones in flops. Simulation and lint do not define it and use
the behavioural model. The single-port wrapper tiles onto ``fakeram7_256x256``, ``fakeram_256x128``
and ``fakeram_256x64``, and the 1R1W wrapper onto the register files ``fakeregfile_128x64``,
``fakeregfile_64x64`` and ``fakeregfile_32x46``. A generate picks the shape that needs the least
macro area (LEF outline), and the one with fewer macros on a tie, and places rows by the upper address
bits and columns across the word. The macros' Liberty gives their timing (218 ps clock to output,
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
     - 1,628 ps (614.4 MHz)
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
   * - input drive and output load
     - ``BUFx2`` driver on data inputs, 2 fF on outputs
     - resets keep an ideal driver until the layout builds their trees
   * - asynchronous clock groups
     - core and MAC
     - the domains meet only in the gray-coded crossing FIFOs and the synchronizer wrappers
   * - false path from ``i_tod``
     - into the ``gfh_bus_capture`` register of the time base
     - the bus is captured only while it is stable around the PPS edge

No other exception is set, and the clocks are those of the specification. A failing path is fixed in
the RTL.

Results
-------

The figures below are from ``make synth`` on the current RTL, where a complete run of the 13 units
takes 58 minutes on two cores. Setup is at WC and hold at BC. A slack is the worst over the unit in
picoseconds, and the hold column gives the MAC clock in parentheses where a unit has one. Cells are
the mapped Yosys count, macros included, before the fan-out buffers.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Setup slack, core
     - Setup slack, MAC
     - Failing setup endpoints
     - Hold slack
     - Failing hold endpoints
   * - ``gfh_time_base``
     - 6,230
     - 0
     - 707.7
     -
     - 0
     - 33.2
     - 0
   * - ``gfh_csr``
     - 52,738
     - 0
     - 568.8
     -
     - 0
     - 35.7
     - 0
   * - ``gfh_ingress``
     - 24,432
     - 6
     - 530.7
     - 1,548.4
     - 0
     - −6.6 (MAC 23.7)
     - 62
   * - ``gfh_bfp_decomp``
     - 12,621
     - 0
     - 735.3
     -
     - 0
     - 40.4
     - 0
   * - ``gfh_sect_table`` (UL = 1)
     - 122,762
     - 272
     - 490.6
     -
     - 0
     - 10.4
     - 0
   * - ``gfh_dl_jb``
     - 150,102
     - 160
     - 405.7
     -
     - 0
     - 22.1
     - 0
   * - ``gfh_weight_store``
     - 54,280
     - 16
     - 588.2
     -
     - 0
     - 24.5
     - 0
   * - ``gfh_dl_beamformer``
     - 127,328
     - 0
     - −49.3
     -
     - 2
     - 23.7
     - 0
   * - ``gfh_ul_combiner``
     - 131,591
     - 0
     - −24.4
     -
     - 4
     - 23.7
     - 0
   * - ``gfh_playout``
     - 21,661
     - 6
     - 468.1
     -
     - 0
     - −6.6
     - 274
   * - ``gfh_ul_capture``
     - 106,673
     - 112
     - 474.6
     -
     - 0
     - 15.4
     - 0
   * - ``gfh_tx_sched``
     - 27,711
     - 16
     - 214.7
     -
     - 0
     - 9.4
     - 0
   * - ``gfh_egress``
     - 25,632
     - 4
     - 246.1
     - 1,701.3
     - 0
     - 22.1 (MAC 36.0)
     - 0

The units as run add up to 863,761 cells, and the second weight store and the downlink section table
come on top.

Setup fails in the beamformer and the combiner, by at most 50 ps over two and four endpoints. Every
path stays inside one ``gfh_cmac``, from an operand register to a partial product. The flop and its
buffers take 170 to 190 ps, and the 16 × 8 partial multiply as mapped takes the remaining 1.45 to
1.5 ns. Each partial multiplier already has its own copy of the sample, so the fan-out of the sample
register, which limited the earlier structure, is no longer the cause. The mapping of the partial
multiply varies from run to run: two runs of the earlier structure, with one sample register per
chain stage, gave −31.7 and −82.9 ps for the beamformer and −15.4 and −30.8 ps for the combiner.

.. list-table::
   :header-rows: 1

   * - Unit
     - Start point
     - End point
     - Slack (ps)
   * - ``gfh_dl_beamformer``
     - ``g_stage[3].g_lane[1].u_cmac.a_hi_r[35]``
     - ``g_stage[3].g_lane[1].u_cmac.partial_hi_r[2][23]``
     - −49.3
   * - ``gfh_dl_beamformer``
     - ``g_stage[0].g_lane[2].u_cmac.w_r[27]``
     - ``g_stage[0].g_lane[2].u_cmac.partial_hi_r[1][22]``
     - −13.8
   * - ``gfh_dl_beamformer``
     - ``g_stage[3].g_lane[1].u_cmac.a_hi_r[35]``
     - ``g_stage[3].g_lane[1].u_cmac.partial_hi_r[2][22]``
     - 2.6
   * - ``gfh_ul_combiner``
     - ``g_stage[1].g_layer[0].u_cmac.w_r[18]``
     - ``g_stage[1].g_layer[0].u_cmac.partial_lo_r[2][24]``
     - −24.4
   * - ``gfh_ul_combiner``
     - ``g_stage[2].g_layer[0].u_cmac.w_r[2]``
     - ``g_stage[2].g_layer[0].u_cmac.partial_lo_r[0][24]``
     - −23.3
   * - ``gfh_ul_combiner``
     - ``g_stage[3].g_layer[0].u_cmac.w_r[9]``
     - ``g_stage[3].g_layer[0].u_cmac.partial_hi_r[3][22]``
     - −2.3

Every other unit meets setup with at least 214 ps to spare. The hold failures are all input ports
that write a register file directly: ``i_tb`` into the ingress side FIFO, and ``i_bf_y`` and
``i_bf_user`` into the play-out FIFO. The port arrives at 43 ps against the macro's 50 ps hold. In the
design these ports are driven by flops, which take 44 ps at the fast corner, and the layout's hold
repair covers what is left.

Limits
------

- The timing is taken before placement, with no wire load, ideal clocks and no clock uncertainty. It
  bounds the logic depth only, and the layout run (``make pnr``) gives the signed-off figures.
- Unit ports carry the 20 % budget of the SDC, not the actual paths between units, because the whole
  design does not synthesize in one run.
- Hold is checked before clock-tree synthesis and hold repair.
- The fakeram macros are timing and layout views only. A gate-level simulation with them needs
  simulation models of our own, because the flow's models return X while a macro is not read and
  merge written data into the old word.
