Ingress
=======

``gfh_ingress`` takes frames from the MAC RX port, carries them into the core domain, holds each frame
in a 16 KB store until it is complete and good, checks it whole and then routes it. C-plane messages
leave as section records, DL U-plane payload goes to ``gfh_bfp_decomp``, and everything else is
dropped and counted. It has these parts:

- ``gfh_ing_mac_side`` registers the MAC RX port and writes whole frames into the crossing FIFO.
- ``gfh_async_fifo`` (16 beats) carries beats of {data, keep, last, err}, 74 bits, into the core
  domain.
- ``gfh_ing_store`` packs two beats into each 128-bit word of the frame store (one ``gfh_ram_sp`` of
  1,024 × 128 bits), commits or rolls back each frame at its last beat, and queues the committed ones
  in a side FIFO (one ``gfh_ram_1r1w`` of 256 entries) with their length and arrival time.
- ``gfh_ing_fetch`` reads committed frames word by word into a 4-word queue.
- ``gfh_ing_parser`` collects the header words of each frame, hands them to the checks and then
  streams the payload of an accepted DL U-plane frame or skips the rest of the frame.
- ``gfh_ing_check`` checks and classifies every frame in five pipeline stages.
- ``gfh_ing_seq`` keeps the expected sequence ID of every stream and plane.

Types shared by these modules are in ``gfh_ing_pkg``. The decompressor is described at the end.

Interfaces
----------

.. list-table::
   :header-rows: 1

   * - Ports
     - Use
   * - ``i_mac_rx_*``
     - AXI4-Stream without ``tready``, registered on entry. ``tkeep`` is used on the ``tlast`` beat
       only, and must be all ones on other beats.
   * - ``o_cp_valid``, ``o_cp_ul``, ``o_cp_rec``
     - one-cycle pulse per accepted C-plane message, no backpressure. ``o_cp_ul`` marks UL C-plane.
   * - ``o_up_*``, ``i_up_ready``
     - valid/ready. Payload bytes of one accepted DL U-plane message, first byte in ``[7:0]``,
       ``o_up_bytes`` valid bytes (1 to 8). The context (stream, symbol index, start PRB, PRB count,
       width, arrival) is valid with ``o_up_first`` and held until the next message starts.
   * - ``i_exp_ovf``, ``i_exp_ovf_stream``
     - one pulse per DL U-plane frame whose exponent overflows, counted in that stream's
       ``MALFORMED``
   * - ``o_cnt_inc``, ``o_irq_evt``
     - registered, see the counter table

MAC side
--------

The MAC side has no stall. A frame is written into the crossing FIFO only if its first beat finds the
FIFO open. The FIFO closes only while one of its sides is in reset or still completing the reset
handshake, and it then loses what it holds, so the rest of a frame that meets a closed FIFO is dropped
up to its ``tlast``. The core side takes one beat per core cycle against 0.64 per core cycle at line
rate, so the FIFO never fills in operation. An assertion checks this.

Frame store
-----------

Every frame starts at a word boundary. Beat 2n of a frame goes to the low half of word n and beat
2n + 1 to the high half, so frame byte 16n + i sits at bits ``[8i +: 8]`` of word n. A word is written
when its high half arrives or at ``tlast``. Writes have priority on the single RAM port. At line rate
they take about one cycle in three, and the parser reads in the others.

The write pointer runs ahead of a commit pointer. At ``tlast`` the frame is:

