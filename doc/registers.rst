Gascoyne-FH registers
=====================

Software sees Gascoyne-FH through one APB4 slave on the core clock, with an 18-bit byte address and
32-bit data. The address space holds two weight windows and one register page. The C header
``include/gfh_regs.h`` carries every address, field position, reset value and code in this document.

.. list-table:: Address space
   :header-rows: 1

   * - Byte address
     - Contents
   * - 0x00000 to 0x0FFFF
     - DL beam weights, ``BEAM[c, id, ant]``
   * - 0x10000 to 0x1FFFF
     - UL beam weights
   * - 0x20000 to 0x200A4
     - registers, and an address in it that holds no register is unmapped
   * - 0x20400 to 0x205FC
     - counters 0 to 127
   * - anything else
     - unmapped

Access
------

Every access has at least two wait states, so ``PREADY`` rises no earlier than the third cycle of the
access phase. Read data is registered and valid with ``PREADY``. A write takes effect at the end of the
cycle in which ``PREADY`` is high, so an access that follows sees it.

.. list-table:: Access length in access-phase cycles, including the ``PREADY`` cycle
   :header-rows: 1

   * - Access
     - Cycles
   * - register or counter read, write of a word that is not checked or converted, ``BEAM_COMMIT``
       or ``UL_BEAM_COMMIT`` write
     - 3
   * - any access that ends with ``PSLVERR``
     - 3
   * - ``TIME_POS`` read
     - 7
   * - write of a window or rate word that is not a commit word
     - 9
   * - ``CAR_CFG``, ``SHAPER_BUCKET`` or ``ETH_SA_HI`` write
     - at most 26
   * - ``WIN_DL_PLAYOUT`` or ``WIN_UL_GUARD`` write
     - at most 30
   * - weight read or write
     - 6 to 13

``PREADY`` is therefore low for at most 29 cycles in any access. A weight access waits only while
play-out or capture reads its weight store, and those reads take at most 4 consecutive cycles in
every 24 (one PRB), so an access meets at most one such burst.

``PSLVERR`` is set with ``PREADY`` in these cases, and the access then changes nothing except where the
last column says so.

.. list-table:: Error responses
   :header-rows: 1

   * - Access
     - Side effect
   * - address unmapped or not word aligned
     - none
   * - write with ``PSTRB`` other than 0xF
     - none
   * - write to ``ID``, ``STATUS``, ``TIME_CYCLE`` or ``TIME_POS``
     - none
   * - ``BEAM_COMMIT`` or ``UL_BEAM_COMMIT`` write with a target slot of 5,120 or more
     - none
   * - weight write, or commit write, while that direction's commit is pending
     - ``STATUS.REASON`` = 13, ``IRQ_STATUS.COMMIT_ERR`` set
   * - ``CAR_CFG`` write to a carrier whose previous change is pending
     - ``STATUS.REASON`` = 14, ``IRQ_STATUS.CAR_PENDING`` set

A configuration write that fails its check ends without ``PSLVERR``. Its outcome is in ``STATUS``.
``PSTRB`` is ignored on reads and ``PPROT`` is ignored.

