UL capture and compression
==========================

``gfh_ul_capture`` takes the radio RX stream, which can never be stalled, and turns it into
compressed PRBs in a two-symbol buffer. For every PRB it looks up the UL sections of the 4 layers and
their weight rows while the beats wait in a fixed delay line, so the weights reach the combiner with
the data. The combiner output (one RE per layer per subcarrier) goes to one ``gfh_bfp_comp`` per
layer, and each compressed PRB is written as a fixed 48-byte slot. The transmit scheduler learns from
``o_cap_start`` and ``o_progress`` what it may send, and egress reads the slots back.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``gfh_ul_capture``
     - beat tracking, symbol mapping and the capture decision, lookups, weight staging, delay line,
       combiner interface, write addressing and progress
   * - ``gfh_bfp_comp``
     - exponent search, rounding, saturation and packing of one layer's PRB
   * - ``gfh_ul_capbuf``
     - 16 buffer banks, write priority, read grant and read data

Symbol mapping and the capture decision
---------------------------------------

The input register samples each beat together with the air symbol that ended last, derived from the
time base in the same cycle. A first beat arriving in the very cycle of the symbol strobe therefore
maps to the symbol the strobe closed. Beat position (half, subcarrier, PRB) is counted from the
previous ``tlast``. After reset, beats are ignored and not counted until the stream has been idle for
a cycle or has ended a packet, because the rest of a packet cut by the reset cannot be placed. The
block is unlocked after reset in any case, so nothing is lost that could have been captured. The
first beat taken after that starts a packet, so a remainder that follows an idle cycle gets its own
decision and is discarded and counted once.

Only the beats of a captured carrier-symbol that lie inside its PRB count go on to the combiner. A
discarded packet need not hold whole beat pairs (the rest of a packet cut by a reset can start on
either beat of a subcarrier), and its beats would otherwise break the combiner's pairing.

The decision on a carrier-symbol (c, n) is made 3 cycles after its first beat is presented. The
carrier-symbol is captured when all of the following hold, and otherwise it is discarded and counted
once in ``C_UL_SYM_DISCARD``:

- the time base is locked
- ``tuser[7:4]`` equals the symbol number of n
- the delivery window is met: the first beat comes at most 4,096 cycles after the strobe, or the
  packet is carrier 1 and follows an in-window packet of carrier 0 in the same symbol period
- carrier c has a non-zero PRB count for n's slot
- n is ahead of the last symbol captured on carrier c, that is 0 < sym_sub(n, last) < 35,840
- no time step (``i_tb.step``) came in the 3 cycles after the first beat, while the decision was in
  its pipeline

The last rule keeps a symbol index that comes round again after a backward time step out of the
buffer half that may still hold its packets. After a large backward step it holds capture off until
the time base passes the last captured symbol again.

The step rule covers a first beat presented 1 to 3 cycles before the stepped time appears. Such a
carrier-symbol was mapped with the old time, but its capture start would reach the scheduler after
the flush, and the section table would already have dropped its slot, so its sections would be
neither sent nor counted. Discarding it costs two flops. ``a_no_start_after_step`` checks that no
capture start leaves in the 3 cycles after a step.

The decision is written into a context register of the carrier (capture flag, symbol parity and PRB
count) and, for a captured carrier-symbol, into a context register of the carrier and buffer half
(layer count and width). All of them come from ``car_cfg_for_slot`` for n's slot.

The radio port needs no gap between packets, so the first beat of carrier c's next packet can follow
the ``tlast`` of the previous one directly. Its decision then lands while the last PRB of the previous
carrier-symbol is still in the delay line, and that PRB reaches the buffer about 35 cycles after its
last beat. We therefore never read the carrier's context after the decision point:

- Each beat takes its capture flag (captured and inside the PRB count) and its symbol parity from the
  carrier's context as it enters delay-line stage 4 (``TAG_STAGE``). The first beat of a packet sits
  in stage 3 when its decision is written, so the beats of the previous packet have all passed stage
  4 by then. The flag and parity travel with the beat to the combiner and on as its user bits.
- The width (at the combiner input) and the layer count (at the combiner output) are read from the
  context of the beat's carrier and half.
- Write address and progress are kept per carrier and half (see "Buffer").