- dropped as ``MAC_ERROR`` if ``tuser`` is set,
- dropped as ``ING_DROP`` if a word found the store full (the write pointer 1,024 words ahead of the
  parser's release pointer), if it is longer than 9,022 bytes, or if the side FIFO has no room,
- otherwise committed: the commit pointer moves to the end of the frame and the side FIFO gets the
  word count, the byte length and ``now`` of the cycle in which the last word is written.

A dropped frame is rolled back by moving the write pointer back to the commit pointer. The length limit
is checked on a beat count, so that it is a compare against constants: 1,127 full beats and up to 6
bytes in the last beat. ``IRQ_ING_DROP`` is raised with either drop.

The side FIFO holds up to 256 frames, enough for a store full of minimum-size frames. Its RAM output
register holds the head entry, so an entry can be read in every cycle.

Parser
------

The fetch unit reads the words of each committed frame in order, one read per cycle when the RAM port
is free and the 4-word queue has room. Every read word is released to the store at once, so a long
frame frees its space as it is parsed.

The parser works on the queue head in four modes:

.. list-table::
   :header-rows: 1

   * - Mode
     - Action
   * - header
     - pops the header words: 2 for an untagged frame (bytes 0 to 31), 3 for a tagged one, or fewer
       if the frame ends. The words go to the checks with the length and arrival time.
   * - wait
     - entered only for a DL U-plane message type with words left. Waits for the decision of the
       checks.
   * - stream
     - emits the payload, 8 bytes per cycle from a half word, until the payload length is reached
   * - discard
     - pops the rest of a frame, one word per cycle

The payload starts at byte 30 (word 1, lane 14) untagged and at byte 34 (word 2, lane 2) tagged.
The first beat carries 2 or 6 bytes and every later beat up to 8 from one half word, so four shifts
cover every beat. Padding after the payload is skipped. When the streamer has popped the frame's last
word, the parser already collects the next header while the streamer finishes.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - P1
     - tag detection, Ethertype compare, header alignment, length against 14/18 and 30/34 bytes
   * - P2
     - field ranges, reserved bits, message type, frame × 20, subframe × 2 + slot, PRB bytes of the
       width, start + count
   * - P3
     - slot index, payload length = PRB count × PRB bytes
   * - P4
     - ``car_cfg_for_slot`` of the message's carrier and slot, expected length max(60, header +
       payload), symbol index = slot × 14 + start symbol
   * - P5
     - classification, decision for a waiting parser, record fields

The classification follows the receive checks of the specification. The carrier's range and width are
checked only while the carrier is enabled, because every message for a disabled carrier would
otherwise fail the range check and never reach the not-for-us outcome. A frame too short to hold its
Ethertype is not for us. One that holds the Ethertype but not the whole message header is counted in
the global ``MALFORMED``.

The sequence state (24 entries of a valid bit and an expected ID) is read and written in the cycle
after P5, for accepted frames only. Two accepted frames are at least two cycles apart, so no bypass is
needed.

Counters
--------

.. list-table::
   :header-rows: 1

   * - Counter
     - Counted when
   * - ``RX_FRAMES``
     - a frame is committed into the store
   * - ``MAC_ERROR``
     - ``tuser`` is set at ``tlast`` (takes precedence over a store drop of the same frame)
   * - ``ING_DROP``
     - store full, side FIFO full, or over 9,022 bytes
   * - ``RX_RESET_LOSS``
     - a frame partly in the store is cut by a MAC-domain reset
   * - ``NOT_FOR_US``
     - other Ethertype, disabled carrier or layer
   * - ``MALFORMED``
     - stream byte reserved bits set, message type 3 or above 3, header cut short by the frame length
   * - per-stream ``MALFORMED`` (DL)
     - a DL C-plane or DL U-plane check fails, and once per DL U-plane frame with an exponent overflow
       (both can add in one cycle)
   * - per-stream ``MALFORMED`` (UL)
     - a UL C-plane check fails
   * - ``SEQ_GAP_C``, ``SEQ_GAP_U`` (DL), ``SEQ_GAP_C`` (UL)
     - (received − expected) mod 256 on an accepted frame

Frames that the MAC side drops while the core side is in reset are not counted, because the core's
counters are cleared by that reset.

Resets
------

MAC domain alone
  The crossing FIFO loses its beats. The store sees the MAC reset flag of the FIFO, rolls back the
  frame it was writing and counts it in ``RX_RESET_LOSS``. Frames entirely inside the FIFO are lost
  without a count. After the reset the first beat is taken as the start of a frame. After a reset of
  at least 8 MAC cycles the FIFO is open in the first MAC cycle, so a frame whose first beat arrives
  then is kept (the beat reaches the FIFO a cycle later, from the input register). After a shorter
  reset the FIFO opens a few cycles after the reset ends, and a frame that starts earlier is dropped
  whole.