Register map
------------

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Group
   * - 0x20000
     - ``ID``
     - RO
     - 0x47464801
     -
   * - 0x20010
     - ``CAR_CFG0``
     - RW
     - 0x09081000
     - own word
   * - 0x20014
     - ``CAR_CFG1``
     - RW
     - 0x09081000
     - own word
   * - 0x20020
     - ``WIN_DL_OPEN``
     - RW
     - 125,000
     - WIN_DL
   * - 0x20024
     - ``WIN_DL_CLOSE``
     - RW
     - 40,000
     - WIN_DL
   * - 0x20028
     - ``WIN_DL_PLAYOUT``
     - RW
     - 30,000
     - WIN_DL, commit word
   * - 0x20030
     - ``WIN_UL_OPEN``
     - RW
     - 125,000
     - WIN_UL
   * - 0x20034
     - ``WIN_UL_CLOSE``
     - RW
     - 0
     - WIN_UL
   * - 0x20038
     - ``WIN_UL_TXWIN``
     - RW
     - 55,000
     - WIN_UL
   * - 0x2003C
     - ``WIN_UL_GUARD``
     - RW
     - 2,000
     - WIN_UL, commit word
   * - 0x20040
     - ``SHAPER_RATE``
     - RW
     - 20,000
     - SHAPER
   * - 0x20044
     - ``SHAPER_BUCKET``
     - RW
     - 18,000
     - SHAPER, commit word
   * - 0x20050
     - ``ETH_TYPE``
     - RW
     - 0x000088B5
     - ETH
   * - 0x20054
     - ``ETH_MTU``
     - RW
     - 1,500
     - ETH
   * - 0x20058
     - ``ETH_DA_LO``
     - RW
     - 0
     - ETH
   * - 0x2005C
     - ``ETH_DA_HI``
     - RW
     - 0
     - ETH
   * - 0x20060
     - ``ETH_SA_LO``
     - RW
     - 0
     - ETH
   * - 0x20064
     - ``ETH_SA_HI``
     - RW
     - 0
     - ETH, commit word
   * - 0x20080
     - ``BEAM_COMMIT``
     - RW
     - 0
     -
   * - 0x20084
     - ``UL_BEAM_COMMIT``
     - RW
     - 0
     -
   * - 0x20090
     - ``STATUS``
     - RO
     - 0
     -
   * - 0x20094
     - ``IRQ_STATUS``
     - W1C
     - 0
     -
   * - 0x20098
     - ``IRQ_ENABLE``
     - RW
     - 0
     -
   * - 0x200A0
     - ``TIME_CYCLE``
     - RO
     - 0
     -
   * - 0x200A4
     - ``TIME_POS``
     - RO
     - 0
     -
   * - 0x20400 + 4 i
     - ``COUNTER[i]``, i = 0 to 127
     - RO, write clears
     - 0
     -

Configuration groups
--------------------

The configuration words form six groups. ``CAR_CFG0`` and ``CAR_CFG1`` are groups of one word. Each of
the other groups takes effect when its commit word is written. Writes to its other words are staged.
Staged words are never read back and persist, so a later commit word write uses them again whether the
earlier commit was accepted or rejected. After reset every staged word holds its reset value.

Every write of a commit word, and every ``CAR_CFG`` write, is checked against the whole configuration,
in which the written group has its staged and written values and every other group its active values.
An accepted write makes the group active and sets ``STATUS.REASON`` to 0. A rejected write changes no
active value, sets ``STATUS.REASON`` to the reason code and sets ``IRQ_STATUS.CFG_REJECT``. Reads of
any configuration word return the active value.

Window words are in nanoseconds and are converted once, when written, to core cycles:

  cycles(ns) = floor(ns × 384 / 625)

The rules below and every window in the block use the cycle values. ``SHAPER_RATE`` becomes the token
increment floor(rate_mbps × 10,240 / 3) in bytes per cycle with 24 fraction bits (68,266,666 at the
reset value).

``CAR_CFG0`` and ``CAR_CFG1``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Meaning
   * - 8:0
     - prb
     - 0
     - PRBs of the carrier, 1 to 273, or 0 to disable it
   * - 12:10
     - layers
     - 4
     - layers 0 to layers − 1 are enabled streams, 1 to 4
   * - 19:16
     - ant
     - 8
     - antennas, must be 8
   * - 28:24
     - mant
     - 9
     - BFP mantissa width, 8 to 16 (16 is uncompressed)

The other bits are ignored and read as 0. ``ant`` always reads 8.

The reset values above are those of the full-size build. The ``GFH_LAYOUT_REDUCED`` build of the
layout runs resets layers to its 2 layers per carrier, so both words reset to 0x09080800 there.

Window words
~~~~~~~~~~~~

