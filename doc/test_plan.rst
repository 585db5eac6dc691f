Top-level test plan
===================

The top-level testbench drives ``gfh_top`` through its ports only. Behavioural models stand in for the
25GbE MAC, the lower PHY, the board timing block and the APB master, and every expected value comes
from the C reference model over DPI. One Verilator build runs every test, selected with
``+test=<name> +seed=<n>``. A run prints ``PASS <name>`` or ``FAIL <name>: <reason>`` and exits
non-zero on failure. A cycle watchdog ends a hung test as a failure. Runs start from random initial
state (``--x-assign unique --x-initial unique``, ``+verilator+rand+reset+2``).

Testbench
---------

.. list-table::
   :header-rows: 1

   * - Part
     - What it does
   * - MAC model
     - Sends frames at line rate, 8 bytes per 390.625 MHz cycle, back to back or with idle gaps. On
       transmit it applies backpressure of at most 256 low ``tready`` cycles inside a frame, counted
       from the frame's first accepted beat to its ``tlast``, and optionally 50 us stalls between a
       ``tlast`` and the next frame's first beat. A MAC-domain reset cuts the frame in progress, and
       traffic resumes in the first cycle after it.
   * - PHY model
     - Takes every radio TX packet, checks ``tuser``, checks that it ends 5 us before air time and
       that carrier 0 comes first in its symbol period, and compares it bit-exact with the model. On radio RX it sends uplink symbol n a fixed 200 cycles
       after the strobe of symbol n + 1, carrier 0 then carrier 1.
   * - Timing model
     - Drives ``i_tod`` and ``i_pps`` with the setup and hold of the interface specification, keeps
       the testbench's own time (lock, steps, the frame-ID wrap) and checks every symbol strobe
       against it. It starts each symbol's play-out in the model and applies the DL boundary.
   * - APB master
     - Handles wait states, captures ``PSLVERR`` and can start an access in the first cycle after
       a reset.
   * - Scoreboards
     - Radio output per carrier-symbol, bit-exact. Egress frames per stream, header and payload,
       bit-exact, with sequence IDs consecutive modulo 256, no frame after its deadline, and every
       packet of the model either sent or counted as a drop.
   * - Burst check
     - At the MAC TX port, the bytes of every interval stay within rate × interval + bucket. We
       check this with a virtual bucket over all intervals, and report the largest 2 us window.
   * - Assertions
     - AXI4-Stream stability and no gaps inside a packet on radio TX and MAC TX, ``tkeep`` shape,
       radio RX ``tready``, two APB wait states, ``PREADY`` low for at most 29 cycles of any
       access, nothing presented during a reset, one-cycle strobe, known control outputs after
       reset.

The PPS input is asynchronous, so we allow the strobe and ``TIME_CYCLE`` to differ by one cycle from
the testbench's time. Tests keep their frames at least 2 us inside every window edge, because the
arrival time inside the block is a few cycles after ``tlast`` at the MAC port.

