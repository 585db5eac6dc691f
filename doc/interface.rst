Gascoyne-FH interface specification
=====================================

Gascoyne-FH connects one 25GbE MAC to the lower PHY of an 8T8R radio for two 100 MHz NR carriers at
30 kHz subcarrier spacing (273 PRBs, 4 layers, 8 antennas each). In the downlink it receives control
(C-plane) and user-plane (U-plane) messages, decompresses block floating point (BFP), buffers each
layer by symbol, beamforms 4 layers onto 8 antennas and plays each symbol to the radio TX port inside
its play-out window. In the uplink it combines 8 antennas into 4 layers per carrier, compresses, and
sends U-plane packets in deadline order through a token-bucket shaper.

This document fixes what is seen at the ports and registers. The register map and the configuration
rules are in the companion document "Gascoyne-FH registers". Unit internals are in the design notes.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Domain
     - Clock
     - Reset
     - Ports
   * - core
     - ``i_clk``, 614.4 MHz (five times the sample rate)
     - ``i_rst_n``
     - APB4, radio TX and RX, radio timing, PPS and ToD, interrupt
   * - MAC
     - ``i_mac_clk``, 390.625 MHz
     - ``i_mac_rst_n``
     - MAC RX and MAC TX

Both resets are synchronous and active low, and either can be asserted alone. At power-up both must be
asserted together for at least 16 cycles of each clock.

- A reset of the MAC domain alone loses the beats held in the two clock-crossing FIFOs. An ingress frame
  cut by it is rolled back and counted in ``RX_RESET_LOSS``, and a frame held whole in the crossing FIFO
  is lost without a count. Egress frames that were not yet released stay in the egress store and are
  sent after the reset. A frame that was released but had not completed at the MAC port, including one
  whose ``tlast`` beat waits for ``tready`` and a cut frame still being discarded, is lost and counted
  in ``TX_RESET_LOSS``. Egress sequence counters restart at 0 after a MAC-domain reset only.
- MAC RX takes a frame that starts in the first MAC cycle after a MAC-domain reset of at least 8 MAC
  cycles, provided the previous MAC-domain reset ended at least 16 MAC cycles before this one began.
  After a shorter reset, or one that follows the previous too closely, a frame that starts in the first
  12 MAC cycles after the reset may be dropped whole.
- A reset of the core domain alone clears all configuration, beam weights (every entry then reads as
  never committed), time, tables and buffers. The MAC side
  drops every frame that starts while the core side is in reset, and may drop one that starts in the
  first 12 MAC cycles after the core reset ends, while the core side completes its reset handshake.
  A MAC TX frame in progress is ended at once with ``tlast`` and ``tuser`` = 1, so the MAC discards
  it, and its sequence ID is not used. A frame whose ``tlast`` beat is already on the port completes
  normally and takes its sequence ID, but is not counted in ``TX_FRAMES`` (see "MAC TX counters").
- No port accepts a transfer while the logic behind it is in reset. MAC RX beats are dropped, radio RX
  ``tready`` is low, APB ``PREADY`` is low, and radio TX and MAC TX present nothing.
- After a core reset the block is unlocked. Every window is closed, so messages are dropped and
  counted, and nothing plays out until the first PPS.

Air-interface figures
---------------------

All times inside the block are core cycles. One sample is 5 cycles.

.. list-table::
   :header-rows: 1

   * - Item
     - Cycles
   * - Symbol 1 to 13 of a slot (4,384 samples)
     - 21,920
   * - Symbol 0 of a slot (4,448 samples)
     - 22,240
   * - Slot (0.5 ms, 14 symbols)
     - 307,200
   * - Frame (10 ms, 20 slots)
     - 6,144,000
   * - Frame-ID period P (256 frames, 2.56 s)
     - 1,572,864,000
   * - 5 us deadline lead
     - 3,072

Time in the block ("now") is a cycle count in [0, P). The slot index is s = frame × 20 + subframe × 2 +
slot, in [0, 5120), and the symbol index is n = s × 14 + k, in [0, 71680). The air time of symbol k of
slot s is s × 307,200 + T(k), with T(0) = 0 and T(k) = 22,240 + (k − 1) × 21,920 for k ≥ 1. Every sum and
difference of times is taken modulo P, of slot indices modulo 5,120 and of symbol indices modulo
71,680. A time difference is folded into [−P/2, P/2) before it is compared. Nanosecond settings are
converted to cycles once, when written, as floor(ns × 384 / 625).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Dir
     - Domain
     - Description
   * - ``i_mac_rx_tvalid``, ``i_mac_rx_tlast``
     - 1
     - in
     - MAC
     - MAC receive beat and end of frame
   * - ``i_mac_rx_tdata``
     - 64
     - in
     - MAC
     - receive data, byte lane 0 (bits 7:0) first on the wire
   * - ``i_mac_rx_tkeep``
     - 8
     - in
     - MAC
     - valid byte lanes, contiguous from lane 0, all ones except at ``tlast``
   * - ``i_mac_rx_tuser``
     - 1
     - in
     - MAC
     - frame bad (FCS or PHY error), valid at ``tlast``
   * - ``o_mac_tx_tvalid``, ``o_mac_tx_tlast``
     - 1
     - out
     - MAC
     - transmit beat and end of frame
   * - ``o_mac_tx_tdata``, ``o_mac_tx_tkeep``
     - 64, 8
     - out
     - MAC
     - transmit data and byte lanes, same byte order as RX
   * - ``o_mac_tx_tuser``
     - 1
     - out
     - MAC
     - at ``tlast``: frame cut by a core reset, to be discarded
   * - ``i_mac_tx_tready``
     - 1
     - in
     - MAC
     - MAC accepts the beat
   * - ``o_rtx_tvalid``, ``o_rtx_tlast``
     - 1
     - out
     - core
     - radio TX beat and end of carrier-symbol
   * - ``o_rtx_tdata``
     - 128
     - out
     - core
     - 4 REs, RE k in bits 32k+31:32k, I in the low 16 bits, Q in the high 16 bits
   * - ``o_rtx_tuser``
     - 8
     - out
     - core
     - bit 0 carrier, bits 3:1 antenna of lane 0, bits 7:4 symbol in slot
   * - ``i_rtx_tready``
     - 1
     - in
     - core
     - lower PHY accepts the beat
   * - ``i_rrx_tvalid``, ``i_rrx_tlast``, ``i_rrx_tdata``, ``i_rrx_tuser``
     - 1, 1, 128, 8
     - in
     - core
     - radio RX, same format as radio TX
   * - ``o_rrx_tready``
     - 1
     - out
     - core
     - high whenever the core domain is out of reset
   * - ``o_sym_strobe``
     - 1
     - out
     - core
     - one-cycle pulse at the air time of every symbol, while locked
   * - ``o_sym_slot``, ``o_sym_num``
     - 13, 4
     - out
     - core
     - slot index and symbol in slot of the symbol that starts
   * - ``i_pps``
     - 1
     - in
     - async
     - pulse per second from the board timing block
   * - ``i_tod``
     - 96
     - in
     - async
     - time of the last PPS edge: seconds 95:48, nanoseconds 47:16, fraction 15:0
   * - ``i_psel`` … ``o_pslverr``
     - APB4
     - 
     - core
     - register and weight access, 18-bit byte address, 32-bit data
   * - ``o_irq``
     - 1
     - out
     - core
     - level interrupt, OR of enabled sticky status bits

