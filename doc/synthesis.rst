Synthesis and timing
====================

We synthesize the full-size design for the ASAP7 PDK with the OpenROAD flow scripts and time the
netlist with OpenSTA, setup at the slow corner (WC) and hold at the fast corner (BC). ``make synth``
runs it outside CI. It needs ``FLOW_HOME`` to point to the flow directory, takes one to two hours on
two cores, and writes one folder per unit under ``build/synth/`` with the combined figures in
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
  aims at the 1,628 ps period.
- ``syn/sta.tcl`` loads the netlist into OpenROAD with both corners and buffers the high-fanout nets
  with ``repair_design -pre_placement``. Yosys leaves wide address and enable nets unbuffered, and
  without buffer trees their delay says nothing about the design.
- OpenSTA then reports setup at WC and hold at BC for each clock, with the three worst paths of each
  in ``synth_paths.txt`` beside the unit's ``synth_timing.txt``.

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

The figures below are from ``make synth`` on the RTL of commit ef64cf3. Every unit except the two
section tables was synthesized on commit 55fd50c, whose RTL of these units differs from that of
commit ef64cf3 only in the RAM wrappers, where the macro-shape function moved into ``gfh_ram_pkg``.
The ingress netlist, synthesized again on commit ef64cf3, is the same as that of commit 55fd50c apart
from the source-line attributes. The run of all 15 units on commit 55fd50c took 1 h 53 min on two
jobs beside two layout runs, with at most 2.2 GB in one process, and gave every figure of the earlier
runs again. The two section tables are from commit ee7bd66, after the layer test and the hold of the
queue pops at a carrier change, and the worst path of both runs from ``i_cons_slot`` through
``car_cfg_for_slot`` into the stream size registers, not through a pop decision. A second run of
both tables on commit ef64cf3 took 17 min 31 s and gave the same figures. Setup is at WC and hold at
BC. A slack is the worst over the unit in picoseconds, and the hold column gives the MAC clock in
parentheses where a unit has one. Cells are the mapped Yosys count, macros included, before the
fan-out buffers.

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
     - 6,231
     - 0
     - 707.7
     -
     - 0
     - 33.2
     - 0
   * - ``gfh_csr``
     - 53,243
     - 0
     - 659.0
     -
     - 0
     - 35.7
     - 0
   * - ``gfh_ingress``
     - 24,515
     - 6
     - 625.6
     - 1,671.6
     - 0
     - −6.6 (MAC 23.7)
     - 62
   * - ``gfh_bfp_decomp``
     - 12,833
     - 0
     - 739.6
     -
     - 0
     - 31.1
     - 0
   * - ``gfh_sect_table``
     - 123,587
     - 272
     - 364.3
     -
     - 0
     - 10.4
     - 0
   * - ``gfh_sect_table_dl``
     - 108,507
     - 160
     - 301.7
     -
     - 0
     - 10.4
     - 0
   * - ``gfh_dl_jb``
     - 151,094
     - 160
     - 451.2
     -
     - 0
     - 22.1
     - 0
   * - ``gfh_weight_store``
     - 56,395
     - 16
     - 475.1
     -
     - 0
     - 24.5
     - 0
   * - ``gfh_weight_store_ul``
     - 58,825
     - 16
     - 495.7
     -
     - 0
     - 24.5
     - 0
   * - ``gfh_dl_beamformer``
     - 114,431
     - 0
     - 510.0
     -
     - 0
     - 23.7
     - 0
   * - ``gfh_ul_combiner``
     - 116,214
     - 0
     - 552.0
     -
     - 0
     - 23.7
     - 0
   * - ``gfh_playout``
     - 21,662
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
     - 28,499
     - 16
     - 290.2
     -
     - 0
     - 9.4
     - 0
   * - ``gfh_egress``
     - 25,783
     - 4
     - 217.4
     - 1,596.6
     - 0
     - 22.1 (MAC 36.7)
     - 0

The 15 runs add up to 1,008,492 cells, one run for every unit instance of the top level.

Since commit 2aa9eb2, ``gfh_cmac`` builds its multiplies from radix-4 Booth partial products and a
carry-save tree, and both units meet setup. On commit ab65dc8, where each multiply was split into two
16 × 8 partial multiplies, they failed by 49.3 ps and 24.4 ps, inside the partial multiply of one
cell, with 127,328 and 131,591 cells. The worst paths of the cell are now the stage-2 add of sum and
carry into ``prod_r``. Stage 1, from the operand registers through the partial products and the
compressor tree to ``partial_sum_r`` and ``partial_carry_r``, has 725.9 ps to spare in the
beamformer and 724.2 ps in the combiner.