Core domain alone
  The store, queues, sequence state and decompressor are cleared. The MAC side sees the core's reset
  flag through the FIFO, drops the frame in progress from that beat to its ``tlast`` and drops every
  frame that starts before the FIFO has reopened, a few MAC cycles after the core reset ends. The
  head of a cut frame was in the FIFO or the store, both of which the reset empties, so no error
  beat is needed to close it.

Crossing FIFO handshake
~~~~~~~~~~~~~~~~~~~~~~~

The crossing FIFO restarts both pointers together with a four-phase handshake for each side:

- A side raises its request flag with its reset and holds its pointer at zero.
- The peer, while it sees the flag, holds its own pointer at zero, refuses transfers and echoes the
  flag.
- The flag drops at the end of the reset if the echo has arrived by then, otherwise when it arrives.
  The side moves at once, because the peer stays at zero until it sees the flag fall.
- The side keeps watching the echo until it falls, which ends the handshake.

The flag, the echo and their synchronizers have no reset, so the handshake runs while the reset is
asserted and an echo always follows the flag it answers. For this reason both domains must be reset
together at power-up.

A flag is raised again only after the echo of the previous one has fallen, since otherwise an old
echo could answer a new flag that the peer has not seen. A reset that arrives while the old echo is
still up, shortly after the previous reset, freezes the pointer instead of zeroing it and raises the
flag when the echo falls. A peer that has already seen the old flag fall may still
read or write against the frozen pointer, and it discards those entries when the new flag reaches it.

A side's own reset zeroes its Gray pointer one cycle after its flag rises, and each flag and echo
is bounded at half a period of the clock that launches it (synthesis note, "Clock crossings"). A flag
therefore reaches the peer's first synchronizer flop no later than the pointer jump it announces. The
peer takes the pointer through one register more than the flag, which covers a flag that its
synchronizer takes one edge late, so the peer is closed before the jump reaches its compare.

The echo rises one cycle after the echoing side's pointer is zero and is seen through as many
registers as that pointer. The write side takes the echo only once the read pointer it sees and the
previous sample of it are both zero, because ``o_wr_read_inc`` of the first open cycle is their
difference, and a read pointer whose wires are slow can arrive in the same cycle as the echo. The
power-up load of the flags acts only while the reset lasts, so a write in the first cycle after a
long reset leaves the flag down.

The unit testbench ``fifo`` (``dv/unit/fifo``) runs the FIFO in both clock directions, as in the
ingress and the egress, with every crossing wire delayed within its bound: Gray pointer bits up to
one writing period, flags and echoes up to half a launching period, and a signal that reaches its
first flop at an edge taken either way. A directed pass holds every flag and echo for one more edge
after its longest delay while the pointer bits take none. Both sides are reset alone in mid-traffic,
and the scoreboard checks that every word handed on was written since the last reset, in order and
once, that ``o_wr_read_inc`` counts only reads that were taken, and that the FIFO reopens within the
reset bounds above.

The reset bounds of the specification are the design budget of the handshake: a MAC-domain reset of
at least 8 MAC cycles, at most 12 MAC cycles of closed FIFO after a shorter reset or after a core reset,
and 16 MAC cycles from the end of one MAC-domain reset to the start of the next, so that the old echo
has fallen. ``reset_mac_traffic`` starts a frame in the first MAC cycle after a MAC-domain reset, and
``reset_core_traffic`` one in the first cycle after a core reset.

Throughput
----------

Every stage passes a frame in less time than the MAC port takes to deliver it, whatever the frame
size, so the store does not fill at line rate. The MAC port delivers at most one beat per MAC cycle,
which is 1.573 core cycles for every 8 bytes. These are the costs per frame in core cycles, with the
queue in front of the stage fed.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cost per frame
   * - crossing FIFO
     - one beat per cycle, with no gap between frames
   * - store
     - one RAM write per two beats, commit and side FIFO entry in the cycle after ``tlast``
   * - fetch
     - one word per free RAM cycle, about two cycles in three at line rate. The next descriptor is
       loaded in the cycle of a frame's last read.
   * - checks, sequence
     - one frame per cycle, pipelined
   * - parser, DL U-plane
     - 2 header cycles and 6 waiting for the decision, then one payload beat per cycle, 2 bytes from
       the first word and 8 from each half word after it. The next header is taken while the last
       word is emitted.
   * - parser, other frames
     - one cycle per word
   * - decompressor
     - w + 1, w and w bytes per word against 8 input bytes per cycle, with no gap between frames
   * - jitter buffer
     - one word per cycle, 7 in 8 while play-out reads the bank