Each window word is one unsigned field over bits 31:0. A value of 2^24 or more is accepted into the
staged word and fails the check of its commit with ``RANGE``.

.. list-table::
   :header-rows: 1

   * - Word
     - Meaning
   * - ``WIN_DL_OPEN``
     - DL U-plane reception opens this long before the symbol's air time
   * - ``WIN_DL_CLOSE``
     - DL reception closes this long before air time
   * - ``WIN_DL_PLAYOUT``
     - play-out of a symbol starts this long before its air time
   * - ``WIN_UL_OPEN``
     - UL C-plane reception opens this long before the air time of the section's first symbol
   * - ``WIN_UL_CLOSE``
     - UL C-plane reception closes this long before that air time
   * - ``WIN_UL_TXWIN``
     - the packets of UL symbol n must leave by air(n + 1) plus this time
   * - ``WIN_UL_GUARD``
     - margin added to both projections of the transmit window check

Shaper words
~~~~~~~~~~~~

``SHAPER_RATE`` holds rate_mbps over bits 31:0, valid from 1 to 25,000. ``SHAPER_BUCKET`` holds
bucket_bytes over bits 31:0, valid from 1 to 65,535.

Ethernet words
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - ``ETH_TYPE``
     - 15:0
     - ethertype
     - sent in every frame and required of every received frame
   * - ``ETH_TYPE``
     - 31
     - vlan_en
     - send one 802.1Q tag in the UL frames of the carrier-symbols captured from the commit on
   * - ``ETH_MTU``
     - 15:0
     - mtu
     - 1,500 or 9,000, bytes after the Ethernet header and tag
   * - ``ETH_MTU``
     - 31:16
     - tci
     - 802.1Q tag control information (PCP, DEI, VID) as sent
   * - ``ETH_DA_HI``, ``ETH_DA_LO``
     - 15:0, 31:0
     - da
     - destination address bits 47:32 and 31:0
   * - ``ETH_SA_HI``, ``ETH_SA_LO``
     - 15:0, 31:0
     - sa
     - source address bits 47:32 and 31:0

Address bits 47:40 are the first byte on the wire, so 02:00:5e:00:00:01 is written as ``ETH_DA_HI`` =
0x0200 and ``ETH_DA_LO`` = 0x5e000001. Bits that hold no field are ignored and read as 0.

Configuration checks
--------------------

The check uses these quantities of the candidate configuration. Carrier c is enabled when its prb
n_c is not 0. L_c is its layers and w_c its mant. v is vlan_en and J is 1 when mtu is 9,000.

- PRB bytes: pb(w) = 1 + 3w for w below 16, and 48 for w = 16.
- PRBs per packet k(J, w), from the table in the interface specification, section "Packets".
- Packets per symbol and layer: F_c = ceil(n_c / k(J, w_c)).
- Bytes of one frame besides its PRBs on the wire: H = 54 + 4v (Ethernet header 14, tag 4v, message
  header 16, preamble, FCS and gap 24).
- Slot load in bytes: load = sum over enabled c of L_c × (14 × (n_c × pb(w_c) + F_c × H) + 84), where
  84 is one minimum-size C-plane frame per layer and slot.
- Largest frame: frame_max = max(60, over enabled c of 30 + 4v + k(J, w_c) × pb(w_c)).
- Smallest bucket: bucket_min = 8 × ceil(frame_max / 8), the largest frame in whole beats, because
  the shaper spends tokens by the beat.
- Window cycles: open_dl, close_dl, playout, open_ul, close_ul, txwin and guard.

When several rules fail, the lowest code is reported.