.. list-table::
   :header-rows: 1

   * - Unit
     - Start point
     - End point
     - Slack (ps)
   * - ``gfh_dl_beamformer``
     - ``g_stage[0].g_lane[0].u_cmac.partial_carry_r[1][1]``
     - ``g_stage[0].g_lane[0].u_cmac.prod_r[1][31]``
     - 510.0
   * - ``gfh_dl_beamformer``
     - ``g_stage[1].g_lane[3].u_cmac.a_r[1]``
     - ``g_stage[1].g_lane[0].u_cmac.partial_sum_r[2][4]``
     - 725.9
   * - ``gfh_ul_combiner``
     - ``g_stage[3].g_layer[3].u_cmac.partial_sum_r[1][5]``
     - ``g_stage[3].g_layer[3].u_cmac.prod_r[1][31]``
     - 552.0
   * - ``gfh_ul_combiner``
     - ``g_stage[3].g_layer[3].u_cmac.a_r[1]``
     - ``g_stage[3].g_layer[0].u_cmac.partial_sum_r[2][4]``
     - 724.2

Every other unit meets setup with at least 217 ps to spare. The hold failures are all input ports
that write a register file directly: ``i_tb`` into the ingress side FIFO, and ``i_bf_y`` and
``i_bf_user`` into the play-out FIFO. The port arrives at 43 ps against the macro's 50 ps hold. In the
design these ports are driven by flops, and with their real drivers both paths meet hold (next
section).

Paths between units
-------------------

The unit runs give every unit port 20 % of the period on each side, which adds up only where a flop
drives the port. ``make sta-top`` times the paths between units once at full size, on the unit
netlists of ``make synth``, and runs outside CI.

- The flow synthesizes ``gfh_top`` with every unit as a black box (``SYNTH_BLACKBOXES``). What is left
  is the glue of the top level, 3,482 cells: the OR trees that merge the counter and interrupt events,
  and the split of the C-plane record valid by direction.
- ``syn/sta_top.tcl`` links the glue and the 15 unit netlists (``1_2_yosys.v`` of each run) under
  ``gfh_top`` in OpenROAD, flat, 1,041,366 cells in all. Every instance takes the run with its own
  parameters, so ``u_dl_sect_table`` and ``u_ul_weights`` take the ``gfh_sect_table_dl`` and
  ``gfh_weight_store_ul`` netlists, renamed. The Verilog reader takes no parameter lists, so
  ``syn/synth.mk`` strips them from the glue netlist.
- ``syn/constraint.sdc`` is read at the top ports, so both clocks and all port delays are those of the
  block. ``repair_design -pre_placement`` then buffers the whole design as in the unit runs, which adds
  158,095 buffers.
- Every top-level net is traced from the unit pins that it reaches, back through the glue cells, to
  the unit pins or input ports that drive it. For every pair of driving and receiving unit, OpenSTA
  reports the paths through the driving pins and then the receiving pins, setup at WC and hold at BC.
  A path that passes a unit without a register counts for both of its crossings.

The figures of every pair go to ``top_timing.txt`` and the worst setup and hold path of every pair to
``top_paths.txt``, in ``build/synth/gfh_top_glue/reports/asap7/gfh_top_glue/base/``. The run below is
on the unit netlists of commit ab65dc8, before the fixes of the ingress, decompressor, egress and
jitter buffer and the new multiplier of the beamformer and combiner, and it was not repeated on the
netlists of the table above. It took 27 minutes on one core. Its
memory peak was not recorded, and a run of the same script on an earlier commit peaked at 6.6 GB.

Every crossing meets setup at WC and hold at BC, and no endpoint fails. Slacks are in picoseconds, and
the last two rows take the ports of the top level together.

