Egress
======

``gfh_egress`` turns each granted UL packet into an Ethernet frame, holds it in a 16 KB frame store in
the core domain, releases it into a small clock-crossing FIFO after a second window check, and sends it
on the MAC TX port, where the sequence ID is written in. It has four parts:

- ``gfh_egr_builder`` takes grants, builds the header, reads the PRBs from the capture buffer and packs
  the bytes into 128-bit store words through a byte realigner. ``gfh_egr_sym_split`` inside it turns
  the symbol index into frame, subframe, slot and symbol.
- ``gfh_egr_store`` holds the frame store (one ``gfh_ram_sp`` of 1,024 × 128 bits), the queue of
  frames with their length and deadline, the release check and the release into the crossing FIFO. It
  also tracks which released frames have left.
- ``gfh_async_fifo`` (16 beats) carries 64-bit beats and a 9-bit sideband into the MAC domain.
- ``gfh_egr_mac_side`` drives the MAC TX port from an output register, stamps the sequence ID, counts
  the frames the MAC completes and ends a frame early, after a core reset or when its first beat has
  waited too long at the port.

Types and sizes shared by these modules are in ``gfh_egr_pkg``.

Interfaces
----------

.. list-table::
   :header-rows: 1

   * - Ports
     - Use
   * - ``i_grant_valid``, ``i_grant``, ``o_grant_ready``
     - valid/ready. The grant must stay stable while it waits. ``o_grant_ready`` is low in reset and in
       the first cycle after it.
   * - ``o_buf_req`` ... ``i_buf_data``
     - request/grant. A request holds its address until ``i_buf_gnt``, and the word arrives
       ``CAPBUF_RD_LAT`` (2) cycles after the grant cycle. Only the words a PRB needs are read
       (4 at w = 9, 6 at w = 16).
   * - ``o_departed_beats``
     - beats taken by the MAC side, straight from ``o_wr_read_inc`` of the crossing FIFO
   * - ``o_rel_drop``, ``o_rel_drop_beats``
     - beats that will never depart: a frame dropped at release, or the beats lost when the MAC domain
       is reset (see below). Each granted beat is reported once, as departed or here.
   * - ``o_store_free``
     - free store bytes, 16 × free words. Words are taken when a grant enters the builder.
   * - ``o_mac_tx_*``
     - AXI4-Stream, registered outputs
   * - ``o_cnt_inc``, ``o_irq_evt``
     - ``TX_DROP_RELEASE`` per stream (release drops and cut frames), ``TX_FRAMES``, ``TX_RESET_LOSS``
       and ``IRQ_TX_DROP`` (release drops only)

Building a frame
----------------

A grant is taken into a register, where its store words (ceil(L / 16)) are computed. It moves on
when the descriptor queue (2 entries) has room and the store can reserve its words and one of the 16
frame slots. The symbol split starts at the same time and takes 6 cycles: four radix-4
subtract-compare stages give the frame number, a fifth counts groups of four slots and the sixth the
slot, which leaves the symbol as the remainder.

The tag setting comes with the grant. Capture took it with the MTU for the packet's carrier-symbol,
and the scheduler sized, paced and checked the packet with it, so the frame always has the granted
length. The current ``vlan_en`` is not used here. ``a_grant_length`` checks the granted length
against the frame built with the grant's setting, and ``a_header_tag`` checks the TPID in a tagged
header.

The sequencer issues one token per cycle, each carrying up to 8 bytes in frame order:

1. Header tokens, 4 untagged (8, 8, 8, 6 bytes) or 5 tagged (8, 8, 8, 8, 2). The first holds the
   destination address and the top of the source address from the configuration, and the rest of the
   source address, tag and Ethertype are copied in that cycle, so one frame never mixes two settings.
2. Payload tokens, one per capture buffer word. Each waits for ``i_buf_gnt``. All but the last word of
   a PRB give 8 bytes and the last gives the rest of 1 + 3w (or 48).
3. One end token.

Every token passes a two-stage delay so that it reaches the realigner together with its buffer word.
The realigner keeps up to 15 bytes and the fill level. Each token is shifted to the fill level and
merged. A full word goes to the store and the spill stays. The end token writes the partial word,
if any. Bytes above the fill level are masked rather than cleared, so the last word of a frame is zero
past its end, which also provides the padding to 60 bytes.