.. list-table::
   :header-rows: 1

   * - Code
     - Reason
     - The write is rejected when
   * - 1
     - ``RANGE``
     - a prb is above 273, layers is not 1 to 4, or mant is not 8 to 16 (either carrier), mtu is
       neither 1,500 nor 9,000, a window word of the written group is 2^24 or more, rate_mbps is 0,
       or bucket_bytes is 0 or above 65,535
   * - 2
     - ``ANTENNAS``
     - ant is not 8
   * - 3
     - ``DL_LOAD``
     - load > 1,500,000 (96% of 25 Gb/s over 0.5 ms)
   * - 4
     - 
     - not used, see below
   * - 5
     - ``DL_OPEN``
     - open_dl > 128,448, which is 6 × 21,920 + 3,072 − 6,144 (six short symbols and the 5 us
       deadline lead, less a 10 us margin)
   * - 6
     - ``DL_LATENCY``
     - close_dl − playout < 4,915 (8 us of ingress-to-ring latency)
   * - 7
     - ``DL_PLAYOUT``
     - playout − 3,072 < 24 × (n_0 + n_1) + 64, which is both carriers' beats and the pipeline
   * - 8
     - ``UL_TXWIN``
     - txwin + guard > 39,744, which is 2 × 21,920 − 4,096
   * - 9
     - ``BUCKET``
     - bucket_bytes < bucket_min
   * - 10
     - ``RATE_LOW``
     - rate_mbps × 125 < 2 × load (the shaper carries 62.5 bytes per Mb/s in a slot)
   * - 11
     - ``RATE_HIGH``
     - rate_mbps > 25,000
   * - 12
     - ``UL_OPEN``
     - open_ul > 284,960 (307,200 − 22,240, because the UL section table holds the slot of the last
       ended symbol and the next, so a window must not open before symbol 0 of the slot before it
       has ended), or close_ul > open_ul
   * - 13
     - ``COMMIT_PENDING``
     - not a configuration reason, see "Error responses"
   * - 14
     - ``CAR_PENDING``
     - not a configuration reason, see "Error responses" and "Carrier changes"

Uplink packets carry the carrier's width like downlink ones, so the UL slot load has the same formula
and value as the DL load. The block therefore has no separate uplink load check, and code 4 is
not used. A rate_mbps above 65,535 is treated as 65,535, which fails ``RATE_HIGH`` as any value above
25,000 does.

A bucket of bucket_min or more covers every frame made under the configuration it is checked with. A
packet made before a change of ``ETH_MTU``, ``vlan_en``, ``CAR_CFG`` or ``SHAPER_BUCKET`` can still
need more, and is then dropped at grant and counted in ``TX_DROP_GRANT`` (see the interface
specification, section "Packets").

The 4,915 cycles of ``DL_LATENCY`` are the drain of a full 16 KB ingress store at 8 bytes per cycle
(2,048) and the section-table writes of a full stream queue (2,867).

As an example, the bring-up writes ``CAR_CFG0`` = 273 PRB, 4 layers, ant 8, mant 9, then ``WIN_DL`` =
125,000, 40,000 and 30,000 ns, then ``SHAPER`` = 20,000 Mb/s and 18,000 bytes. All three are accepted.

.. list-table:: Bring-up figures
   :header-rows: 1

   * - Quantity
     - One carrier
     - Both carriers
   * - k, F, pb
     - 53, 6, 28
     - 53, 6, 28
   * - load (bytes per slot)
     - 446,544
     - 893,088 (57% of the port)
   * - playout − 3,072 against 24 × (n_0 + n_1) + 64
     - 15,360 against 6,616
     - 15,360 against 13,168
   * - rate_mbps × 125 against 2 × load
     - 2,500,000 against 893,088
     - 2,500,000 against 1,786,176
   * - frame_max and bucket_min
     - 1,514 and 1,520
     - 1,514 and 1,520
   * - bucket_bytes against bucket_min
     - 18,000 against 1,520
     - 18,000 against 1,520

Carrier changes
~~~~~~~~~~~~~~~

An accepted ``CAR_CFG`` write in time-base slot s_w, taken in the cycle in which ``PREADY`` is high,
applies to slots s_w + 2 (modulo 5,120) and later. Earlier slots keep the previous value. The change is
pending until the time base has passed slot s_w + 2, which is at the slot boundary into s_w + 3 or at a
time step that moves past it. ``STATUS.CAR_PENDING`` shows the pending state of each carrier, and the
bit clears one cycle after the time base leaves slot s_w + 2.