===================  ===================  =============  ============  =======================
Driving unit         Receiving unit       Setup WC (ps)  Hold BC (ps)  Failing (setup, hold)
===================  ===================  =============  ============  =======================
``u_bfp_decomp``     ``u_dl_jb``          1,257.7        62.5          0, 0
``u_bfp_decomp``     ``u_ingress``        792.1          73.5          0, 0
``u_csr``            ``u_dl_jb``          874.6          93.9          0, 0
``u_csr``            ``u_dl_sect_table``  538.4          100.9         0, 0
``u_csr``            ``u_dl_weights``     1,076.2        63.0          0, 0
``u_csr``            ``u_egress``         967.8          51.4          0, 0
``u_csr``            ``u_ingress``        725.0          83.9          0, 0
``u_csr``            ``u_playout``        663.4          67.0          0, 0
``u_csr``            ``u_tx_sched``       500.0          37.8          0, 0
``u_csr``            ``u_ul_capture``     666.2          83.0          0, 0
``u_csr``            ``u_ul_sect_table``  691.7          99.2          0, 0
``u_csr``            ``u_ul_weights``     1,005.8        63.0          0, 0
``u_dl_beamformer``  ``u_playout``        1,210.9        9.8           0, 0
``u_dl_jb``          ``u_bfp_decomp``     572.6          117.6         0, 0
``u_dl_jb``          ``u_csr``            1,391.0        79.3          0, 0
``u_dl_jb``          ``u_playout``        990.9          60.2          0, 0
``u_dl_sect_table``  ``u_csr``            1,387.6        71.2          0, 0
``u_dl_sect_table``  ``u_playout``        1,433.9        47.6          0, 0
``u_dl_weights``     ``u_csr``            1,129.1        72.3          0, 0
``u_dl_weights``     ``u_playout``        1,425.6        75.9          0, 0
``u_egress``         ``u_csr``            1,207.7        78.9          0, 0
``u_egress``         ``u_tx_sched``       701.1          48.9          0, 0
``u_egress``         ``u_ul_capture``     613.9          42.2          0, 0
``u_ingress``        ``u_bfp_decomp``     971.9          66.3          0, 0
``u_ingress``        ``u_csr``            1,383.3        69.0          0, 0
``u_ingress``        ``u_dl_sect_table``  1,290.0        62.0          0, 0
``u_ingress``        ``u_ul_sect_table``  1,307.6        62.0          0, 0
``u_playout``        ``u_csr``            1,119.0        78.8          0, 0
``u_playout``        ``u_dl_beamformer``  1,473.4        36.7          0, 0
``u_playout``        ``u_dl_jb``          643.7          51.7          0, 0
``u_playout``        ``u_dl_sect_table``  772.8          37.2          0, 0
``u_playout``        ``u_dl_weights``     636.2          52.6          0, 0
``u_time_base``      ``u_csr``            797.8          80.8          0, 0
``u_time_base``      ``u_dl_jb``          1,361.0        93.4          0, 0
``u_time_base``      ``u_dl_sect_table``  1,416.5        80.5          0, 0
``u_time_base``      ``u_egress``         623.5          69.1          0, 0
``u_time_base``      ``u_ingress``        1,363.7        24.5          0, 0
``u_time_base``      ``u_playout``        789.5          69.1          0, 0
``u_time_base``      ``u_tx_sched``       1,063.2        64.6          0, 0
``u_time_base``      ``u_ul_capture``     752.6          62.9          0, 0
``u_time_base``      ``u_ul_sect_table``  1,416.5        80.5          0, 0
``u_tx_sched``       ``u_csr``            1,090.3        93.1          0, 0
``u_tx_sched``       ``u_egress``         471.0          62.5          0, 0
``u_tx_sched``       ``u_ul_sect_table``  1,190.5        37.2          0, 0
``u_ul_capture``     ``u_csr``            1,373.7        91.3          0, 0
``u_ul_capture``     ``u_egress``         613.9          97.7          0, 0
``u_ul_capture``     ``u_tx_sched``       835.8          65.0          0, 0
``u_ul_capture``     ``u_ul_combiner``    1,264.6        36.7          0, 0
``u_ul_capture``     ``u_ul_sect_table``  816.5          37.2          0, 0
``u_ul_capture``     ``u_ul_weights``     700.7          37.6          0, 0
``u_ul_combiner``    ``u_ul_capture``     1,279.4        36.7          0, 0
``u_ul_sect_table``  ``u_csr``            1,388.7        70.7          0, 0
``u_ul_sect_table``  ``u_tx_sched``       133.9          81.7          0, 0
``u_ul_sect_table``  ``u_ul_capture``     1,450.0        60.9          0, 0
``u_ul_weights``     ``u_csr``            1,101.5        84.2          0, 0
``u_ul_weights``     ``u_ul_capture``     1,427.4        77.8          0, 0
input ports          every unit           375.7          22.1          0, 0
every unit           output ports         947.5          42.2          0, 0
===================  ===================  =============  ============  =======================

Setup is tightest from the uplink section table into the transmit scheduler, at 133.9 ps. The path
starts at the row-select register of the section-list RAM wrapper and runs through its buffer tree
and the macro read multiplexer to ``o_list_sect``, 674 ps. In ``gfh_tx_copy`` the PRB count of the
section is then compared with nine multiples of the PRBs per packet and the results are summed into
the packet count, 811 ps. The next closest crossings are the grant of the transmit scheduler into
egress (471.0 ps) and the shaper settings of the CSR block into the transmit scheduler (500.0 ps).

Four crossings have a combinational path through a unit:

- the buffer request of egress through the bank-conflict check of the uplink capture buffer to its
  grant and back into egress (613.9 ps, listed for both directions)
- the core reset through ``o_ready`` of the decompressor into ingress (792.1 ps)
- the core reset through egress into the shaper of the transmit scheduler (701.1 ps)
- the core reset through the uplink capture to ``o_rrx_tready`` (948.9 ps)

Hold is tightest where a flop of one unit writes a register file of another. The beamformer output
register reaches the play-out FIFO with 9.8 ps to spare over the macro's 50 ps hold time, and the time
base reaches the ingress side FIFO with 24.5 ps. These are the two hold failures of the unit runs,
which go away with their real drivers. No input port of the top level misses hold in this run, the
closest being ``i_rst_n`` at 22.1 ps. Over the whole linked design the worst setup slack is −49.3 ps,
inside the beamformer as in its unit run on that commit, and the worst hold slack is 9.4 ps, the
figure of the transmit scheduler's own run.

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