Without a time step, two carrier-symbols of one carrier that use the same half are more than 35
cycles apart at the port. Carrier-symbol n + 1 of the carrier lies between them, and so does carrier
0's n + 2 for carrier 1. For carrier 0, n + 1 must start within 4,096 cycles of its strobe, and n + 2
only after the next strobe, a symbol period (4,384 cycles) later. A forward time step can bring n + 2
right after the ``tlast`` of n. The step drops every packet of n, so the PRBs of n still on their way
to the buffer are then counted as stale at the capture start of n + 2 and are not written, which keeps
them out of the slots and the progress of n + 2. We count the captured PRBs of each carrier and half
from stage 4 to their last buffer word for this (at most 3).

``a_half_drained`` checks that a capture start finds no PRB of its half on its way unless a step came
since the half's previous start, and ``a_write_own_symbol`` checks that every buffer write belongs to
a PRB that entered after its half's last start.

The configuration is sampled once, in the cycle after the first beat, and travels with the capture
start to the transmit scheduler (``cap_cfg_t``). The MTU (``i_jumbo``) is sampled in the same cycle,
so that the packets of n are cut for the MTU in force when its capture began, however long they wait.
A ``CAR_CFG`` write can change n's slot after that only behind a backward time step of two slots or
more, and then the PRBs, the compression and the packets all keep what capture took.

Lookups ahead of the data
-------------------------

Each PRB's first beat issues one section lookup for the 4 layers. PRB 0 is looked up before the
decision is known. Later PRBs are looked up only when the carrier-symbol is captured and the PRB lies
inside the carrier's width. The 4 weight rows are then read one per cycle (allocated layers only)
into staging registers. Counted from the cycle in which the PRB's first beat sits in the input
register:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - 1
     - ``o_lk_req``
   * - 5
     - section entries return (``SECT_LK_LAT`` = 4)
   * - 6 to 9
     - ``o_ws_req`` for layers 0 to 3
   * - 9 to 12
     - rows return (``WS_RD_LAT`` = 3) and are staged
   * - 13
     - staged rows copied to the active rows as the PRB's first beat enters the combiner register
   * - 14
     - first beat at the combiner input

The data therefore waits 14 cycles (``DATA_DELAY``) in a delay line of flops. The next PRB's rows
arrive in cycles 33 to 36 at the earliest, after the copy in cycle 13, and the copy for the next PRB
happens in cycle 37, after this PRB's last beat has entered the combiner. Both bounds hold for any
idle cycles inside the stream, because every step is timed from a beat.

``o_cb_w[k][l]`` is taken from the active row of layer l, antenna k on the first beat of a subcarrier
and antenna 4 + k on the second.

The user bits sent to the combiner carry the tag that the output side needs. The combiner returns
the user bits of the second beat, and the tag is equal on both beats of a subcarrier.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 8
     - capture: the carrier-symbol is captured and the PRB is inside the width
   * - 7
     - last subcarrier of the PRB
   * - 6
     - carrier
   * - 5
     - symbol parity, the buffer half
   * - 4:0
     - width

Compression
-----------

The combiner output is registered and feeds the four compressors. Compressor l is fed only for
layers below the carrier's layer count. ``gfh_bfp_comp`` accepts one RE per cycle with no gaps
needed between PRBs and never stalls. In capture an RE comes every second cycle at most.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - input
     - REs 0 to 10 of the PRB held in a collect register. A running OR of the magnitudes (each
       sample XOR its sign) is kept as they arrive.
   * - 1
     - at the 12th RE: the PRB moves to a hold register, bits needed b = 1 + position of the highest
       one of the OR, e = max(0, b − w), the rounding constant 2^(e − 1) and the saturation limit
   * - 2
     - 24 sums v + 2^(e − 1), 17 bits
   * - 3
     - each sum shifted right by e (arithmetic) and saturated to w bits
   * - 4
     - packing into the 48-byte slot, one fixed wiring per width and a 9-way select, then six 64-bit
       words on consecutive cycles

The OR has its highest one in the same place as the largest magnitude, so it stands in for a running
maximum of the bits needed. Below width 16 the slot holds the exponent byte followed by the 24
mantissas as one bit string, most significant bit first, zero past 1 + 3w bytes. At width 16 e is
always 0 and the slot holds the 24 samples big-endian. The first word leaves ``COMP_LAT`` = 4 cycles
after the 12th RE.