MAC ports
~~~~~~~~~

MAC RX has no ``tready`` because a MAC receive path cannot be stalled. Frames arrive without preamble and
without FCS. The block accepts back-to-back frames at line rate, a beat every MAC cycle, with any idle
gap including none. A frame whose ``tuser`` is set at ``tlast``, that does not fit in the ingress store,
or that is longer than 9,022 bytes is dropped whole.

MAC TX frames also carry no FCS. Once ``tvalid`` rises for a frame it stays high until ``tlast`` has been
accepted. While ``tvalid`` is low, or while the first beat of a frame waits, ``tready`` may stay low for
any time. After the first beat of a frame has been accepted, the MAC may hold ``tready`` low for at most
256 MAC cycles in total until ``tlast``.

If the first beat of a frame waits more than 128 MAC cycles, the block ends that frame right after the
first beat. The next beat it presents carries ``tlast`` and ``tuser`` = 1, with data zero and ``tkeep``
all ones, so the MAC discards the frame. Such a frame takes no sequence ID and is counted in
``TX_DROP_RELEASE`` of its stream, not in ``TX_FRAMES``, without setting ``IRQ_TX_DROP``. The block
releases a frame toward the port only after the MAC has accepted the first beat of the frame in front,
so no other frame waits behind a first beat. The window guard must be at least 1,700 ns for these
bounds to be covered, so the reset value of 2,000 ns is enough. ``tuser`` is 1 only at the ``tlast`` of
a frame ended in this way or cut by a core-domain reset.

MAC addresses are sent with address bits 47:40 as the first byte on the wire.

MAC TX counters
~~~~~~~~~~~~~~~

A frame completes at the rising edge of ``i_mac_clk`` at which ``o_mac_tx_tvalid``, ``o_mac_tx_tlast``,
``i_mac_tx_tready`` and ``i_mac_rst_n`` are high and ``o_mac_tx_tuser`` is low. The frames that complete
are exactly those that take a sequence ID, and ``TX_FRAMES`` counts them. Resets act on the count as
follows:

- A MAC-domain reset leaves ``TX_FRAMES`` as it is. A frame that completed before the reset is counted,
  even when the reset starts in the next MAC cycle, and a frame whose ``tlast`` beat had not been taken
  is not.
- A core-domain reset clears ``TX_FRAMES``, and from then on only frames whose first beat is presented
  after ``i_rst_n`` has risen are counted. A frame that was already on the port may still complete and
  take its sequence ID, but it is not counted.
- A reset of both domains acts as a core-domain reset.

A completed frame is included in every ``TX_FRAMES`` read whose access phase begins 8 or more core
cycles after the ``i_mac_clk`` edge at which it completed, and in no read whose access phase begins
before that edge.

Until the next core-domain reset, every frame released toward the MAC is counted exactly once: in
``TX_FRAMES`` when it completes, in ``TX_DROP_RELEASE`` of its stream when the block ends it after a
first beat that waited, or in ``TX_RESET_LOSS`` when a MAC-domain reset keeps it from completing. The
frames lost to a MAC-domain reset have all been counted 64 core cycles after ``i_mac_rst_n`` rises.

Radio ports
~~~~~~~~~~~

Both radio streams carry one packet per carrier-symbol, of prb × 24 beats, with ``tlast`` on the last
beat. Inside a packet the order is subcarrier-major with antennas interleaved. Subcarrier j of the
carrier (j = 12 × PRB + subcarrier in PRB) is two beats, antennas 0 to 3 and then 4 to 7, so
``tuser[3:1]`` alternates between 0 and 4. In every symbol period carrier 0 comes first, then carrier 1.
A disabled carrier has no packet.

Radio TX carries the packets of symbol n from its play-out start (see "Play-out") and must finish
them by air time − 5 us. ``tvalid`` stays high from the first to the last beat of a packet unless the
PHY holds ``tready`` low. A packet that is not finished by its deadline still completes, with
``tlast``, and is counted as an underrun.

Radio RX delivers uplink symbol n, both carriers, where air(n + 1) is the air time of the next symbol.
The first beat of carrier 0's packet must come at most 4,096 cycles after the symbol strobe at
air(n + 1), and carrier 1's packet must follow it in the same symbol period (or, with carrier 0
disabled, start within those 4,096 cycles). Beats of one carrier-symbol may have idle cycles between
them, and a packet must hold whole PRBs. ``tuser[7:4]`` must equal the symbol number of n. A packet is
discarded and counted once in ``UL_SYM_DISCARD`` when the block is unlocked, its symbol does not match,
it starts outside that timing, its carrier is disabled, its symbol index is not ahead of the last one
captured on its carrier, or its first beat comes just before a time step (see "Time steps"). Beats
that arrive while the core is in reset are ignored, and after a reset the first packet taken is the
first one that starts after an idle cycle or a ``tlast``.

Radio timing
~~~~~~~~~~~~

``o_sym_strobe`` pulses for one cycle in the cycle in which "now" equals the air time of a symbol, with
that symbol's slot index and number on ``o_sym_slot`` and ``o_sym_num``. It is low while unlocked.

PPS and time of day
~~~~~~~~~~~~~~~~~~~

``i_tod`` holds the time of the most recent PPS rising edge and must be stable from 100 ns before the
edge until 2 us after it. The block samples ``i_pps`` through a two-flop synchronizer and captures
``i_tod`` a fixed number of cycles after the synchronized edge. At the PPS edge the expected position
is frame (seconds × 100) mod 256, cycle 0 of that frame, plus floor(ns × 384 / 625) cycles. The time
base accounts for its own synchronizer latency, so "now" equals that position in the cycle that
begins with the first core clock edge at which ``i_pps`` is sampled high.

- ``i_pps`` must stay high and low for at least 2 core cycles each. A PPS is ignored when its
  nanoseconds are 10^9 or more, when it comes fewer than 14 cycles after the previous accepted one, or
  when ``i_pps`` is already high in the first core cycle after the reset ends, because the block
  takes a rising edge only from a low level that it sampled out of reset.
- The first PPS after reset loads the position and locks the block (``IRQ_STATUS.LOCK``).
- A later PPS whose expected position differs from "now" by at most 4 cycles (modulo P) changes
  nothing. The PPS at the frame-ID wrap, every 64 s, is such a PPS.
- A larger difference is a time step. The position is reloaded, ``TIME_STEP`` counts and
  ``IRQ_STATUS.TIME_STEP`` is set. The units react as described under "Time steps".

APB4
~~~~

PCLK is the core clock. Every access takes at least one wait state, so ``PREADY`` is low in the
first cycle of the access phase. Register reads return data registered in the cycle ``PREADY`` is
high. Weight accesses wait for a free cycle of the weight store. The register map gives the length
of every access. ``PSLVERR`` is set with ``PREADY`` for an unmapped or misaligned address, a write
whose ``PSTRB`` is not all ones, a write to a read-only register, a commit target of 5,120 or more,
a weight write or commit while a commit of that direction is pending, and a ``CAR_CFG`` write to a
carrier whose previous change is pending. An access with ``PSLVERR`` changes nothing. A rejected
configuration write ends without ``PSLVERR``, and its reason is in ``STATUS``. ``PPROT`` is ignored.

