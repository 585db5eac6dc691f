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

The table gives the last complete ``make synth`` run of each unit on the current RTL. Six units had
not finished that run: ``gfh_dl_beamformer``, ``gfh_ul_combiner``, ``gfh_playout``, ``gfh_ul_capture``,
``gfh_tx_sched`` and ``gfh_egress``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Setup WC core
     - Setup WC MAC
     - Hold BC core
   * - ``gfh_time_base``
     - 6,230
     - 0
     - +707.7
     - 
     - +33.2
   * - ``gfh_csr``
     - 52,738
     - 0
     - +568.8
     - 
     - +35.7
   * - ``gfh_ingress``
     - 24,432
     - 6
     - +530.7
     - +1,548.4
     - −6.6 (62 endpoints)
   * - ``gfh_bfp_decomp``
     - 12,621
     - 0
     - +735.3
     - 
     - +40.4
   * - ``gfh_sect_table`` (UL)
     - 122,762
     - 272
     - +490.6
     - 
     - +10.4
   * - ``gfh_dl_jb``
     - 150,102
     - 160
     - +405.7
     - 
     - +22.1
   * - ``gfh_weight_store``
     - 54,280
     - 16
     - +588.2
     - 
     - +24.5

Cells are the mapped Yosys count, macros included, before buffering. A slack is the worst over the
unit, in picoseconds, and the failing count is the number of endpoints with negative slack.

An earlier ``make synth`` run, before the beamformer and combiner registered their operands, failed
setup in both: −220.7 ps over 176 endpoints in ``gfh_dl_beamformer`` and −247.9 ps over 169 in
``gfh_ul_combiner``. The worst path ran from the sample input through the fan-out to four cells into
the first partial-product register. Both units now register the operands before the multipliers, one
more cycle of latency, and that change has not been timed yet. The same earlier run gave +468.1 ps
setup for ``gfh_playout`` (hold −6.6 ps at 274 endpoints) and +214.7 ps for ``gfh_tx_sched``. The
small negative hold slacks are taken before clock-tree synthesis and hold repair.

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