A full word needs 16 bytes from at most 8 a cycle, so the builder writes the store at most every other
cycle, plus once more at the end of a frame. At w = 9 it moves 7 bytes a cycle against the 5.09 of the
line.

Frame store
-----------

Frames sit back to back in the store as a ring of 128-bit words. Byte 16n + i of a frame is at word n,
bits [8i + 7:8i]. Each frame owns exactly the words reserved for it. A write past them is dropped and a
short frame still advances the write base by its reservation, so a frame whose content disagrees with
its granted length cannot disturb its neighbours. Assertions flag both cases.

The frame queue has 16 slots with the length, reserved words, deadline, stream and tag flag. A slot is
filled at reservation, marked complete when the builder's end token is written, and freed at release.

The single RAM port goes to builder writes first. Release reads take the other cycles.

Release
~~~~~~~

The head frame is released when it is complete, its window check is ready, the crossing FIFO is
open, which means out of reset on both sides and holding at most 12 beats, and the MAC has taken the
first beat of the previous frame. The FIFO state is registered first, with the beat written in that
cycle counted, to keep the pointer synchronizers off the decision path.

The MAC side reads the second beat of a frame only after the MAC has taken the first, so we know the
first beat has left once the synchronized read position is two past the frame's start. A frame
therefore never waits in the FIFO behind a first beat, which the MAC may hold for any time, and at
most the rest of one started frame is ahead of it. The condition only matters behind a frame of
13 beats or less, because behind a longer one the FIFO level alone implies it.

A frame is dropped when now + cycles(L + 24) + guard is past its deadline, compared modulo P and
folded to ±P/2 as ``time_diff`` does. We compute the head frame's latest release time,
deadline − cycles(L + 24) − guard modulo P, in five pipeline stages, and compare it with now in two
more. The comparison uses now two cycles before the decision, and the latest time is moved two
cycles earlier to match, so the decision is exact. cycles(b) uses a constant multiply that is exact
for every 14-bit length::

  cycles(L + 24) = ((L × 1610 + 46845) + ((L × 1255 + 1448) >> 11)) >> 13

The check of the next head starts when the previous one leaves, so it is ready long before the
previous frame has been written out.

A late frame is dropped whole. Its words are freed, ``TX_DROP_RELEASE`` of its stream and
``IRQ_TX_DROP`` count it, and ``o_rel_drop`` reports ceil(L / 8) beats. It takes no sequence ID.

A released frame is read two words ahead. Beats go to the FIFO once two words are queued, one beat per
cycle while the FIFO has room, so the first beats of a frame never wait for a delayed read. The core
side supplies 1 beat per core cycle against 0.64 per core cycle taken by the MAC, so a frame never
runs dry once started. Beat 2 carries the stamp flag, the tag flag and the stream, and the last beat
the byte count of ``tkeep``.

MAC side
--------

A beat is loaded into the output register when the register is empty or the MAC takes the beat on it.
On the stamp beat the stream's 8-bit counter replaces byte 16 of the frame (lane 0), or byte 20 when
tagged (lane 4). The counter of a stream advances when the MAC takes a ``tlast`` without ``tuser``.
The 8 counters are reset only by ``i_mac_rst_n``.

A counter runs in every cycle in which the beat on the port is the first beat of a frame and
``tready`` is low. In the 129th such cycle the frame is marked overdue. When the MAC takes that first
beat, the output register is loaded with the abort beat instead of the second beat (``tlast`` = 1,
``tuser`` = 1, ``tkeep`` all ones, data zero). The rest of the frame is then popped from the FIFO
without being presented, up to and including its last beat, at one beat per MAC cycle whatever
``tready`` does. The read pointer thus moves past the whole frame, and the scheduler sees its beats
depart as usual. The next frame is loaded once the last beat has been popped.

Departures and counters
-----------------------

The core side counts beats written into the crossing FIFO and beats reported by its synchronized read
pointer. A beat counts as departed when the MAC side takes it from the FIFO into its output register,
at most one beat before the MAC takes it.