The add and the shift have a stage each, because the exponent steers all 24 shifters and so carries a
large fanout.

The compressor counts REs itself. A PRB with fewer than 12 REs (a carrier-symbol cut short, which the
radio port must not send) leaves the next PRB of that layer misaligned and trips an assertion. The
count re-aligns at the following 12th RE.

Buffer
------

The buffer has 16 ``gfh_ram_sp`` banks of 1,638 × 64 bits (1.68 Mbit), one per stream and symbol
parity. PRB p of a bank occupies words 6p to 6p + 5. Symbol index parity is the parity of the symbol
number, because 14 is even.

- The compressors of one carrier write the same word address in their layer banks in the same
  cycle, 6 words per PRB. An address counter per carrier and half restarts at each capture start
  of that half, so the previous symbol of the carrier finishes its writes in the other half.
- A read request is granted in its own cycle (``o_buf_gnt``) unless the bank is written in that
  cycle. The data follows ``CAPBUF_RD_LAT`` = 2 cycles after the grant. A bank is written in at most
  6 of every 24 cycles.
- The word read is registered beside its bank in the cycle after the grant, and the bank mux
  drives ``o_buf_data`` from these 16 registers in the cycle after that. The banks spread over the
  whole unit, so the macro read and the bank mux with its long wire fall in different cycles. The
  port is therefore driven by the mux, not by a flop.

Outputs to the scheduler and the tables
---------------------------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Behaviour
   * - ``o_cap_start``, ``o_cap_start_carrier``, ``o_cap_start_sym``
     - one-cycle pulse 4 cycles after the first beat of a captured carrier-symbol is presented
   * - ``o_cap_start_cfg``
     - PRB count, layers, width and MTU taken for the carrier-symbol, valid with ``o_cap_start``
   * - ``o_progress[c][h]``, ``o_progress_sym[c][h]``
     - PRBs complete in buffer half h (the symbol parity) and the symbol that owns the half. Set to 0
       and the new symbol with the capture start, then counted up the cycle after each PRB's last
       word is written. A PRB is counted 35 cycles after its last beat is presented. The transmit
       scheduler compares a packet with the pair of its own symbol's half, so the last PRBs of one
       symbol and the first of the next can be pending together.
   * - ``o_ws_boundary``, ``o_ws_boundary_slot``
     - pulse with the capture start of symbol 0 of a slot, once per slot
   * - ``o_cons_valid``, ``o_cons_slot``
     - locked, and the slot of the air symbol that ended last. This is the slot whose data is on the
       port, and it moves on even while no data arrives.
   * - ``o_open_sym``
     - the symbol after the air symbol that ended last, 14 once symbol 13 has ended. The UL section
       table rejects a section of ``o_cons_slot`` that starts below it as late.
   * - ``o_flush``
     - ``i_tb.step`` delayed by one cycle
   * - ``o_rrx_tready``
     - equal to ``i_rst_n``
   * - ``o_cnt_inc``
     - ``C_UL_SYM_DISCARD`` only

Buffer reuse
------------

Symbol n + 2 reuses the buffer half of symbol n. Its capture writes that half only after the air
symbol n + 2 has ended, which is later than the deadline of every packet of n because txwin + guard
may not exceed 39,744 cycles. A frame that read a PRB after it was overwritten therefore reaches the
release check after its deadline and is dropped there. This holds after a forward time step too,
since the deadline is compared with the stepped time.

Verification
------------

The ``comp`` unit testbench in ``dv/unit`` (run by ``make test``) compares ``gfh_bfp_comp`` bit-exact
with the C model at every width, back to back and paced like capture, with full-scale values,
rounding ties and a reset inside a PRB. The rest of the unit has no testbench of its own. The
top-level tests check it through the ports: ``ul_basic`` the combined and compressed packets,
``ul_commit_first_symbol`` the first capture and its boundary, ``ul_width_change`` the width per slot,
``ul_frame_wrap`` the frame-ID wrap, ``ul_step_backward`` capture after a backward step,
``reset_core_traffic`` radio RX beats in the first cycle after a reset, and ``ul_rx_back_to_back`` a
carrier's next packet from 1 to 100 cycles after the ``tlast`` of the previous one. Synthesis and timing figures of this unit are in the synthesis note (``make synth``).
