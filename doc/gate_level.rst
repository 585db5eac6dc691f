Gate-level simulation
=====================

We simulate the ASAP7 netlists of ``make synth`` in two ways. Top-level tests of ``dv/tb`` run in
Verilator with some units as netlists, and the whole netlist is reset from X in Icarus with a check
that every control output of ``gfh_top`` is known afterwards. ``make gate`` runs both, outside CI, on
the netlists that ``make synth`` left in ``build/synth/`` (``syn/gate.mk``). It needs ``FLOW_HOME``
for the cell models and, for the X check, the glue netlist of ``gfh_top`` from ``make sta-top``, which
it synthesizes itself when it is missing.

Netlists and models
-------------------

Every unit instance has its own netlist, ``1_2_yosys.v`` of its run. The glue netlist of ``gfh_top``
keeps the units as black boxes with parameter lists, which are stripped as in ``sta-top``, and the
runs of the second parameterization are renamed (``gfh_sect_table_dl``, ``gfh_weight_store_ul``).

.. list-table::
   :header-rows: 1

   * - Part
     - Verilator
     - Icarus
   * - combinational cells
     - ``*RVT*.v`` of the PDK without the sequential file
     - ``*RVT*.v`` of the PDK
   * - flops (``DFFHQx4_ASAP7_75t_R``, the only sequential cell used)
     - ``dv/gate/asap7_dff.v``, because Verilator takes no UDP tables and the flow's ``dff.v`` has
       only the ``DFFHQN`` cells
     - the PDK cell with its UDP, starting at X
   * - fakeram and fakeregfile macros
     - ``dv/gate/asap7_fakeram.v``
     - ``dv/gate/asap7_fakeram.v``, every word starting at X

The macro models follow the pin names of the Liberty and LEF views. The one-port fakeram returns the
read word in the cycle after a read (``ce_in`` high, ``we_in`` low) and drives X in every other cycle,
so a wrapper that used the output outside that cycle would fail. The fakeregfile writes through
``wmask_in`` and returns the old word when one address is read and written in the same cycle. A write
with an unknown enable writes X. Verilator turns the X of the models into random values.

Netlists of the runs
--------------------

The latest runs are on the netlists of ``make synth`` at the 1,627.604 ps core period (synthesis
note, "Results"). Thirteen unit netlists are from commit b40d560, and those of the ingress and egress
from commit c9394fa. The glue netlist of ``gfh_top`` is from commit b40d560, and ``gfh_top`` is the
same on both commits. The units that ran as RTL are those of commit 7c9d6f2, where the RTL of the
other thirteen units is the same as on b40d560 and the crossing FIFO of the ingress and egress is the
one before commit c9394fa.

Each build ran with ``JOBS=2``, one at a time, beside layout runs, ``make sta-top`` and test
builds. A build was started only when its own need plus 3 GB was free, and free memory stayed above
1.5 GB during every build (1.9 GB at the lowest, in the default build). The section table build was
stopped once to leave the memory to the jitter buffer build, and restarted with its finished blocks
kept.

.. list-table::
   :header-rows: 1

   * - Run
     - Netlists
     - Commit of the netlists
     - Result
   * - ``dl_basic`` and ``ul_basic``
     - the nine default units
     - b40d560, ingress and egress c9394fa
     - both pass
   * - ``dl_basic`` and ``ul_basic``
     - ``gfh_dl_jb``
     - b40d560
     - both pass
   * - ``dl_basic`` and ``ul_basic``
     - ``gfh_weight_store``, ``gfh_weight_store_ul``
     - b40d560
     - both pass
   * - ``dl_basic`` and ``ul_basic``
     - ``gfh_csr``
     - b40d560
     - both pass
   * - ``dl_basic`` and ``ul_basic``
     - ``gfh_tx_sched``, ``gfh_ul_capture``
     - b40d560
     - both pass
   * - ``dl_basic`` and ``ul_basic``
     - ``gfh_sect_table``, ``gfh_sect_table_dl``
     - b40d560
     - both pass
   * - X check
     - glue and all 15 unit runs
     - b40d560, ingress and egress c9394fa
     - passes

Top-level tests
---------------

``make gate`` builds the RTL top with the units of ``GATE_UNITS`` as netlists and the others as RTL.
By default these are nine units, 402,297 cells or 39 % of the 1,021,870 cells of the synthesis
table:

- ``gfh_time_base`` (6,231 cells)
- ``gfh_csr`` (54,100 cells)
- ``gfh_ingress`` (24,413 cells)
- ``gfh_bfp_decomp`` (12,833 cells)
- ``gfh_dl_beamformer`` (112,532 cells)
- ``gfh_ul_combiner`` (114,977 cells)
- ``gfh_playout`` (22,302 cells)
- ``gfh_egress`` (25,446 cells)
- ``gfh_tx_sched`` (29,463 cells)