Framing
-------

Every message is one Ethernet frame and carries one section. The frame is, in order: destination MAC
address (6 bytes), source MAC address (6), an optional 802.1Q tag (TPID 0x8100 and TCI, 4 bytes), the
Ethertype (2, from ``ETH_CFG``, default 0x88B5), the 16-byte message header, and the payload. Fields are
big-endian. Frames shorter than 60 bytes are padded with zero bytes to 60. The frame length must equal
max(60, header + payload) exactly.

.. list-table:: Message header
   :header-rows: 1

   * - Byte
     - Bits
     - Field
     - Values
   * - 0
     - 7:4
     - version
     - 1
   * - 0
     - 3:0
     - message type
     - 0 DL C-plane, 1 UL C-plane, 2 DL U-plane, 3 UL U-plane
   * - 1
     - 7:3
     - reserved
     - 0
   * - 1
     - 2
     - carrier
     - 0, 1
   * - 1
     - 1:0
     - layer
     - 0 to 3
   * - 2
     - 7:0
     - sequence ID
     - per stream and message type, modulo 256
   * - 3
     - 7:0
     - frame
     - 0 to 255
   * - 4
     - 7:4
     - subframe
     - 0 to 9
   * - 4
     - 3:0
     - slot
     - 0, 1
   * - 5
     - 7:4
     - start symbol
     - 0 to 13
   * - 5
     - 3:0
     - symbol count
     - 1 to 14, start + count ≤ 14; 1 in U-plane messages
   * - 6 to 7
     - 15:12
     - reserved
     - 0
   * - 6 to 7
     - 11:0
     - section ID
     - any
   * - 8 to 9
     - 15:0
     - start PRB
     - 0 to 272
   * - 10 to 11
     - 15:0
     - PRB count
     - 1 to 273, start + count ≤ the carrier's prb
   * - 12
     - 7:0
     - compression width
     - 8 to 16, equal to the carrier's width for that slot
   * - 13
     - 7:0
     - reserved
     - 0
   * - 14 to 15
     - 15:10
     - reserved
     - 0
   * - 14 to 15
     - 9:0
     - beam ID
     - 0 to 1,023 in C-plane messages, 0 in U-plane messages

The stream of a message is carrier × 4 + layer. C-plane messages have no payload. The payload of a
U-plane message is PRB count PRBs in ascending order from the start PRB, all of the start symbol.

BFP PRB layout
~~~~~~~~~~~~~~

At width w < 16 a PRB is 1 + 3w bytes: an exponent byte (bits 3:0 the exponent e, bits 7:4 sent as
zero and ignored on receive), then 24 mantissas of w bits as one bit string, most significant bit
first, in the order I0, Q0, I1, Q1, …, I11, Q11 for subcarriers 0 to 11. At w = 16 a PRB is 24
big-endian 16-bit samples, 48 bytes, with no exponent byte. At w = 9 a PRB is 28 bytes and a full
layer-symbol is 7,644 bytes.

Decompression gives sample = m × 2^e saturated to 16 bits, with m the sign-extended w-bit mantissa. An
exponent above 16 − w makes the frame malformed for counting, but its samples are still used,
saturated.

Compression of the 24 values v of a PRB at w < 16 uses b(v), the smallest b with −2^(b−1) ≤ v ≤ 2^(b−1)
− 1, and e = max(0, max b(v) − w). Each mantissa is (v + 2^(e−1)) >> e, arithmetic shift, with no
rounding term when e = 0, saturated to the w-bit range. Compression therefore rounds to nearest, never
wraps, and never turns a PRB with a non-zero sample into all zeros. At w = 16 the samples are sent as
they are.

Downlink
--------

Receive checks
~~~~~~~~~~~~~~

A received frame is checked whole before any of it is used. The checks run in this order, and the first
that fails decides the outcome.

.. list-table::
   :header-rows: 1

   * - Check
     - Outcome
     - Counter
   * - bad at the MAC (``tuser``)
     - frame dropped
     - ``MAC_ERROR``
   * - ingress store full, or frame over 9,022 bytes
     - frame dropped
     - ``ING_DROP``
   * - frame too short to hold its Ethertype, or Ethertype (after an optional tag) not ``ETH_CFG``'s
     - frame dropped
     - ``NOT_FOR_US``
   * - frame too short to hold the message header, stream byte not a valid stream, or message type 3
       (UL U-plane) or above received
     - frame dropped
     - ``MALFORMED``
   * - header field out of range, reserved bit set, length not exact, U-plane symbol count not 1, or,
       while the carrier is enabled for the message's slot, PRB range past its prb or width not its
       width
     - frame dropped
     - per-stream ``MALFORMED``
   * - carrier disabled or layer ≥ the carrier's layers, for the message's slot
     - frame dropped
     - ``NOT_FOR_US``
   * - sequence ID not the expected one
     - frame accepted, gap counted, expectation resynchronized
     - per-stream ``SEQ_GAP_C`` or ``SEQ_GAP_U``

The expected sequence ID is the last accepted one plus 1, kept separately for every stream and each of
DL C-plane, DL U-plane and UL C-plane. A gap adds (received − expected) mod 256 to its counter. The
first message of a stream after reset only sets the expectation. A dropped frame leaves the expectation
unchanged. The arrival time of a frame is "now" when its last byte has been written into the ingress
store, a few cycles after ``tlast`` on MAC RX, and every window test uses it.

Sections
~~~~~~~~

Each direction keeps the sections of two slots: the slot its consumer is in and the next one. The
downlink consumer is play-out, and its slot is the slot of the play-out head. The uplink consumer is
capture, and its slot is the slot of the air symbol that ended last, by the time base. That slot
follows a time step in either direction at once, even while capture waits after a backward step. A C-plane message is a section for the symbols start … start + count − 1 of
one stream. It is accepted whole or rejected whole, in this order:

.. list-table::
   :header-rows: 1

   * - Rejection
     - Counter
   * - the record queue of its stream is full (128 records)
     - ``CPLANE_DROP`` (DL) or ``UL_CPLANE_DROP`` (UL)
   * - block unlocked, slot not the consumer's slot or the next, or arrival before air(first symbol)
       − open
     - ``DL_REJ_SLOT`` or ``UL_REJ_SLOT``
   * - arrival after air(first symbol) − close
     - ``DL_REJ_LATE`` or ``UL_REJ_LATE``
   * - PRB range past the carrier's prb, layer at or above the carrier's layers, or width not the
       carrier's, for that slot
     - ``DL_REJ_RANGE`` or ``UL_REJ_RANGE``
   * - any of its PRBs already allocated in any of its symbols
     - ``DL_REJ_OVERLAP`` or ``UL_REJ_OVERLAP``
   * - 64 sections already accepted in one of its layer-symbols
     - ``DL_REJ_FULL`` or ``UL_REJ_FULL``