The parser is the slowest stage. For untagged frames at w = 9 it compares with the line as follows
(a tag adds one header cycle and 4 bytes).

.. list-table::
   :header-rows: 1

   * - Frame
     - Bytes
     - Line, core cycles
     - Parser, core cycles
   * - DL U-plane, 1 PRB
     - 60
     - 12.6
     - 11
   * - DL U-plane, 4 PRBs
     - 142
     - 28.3
     - 21
   * - DL U-plane, 5 PRBs
     - 170
     - 34.6
     - 25
   * - DL U-plane, 53 PRBs (MTU 1,500)
     - 1,514
     - 298.8
     - 193
   * - C-plane
     - 60
     - 12.6
     - 4, or about 6 while the fetch shares the RAM port with line-rate writes

The store therefore holds only the frame being parsed and the one arriving, far less than the full
store whose drain the ``DL_LATENCY`` rule allows for. A full store of 1-PRB frames would take about
2,800 cycles to drain rather than 2,048, but it cannot build up at line rate. ``dl_small_frames``
sends 512 C-plane frames and then, for 14 symbols, 512 U-plane frames of 4 or 5 PRBs per symbol at
line rate in random order, and checks that none is dropped and the output is bit-exact.

Latencies
---------

With the unit idle, a frame is committed a few core cycles after its ``tlast`` beat at the MAC port,
the FIFO crossing included, and that cycle gives its arrival time. The parser streams 8 payload bytes
a cycle and skips the rest of a frame at 16 bytes a cycle.

.. list-table::
   :header-rows: 1

   * - Item
     - Core cycles
   * - commit to ``o_cp_valid``
     - 13
   * - commit to the first decompressed word of a DL U-plane message
     - 20

The top-level test ``dl_malformed_gap`` checks the receive checks and their counters, ``eth_vlan``
tagged frames, and ``dl_cplane_burst`` checks that back-to-back C-plane frames at line rate, amid
U-plane traffic, are taken without an ingress drop. Synthesis and timing figures of this unit are in the synthesis note (``make synth``).

BFP decompressor
----------------

``gfh_bfp_decomp`` turns the payload byte stream into ``dl_uword_t`` words of 4 REs. Each word needs
a chunk of w bytes (eight w-bit mantissas), and the first word of a PRB also takes the exponent byte
in front of it, so a word consumes w + 1, w or w bytes, and 16 each at w = 16.

Input bytes go into a 32-byte ring at the write pointer. A beat is taken while the ring holds at most
24 bytes and the 4-entry context queue has room, whatever the state of the output. A word is issued
when the ring holds the bytes it needs. Since a word takes at least 8 bytes and at most one word issues
per cycle, the ring never holds more than 23 bytes while the output is ready, so the input is never
stalled then. Issue has the frame context at the head of the context queue, counts words and PRBs,
and pops the context after the last word of the frame.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - issue
     - bytes available, read pointer advance, 24-byte window (three 8-byte groups from the read
       pointer) captured from the ring
   * - S2
     - shift by 0 to 8 bytes to the chunk, exponent byte taken or held for words 1 and 2
   * - S3
     - eight w-bit fields selected by width and sign-extended, overflow flag e > 16 − w
   * - S4
     - m shifted left by e to 31 bits and saturated to 16, into the output or skid register

The window is captured in the issue cycle because the ring bytes it frees may be rewritten from the
next cycle on. The pipeline stops as a whole only when the skid register behind the output register is
full, so its enable comes from a flop. A word appears 4 cycles after it issues, and it issues in the
cycle after its last byte is taken. ``o_exp_ovf`` pulses once per frame, with the first word whose
exponent overflows. ``dl_widths`` checks decompression through the radio output at every width
from 8 to 16, saturation included.