They carry the downlink from the MAC through the decompressor, and from the play-out scheduler through
the beamformer to the radio, and the uplink from the radio through the combiner and from the transmit
scheduler to the MAC. Any other unit can be added to ``GATE_UNITS``, or given in its place. The
section table and the weight store are each instantiated twice with different parameters, which a
netlist does not take, so the two runs of each go into ``GATE_UNITS`` together. The build then uses a
copy of ``gfh_top.sv`` whose two instances have no parameter list and whose second instance takes the
renamed netlist (``gfh_sect_table_dl`` or ``gfh_weight_store_ul``), as the glue netlist does. The
testbench is unchanged except that the coverage module, which looks into the RTL hierarchy, is left
out. Runs start from random state as in ``make test``.
``make gate`` runs ``dl_basic`` and ``ul_basic`` (``GATE_TESTS``), so that both directions pass
through netlists, and both compare every output with the C model.

Every netlist is verilated on its own as a hierarchical block (``--hierarchical``, with a
``hier_block`` line for each netlist in a generated ``.vlt`` file). A flat build of seven netlists
took 52 minutes, 38 of them in Verilator's conversion to C++, and a flat build of the whole netlist
was stopped after more than 10 minutes in the module inlining step with 9.9 GB. As blocks, the
beamformer and combiner each verilate in 6 to 8 minutes with 2.8 to 3.4 GB, and each block is
compiled on its own. Verilator 5.052 gives a block's wrapper and its makefile as two targets of one
make rule, so a parallel make verilated the beamformer twice and compiled it while the second run
rewrote it, and the compiler stopped with a bus error. ``syn/gate.mk`` therefore lets the first
Verilator call only write the makefiles, rewrites the rule with grouped targets and then runs make
itself. ``JOBS`` sets how many blocks are verilated and compiled at once, and each Verilator run
takes about 3 GB.

Each build ran through the ``gate-test`` target of ``syn/gate.mk`` in ``build/gate``, for example
``make -f syn/gate.mk JOBS=2 GATE_UNITS=gfh_csr gate-test``, and the default build without
``GATE_UNITS``. Both tests ran on the seeds of ``dv/tb/tests.list`` (11 and 31) and simulated
189 us and 257 us. Every unit netlist of the synthesis ran in one of the six builds.

.. list-table::
   :header-rows: 1

   * - Netlists
     - Commit of the netlists
     - ``dl_basic``
     - ``ul_basic``
     - Build time
     - Peak memory of the build
   * - the nine default units
     - b40d560, ingress and egress c9394fa
     - passes (46.7 s)
     - passes (73.2 s)
     - 12 min 55 s
     - 3.5 GB
   * - ``gfh_dl_jb``
     - b40d560
     - passes (16.7 s)
     - passes (24.7 s)
     - 18 min 23 s
     - 7.5 GB
   * - ``gfh_weight_store``, ``gfh_weight_store_ul``
     - b40d560
     - passes (14.8 s)
     - passes (22.9 s)
     - 3 min 35 s
     - 1.3 GB
   * - ``gfh_csr``
     - b40d560
     - passes (9.3 s)
     - passes (11.6 s)
     - 2 min 15 s
     - 1.0 GB
   * - ``gfh_tx_sched``, ``gfh_ul_capture``
     - b40d560
     - passes (17.9 s)
     - passes (25.6 s)
     - 4 min 46 s
     - 2.2 GB
   * - ``gfh_sect_table``, ``gfh_sect_table_dl``
     - b40d560
     - passes (25.3 s)
     - passes (35.2 s)
     - about 6 min in two attempts
     - at least 2.8 GB

Test times are processor time. Build times are wall time of the block builds on two jobs, on a
machine shared with layout runs and other builds, and peak memory is that of the largest single
process of the block builds. The first Verilator call, which reads the design and writes the
makefiles, comes on top of these figures, and for the default build it took 2 min 52 s and 3.9 GB.
The section table build was stopped after its first 6 minutes and finished in a second attempt, so
its time is the sum of both. Its peak is a lower bound, read from the process list for the section
table block before the stop. In ``ul_basic`` the transmit scheduler and egress sent 6 frames to the
MAC model. The jitter buffer build needed 7.5 GB in one process, far more than the other blocks, so
it should not run beside another large build. Both tests write random weights and commit them before
the first slot, so the weight store netlists took APB writes, a commit and the reads of the
beamformer and combiner. No fault was found in any of these builds.

Whole netlist in Verilator
--------------------------