A ``CAR_CFG`` write to a carrier whose previous change is still pending is refused with ``PSLVERR`` in
3 cycles, is not checked, and changes nothing except ``STATUS.REASON`` (14) and
``IRQ_STATUS.CAR_PENDING``. Firmware polls ``STATUS`` and writes again once the bit is clear. A
``STATUS`` read and a ``CAR_CFG`` write both take the pending state in the second cycle of their access
phase, so a write that follows a read showing the bit clear is not refused. Before the block locks, a
``CAR_CFG`` write applies at once and is never pending.

Beam weights
------------

The weight windows hold one 32-bit word per carrier c, beam ID and antenna:

  address = base + c × 0x8000 + id × 0x20 + ant × 4

with base 0x00000 for DL and 0x10000 for UL. Each word holds the weight of one antenna, I in bits 15:0
and Q in bits 31:16. Shadow copies, commits and their timing are described in the interface
specification, section "Beam weights". An access waits, with ``PREADY`` low, until the weight store
acknowledges it.

``BEAM_COMMIT`` and ``UL_BEAM_COMMIT`` start a commit of their direction.

.. list-table::
   :header-rows: 1

   * - Bits
     - Write
     - Read
   * - 12:0
     - target slot, 0 to 5,119
     - last accepted target slot
   * - 31
     - ignored
     - commit of this direction pending

Bits 30:13 are ignored on write and read as 0.

Status and interrupts
---------------------

.. list-table:: ``STATUS``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - reason
     - code of the last checked configuration write (0 if accepted), 13 after a refused weight
       access or commit, or 14 after a refused ``CAR_CFG`` write
   * - 8
     - locked
     - the time base has locked to PPS
   * - 9
     - dl_pending
     - a DL beam commit is pending
   * - 10
     - ul_pending
     - a UL beam commit is pending
   * - 12:11
     - car_pending
     - bit 11 + c: a ``CAR_CFG`` change of carrier c is pending

``IRQ_STATUS`` bits are sticky. They are set by the events below and cleared by writing 1. An event in
the same cycle as the clearing write leaves the bit set. ``IRQ_ENABLE`` has the same layout and resets
to 0. Bits 31:11 of both are ignored on write and read as 0. ``o_irq`` is high one cycle after a bit is
set in both registers.

.. list-table:: Interrupt bits
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - ``CFG_REJECT``
     - a configuration write is rejected
   * - 1
     - ``LOCK``
     - the first PPS after reset locks the time base
   * - 2
     - ``TIME_STEP``
     - a PPS reloads the position (time step)
   * - 3
     - ``DL_LATE_COMMIT``
     - a DL beam commit applies later than its target slot
   * - 4
     - ``UL_LATE_COMMIT``
     - a UL beam commit applies later than its target slot
   * - 5
     - ``COMMIT_ERR``
     - a weight write or commit is refused because a commit is pending
   * - 6
     - ``UNDERRUN``
     - a DL symbol is not complete 5 us before its air time
   * - 7
     - ``ING_DROP``
     - an ingress frame is dropped and counted in ``ING_DROP`` or ``MAC_ERROR``
   * - 8
     - ``TX_DROP``
     - an event counted in ``TX_DROP_GRANT``, or a frame dropped by the window check at release
       (see "Counters")
   * - 9
     - ``SECT_REJECT``
     - a C-plane section is rejected
   * - 10
     - ``CAR_PENDING``
     - a ``CAR_CFG`` write is refused because that carrier's change is pending

Time
----

``TIME_CYCLE`` bits 30:0 hold the core cycle inside the 256-frame period, sampled during the access.
``TIME_POS`` holds the air position, sampled in the same way. Both read 0 before lock.