Frames are counted where the MAC takes them. The MAC side counts completed frames (a ``tlast`` taken
without ``tuser`` while the MAC domain is out of reset) in a 2-bit Gray count, which the core side
reads through ``gfh_sync2_bus``. Frames are at least 8 beats long, so the count moves at most once every
8 MAC cycles and the faster core clock sees every step. Each frame written whole into the FIFO is
tracked with its end position and stream, oldest first, and leaves the tracker once:

- on a step of the completion count, counted in ``TX_FRAMES``;
- when the read position passes its end after the MAC side cut it, counted in ``TX_DROP_RELEASE`` of
  its stream;
- when a MAC-domain reset ends while it is still tracked, counted in ``TX_RESET_LOSS``.

A normal frame therefore stays tracked while its last beat waits at the port. A frame is released only
after the MAC has taken the first beat of the frame in front, by which time the one before that has
completed and its step has arrived, because the step takes one register less than the read pointer
and leaves the MAC side at least one MAC cycle earlier. The tracker thus holds at most two frames.

A count step with nothing tracked is dropped. Such steps only come after a core reset, while the
MAC side's count is being cleared and before the FIFO has opened again.

The step passes two synchronizer stages and the event register before it reaches ``o_cnt_inc``, and
the counter bank registers the increment before it adds it. A frame is therefore in ``TX_FRAMES`` at
the fifth core clock edge after the MAC clock edge that took its ``tlast``, or the sixth when a
synchronizer stage resolves late, which the specification's bound of 8 cycles for a read covers.

Each cut crosses to the core side as one pulse through ``gfh_pulse_sync``, registered once more there,
and sets a pending flag that the next frame to leave the tracker takes. The pairing is exact because
of the order of events in the MAC domain. The cut comes when the MAC takes the first beat, and at
least 7 more beats are popped before the read pointer passes the end of that frame. The frame in
front completed at least 129 MAC cycles before the cut. Both margins are far above the few cycles by
which the synchronizer paths can differ. The pulse is ignored while no released frame is in flight
or the MAC side is in reset, which removes the stray pulse a reset of either side can produce.

Resets
------

MAC domain alone
  The FIFO's write side sees the read side's reset flag and holds. On the first cycle of the flag we
  count the frame being released, if any, in ``TX_RESET_LOSS``, and ``o_rel_drop`` reports the beats
  written but not departed plus those of that frame not yet written. The rest of a frame being
  released is skipped in the store. The tracked frames wait for the flag to fall, and those still
  tracked then are counted in ``TX_RESET_LOSS``. This includes a frame whose last beat waited at the
  port. The wait is needed because the completion count has its own synchronizer, so the step of a
  frame taken in the MAC cycle before the reset can arrive a few core cycles after the flag. The
  flag stays up for at least the round trip of the FIFO's reset handshake, about 8 core cycles. The
  MAC reset does not touch the completion count, because no frame can complete while it lasts.
  Frames not yet released stay in the store and go out once the FIFO has restarted. Sequence counters
  restart at 0.

Core domain alone
  The store, queues and counters are cleared. The MAC side sees the core's reset flag, and the FIFO
  presents nothing more. If a frame is in progress at the port, the MAC side adds one beat once the
  beat on the port has been taken: ``tlast`` = 1, ``tuser`` = 1, ``tkeep`` all ones, data zero. The
  frame takes no sequence ID. A frame whose last beat already sits in the output register completes
  normally. The need for the abort beat is held until it is loaded, because the FIFO can restart while
  the MAC still holds the beat on the port, for instance a first beat that waits. A reset during the
  read-out of a cut frame ends the read-out, since the FIFO has dropped the rest of the frame, and the
  abort beat of that frame is already loaded.

  The core's reset flag, as seen on the MAC side, clears the completion count and marks the beat on
  the port as stale. The mark stays until the port is empty or a ``tlast`` is taken, and a frame that
  completes under it is not counted, although it takes its sequence ID. It was released before the
  core reset and is no longer tracked. A new frame can only be loaded once the port is empty or a
  ``tlast`` is taken, so no frame that starts after the reset is marked. The steps of clearing the
  count reach the core side before the FIFO's reset echo, and are dropped since nothing is tracked
  yet.

No grant, buffer grant or FIFO beat is accepted while the logic behind it is in reset.

A cut frame still being read out at a MAC-domain reset counts in ``TX_RESET_LOSS`` rather than
``TX_DROP_RELEASE``.

MAC stalls and the guard
------------------------

