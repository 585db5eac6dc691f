Beamforming units
=================

The downlink beamformer and the uplink combiner are both systolic chains of one complex
multiply-accumulate cell, ``gfh_cmac``. The cell computes R = Ar·Wr − Ai·Wi + Cr and
I = Ar·Wi + Ai·Wr + Ci, the inner-product step of the word-serial systolic FFT in "Report on the NASA
FFT Project" (Boriakoff and Chen, section 3.3). Only its dataflow is kept. Samples and weights are
16-bit two's complement (Q1.15), products are exact, and the partial sum C is carried at 36 bits
(``ACC_W``) from cell to cell. Both chains round once, at the end.

Each unit is built from four identical chain modules, ``gfh_bf_chain`` in the beamformer and
``gfh_comb_chain`` in the combiner. A chain holds its four cells, the sample and weight skew that
they need, and everything up to its registered output. It registers every input in its first stage.
The unit around the chains keeps only the valid, first-beat and sideband pipelines and the wiring,
so no flop of the unit sits between a port and a chain. Layout takes each chain as a part and the
rest of the unit as a small glue run ("Layout").

Each direction also has a ``gfh_weight_store`` holding the beam weights with an active and a shadow
copy of every row.

Multiply-accumulate cell
------------------------

The cell has five register stages and no valid or reset. At the 1.628 ns period a stage holds about
one 32-bit add, not a whole 16 × 16 multiply, so each multiply takes two stages. Stage 1 reduces the
partial products to a sum and a carry row, and stage 2 adds the two.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
     - Width
   * - 0
     - operand registers, the sample and the weight
     - 2 × 32 bits
   * - 1
     - Booth partial products of each of the four products, reduced to a sum and a carry row
     - 4 × 2 × 32 bits
   * - 2
     - each product finished by one add, sum + carry
     - 32 bits
   * - 3
     - Ar·Wr − Ai·Wi and Ar·Wi + Ai·Wr
     - 33 bits
   * - 4
     - add the incoming partial sum C
     - 36 bits

Stages 2 to 4 each hold one add of 32 to 36 bits. C is added in the last stage and must arrive
``CMAC_LAT`` − 1 = 4 cycles after the operands. A chain of cells then needs a skew of one cycle per stage
between neighbours, which both units build in front of the chain.

The weight is recoded into eight radix-4 Booth digits from −2 to 2, so each product has eight partial
products of 17 bits, the sample times 0, 1 or 2. A row with a negative digit is inverted, and the one
that completes the negation is placed at the row's lowest bit in a ninth row. The rows are not sign
extended. Instead the sign bit of every row is inverted, and the ninth row carries a constant that
subtracts what the inversions add (0xAAAB0000 for 16-bit operands). A tree of 3:2 compressors takes
the nine rows to two in four levels. Sum and carry are kept at 32 bits and their add wraps, which is
exact because every product fits in 32 bits.

Stage 1 is written out as gates, with no ``*``, because the flow maps a multiply operator as an adder
array that took 1.45 to 1.5 ns on its own. Every chain keeps its own copy of the sample skew, so in a
run of the whole unit synthesis merges the equal sample registers of the four chains. The buffer tree
that it then needs still leaves stage 1 well within the period.

36 bits hold eight full-scale products (two beats of four lanes) plus the rounding bias, and no
partial sum can wrap. An elaboration check enforces this against ``ACC_W``.

Downlink beamformer
-------------------

``gfh_dl_beamformer`` has four stages, one per layer, with four cells each, one per antenna lane of the
radio beat. Stage l multiplies layer l's sample, broadcast to its four cells, by the layer's weights for
the four antennas of the beat, and adds the partial sums of stage l − 1. The caller presents all four
layers aligned in one cycle, and layer l is delayed l cycles inside the unit.

The cells of one antenna lane form a chain, ``gfh_bf_chain``, with the lane's weight skew, its own
copy of the sample skew and the output stage. Chain k takes ``i_w[l][k]`` of the four layers. It has
no valid or reset.

.. list-table::
   :header-rows: 1

   * - Port of ``gfh_bf_chain``
     - Meaning
   * - ``i_x[l]``
     - sample of layer l, as ``i_x`` of the unit
   * - ``i_w[l]``
     - weight of layer l for the chain's lane
   * - ``o_y``
     - output RE of the lane, registered, ``BF_LAT`` cycles after the inputs

Stage 0 starts from the rounding bias 2^14 in place of a zero partial sum. The output stage then only
takes bits [30:15] of the sum and saturates when bits [35:30] are not all equal:

  y[a] = sat16((Σ_l x_l × w_l[a] + 2^14) >> 15), for I and Q.

The unit never stalls and carries ``i_user`` alongside the data.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``i_x[l]``
     - sample of layer l for this beat, I in bits [15:0]
   * - ``i_w[l][k]``
     - weight of layer l for lane k of this beat
   * - ``i_user``
     - sideband, returned unchanged on ``o_user``
   * - ``o_y[k]``
     - output RE of lane k, ``BF_LAT`` = 9 cycles after ``i_valid``

The latency is the skew of the last layer (3), the cell with its operand registers (5) and the output
stage (1).

Uplink combiner
---------------

``gfh_ul_combiner`` arranges the same cells the other way: four stages over the four antennas of a beat,
each with one cell per layer. Stage k takes antenna lane k, broadcast to its four cells, with the
weights ``i_w[k][l]`` of that antenna for each layer.

The cells of one layer form a chain, ``gfh_comb_chain``, with the layer's weight skew, its own copy
of the sample skew, the beat-pair sum and the output stage. Chain l takes ``i_w[k][l]`` of the four
antenna lanes. The first-beat flag selects the bias and loads the held sum, so the chain takes
``i_valid`` and ``i_first`` beside its operands and pipes the flag itself, with a reset. The unit keeps
its own copy of the flag for ``o_valid``.