.. list-table:: ``TIME_POS``
   :header-rows: 1

   * - Bits
     - Field
   * - 31:24
     - frame, 0 to 255
   * - 19:16
     - subframe, 0 to 9
   * - 12
     - slot in the subframe, 0 or 1
   * - 3:0
     - symbol in the slot, 0 to 13

Counters
--------

Counter i reads at 0x20400 + 4 i. Counters are 32 bits wide and saturate at 2^32 − 1. A read does not
clear a counter. A write of any value clears it, and an increment that arrives in the same cycle is
counted after the clear. Indices without a source read 0. Stream s is carrier × 4 + layer.

.. list-table::
   :header-rows: 1

   * - Index
     - Counter
     - Counts
   * - 0
     - ``ING_DROP``
     - frames dropped because the ingress store was full or the frame too long
   * - 1
     - ``MAC_ERROR``
     - frames the MAC marked bad
   * - 2
     - ``NOT_FOR_US``
     - frames of another Ethertype, an unknown stream or a disabled carrier or layer
   * - 3
     - ``CPLANE_DROP``
     - C-plane frames dropped because the record queue was full
   * - 4
     - ``UNDERRUN``
     - DL symbols not complete 5 us before air time
   * - 5
     - ``TIME_STEP``
     - time steps
   * - 6
     - ``STEP_DISCARD``
     - uplink packets discarded by a time step
   * - 7
     - ``MALFORMED``
     - malformed frames whose stream is not known
   * - 8 to 11
     - ``DL_REJ_SLOT``, ``DL_REJ_LATE``, ``DL_REJ_OVERLAP``, ``DL_REJ_FULL``
     - DL sections rejected, by reason
   * - 12 to 15
     - ``UL_REJ_SLOT``, ``UL_REJ_LATE``, ``UL_REJ_OVERLAP``, ``UL_REJ_FULL``
     - UL sections rejected, by reason
   * - 16
     - ``RX_FRAMES``
     - frames committed to the ingress store
   * - 17
     - ``TX_FRAMES``
     - frames completed at the MAC TX port, as the interface specification defines them under
       "MAC TX counters"
   * - 18
     - ``RX_RESET_LOSS``
     - ingress frames cut by a reset
   * - 19
     - ``TX_RESET_LOSS``
     - released egress frames that a MAC-domain reset kept from completing
   * - 20
     - ``DL_REJ_RANGE``
     - DL sections rejected by the section table because their PRB range, layer or width does not
       fit the carrier configuration of their slot
   * - 21
     - ``UL_REJ_RANGE``
     - UL sections rejected by the section table because their PRB range, layer or width does not
       fit the carrier configuration of their slot
   * - 22
     - ``UL_CPLANE_DROP``
     - UL section records dropped because the table's queue was full
   * - 23
     - ``UL_SYM_DISCARD``
     - UL carrier-symbols received and not captured
   * - 32 + 8 s + 0 to 7
     - ``MALFORMED``, ``SEQ_GAP_C``, ``SEQ_GAP_U``, ``EARLY``, ``LATE``, ``DUPLICATE``, ``MISSING``,
       ``UNSCHEDULED``
     - per DL stream s
   * - 96 + 4 s + 0 to 3
     - ``MALFORMED``, ``SEQ_GAP_C``, ``TX_DROP_GRANT``, ``TX_DROP_RELEASE``
     - per UL stream s

The two transmit drop counters of a UL stream count these events, each once. Only the last case of
``TX_DROP_RELEASE`` leaves ``IRQ_STATUS.TX_DROP`` alone.

.. list-table::
   :header-rows: 1

   * - Counter
     - Counts
   * - ``TX_DROP_GRANT``
     - packets dropped by the transmit window check at grant, packets dropped at grant because their
       frame in whole beats is larger than bucket_bytes, and sections dropped whole because their
       queue was full or they do not fit the configuration that capture took
   * - ``TX_DROP_RELEASE``
     - frames dropped by the window check at release, and frames ended after a first beat that
       waited too long at the MAC port
