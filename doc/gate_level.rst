Gate-level simulation
=====================

We simulate the ASAP7 netlists of ``make synth`` in two ways. A top-level test of ``dv/tb`` runs in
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

Top-level test
--------------

The first plan was the whole netlist under the glue. Verilator did not get through it here. Its
front end grew to 9.9 GB and then spent more than 10 minutes in one loop of its module inlining step,
where it was stopped. The jitter buffer alone (155,162 cells) sat in the same loop for minutes, and
the CSR block alone (53,243 cells) took 100 s and 1.0 GB before any C++ was compiled.

So ``make gate`` builds the RTL top with the units of ``GATE_UNITS`` as netlists and the others as
RTL. By default these are the units that carry the downlink control path into the large storage and
datapath units:

- ``gfh_time_base`` (6,231 cells)
- ``gfh_csr`` (53,243 cells)
- ``gfh_ingress`` (24,433 cells)
- ``gfh_bfp_decomp`` (12,621 cells)
- ``gfh_playout`` (21,662 cells)

That is 118,190 cells, 11 % of the design. The section tables and weight stores must stay RTL,
because the top sets their parameters and a netlist takes none. The testbench is unchanged except
that the coverage module, which looks into the RTL hierarchy, is left out. Runs start from random
state as in ``make test``.

.. list-table::
   :header-rows: 1

   * - Test
     - Netlists
     - Result
     - Core cycles
     - Processor time
   * - ``dl_basic``, seed 11
     - the five units above, netlists of commit ab65dc8
     - fails, carrier 0 symbol 28000 beat 6 RE 0 differs from the model
     - 74,600 to the failure
     - 15.0 s
   * - ``ul_basic``, seed 31
     - the same build
     - passes
     - 157,900
     - 60.3 s
   * - ``dl_basic``, seed 11
     - the same, with ``gfh_ingress`` and ``gfh_bfp_decomp`` synthesized again after the fix below
     - passes
     - 116,093
     - 59.3 s

The build of the five netlists took 10 min 25 s with a peak of 2.1 GB, against about 4 minutes for the
RTL build. The passing ``dl_basic`` ran at about 3,300 core cycles per processor second, a seventh of
the RTL rate. Wall times are from a shared machine with a load of about 18 on 8 cores.

The ``dl_basic`` failure is a mismatch between RTL simulation and synthesis in ``gfh_bfp_decomp``.
The byte ring rotates each input beat with ``i_data[8*(3'(k)-wr_ptr_r[2:0])+:8]``. The index of a part
select is self-determined, so the subtraction is done in 32 bits, and for ``k`` below the write pointer
the select is out of range. Verilator wraps it modulo the vector width, which is what the design
intends. Icarus, slang and Yosys follow the standard and give X there, and the netlist writes zero
bytes into those lanes whenever the write pointer is not a multiple of 8. A trace of the decompressor
ports in the RTL and gate-level runs shows the same input bytes and differs from the first output
word on. The RTL now casts the difference to 3 bits (``8*3'(3'(k)-wr_ptr_r[2:0])``), and with the decompressor
and ingress synthesized again ``dl_basic`` passes on the netlists. A search of ``rtl/`` found no other part select whose index subtracts a signal.

X check
-------

``dv/gate/tb_gate_xcheck.v`` drives the full netlist, glue and all 15 unit runs, in Icarus 13. Flops
and macro words start at X. Both resets are held low together for 16 MAC cycles (26 core cycles),
the power-up minimum of the specification, with both clocks running at their rates. Only the inputs
that their protocols keep low are driven: ``i_mac_rx_tvalid``, ``i_rrx_tvalid``, ``i_psel``,
``i_penable`` and ``i_pps``. Every other input, the ``tready`` inputs included, stays X. After each
reset is released at an edge of its clock, the bench samples the control outputs at every falling
edge for 256 core cycles (163 MAC cycles) and fails on any X or Z.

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

The first run failed. The two MAC TX outputs stayed X because the reset handshake of the egress
crossing FIFO (``gfh_async_fifo``) never left X. Its request, wait and pending flags were not reset,
so that the handshake runs during the reset of one domain, and in reset they take their next state
from their own value and from the other domain's flags. The FIFO now loads each side's flags with
their in-reset state (flag up, no wait) after 16 cycles of that side's reset. Every reachable state
has left the wait for an old echo by then, so nothing changes in operation, and the echo flops follow
from the known flags within a few cycles. With ``gfh_ingress``, ``gfh_bfp_decomp`` and ``gfh_egress``
synthesized again, every control output is known after reset and the check passes.

The Icarus build took 5 min 29 s with a peak of 11.1 GB, and the passing run took 4 min 19 s with
3.8 GB, on a shared machine with a load of about 18 on 8 cores.

The netlists of ``gfh_ingress``, ``gfh_bfp_decomp`` and ``gfh_egress`` in the passing runs come from
the RTL of commit 807789f. The other units are the netlists of commit ab65dc8. Their RTL has changed
since then only for the reduced layout sizes (widths and bounds derived from the package) and in
assertions. Those netlists were not synthesized again, and their equivalence with the present RTL
was not checked.

Not run
-------

- The whole netlist in Verilator, for the reasons above. Icarus runs it at about one core cycle per
  second (282 core cycles in 4 min 51 s from X), so a top-level test there would take more than a day. No test ran with the section tables, jitter
  buffer, weight stores, beamformer, combiner, uplink capture, transmit scheduler or egress as
  netlists.
- Only ``dl_basic`` and ``ul_basic`` ran at gate level, each on one seed.
- No timing was simulated. The netlists have no delays, and no SDF was annotated.
- The X check covers the start from power-up only, with both resets together.