.. list-table::
   :header-rows: 1

   * - Port of ``gfh_comb_chain``
     - Meaning
   * - ``i_valid``, ``i_first``
     - as the ports of the unit
   * - ``i_x[k]``
     - sample of antenna lane k, as ``i_x`` of the unit
   * - ``i_w[k]``
     - weight of lane k for the chain's layer
   * - ``o_y``
     - output RE of the layer, registered, ``COMB_LAT`` cycles after the second beat

A subcarrier arrives as two beats, antennas 0 to 3 with ``i_first`` set and then antennas 4 to 7 on the
next valid beat, with any number of idle cycles between them. The chain output of the first beat is
held per layer and added to that of the second beat before the single rounding. Only the first beat
carries the bias 2^14, so the bias is added once per subcarrier.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Output
     - ``o_y[l]`` for the four layers, once per subcarrier
   * - ``o_user``
     - ``i_user`` of the second beat
   * - Latency
     - ``COMB_LAT`` = 10 cycles from the second beat: skew 3, cell 5, pair sum 1, rounding 1

Assertions check that first and second beats alternate.

Weight store
------------

One instance serves each direction. The logical RAM is 4,096 rows of 256 bits, addressed
{carrier, copy, beam}, in one ``gfh_ram_sp`` instance. Antenna a of a row is at bits [32a+31:32a], I in
the low half. Each of the 2,048 entries (carrier, beam) has three flops:

.. list-table::
   :header-rows: 1

   * - Bit
     - Meaning
   * - select
     - the copy that consumers read
   * - dirty
     - the other copy holds writes not yet committed
   * - committed
     - the selected copy has been committed at least once

Consumer reads (play-out or capture) choose the copy and sample the committed bit in the request
cycle, read the RAM in the next cycle and register the row, or zeros while the entry is not committed,
in the third. ``o_rd_row`` is valid ``WS_RD_LAT`` = 3 cycles after ``i_rd_req``, and a read can be
issued every cycle.

APB accesses run as a read-modify-write, because the macros have no write mask:

- A write to a clean entry reads the selected copy, or uses zeros if the entry was never committed,
  replaces the antenna word, writes the row to the other copy and sets dirty.
- A write to a dirty entry reads and writes the shadow copy.
- A read returns the word from the shadow copy of a dirty entry, else from the selected copy, else
  zeros.

The CSR holds ``i_apb_req`` and its fields until ``o_apb_ack`` and drops it in the next cycle.
Consumer reads own the RAM port in the cycle after their request, and the APB access uses only cycles
left free, so it never delays a consumer read.

Commit and boundary
~~~~~~~~~~~~~~~~~~~

``i_commit_req`` with slot t sets the pending flag (``o_commit_pending``). At each ``i_boundary`` with
slot s, a pending commit is applied when slot_sub(s, t) < 2,560. All dirty entries then flip select, set
committed and clear dirty in that one cycle, and ``o_late_evt`` pulses in the next cycle if s ≠ t. A
target passed by a late write or a time step therefore applies at the next boundary, late.

The specification places the DL boundary 4 cycles before play-out of symbol 0 starts, which is the
cycle in which "now" reaches air − playout unless play-out holds that start back, and the UL boundary
in the cycle in which the first beat of the first captured radio RX packet of symbol 0 is presented.
The consumers raise ``i_boundary`` later than that, because the start has to be detected first:

.. list-table::
   :header-rows: 1

   * - Store
     - Source of ``i_boundary``
     - ``BOUNDARY_LAT``
   * - DL
     - play-out, one cycle after its four-stage start compare
     - ``PLAYOUT_BOUNDARY_LAT`` = 5
   * - UL
     - capture, after the input register and the two decision stages
     - ``CAPTURE_BOUNDARY_LAT`` = 4

A commit request therefore counts as pending for the boundary check only ``BOUNDARY_LAT`` cycles after
it set the pending flag. A commit whose APB write completes in cycle C is applied at a boundary in
cycle B exactly when C < B, which is the rule of the specification. The pending flag itself rises in
the cycle after the request, so weight writes and a second commit are refused from then on.

Note the following about the boundary cycle:

- A consumer read requested in the ``i_boundary`` cycle still sees the old selection. Play-out issues
  its first weight read of a slot seven cycles after ``i_boundary``, and capture three cycles after it,
  so the first PRBs of symbol 0 read the new selection.
- The last weight read of the slot before is issued well before ``i_boundary`` in both directions,
  because a symbol's last PRB is fetched before its last beat.
- If play-out holds the start of symbol 0 back (four symbols still at the radio port, or a rebase),
  the boundary moves with it to 4 cycles before the actual start, and ``i_boundary`` still comes five
  cycles after the boundary.
- The CSR refuses weight writes and a second commit while a commit is pending. Assertions check this,
  so a flip never meets a shadow write in progress.

Verification
------------

The unit testbenches ``bf`` and ``comb`` in ``dv/unit`` (run by ``make test``) compare the beamformer
and the combiner bit-exact with the C model, with corner and full-scale operands, rounding ties, idle
cycles between beats and a reset with beats in flight. The weight store has no testbench of its own.
The top-level tests ``dl_beam_partial``, ``dl_beam_after_reset``, ``dl_beam_uncommitted``,
``csr_commit_pending``, ``dl_commit_first_symbol``, ``ul_commit_first_symbol`` and ``dl_commit_step``
check its copy and commit rules through the ports, and ``dl_commit_race`` and ``ul_commit_race`` check
a commit completing at every cycle from 3 before to 3 after the boundary.

``make synth`` times both units (figures in "Synthesis and timing").