Counters that the model predicts are compared after each test. ``TIME_STEP``, ``MAC_ERROR``,
``UNDERRUN`` and ``ING_DROP`` are compared with the testbench's own count of what it sent.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Test
     - Checks
     - Covers
   * - ``time_lock``
     - No strobe and no lock before the first PPS. Lock, strobe timing and order, ``TIME_CYCLE``,
       ``IRQ_STATUS.LOCK`` and ``o_irq``. A PPS that agrees with the running time is not a step.
     - time base
   * - ``time_wrap_pps``
     - Strobes through the frame-ID wrap, which falls on the long-CP symbol 0 of frame 0. A PPS at
       the wrap is not a step.
     - DR1, corner case frame-ID wrap
   * - ``time_step``
     - A forward step of 10 us and a backward step of 40 us in mid-symbol. ``TIME_STEP`` counter,
       ``IRQ_STATUS.TIME_STEP``, strobes follow the new time.
     - corner case time step
   * - ``csr_reset_values``
     - Reset value of every register, counter and a sample of weight words. Read-only words refuse
       writes. Staged group words read their active value until the commit word. Ignored bits read
       0. ``IRQ_STATUS`` write-1-to-clear. Commit register read-back. Counters clear on write.
     - register map
   * - ``csr_reject``
     - Each reject reason from 1 to 12 (4 is not used), from a write that breaks only that rule.
       ``STATUS`` and ``IRQ_STATUS.CFG_REJECT`` match the model's configuration check, which must
       also name the rule the write aims at. No active value changes, and a staged bad word is
       rejected again at the next commit.
     - configuration checks
   * - ``csr_bringup``
     - The bring-up commands of the requirements are accepted and read back.
     - bring-up
   * - ``csr_apb_after_reset``
     - A read and a write in the first cycle after a core reset.
     - reset rule
   * - ``csr_apb_errors``
     - Every ``PSTRB`` other than 0xF, unmapped and misaligned addresses end with ``PSLVERR`` and
       change nothing.
     - APB errors
   * - ``csr_commit_pending``
     - Weight write and second commit while a DL commit is pending end with ``PSLVERR``, reason 13
       and ``COMMIT_ERR``. Reads and the UL direction go on. The commit applies at its boundary, and
       one aimed at a passed slot applies at the next boundary with ``DL_LATE_COMMIT``.
     - beam commit
   * - ``csr_car_pending``
     - Locked, a ``CAR_CFG0`` change is pending in ``STATUS``. A second write, and a bad one, end
       with ``PSLVERR``, reason 14 and ``IRQ_STATUS.CAR_PENDING`` (and ``o_irq`` when enabled) and
       change nothing, while carrier 1 is written. A step into slot s_w + 2 keeps the change
       pending, the boundary into s_w + 3 ends it and the same write is then accepted. A step past
       s_w + 2 ends a change at once. Every write is compared with the model.
     - carrier changes
   * - ``csr_random``
     - 2,000 checked writes on a fixed seed over both carriers and every group and commit word,
       with staged words left out at random and fields drawn at and around every rule's limit
       (nanoseconds next to each cycle limit, PRB counts where the model's outcome changes, rate
       and bucket against the load and largest frame, invalid values). Each write's ``PSLVERR``,
       ``STATUS``, ``IRQ_STATUS.CFG_REJECT`` and the read-back active values match the model,
       and every reason code is reached at least 8 times. Then 48 ``CAR_CFG`` writes while locked,
       next to the boundaries that end pending changes and across forward steps. Every access
       length is checked against the register map.
     - configuration checks, carrier changes
   * - ``csr_access_bound``
     - Both carriers at 273 PRBs with full-band DL and UL sections on all 8 streams. Right after a
       carrier change becomes pending, and while play-out and capture both run, accesses to every
       configuration group, DL and UL weights, commit, status, interrupt, counter and time
       registers repeat for 8,000 cycles. Each access length is checked against its row of the
       register map, and the uplink packets are compared as in ``ul_basic``.
     - APB access bound
   * - ``dl_basic``
     - Bring-up, weights of 4 beams committed, C-plane then U-plane for 2 symbols, 4 layers.
     - downlink path
   * - ``dl_uplane_first``
     - U-plane of 2 symbols before their C-plane.
     - corner case U-plane first
   * - ``dl_phy_backpressure``
     - The PHY holds radio TX ``tready`` low on one cycle in ten. Output stays exact and in time.
     - radio TX flow control
   * - ``eth_vlan``
     - With ``vlan_en`` set, tagged DL frames are received and UL frames leave with the tag.
     - framing
   * - ``dl_random_order``
     - Single-PRB frames of 3 symbols and 4 layers in random order with random gaps.
     - any order within the window
   * - ``dl_widths``
     - Every width from 8 to 16, with full-range samples at 15 and 16 to reach saturation.
     - BFP, numerical exactness
   * - ``dl_missing``
     - PRBs named by a section and never sent are zero-filled and counted ``MISSING``.
     - delivered once or counted missing
   * - ``dl_early_late_dup``
     - Early, late and duplicate PRBs are dropped and counted, the first copy is played.
     - jitter buffer accounting
   * - ``dl_malformed_gap``
     - Wrong length, reserved bit, symbol count, width, PRB range, unknown stream, UL U-plane type,
       other Ethertype, disabled layer, MAC error, a frame over 9,022 bytes and a sequence gap of 3
       are counted where the interface specification says, and good data still plays.
     - receive checks
   * - ``dl_full_size``
     - 273 PRBs, 4 layers, 9-bit BFP, 2 symbols, frames of 53 and of 273 PRBs.
     - full allocation
   * - ``dl_frame_wrap``
     - Traffic for the last 2 symbols of frame 255 and the first 2 of frame 0, with a PPS at the
       wrap. No early, late, missing, underrun or step.
     - DR1
   * - ``dl_two_carriers``
     - Both carriers at 273 PRBs, 4 layers and 9-bit BFP, each layer with its own beam. Full-band
       sections of 2 symbols on all 8 streams, then the U-plane of both carriers and symbols in
       frames of at most 53 PRBs, shuffled and back to back at line rate. Every carrier-symbol is
       exact, carrier 0 leads in each symbol period, and nothing is dropped, early, late, missing,
       unscheduled or underrun.
     - both carriers
   * - ``dl_small_frames``
     - Both carriers at 273 PRBs, 4 layers and 9-bit BFP, with 64 DL sections of 14 symbols per
       stream (17 of 5 PRBs and 47 of 4, placed at random). Every symbol of the slot gets one
       U-plane frame per section, 512 frames shuffled over carriers, layers and sections and sent
       back to back at line rate from 2 to 3 us after its window opens, with the slot's C-plane in
       front of the first burst. Nothing is dropped, rejected, missing, unscheduled or underrun, and
       every carrier-symbol is exact.
     - small frames at full load
   * - ``dl_cplane_burst``
     - 16 full-band 14-symbol sections (DL and UL of all 8 streams) back to back at line rate, amid
       the first symbol's U-plane of both carriers. No ingress drop, no C-plane drop, no
       unscheduled or missing PRB.
     - DR2, DR3
   * - ``dl_cplane_64``
     - 65 single-symbol sections on each of the 8 streams, back to back at line rate. 64 are
       accepted per layer-symbol, the 65th is rejected as full, nothing is dropped or missing.
     - second review, 64 sections per layer-symbol
   * - ``dl_beam_partial``
     - Commit A, commit B, write antenna 0, commit. The played row is {C0, B1..B7}.
     - DR4
   * - ``dl_beam_after_reset``
     - A single antenna written right after reset reads back with zeros around it and plays so.
     - DR4
   * - ``dl_beam_uncommitted``
     - A beam written but never committed plays zeros.
     - uncommitted bank never read
   * - ``dl_commit_first_symbol``
     - Lock 35 us before the air time of symbol 0, so that symbol is the first played. Its play-out
       start is the DL boundary, and the commit aimed at its slot applies there.
     - beam commit
   * - ``dl_commit_step``
     - A forward step skips the boundary of a pending commit, which applies late at the next one.
     - corner case commit racing the boundary
   * - ``dl_width_change``
     - ``CAR_CFG`` mant 9 to 12 applies from slot s_w + 2. A symbol of slot s_w + 1 sent at width 9
       after the write still plays.
     - width change at run time
   * - ``dl_step_forward``
     - A 10 us forward step passes a symbol with sections. Its PRBs are counted missing and it is
       not played.
     - DR7
   * - ``dl_step_backward``
     - A 40 us backward step after a symbol played. It is not played again.
     - DR7
   * - ``dl_sect_reject``
     - Carrier at 273 PRBs. Among good sections of two layers, sections that share one PRB with an
       accepted one at either edge, lie inside or around it, or overlap it in one of their two
       symbols are rejected, and the two next to it are taken. A PRB range past 273 is malformed.
       Sections for slots outside the table and one after its close are rejected. After each
       section the reject counters and ``IRQ_STATUS.SECT_REJECT`` match the model. The accepted
       PRBs play exactly, and the U-plane PRBs of the rejected sections count ``UNSCHEDULED``.
     - section checks, overlapping sections of one stream
   * - ``dl_commit_race``
     - ``BEAM_COMMIT`` writes completing at every cycle from 3 before to 3 after the DL boundary of
       their target slot, timed from the symbol strobe and confirmed at ``PREADY``. Old and new rows
       differ in every antenna. Symbol 0 of the target and the next slot is exact, and
       ``STATUS`` pending and ``DL_LATE_COMMIT`` follow the model. Forward time steps skip the idle
       part of each slot.
     - corner case commit racing the boundary
   * - ``ul_basic``
     - UL C-plane through the MAC, UL weights committed, capture and 6 packets compared with the
       model.
     - uplink path
   * - ``ul_commit_first_symbol``
     - Lock just after the air time of symbol 0, so that symbol is the first captured. Its capture
       is the UL boundary, and the commit aimed at its slot applies there.
     - beam commit, uplink
   * - ``ul_seq_wrap``
     - 65 UL sections of 4 PRBs on one layer over 5 symbols. 320 packets with IDs through 255 and
       back to 0, the 65th section rejected as full.
     - consecutive IDs modulo 256
   * - ``ul_shaper``
     - Shaper at 1,000 Mb/s with a 1,600-byte bucket. The burst check must see a peak near the
       bucket and never above it.
     - burst bound
   * - ``ul_width_change``
     - ``CAR_CFG`` mant 9 to 12 written in slot s_w. Packets of slot s_w + 1 leave at width 9, those
       of slot s_w + 2 at width 12.
     - second review, width change
   * - ``ul_frame_wrap``
     - UL sections and packets of the last 2 symbols of frame 255 and the first 2 of frame 0, with a
       PPS at the wrap. No section rejected, every packet in its window.
     - DR1
   * - ``ul_two_carriers``
     - Both carriers at 273 PRBs, 4 layers and 9-bit BFP, full-band UL sections of 2 symbols on all 8
       streams, with the reset windows and a 20,000 Mb/s shaper. All 96 packets leave in their
       window, exact, with no drop. The time from each symbol's last RE on radio RX to the end of its
       last frame on MAC TX is printed and must stay within 30 us.
     - both carriers, uplink completion
   * - ``ul_small_frames``
     - The sectioning of ``dl_small_frames`` as 64 UL sections of 14 symbols per stream, with the
       bring-up windows and shaper and both carriers at full allocation on radio RX, so every symbol
       sends 512 packets of 4 or 5 PRBs. Each stream's section at the top of the band arrives first,
       so its packets wait for the carrier's last PRB. Every packet leaves in its window, exact, with
       consecutive IDs. The test prints the symbol's wire bytes (88,800 with the per-frame overhead, 99.6% of a
       symbol at 20 Gb/s), each symbol's completion, checked against 30 us, and the largest 2 us
       burst against rate × interval + bucket.
     - small frames at full load, uplink completion, burst bound
   * - ``ul_mtu_split``
     - Sections of 120, 60 and 50 PRBs split at the 1,500-byte MTU.
     - corner case MTU split
   * - ``ul_jumbo``
     - A 273-PRB section at width 16 split at the 9,000-byte MTU.
     - corner case MTU split
   * - ``ul_window_drop``
     - A 15 us transmit window under full load drops packets, counted, with IDs consecutive.
     - no packet after its window
   * - ``ul_mac_stall``
     - Backpressure inside frames and 50 us stalls between frames under full load. Late frames are
       dropped or cut after a first beat that waited, IDs stay consecutive, drops are counted and no
       frame leaves late. The drop count is compared once the last long stall has ended, because a
       held first beat delays the release checks behind it.
     - DR6
   * - ``ul_step_backward``
     - A 20 us backward step while packets are queued. Nothing is sent twice, discards are
       counted.
     - review case on capture after a backward step
   * - ``ul_sect_reject``
     - The section cases of ``dl_sect_reject`` on the UL C-plane. The accepted sections leave as 15
       exact packets, and no PRB of a rejected section is sent.
     - section checks, uplink
   * - ``ul_commit_race``
     - The offsets of ``dl_commit_race`` for ``UL_BEAM_COMMIT`` against the UL boundary, taken as
       the first radio RX beat of symbol 0. A monitor checks that beat's cycle. The packets of
       symbol 0 of the target and the next slot are exact, and ``UL_LATE_COMMIT`` follows the
       model.
     - corner case commit racing the boundary, uplink
   * - ``reset_mac_traffic``
     - MAC-domain reset in the middle of a received frame while uplink jumbo frames leave. An APB
       access and a received frame in the first cycle after it. IDs restart at 0 and stay
       consecutive, jumbo frames are still sent, lost frames are counted.
     - DR5
   * - ``reset_core_traffic``
     - Core-domain reset while an uplink frame is on the MAC port. The frame ends with the error
       flag. An APB access, radio RX beats and a received frame start in the first cycle after the
       reset, then a second bring-up with traffic. IDs stay consecutive and jumbo frames are still
       sent.
     - DR5
   * - ``full_load``
     - Both carriers at 273 PRBs, 4 layers, 8 antennas, 9-bit BFP and MTU 1,500, with both
       directions loaded for 40 slots (``+slots=N`` runs fewer). Every slot has one full-band
       14-symbol section per stream in each direction, sent during the slot before. The DL U-plane
       of each symbol pair is one back-to-back burst at line rate, shuffled over carriers, layers
       and symbols, that starts 2 to 3 us after the second symbol's window opens and must end at
       least 2 us before the first symbol's window closes. No ingress drop, underrun, section
       rejection, UL drop, or early, late, missing or unscheduled PRB. Every carrier-symbol is exact,
       every UL packet leaves exact, and each UL symbol completes within 30 us of its last RE on
       radio RX. The test prints the ingress drops, the underruns, the worst UL completion, the
       largest 2 us burst against its bound and the simulation rate.
     - sustained load, uplink completion, burst bound

Every test also runs the burst check, the sequence check and the assertions above.

Full-load run
-------------

``full_load`` is left out of ``tests.list`` because its 40 slots take about 8 minutes of wall
time. ``make full-load`` builds the top-level testbench and runs it with seed 46.

``+slots=N`` shortens the run to N slots, and the targets are checked in the same way. The closing
line has this form:

.. code-block:: none

   full_load: ingress drops 0, underruns 0, worst UL completion N cycles (X us), burst peak B bytes
   of bound M, rate R cycles/s, wall W s

The burst peak is the largest byte count at the MAC TX port in any 2 us window, and the bound is
rate × 2 us + bucket. The rate is core cycles simulated per second of wall time over the whole run.
It depends on the machine, so it is printed and not checked.

Not checked here
----------------

- The sustained-load, uplink-completion and burst-bound targets over 40 slots are measured only by
  ``full_load``, which CI does not run. ``ul_two_carriers`` checks uplink completion over 2 symbols.
- Frames that reach the MAC side within a few cycles of a core reset may be dropped there or
  counted late by the core, so ``reset_core_traffic`` does not compare counters with the model.