We tried the whole netlist once in the same hierarchical build, on the netlists of commit 55fd50c:
the glue netlist of ``gfh_top`` with all 15 unit netlists as blocks under the top-level testbench
(``GATE_WHOLE=1``). It did not get past its first step. Verilator passes every source file to
every block's run, so each run reads the whole netlist of 1,007,783 cells and the cell models before
it drops the modules that it does not need. The first call, which only reads the design and writes
the makefiles, grew to 8.7 GB within 2 minutes and was stopped when free memory fell under 4 GB
beside the layout runs. For comparison, with the nine netlists of ``GATE_UNITS`` the same call took
77 s and 3.8 GB, and every block run needed 2.6 to 3.4 GB, the 6,231-cell time base included. Each
of the 16 runs of the whole design would therefore need about 9 GB or more, one after the other.

A flat build with module inlining off (``-fno-inline``) was not tried, because it reads and
elaborates the whole netlist in one process as well, which took 9.9 GB before the inlining step in
the earlier flat attempt. A build that gives each unit only its own netlist and the cell models, one
Verilator library per unit linked under the top, could avoid reading the whole design in every run,
and was not tried either.

Faults found
------------

Two RTL faults were found at gate level and are fixed. Both passed every RTL test.

- The byte ring of ``gfh_bfp_decomp`` rotated each input beat with
  ``i_data[8*(3'(k)-wr_ptr_r[2:0])+:8]``. The index of a part select is self-determined, so the
  subtraction was done in 32 bits, and for ``k`` below the write pointer the select was out of range.
  Verilator wraps it modulo the vector width, which is what the design intends. Icarus, slang and
  Yosys follow the standard and give X there, and the netlist wrote zero bytes into those lanes
  whenever the write pointer was not a multiple of 8, so ``dl_basic`` failed on the netlist. The RTL
  now casts the difference to 3 bits (``8*3'(3'(k)-wr_ptr_r[2:0])``). A search of ``rtl/`` found no
  other part select whose index subtracts a signal.
- The X check failed with both MAC TX outputs at X, because the reset handshake of the crossing FIFO
  (``gfh_async_fifo``) never left X. Its request, wait and pending flags are not reset, so that the
  handshake runs during the reset of one domain, and in reset they took their next state from their
  own value and from the other domain's flags. The FIFO now loads each side's flags with their
  in-reset state (flag up, no wait) once 16 cycles of that side's reset have passed, for as long as
  the reset lasts. Every reachable state has left the wait for an old echo by then, so nothing
  changes in operation, and the echo flops follow from the known flags within a few cycles.

X check
-------

``dv/gate/tb_gate_xcheck.v`` drives the full netlist, glue and all 15 unit runs, in Icarus 13. Flops
and macro words start at X. The core clock runs at 1,627.604 ps and the MAC clock at 2,560 ps, and
the bench keeps a time precision of 1 fs, so that the core half period of 813.802 ps is exact. Both
resets are held low together for 16 MAC cycles (26 core cycles), the power-up minimum of the
specification. Only the inputs that their protocols keep low are driven: ``i_mac_rx_tvalid``,
``i_rrx_tvalid``, ``i_psel``, ``i_penable`` and ``i_pps``. Every other input, the ``tready`` inputs included, stays X. After each
reset is released at an edge of its clock, the bench samples the control outputs at every falling
edge for 256 core cycles (162 MAC cycles) and fails on any X or Z.

.. list-table::
   :header-rows: 1

   * - Output
     - After reset
   * - ``o_rtx_tvalid``, ``o_rtx_tlast``
     - known
   * - ``o_rrx_tready``
     - known
   * - ``o_sym_strobe``
     - known
   * - ``o_pready``, ``o_pslverr``
     - known
   * - ``o_irq``
     - known
   * - ``o_mac_tx_tvalid``, ``o_mac_tx_tlast``
     - known

``make -f syn/gate.mk gate-xcheck`` passes on the netlists of the runs above, with the ingress and
egress of commit c9394fa and the other thirteen units and the glue of commit b40d560, and every
control output is known after reset. The Icarus build took 3 min 2 s with a peak of 11.0 GB, and the
run took 2 min 8 s with 3.8 GB, so about 11 GB must be free for the build. The check passed before
on the netlists of commit e09af04 at the former 1,628 ps period, and of commits 758dfac, f0e1d72 and
4dc6cfd.

Not run
-------

- The whole netlist in Verilator (above). Icarus runs the whole netlist at about two core cycles per
  second (``make gate``, ``gate-xcheck``), so a top-level test there would take many hours.
- No build had all 15 unit netlists under the testbench at once. Every unit netlist ran in one of
  six builds, with at most nine in one build.
- Only ``dl_basic`` and ``ul_basic`` ran at gate level, each on one seed.
- No timing was simulated. The netlists have no delays, and no SDF was annotated.
- The X check covers the start from power-up only, with both resets together.