Open and close are ``WIN_DL`` for the downlink and ``WIN_UL`` for the uplink. Any rejection also sets
``IRQ_STATUS.SECT_REJECT``. The streams are written in parallel, so sections of different streams are
independent. Sections of one stream are taken in arrival order, and two that overlap are settled by that
order: the first is accepted and the second rejected. An accepted section is in the table within
4,000 cycles of its arrival while its stream has at most 64 sections queued. After a time step, a UL
section of a slot that enters the table before cycle N + 1,440 (N as under "Time steps") can take up
to 1,440 cycles longer, while the transmit scheduler reads the sections of the carrier-symbols
captured before the step.

A rejected section leaves the table as it was. Its U-plane PRBs are received like any others, so those
that an accepted section allocates are played once and the rest are counted in ``UNSCHEDULED`` (see
"Play-out"). The receive checks come first, so a C-plane message whose PRB range or width does not fit
its carrier is dropped there as ``MALFORMED``, and one for a layer at or above the carrier's layers as
``NOT_FOR_US``. ``DL_REJ_RANGE`` and ``UL_REJ_RANGE`` count only a section whose slot gets another
carrier configuration after the receive checks.

The section table tests a section twice against the configuration of its carrier for the section's
slot. The first test takes the PRB range, the layer and the width as the section enters the table's
checks, and the second takes the PRB range and the layer again as the section leaves the record queue
of its stream. A ``CAR_CFG`` write that shrinks the carrier below the section's last PRB, disables the
carrier or removes the section's layer while the section waits therefore rejects it as
``DL_REJ_RANGE`` or ``UL_REJ_RANGE``. Such a section is never played, counted missing or sent, like any
other rejected section. The second test of a DL section also takes the play-out head (see "Play-out
head against a queued DL section"). Its tests come in the order of the table above: slot, late, range.

Carrier change against a queued section
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let A be the cycle in which ``PREADY`` is high for an accepted ``CAR_CFG`` write that changes the
configuration of the section's slot, and T the cycle in which the section leaves its record queue. The
second test uses the configuration in effect in cycle T, and a write is in effect from cycle A + 1 on:

- A before T (A ≤ T − 1): the section is tested against the new configuration.
- A equal to T or after it: the section is tested against the previous configuration.

The first test uses the configuration in effect at least 8 cycles before T, so it never sees a write
with A ≥ T − 8, and for such a write the second test alone decides.

A stream takes no section from its queue in a cycle in which the configuration of its carrier changes.
That is cycle A + 1 of an accepted ``CAR_CFG`` write to the carrier, and the first cycle in which the
carrier's change is no longer pending (``STATUS.CAR_PENDING`` clear). A section due in such a cycle
leaves one cycle later and is tested against the new configuration, which is the outcome that the rule
gives for the cycle in which it was due. Either cycle can therefore be taken as T.

Cycle T is seen at the ports through ``o_irq``, with only ``IRQ_STATUS.SECT_REJECT`` enabled and the bit
clear beforehand:

- A section that is rejected as it leaves its queue (for its slot or by the second test) sets the bit
  and makes ``o_irq`` rise in cycle T + 4.
- When the table rejects a section of a stream, either as it leaves its queue or for an overlap or a
  full layer-symbol, the next section of that stream leaves its queue exactly 3 cycles before ``o_irq``
  rises for that rejection, provided it is already waiting in the queue, and subject to the rule above
  for a change of its carrier.

A testbench can therefore fix T for a target section, whatever the target's outcome, by sending three
sections of its stream back to back: a section of 200 PRBs or more that is accepted, a one-symbol
section that overlaps it, and the target. The overlap and the target then wait in the queue while
the first is checked and written.
The target leaves its queue 3 cycles before ``o_irq`` rises for the overlap. When the accepted section
is the first in its layer-symbols for that slot, the cycles it takes depend only on its symbols and
PRBs, so rounds that send the same frames at the same times relative to both clocks give the same T.

Time step against a queued UL section
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The slot test of a section is also made twice, as it enters the table's checks and again in cycle T
as it leaves its record queue. Each uses the consumer's slot in effect in its cycle, and the first is
made at least 8 cycles before T. The UL consumer's slot after a time step is in effect from cycle
N + 2 on, where N is the first cycle in which "now" holds the stepped time:

- T ≤ N + 1: the section's slot is tested against the consumer's slot before the step.
- T ≥ N + 2: it is tested against the consumer's slot after the step.

N is seen at the ports through ``TIME_CYCLE``, which returns "now" of the cycle before the one in
which ``PREADY`` is high. The first read that returns the stepped time therefore has ``PREADY`` high
in cycle N + 1.

A slot that enters the UL table through the step needs one cycle to be taken up, so a section of
that slot that is due to leave its queue in cycle N + 2 leaves in N + 3. Its outcome is the one that
the rule gives for N + 2, and, as for a carrier change, either cycle can be taken as T.

A forward step can also leave a UL section in its record queue, or in its checks, after its first
symbol has ended, when capture may already have started that symbol. A UL section is therefore
rejected as ``UL_REJ_LATE`` when its slot is the consumer's slot and its first symbol is at or before
the symbol that ended last. This late test is made in cycle T, with the time of cycle T − 2, and
again in the last cycle K of the section's checks, with the time of cycle K − 2, after the overlap
and full tests. For a section of n symbols K = T + n + 3. A section rejected in K sets
``IRQ_STATUS.SECT_REJECT`` and makes ``o_irq`` rise in cycle K + 4. A rejected section makes no
packets and is counted once, like any other rejected section. An accepted section is seen by capture
and the transmit scheduler from cycle K on, while it is still being written. Let E be the cycle of
the ``o_sym_strobe`` pulse that ends the section's first symbol (the pulse of the symbol after it):

- T ≥ E + 2: the section is rejected as ``UL_REJ_LATE`` as it leaves its queue.
- T ≤ E − 16: it is accepted, subject to its other tests, and its packets carry every PRB it names.
- E − 15 ≤ T ≤ E + 1: it is either rejected as ``UL_REJ_LATE`` at the end of its checks, or
  accepted and its packets carry every PRB it names. A testbench that does not fix K must accept
  both. The test in K rejects it when K ≥ E + 2 and accepts it when K ≤ E + 1.

When the step itself moves "now" past the end of the first symbol, there is no such pulse, and both
tests reject the section from cycle N + 2 on (T ≥ N + 2 or K ≥ N + 2). Its first symbol is then one
that capture does not take (see "Time steps"), so a section whose checks end in cycle N + 1 or
earlier is accepted but makes no packets of that symbol and is not counted for it, as for any
carrier-symbol that is not captured. Its later symbols make packets like those of any accepted
section. Without a time step a section that arrives in its window is accepted long before its first
symbol ends, and these tests never reject it.

Play-out head against a queued DL section
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A DL section can still wait in its record queue when play-out reaches its first symbol, behind a long
queue or across a forward time step. Its second test therefore also rejects it as ``DL_REJ_LATE`` when
its slot is the consumer's slot and play-out has started its first symbol or passed over it. A section
that enters the table is then always seen by play-out or by the count of passed-over symbols.

The test uses the play-out state of cycle T − 2. Let S be the cycle in which the first symbol is
started (see "Play-out"):

- S ≤ T − 2: the section is rejected as ``DL_REJ_LATE``.
- S ≥ T − 1: it is not rejected by this test.

While play-out chooses its head after a time step, no DL section leaves its record queue. This hold
starts in the cycle after the old symbols have been read from the ring, which is at or before D, and
ends after the passed-over symbols have been counted, at most 400 cycles after D. A section due in the
hold leaves as it ends and is tested against the new head, and so against the new consumer's slot. A
section that leaves its queue before the hold is tested against the head before the step. It enters
the table, and the count of the passed-over symbols, which waits until every section already taken
from a queue has been written, counts its PRBs as ``MISSING`` if the step passes over its symbols. For
a section whose first symbol a forward step passes over, with T the cycle in which it is due to leave
its queue:

- T ≤ N − 1: it is accepted, subject to its other tests, and its PRBs of the passed-over symbols are
  counted in ``MISSING``.
- T ≥ D: it is rejected as ``DL_REJ_LATE``, or as ``DL_REJ_SLOT`` when its slot has left the table.
- N ≤ T ≤ D − 1: either of the two. The testbench must accept both.

A section accepted fewer than 300 cycles before its first symbol starts may still be written into the
table while play-out reads that symbol. This happens only outside the 4,000-cycle bound above, such as
for a section of the new head that leaves its queue as the hold ends while the head starts at once.
Each PRB of it is then either played, or zero-filled and counted in ``MISSING``, and also in
``UNSCHEDULED`` if it was received. The count of a played symbol waits until every section taken from
a queue before the symbol started has been written, so no PRB is left uncounted.

U-plane reception
~~~~~~~~~~~~~~~~~

Each DL stream has a ring of 6 symbols. A PRB of symbol m, carried in a DL U-plane message, is kept
exactly when all of these hold; otherwise it is dropped and counted once, per PRB, in the first
counter that applies:

- the block is locked, and the frame arrived at or after air(m) − open (else ``EARLY``);
- the frame arrived at or before air(m) − close (else ``LATE``);
- m is one of the 6 symbols from the play-out head on (else ``EARLY``);
- the PRB has not been kept already for symbol m (else ``DUPLICATE``).

The play-out head is the oldest symbol whose ring slots have not been freed (see "Play-out"). A
symbol that completes late keeps the head, so a PRB of the symbol 6 after it is early by the third
rule. This holds across a time step as well. A symbol that play-out started before the step keeps the
head until its ring slots are freed, whatever the step did to "now", so a PRB of the symbol 6 after it
is counted ``EARLY`` in that time. The head is then the symbol after it until the new head takes
effect in the ring, at most 400 cycles after D (see "Play-out across a step"). A ring slot therefore
never holds another symbol when m is inside the 6, and the design checks this with an assertion
rather than a separate rule.

U-plane data may arrive before the section that names it, in any order within the window. What is
played is decided at play-out time.

Play-out
~~~~~~~~

Play-out of symbol m starts 4 cycles after "now" reaches air(m) − playout, or later while it waits
for the symbols before it or for a new head after a time step (see "Play-out across a step").
Carrier 0's packet comes first, then carrier 1's. For each PRB of the carrier and each layer l:

.. list-table::
   :header-rows: 1

   * - Section allocates the PRB
     - PRB received
     - Layer input
     - Counter
   * - yes
     - yes
     - the received samples
     - 
   * - yes
     - no
     - zero
     - ``MISSING`` of the stream, once per PRB
   * - no
     - yes
     - zero
     - ``UNSCHEDULED`` of the stream, once per PRB
   * - no
     - no
     - zero
     - 

Play-out takes the configuration of the symbol's slot once, as the symbol starts, and visits PRBs
0 to prb − 1 of each enabled carrier in the layers below its layers. A ``CAR_CFG`` write that changes a
slot after sections of it have been accepted leaves those sections in the table with their whole
allocation. Their PRBs that play-out does not visit are not played and are counted in ``MISSING`` of
their stream, once per PRB. These are the PRBs at or past the new prb, those of a layer at or above
the new layers, and every PRB of a carrier that the write disabled. Radio TX does not change, because
such PRBs lie outside the packet or belong to a layer that contributes zero.

The count is made once play-out has read the last PRB of the symbol from the ring, or as the symbol
starts when neither carrier is enabled in its slot. Every PRB that the section table then holds as
allocated for the symbol, in any layer of either carrier, and that play-out has neither played nor
counted missing is added to ``MISSING`` of its stream. The count reaches the counter before the first
beat of the next symbol played leaves radio TX.

Every PRB named by an accepted section is therefore played exactly once or counted missing and
zero-filled. Layers at or above the carrier's layers contribute zero. The weight of layer l for antenna
a is word a of the row of the section's beam ID, in the weight bank selected for that slot. Each output
RE is

  y[a] = sat16((Σ_l x_l × w_l[a] + 2^14) >> 15)

for the real and imaginary parts, with complex products R = xr·wr − xi·wi and I = xr·wi + xi·wr. Samples
and weights are Q1.15, products are exact, sums are kept at full precision, and the one rounding is
round half up followed by saturation to 16 bits.

A carrier-symbol that is not finished at air(m) − 3,072 is counted in ``UNDERRUN`` and sets
``IRQ_STATUS.UNDERRUN``. It still completes with ``tlast``. Its ring slots are freed once its last PRB
has been read from the ring. That is at or after the first cycle in which at most 64 beats of its
packets remain to be taken, and before its last beat leaves, but not before every section taken
from a queue before the symbol started has been written (see "Play-out head against a queued DL
section"). Only a symbol of fewer than 13 PRBs over both carriers can be held by that, for at most
300 cycles after it started.

Uplink
------

Capture and combining
~~~~~~~~~~~~~~~~~~~~~

For each carrier-symbol received on radio RX and each layer l below the carrier's layers, the layer
sample of subcarrier j is

  z[l] = sat16((Σ_a x_a × w_l[a] + 2^14) >> 15), a = 0 … 7,

with the same arithmetic as the downlink and w_l the UL weight row of the beam of layer l's UL section
for that PRB. PRBs with no UL section are not sent. Each PRB of each layer is compressed at the
carrier's width for that slot. The block holds two symbols, so uplink symbol n's data must be sent
before symbol n + 2 is captured, which the transmit window limit in "Gascoyne-FH registers" ensures.

Capture takes the PRB count, layers and width of carrier c for n's slot once per carrier-symbol, in
the cycle after the first beat of its packet is presented on radio RX, together with the MTU and
``vlan_en`` (see "Packets"). A ``CAR_CFG`` write whose ``PREADY`` cycle is that beat's cycle or earlier
therefore applies to (c, n), and a later one does not.
PRBs at or past that PRB count are not captured, and layers at or above those layers are not
compressed.

Packets
~~~~~~~

When the capture of carrier-symbol (c, n) starts, the accepted UL sections of every layer of c for n
become packets, with the PRB count, layers, width, MTU and ``vlan_en`` that capture took for (c, n). A
carrier-symbol that is not captured, for example because its carrier is disabled for the slot, makes
no packets, and its sections are not counted. A section of p PRBs is sent as ceil(p / k) packets of
k PRBs each, the last holding the rest, where k depends on the MTU and the width:

.. list-table:: PRBs per packet (k)
   :header-rows: 1

   * - Width
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
     - 16
   * - MTU 1,500
     - 59
     - 53
     - 47
     - 43
     - 40
     - 37
     - 34
     - 32
     - 30
   * - MTU 9,000
     - 273
     - 273
     - 273
     - 264
     - 242
     - 224
     - 208
     - 195
     - 187

k is the largest count for which 16 + k × PRB bytes fits in the MTU.

Capture takes the MTU and ``vlan_en`` in the same cycle as the PRB count, layers and width (see
"Capture and combining"). An ``ETH_MTU`` or ``ETH_TYPE`` value takes effect with the ``ETH_SA_HI``
write that commits its group, and it applies to the carrier-symbols whose first radio RX beat is
presented in that write's ``PREADY`` cycle or later. Packets already made keep their own MTU and tag
setting while they wait for their PRBs, for tokens or in the egress store, so frames cut for 9,000
bytes can still leave after the MTU has become 1,500, and a frame made untagged stays untagged after
``vlan_en`` has been set.

A packet of section S with p PRBs is a UL U-plane message: stream of the layer, frame, subframe, slot
and start symbol of n, symbol count 1, S's section ID, its first PRB and p, the width, beam ID 0, and
the p compressed PRBs. The frame is L = 14 + 4 (if tagged) + 16 + p × PRB bytes, padded to 60, where
the packet is tagged when the ``vlan_en`` of its carrier-symbol is set. The shaper, both window checks
and the frame use this one length, and the frame carries the 802.1Q tag exactly when the packet is
tagged. The tag's TCI, the Ethertype and the addresses are those in force when egress starts to build
the frame, which is after its grant and before its release. A frame never mixes fields of two
settings.

Each UL stream queues at most 128 sections. A section that finds its stream's queue full is dropped
whole and counted once in that stream's ``TX_DROP_GRANT``.

A section of (c, n) whose layer is at or above the layers that capture took, or whose last PRB is at
or past the PRB count that capture took, is also dropped whole and counted once in its stream's
``TX_DROP_GRANT``. No packet therefore carries a PRB that was not captured for its symbol. This test
comes before the flush of a time step, so such a section is never counted in ``STEP_DISCARD``. The
section table keeps such sections out, and no sequence at the ports brings one to a capture whose
configuration it does not fit (see "Configuration changes"), so the drop only guards the packets.

The packets of one stream and symbol leave in section arrival order and, within a section, in PRB
order. Across streams the packet with the earliest deadline goes first among those whose PRBs have all
been captured. Equal deadlines are served round-robin over the streams, so the order between them is
free.

The deadline of a packet of symbol n is air(n + 1) + txwin. A packet is dropped, and counted in the
stream's ``TX_DROP_GRANT``, when at the time it would be sent the projected end of its last byte, now +
cycles(bytes ahead of it + L + 24) + guard, is past the deadline, where cycles(b) = ceil(b × 0.196608) is
the time of b bytes at 25 Gb/s. The egress store checks the same again when it releases the frame to
the MAC, now + cycles(L + 24) + guard, and drops a late frame whole, counted in ``TX_DROP_RELEASE``. A
dropped packet takes no sequence ID. No packet leaves after its deadline as long as the MAC keeps the
within-frame stall bound.

At the same point, where the packet is at the head of the deadline order among those whose PRBs have
been captured, a packet whose frame rounded up to whole beats, 8 × ceil(L / 8) bytes, is larger than
the bucket_bytes in force is dropped at once, without waiting for tokens, because tokens never cover
it. It is counted once in the stream's ``TX_DROP_GRANT``, sets ``IRQ_STATUS.TX_DROP`` and takes no
sequence ID, like a packet dropped late at grant, and the packets behind it go on. The configuration
check refuses a bucket below the largest frame of the configuration, rounded in the same way (reason
``BUCKET`` in "Gascoyne-FH registers"), so only a packet made under a setting that a change of
``ETH_MTU``, ``vlan_en``, ``CAR_CFG`` or ``SHAPER_BUCKET`` has since replaced can be dropped in this
way. The check takes the written ``CAR_CFG``, which applies only from slot s_w + 2 ("Configuration
changes"), so a bucket accepted while that change is pending can drop the frames that the carrier
still makes with its old setting until then.

Sequence IDs of UL U-plane messages are consecutive per stream modulo 256, starting at 0 after a
MAC-domain reset, because an ID is taken only by a frame that completes at the MAC without the error
flag.

Shaper
~~~~~~

A token bucket limits the egress. Tokens accrue every core cycle at floor(rate_mbps × 10,240 / 3) ×
2^−24 bytes up to the bucket size and are spent as beats leave the MAC port, 8 bytes per beat. A packet
of L bytes is sent only if the tokens minus the bytes in flight, rounded up to whole beats, cover ceil(L
/ 8) × 8 bytes. A packet that needs more than the bucket size is dropped as given under "Packets".
For every interval of length t, the bytes that leave the MAC TX port (``tkeep`` bytes) are at most
rate × t + bucket.

Beam weights
------------

The weights are written through APB into a shadow bank and become active at a slot boundary of their
consumer, play-out for the downlink and capture for the uplink. Each direction holds, per carrier and
beam ID, two copies of the 8-antenna row and three state bits: select, dirty and committed.

- A write to a clean entry copies the selected row (zeros if the entry was never committed), replaces
  the written antenna word, stores the result in the other copy and marks the entry dirty. Later writes
  to a dirty entry change that shadow row.
- A read returns the shadow row's word of a dirty entry, else the selected row's (zeros if never
  committed).
- Play-out and capture always read the selected row and read zeros while the entry has never been
  committed. A written but uncommitted beam therefore plays zeros, never old or uninitialized weights.
- ``BEAM_COMMIT`` (or ``UL_BEAM_COMMIT``) with target slot t makes the commit pending. At the consumer's
  boundary into slot s, a pending commit whose target t is s or lies up to 2,559 slots before s is
  applied: every dirty entry selects its shadow row and becomes committed and clean. If s ≠ t the
  commit is late and ``IRQ_STATUS.DL_LATE_COMMIT`` (or ``UL_LATE_COMMIT``) is set. A commit written
  at or after its target boundary, or whose target boundary was skipped by a time step, therefore
  applies at the next boundary with the late flag.
- The DL boundary into slot s is 4 cycles before play-out of symbol 0 of slot s starts (see
  "Play-out"). The UL boundary is the cycle in which the first beat of the first captured radio RX
  packet of symbol 0 of slot s is presented. A commit whose APB write completes in the cycle of a
  boundary, or later, is judged at the next boundary.
- An applied commit takes effect at the end of cycle B, which is 5 cycles after the DL boundary or 4
  after the UL boundary. An access whose second access-phase cycle is B or earlier still finds the
  commit pending, so a ``STATUS`` or commit-word read shows it and a weight write or commit of that
  direction ends with ``PSLVERR``.
- While a commit is pending, weight writes and another commit of that direction end with ``PSLVERR``
  (reason ``COMMIT_PENDING``, ``IRQ_STATUS.COMMIT_ERR``). Weight reads are allowed.
- A weight write waits for free cycles of the weight store, because play-out and capture reads come
  first. Writes of different antennas of one entry apply in APB order.

Configuration changes
---------------------

A ``CAR_CFG`` write made while the time base is in slot s_w applies to the messages, play-out and
capture of slots s_w + 2 and later. Earlier slots keep the previous value, so frames and captured PRBs
already in flight keep their width, and each uplink packet carries the width its PRBs were captured
with. The change is pending until the time base has passed slot s_w + 2, and ``STATUS`` shows it per
carrier. A second ``CAR_CFG`` write to that carrier while its change is pending ends with ``PSLVERR``
and changes nothing (reason ``CAR_PENDING``). Before the block locks, a ``CAR_CFG`` write applies at
once and is never pending. The other registers apply as soon as their group is written. How a change
meets a section that waits in the section table's record queue is given under "Sections", and how it
meets a section already in the table under "Play-out".

In the uplink a write can change slot y of an accepted section, or of a carrier-symbol being
captured, only after a backward time step has taken the time base to slot y − 2 or earlier, because
the write applies from s_w + 2 on. The UL consumer's slot follows that step at once. We handle the two
cases as follows:

- A carrier-symbol of that slot captured after the step finds none of the sections accepted before
  it, because the step has taken the slot out of the UL table (see "Time steps"). Those sections make
  no packets and are not counted, whether the write shrinks the carrier, removes the section's layer,
  disables the carrier or changes the width.
- A carrier-symbol whose capture took its configuration before the write keeps that configuration
  for every PRB and packet. Its packets carry the width it was captured with, and any of its
  sections that do not fit it are dropped and counted as given under "Packets".

Time steps
----------

On a time step every unit finishes the symbol it is playing or capturing.

- Play-out moves its head to the first symbol whose play-out start is still ahead once the symbol in
  progress has been read (see "Play-out across a step"). It never moves back onto one of the last 6
  symbols played, so after a small backward step it waits instead of playing a symbol twice. Every
  symbol passed over counts the PRBs allocated to it as ``MISSING``, per stream, where its slot is
  still in the section table. Every layer of both carriers counts, whatever the configuration of the
  slot. Ring slots that no longer map to the new head are emptied.
- Section slots whose tags no longer match the consumer's slot or the next read as empty. Such a slot
  stays empty if a later step brings the consumer back to it, and only sections sent again fill it,
  while a slot whose tag still matches after the step keeps its sections, as one of the two does after
  a step that moves the consumer by one slot. Until they are sent again, the layers of the lost sections
  contribute zero on radio TX, their received PRBs count in ``UNSCHEDULED`` and not in ``MISSING``,
  and no uplink packets are made for them. A section between the receive checks and the section table
  is tested against the consumer's slot after the step.
- Capture never captures a symbol index that is not ahead of the last one it captured on that
  carrier. A symbol whose next strobe a forward step passes over has no delivery timing, so its radio
  RX packets are discarded and counted in ``UL_SYM_DISCARD``.
- A forward step can let capture start carrier-symbol n + 2 of a carrier right after the ``tlast`` of
  its n, while the last PRBs of n are still being combined and compressed (up to 35 cycles after that
  ``tlast``). Those PRBs of n are not written to the capture buffer and are not counted on their own.
  Carrier-symbol n was captured before the step, so every packet of it that would carry them is
  dropped by the step and counted in ``STEP_DISCARD`` (see the next items), and no packet carries
  them. The PRBs of n + 2 are captured in full.
- Let N be the first cycle in which "now" holds the stepped time. A radio RX packet whose first beat
  is presented in cycle N − 3, N − 2 or N − 1 is discarded and counted once in ``UL_SYM_DISCARD``,
  because it was mapped with the time before the step but would make its packets after it. A packet
  whose first beat comes in cycle N or later is mapped with the stepped time, and one whose first beat
  comes in N − 4 or earlier is captured by the rules before the step.
- All queued uplink packets are dropped and counted in ``STEP_DISCARD``. These are the packets of every
  carrier-symbol captured before the step (first beat in cycle N − 4 or earlier) that the transmit
  scheduler has not yet passed to egress, including those of sections that it has not yet taken from
  the section table. Every section of a captured carrier-symbol is therefore sent in full, dropped
  whole and counted once in ``TX_DROP_GRANT``, or counted in ``TX_DROP_GRANT``, ``TX_DROP_RELEASE`` or
  ``STEP_DISCARD`` for each packet not sent. All of them are counted in
  every ``STEP_DISCARD`` read whose access phase begins in cycle N + 1,500 or later.
- The release check of the egress store uses "now" of two cycles before the release, so a UL frame
  released toward the MAC in cycle N + 1 or earlier is released before the step. It is sent whole,
  and its deadline is judged in the time before the step, so it leaves before its window closes in
  the time in which it was released.
- A UL frame not yet released by then, in the egress store or granted and on its way into it, is
  released by the check of "Packets" in the stepped time, so after a forward step past its deadline
  it is dropped whole and counted in ``TX_DROP_RELEASE``. It takes no sequence ID.
- The release is not seen at the ports. It is bounded through the first beat of the frame on MAC TX,
  with R = 430 core cycles and times at the MAC port counted in core cycles. A frame whose first beat
  is presented before cycle N was released before the step, and a frame whose first beat is presented
  in cycle N + R or later was released after it. A frame whose first beat comes in [N, N + R) may be
  either, and the testbench must accept both judgements. R covers the two cycles of the check and the
  frame in front, at most 13 beats with its in-frame stall allowance of 256 MAC cycles, 269 MAC cycles
  or 424 core cycles, inside which the path from the store to the port runs.
- Sequence IDs of UL U-plane messages stay consecutive per stream through a step.
- A pending beam commit whose target was passed applies at the next boundary with the late flag.

Play-out across a step
~~~~~~~~~~~~~~~~~~~~~~

With N the first cycle of the stepped time, as above, the old symbols are those that play-out started
before cycle N. They are the symbol being read then and any whose packets are still on radio TX. A
symbol starts as given under "Play-out", so a symbol whose start falls in the last 8 cycles before N
may or may not be old. E is the
cycle in which the PHY takes the last ``tlast`` of the old symbols, or N when none of their packets is
still open in N.

The old symbols play whole at the pace the PHY allows. Their packets keep the deadlines air(m) − 3,072
of their own symbols, judged in the stepped time from cycle N + 2 on. An old packet whose ``tlast`` is
taken in cycle N + 2 or later therefore counts in ``UNDERRUN`` if "now" has reached its deadline by
then, as in normal play-out. After a forward step past the deadline every old packet still open in
cycle N + 2 counts, and ``IRQ_STATUS.UNDERRUN`` is set. The check runs two cycles behind the time base,
so a ``tlast`` taken in cycle N or N + 1 is judged in the time before the step. A carrier-symbol counts
at most once, so one counted before a backward step does not count again.

The new head is chosen in one cycle D, once the old symbols have been read from the ring, as the first
symbol after them whose play-out start is still ahead in D, subject to the rule of the last 6 symbols.
D is not before N, not before the first cycle in which at most 64 beats of the old packets remain to be
taken, and not after E + 40 or 340 cycles after the last old symbol started, whichever is later. For
a step that comes at least 256 cycles after the previous one:

- A symbol after the old ones whose play-out start is before the later of the two lower bounds is
  passed over.
- A symbol whose play-out start is after E + 40 is never passed over.
- A symbol whose play-out start falls between the bounds is either the new head or passed over. The
  testbench must accept both. In both cases it is played whole or its allocation is counted in
  ``MISSING``, never both and never neither.

Every symbol from the one after the old ones up to the new head is passed over and counted in
``MISSING`` as described above. The new head starts at its play-out start, or, when that has passed by
the time the head is chosen, at most 128 cycles after E. The count waits until every DL section taken
from its queue before the hold has been written, so the new head can start up to 400 cycles after D
instead. A head that starts late is judged against its deadline like any other symbol.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Beam commit write completing before, in, or after the boundary cycle of its target slot
     - before: applied at that boundary; in or after: applied at the next boundary, late flag set
   * - Weight write or second commit while a commit is pending
     - ``PSLVERR``, nothing changes
   * - APB weight write against play-out or capture reads
     - the reads go first, the write waits (``PREADY`` low)
   * - C-plane section against the play-out start of its first symbol
     - a section arriving after air − close is rejected late; one accepted in time is in the table
       before play-out starts, by the close − playout rule
   * - Duplicate PRB
     - the first kept copy wins, later ones are dropped and counted
   * - U-plane PRB before its C-plane section
     - kept if its window and ring allow, played if the section arrives in time
   * - Two sections of one stream that overlap
     - the earlier arrival wins, the later one is rejected
   * - Two uplink packets with equal deadlines
     - round-robin over streams, order free
   * - ``CAR_CFG`` write while earlier slots still use the old value
     - slots before s_w + 2 keep the old value
   * - ``CAR_CFG`` write that changes the slot of a queued section, completing before, in, or after
       the cycle in which that section leaves its record queue
     - before: the section's PRB range and layer are tested against the new configuration and it is
       rejected as ``DL_REJ_RANGE`` or ``UL_REJ_RANGE`` if they no longer fit; in or after: they are
       tested against the previous configuration
   * - ``CAR_CFG`` write due to take effect in the cycle a queued section of that carrier would leave
       its record queue
     - the section leaves one cycle later and is tested against the new configuration
   * - ``CAR_CFG`` write that shrinks a carrier, removes a layer or disables the carrier for a slot
       that already holds accepted DL sections
     - the sections keep their allocation, and their PRBs outside the new configuration are not
       played and are counted in ``MISSING`` when their symbol has been read or is passed over
   * - Time step against a UL section leaving its record queue
     - a section that leaves in cycle N + 1 or earlier meets the consumer's slot before the step, one
       that leaves in N + 2 or later the slot after it (see "Time step against a queued UL section")
   * - UL section leaving its record queue in cycle T against the ``o_sym_strobe`` pulse in cycle E
       that ends its first symbol
     - T ≥ E + 2: rejected as ``UL_REJ_LATE``; T ≤ E − 16: sent in full; between: rejected as
       ``UL_REJ_LATE`` at the end of its checks or sent in full (see "Time step against a queued UL
       section")
   * - Time step against the first beat of a radio RX packet, with N the first cycle of the stepped
       time
     - N − 4 or earlier: captured with the time before the step, and its packets not yet passed to
       egress counted in ``STEP_DISCARD``; N − 3 to N − 1: discarded and counted in
       ``UL_SYM_DISCARD``; N or later: mapped with the stepped time (see "Time steps")
   * - ``CAR_CFG`` write that changes the slot of a UL carrier-symbol, completing before, in, or
       after the cycle in which the first beat of its radio RX packet is presented
     - before or in: capture and its packets use the new configuration; after: they use the previous
       one, and a section that does not fit it is dropped whole and counted in ``TX_DROP_GRANT``
   * - ``ETH_MTU`` change (the ``ETH_SA_HI`` write that commits it) completing before, in, or
       after the cycle in which the first beat of a UL carrier-symbol's radio RX packet is presented
     - before or in: the carrier-symbol's sections are split at the new MTU; after: at the previous
       one. Packets already made are never split again (see "Packets")
   * - ``vlan_en`` change (the ``ETH_SA_HI`` write that commits it) completing before, in, or after
       the cycle in which the first beat of a UL carrier-symbol's radio RX packet is presented
     - before or in: the carrier-symbol's packets take the new setting for their length, pacing,
       window checks and tag; after: the previous one (see "Packets")
   * - ``SHAPER_BUCKET`` write below the rounded frame of a packet that waits in the transmit
       scheduler
     - the packet is dropped when it reaches the head of the deadline order, counted in
       ``TX_DROP_GRANT`` with ``IRQ_STATUS.TX_DROP``, and the packets behind it go on
   * - Forward time step against a UL frame in the egress store or at its release, with N the first
       cycle of the stepped time
     - released in cycle N + 1 or earlier: sent whole and judged in the time before the step;
       later: judged in the stepped time and dropped whole if late. A first beat on MAC TX before N
       shows the first case, one in N + 430 or later the second, and one between either (see "Time
       steps")
   * - ``CAR_CFG`` write to a carrier whose previous change has not yet taken effect
     - ``PSLVERR`` in the normal wait states, nothing changes but ``STATUS.REASON`` (14) and
       ``IRQ_STATUS.CAR_PENDING``
   * - Time step while a symbol plays on radio TX
     - the symbol plays whole, and each of its packets still open in cycle N + 2 counts in
       ``UNDERRUN`` if the stepped "now" has reached its deadline (see "Play-out across a step")
   * - Time step shortly before the play-out start of the new head while an old symbol is still on
       radio TX
     - the head is chosen once the old symbol has been read, at the latest in cycle E + 40 or 340
       cycles after the old symbol started, whichever is later. A
       symbol whose play-out start passes before then is passed over and counted in ``MISSING``,
       and the head starts at its play-out start or at most 128 cycles after E, or 400 cycles
       after D while a DL section taken from its queue before the hold is still being written
   * - DL section leaving its record queue in cycle T against the start of its first symbol in
       cycle S
     - S ≤ T − 2: rejected as ``DL_REJ_LATE``; S ≥ T − 1: not rejected by this test (see "Play-out
       head against a queued DL section")
   * - Forward time step that passes over the first symbol of a queued DL section due to leave its
       queue in cycle T
     - T ≤ N − 1: accepted and its passed-over PRBs counted in ``MISSING``; T ≥ D: rejected as
       ``DL_REJ_LATE`` (``DL_REJ_SLOT`` if its slot has left the table); between: either
   * - U-plane PRB of symbol m + 6 while symbol m, started before a time step, is still read
     - counted ``EARLY``, because m keeps the head until its ring slots are freed
   * - PPS at the frame-ID wrap
     - not a time step

Interrupt
---------

``o_irq`` is the OR of ``IRQ_STATUS`` bits that are set in ``IRQ_ENABLE``. Status bits are sticky and
cleared by writing 1. The bits and the counters are listed in "Gascoyne-FH registers".