While ``tvalid`` is low or a first beat waits, the MAC may hold ``tready`` low for any time. After the
first beat of a frame has been taken it may hold it low for at most 256 MAC cycles until ``tlast``. A
first beat that waits more than 128 MAC cycles ends its frame as described above, so a frame that
completes has waited at most 128 cycles at its first beat and 256 after it.

After the release check a frame can still wait for up to 13 beats ahead of it, the in-frame allowance
of the frame in front (its first beat has been taken before the release), its own 128 + 256 cycles and
about 11 core cycles of release latency. The 24-byte overhead in the projection gives back about
2 beats. That is 640 MAC cycles (1,638 ns) of stalls and about 1,680 ns in all, so the guard must be
at least 1,700 ns, and the reset value of 2,000 ns is enough. ``ul_mac_stall`` checks that no frame
leaves late under backpressure inside frames and 50 us stalls between frames.

The same bound gives R of the interface specification, the time from a release to the first beat
of that frame on the port, for a frame released around a time step. The release check in cycle t
uses now of cycle t − 2, so a release in cycle N + 1 or earlier is judged in the time before the
step. Ahead of the new frame are at most 13 beats of the frame in front, which may stall for its
remaining 256 MAC cycles, 269 MAC cycles or 424 core cycles in all. The store-to-port path of about
16 core cycles (up to 3 cycles of reads lost to builder writes, then the FIFO pointer synchronizer)
runs inside that. A first beat in cycle N + 426 or later therefore belongs to a frame judged in the
stepped time, and the specification gives R = 430 to leave room for sampling MAC edges in core
cycles.

Without the release condition on the previous first beat, a frame of 12 beats or less could be queued
whole in the FIFO together with the tail of the frame before it, and the guard would have to cover that
frame as well.

Throughput
----------

The costs per frame below are in core cycles at w = 9, with the MAC always ready. The port itself
takes one beat per MAC cycle, 12.6 core cycles for an 8-beat frame and 28.3 for an 18-beat one.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cost per frame
     - Frames per us
   * - builder, p PRBs
     - 5 + 4p (21 at 4 PRBs, 25 at 5)
     - 29 and 25
   * - store release, 14 beats or more
     - beats + 5
     - 27 at 18 beats
   * - store release, 8 beats
     - about 17, set by the first-beat condition
     - about 37
   * - MAC side
     - one beat per MAC cycle, no gap between frames
     - 21.7 at 18 beats, 17.8 at 22

Behind a frame of 14 beats or more the FIFO level alone holds back the next release, the next
frame is primed before the FIFO runs dry, and the port is full. Behind a shorter frame the release
waits for the round trip of the first beat through both pointer synchronizers, so back-to-back
60-byte frames fill about three quarters of the port. The builder loses up to one payload cycle in
six while capture writes the bank it reads.

A symbol of 64 sections of 4 and 5 PRBs on each of the 8 streams is 512 frames and 9,760 beats,
which the port carries in 25.0 us of the 35.68 us symbol period (28.4 us with preamble, FCS and gap
on a real 25GbE MAC). ``ul_small_frames`` checks this load.

Latencies
---------

These are the latencies of the pipeline with the unit idle and the MAC ready.

.. list-table::
   :header-rows: 1

   * - Item
     - Core cycles
   * - Grant to header ready (symbol split done)
     - 8
   * - Grant to frame complete in store, 1 PRB at w = 9
     - 19
   * - Frame complete to release decision
     - 1
   * - Release decision to first beat on the MAC port, through the crossing FIFO
     - 10 to 11

Verification
------------

Egress has no testbench of its own. The top-level scoreboard compares every egress frame, header and
payload, with the model and checks that sequence IDs are consecutive per stream and that no frame
leaves after its deadline. ``eth_vlan`` checks tagged frames, ``ul_mtu_split`` and ``ul_jumbo`` the
frame lengths, ``ul_mac_stall`` the release drops and the frames cut after a first beat that waited, and
``reset_mac_traffic`` and ``reset_core_traffic`` the resets of each domain alone. ``ul_vlan_change``
checks frames built with the tag setting of their packet, and ``ul_step_frames`` frames in the store
and at the port across forward steps, judged by R. Synthesis and timing figures of this unit are in the synthesis note (``make synth``).
