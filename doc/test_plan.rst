Top-level test plan
===================

The top-level testbench drives ``gfh_top`` through its ports only. Behavioural models stand in for the
25GbE MAC, the lower PHY, the board timing block and the APB master, and every expected value comes
from the C reference model over DPI. One Verilator build runs every test, selected with
``+test=<name> +seed=<n>``, and a second build at the reduced layout sizes runs three tests
("Reduced layout sizes"). A run prints ``PASS <name>`` or ``FAIL <name>: <reason>`` and exits
non-zero on failure. A cycle watchdog ends a hung test as a failure. Runs start from random initial
state (``--x-assign unique --x-initial unique``, ``+verilator+rand+reset+2``).

Testbench
---------

.. list-table::
   :header-rows: 1

   * - Part
     - What it does
   * - MAC model
     - Behaves as a 25GbE line, 8 bytes per 390.625 MHz cycle. A frame, padded to 60 bytes, holds
       the line for 24 bytes more (preamble, FCS and minimum gap). On receive, frames are spaced by
       that overhead, and a test can ask for longer idle gaps. On transmit, ``tready`` is held low
       after each ``tlast`` for the same overhead. Idle cycles are whole, so a part of a beat is
       carried to the next frame and the long-run rate is exactly 25 Gb/s of line bytes. It also
       applies backpressure of at most 256 low ``tready`` cycles inside a frame, counted from the
       frame's first accepted beat to its ``tlast``, and optionally 50 us stalls between a ``tlast``
       and the next frame's first beat. A MAC-domain reset cuts the frame in progress, and traffic
       resumes in the first cycle after it. A test can instead let received frames go on during the
       reset, and those frames are kept from the model.
       The tests named ``*_no_gap`` turn the spacing off, so frames follow each other with no idle
       cycle, which the MAC ports also allow, and ``+mac_back_to_back`` does the same for any test.
   * - PHY model
     - Takes every radio TX packet, checks ``tuser``, checks that it ends 5 us before air time and
       that carrier 0 comes first in its symbol period, and compares it bit-exact with the model. On radio RX it sends uplink symbol n a fixed 200 cycles
       after the strobe of symbol n + 1, carrier 0 then carrier 1. The model judges the first beat
       of every packet, so one that comes in the three cycles before a time step that a test has
       announced to it is discarded there too.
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
       packet of the model either sent or counted as a drop. Across streams no UL frame may follow
       one of a later symbol, which is the earliest-deadline-first rule as seen at the MAC port.
       Across a time step a frame is judged in the time it was released in, by its first beat as
       the interface specification gives it ("Time steps", R = 430 cycles): before N in the time
       before the step, from N + R on in the stepped time, and in between by either. The
       scoreboard and the window assertion place N from the PPS edge, to one cycle in
       ``ul_step_frames``, which measures the step latency, and anywhere in the 2 us ToD hold
       after the edge in the other tests.
   * - Burst check
     - At the MAC TX port, the bytes of every interval stay within rate × interval + bucket. The
       bytes are ``tkeep`` bytes, as the shaper of the interface specification counts them, without
       the 24 bytes of line overhead per frame. We check this with a virtual bucket over all
       intervals, and report the largest 2 us window. At the end of a test the MAC model also
       prints the largest 2 us window with the line overhead, for information only.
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
The model also counts the UL sections that do not fit the configuration their capture took, in
``TX_DROP_GRANT``, and the radio RX packets that it discards or is told were discarded, in
``UL_SYM_DISCARD``. It counts a packet whose frame in whole beats is larger than the bucket in
``TX_DROP_GRANT`` as well, judged when the packet's last PRB is captured, so a test that shrinks the
bucket does it before such packets are ready. It does not predict the drops of the window check or
every discard of the block (a packet after a core reset, for example), so the tests that reach these
cases compare the two counters themselves. ``STEP_DISCARD`` is compared with the model's packets that
a step flushed and that never left. When the MAC holds frames across a forward step, some of those
are dropped at release instead, so ``ul_step_frames`` compares them with ``STEP_DISCARD`` and
``TX_DROP_RELEASE`` together.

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
     - Bring-up, weights of a beam per layer committed, C-plane then U-plane for 2 symbols, on
       every layer of the build (4, or 2 at the reduced layout sizes).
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
   * - ``dl_exp_overflow``
     - At widths 9, 8 and 15, U-plane frames whose PRBs carry exponents above 16 − w in every PRB,
       in the first, a middle or the last PRB only, and in a single-PRB frame, back to back on each
       layer, with mantissas of −1, 0 and 1 at exponent 15. Each such frame counts once in its
       layer's ``MALFORMED``. Frames at exactly 16 − w, or with bits 7:4 of the exponent byte set
       and bits 3:0 in range, count nothing, and every sample plays exact with the model.
     - BFP exponent range, once per frame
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
   * - ``dl_cplane_burst_no_gap``, ``dl_two_carriers_no_gap``
     - ``dl_cplane_burst`` and ``dl_two_carriers`` with frames received back to back with no idle
       cycle, denser than a 25GbE line.
     - MAC RX with no idle gap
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
   * - ``dl_step_sect_gone``
     - Both carriers, 2 layers each. Sections of symbols 0 to 3 of slot x are accepted in slot
       x - 1. A forward step into x + 1 passes them, so they count missing, and a backward step to
       the end of x - 1 brings x into the table again. The lost sections do not come back. The
       U-plane of symbols 0 and 1 counts ``UNSCHEDULED`` and plays zeros, and sections sent again for
       symbols 2 and 3 over the same PRBs are accepted and play. Counters are checked against the
       model and against the test's own figures.
     - corner case time step, section slot emptied by a step
   * - ``dl_step_sect_kept``
     - Both carriers. Sections of symbols 12 and 13 of slot x - 1 and 0 to 3 of slot x, then a
       forward step that makes symbol 0 of x the play-out head. The two passed symbols count
       missing, and slot x keeps its sections and plays all four symbols.
     - corner case time step, section slot kept by a step
   * - ``dl_step_back_sect_kept``
     - Both carriers. Slot x - 1 plays its sections of symbols 12 and 13 and slot x its symbols 0
       and 1, then a step back makes symbol 9 of x - 1 the play-out head. Slot x - 1 was re-used
       when play-out entered x, so its symbols play again with nothing allocated and count nothing.
       Slot x keeps its sections, so its symbols 0 and 1, whose ring slots were freed, count
       missing once more, and symbols 2 and 3 play the U-plane sent after the step.
     - corner case time step, section slot re-used before a step back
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
   * - ``dl_range_race``
     - A section of 4 PRBs beyond the new size arrives in its window for the slot after the
       play-out slot. Around its last MAC beat a PPS steps time back into the slot before, so a
       ``CAR_CFG0`` write to 4 PRBs fewer applies to the section's slot. 32 rounds sweep the step
       and the write's ``PREADY`` over the cycles after that beat, each in a slot of its own. The
       counters tell whether the section was malformed, range-rejected, accepted or, with a step
       before its arrival time was taken, slot-rejected, and the model must then agree on every
       counter. ``IRQ_STATUS.SECT_REJECT``, ``o_irq`` and ``STATUS`` follow. A later write never
       gives an earlier outcome, and at least one round is range-rejected. In the last slot, U-plane
       PRBs past the new size are malformed and the new size plays.
     - ``DL_REJ_RANGE``, carrier change between the receive checks and the section table
   * - ``dl_layer_cut``
     - Carrier 0 at 273 PRBs and 4 layers, with the widest DL window. Once the window of slot x is
       open, sections of layers 0 and 1 for slot x arrive, then on each of layers 2 and 3 a
       full-band section of symbols 9 to 13 of slot x − 1, the first in those layer-symbols, which
       keeps its stream busy, and a 14-symbol target for slot x, all back to back, so each target
       waits in its record queue. A PPS steps time back into slot x − 2, where a ``CAR_CFG0`` write
       cuts the carrier to 2 layers from slot x on. Its ``PREADY`` must come after the targets'
       receive checks and, as ``o_irq`` shows, before the first target leaves its queue. Both
       targets are range-rejected, the model, told of the write before it checks them, agrees on
       every counter, and ``IRQ_STATUS.SECT_REJECT``, ``o_irq`` and ``STATUS`` follow. Slot x plays
       layers 0 and 1 exactly and nothing of layers 2 and 3, whose U-plane and a later section are
       not for us. Once the cut has applied, 4 layers are written again and all four play in slot
       x + 3.
     - ``DL_REJ_RANGE``, layer removed while a section waits in its queue
   * - ``dl_pop_race``
     - A 14-symbol section of 200 PRBs, a one-symbol section that overlaps it and a 4-PRB target
       arrive back to back for the slot after the play-out slot, so the target waits in its record
       queue. A PPS steps time back into the slot before, and a ``CAR_CFG0`` write there takes 2
       PRBs off the target's slot, so its top 2 PRBs no longer fit. The target leaves its queue 3
       cycles before ``o_irq`` rises for the overlap. Frames are queued on the 640-cycle grid on
       which both clocks repeat their phase, so a first round with the write long after the pop
       gives the pop's cycle for the others. One round puts the write's ``PREADY`` at each cycle
       from 3 before to 3 after the pop, and one 40 cycles before it, each in a slot of its own. A
       target due to leave its queue after ``PREADY`` must be range-rejected and any other
       accepted. One due in the cycle after ``PREADY`` leaves a cycle later by the interface
       specification, and it is range-rejected as well. The model, told of the write before or
       after the section as that rule says, must agree on every counter, and
       ``IRQ_STATUS.SECT_REJECT``, ``o_irq`` and ``STATUS`` follow. Symbol 0 of each slot plays
       the 200 PRBs and, from an accepted target, its 2 PRBs below the new size, exactly.
     - ``DL_REJ_RANGE``, carrier change against a queued section
   * - ``dl_width_queue``
     - The three sections of ``dl_pop_race`` arrive back to back for the slot after the play-out
       slot, and a ``CAR_CFG0`` write after the backward step changes the width of the target's
       slot while the target waits in its record queue. Both tests run the same round. After a
       calibration round with the write long after the pop, the width goes from 10 to 12, 8, 16
       and 11 with ``PREADY`` 1, 3 and 40 cycles before the target's pop and in its cycle, and a
       last write changes the width and takes the target's top 2 PRBs off the carrier 2 cycles
       before the pop. The width is tested only as a section enters the table, so every target is
       accepted except the last, which is range-rejected. The model, which takes the target's first
       test before the write and its queue exit as the rule for ``PREADY`` says, must give the same
       outcome and agree on every counter. Symbol 0 of each slot plays the busy section and an accepted target from U-plane
       at the new width exactly, and a U-plane frame at the old width is malformed.
     - width change against a queued section
   * - ``dl_accepted_cut``
     - Carrier 0 at 273 PRBs and 4 layers. In three rounds, each in a slot x of its own, every
       layer gets full-band sections for symbols 0 and 1 and for symbols 4 and 5 of x, which are
       accepted. A PPS steps time back into slot x − 2, where a ``CAR_CFG0`` write cuts slot x to
       200 PRBs, then to 2 layers, then disables the carrier. Symbols 0 and 1 play with U-plane on
       what the new configuration keeps, and a U-plane frame outside it is malformed or not for
       us. Radio TX is exact, and every allocated PRB that play-out does not visit counts in
       ``MISSING`` of its stream once its symbol has been read. A forward step then passes over
       symbols 4 and 5, whose allocated PRBs count whole in every layer. ``MISSING`` of every
       stream must match both the model and the test's own count after each step.
     - ``MISSING`` of a carrier change against accepted sections
   * - ``dl_step_queued_walk``
     - Carrier 0 alone at 273 PRBs and one layer. In nine rounds, each in a slot x of its own, a
       14-symbol section of 200 PRBs, a one-symbol section on symbol 13 that overlaps it and a
       target on PRBs 200 to 272 of symbols 0 to 2 arrive back to back 31,000 cycles before
       air(x), on the 640-cycle grid. The target is due to leave its queue in T, 3 cycles before
       ``o_irq`` rises for the overlap. A PPS steps time forward to air(x) + 8,000, so symbols 0
       and 1 are passed over with nothing on radio TX, and symbol 2 plays the U-plane sent after
       the step. A first round with the step well after T gives T for the others, which put T
       from 200 cycles before N to 150 cycles after it, with N taken from ``TIME_CYCLE`` reads.
       A target that leaves before N must be accepted, and one that leaves after N + 40 rejected
       late. Between the two either is right. Radio TX is followed per PRB by the test, and
       ``MISSING``, ``UNSCHEDULED`` and the reject counters must account for every PRB that the
       two sections name, exactly once.
     - section queued while a step passes over its symbol ("Play-out head against a queued DL
       section")
   * - ``dl_step_head_window``
     - Carrier 0 alone at 273 PRBs and one layer. The PHY holds ``tready`` low while an old
       symbol m is on radio TX, with 2,000 or 32 beats of it left, and releases it 1,000 or 3,000
       cycles after N, so the last 64 beats come after N or before it. A PPS during the hold steps
       time so that the play-out start of a candidate falls before max(N, last 64 beats), inside
       the window up to E + 40, or after it. Forward steps make m + 2 the candidate, with
       sections and U-plane on m to m + 2, and backward steps make it m - 10, with nothing
       allocated. A candidate before the window is passed over and one after it is played at its
       start. One inside is played whole or counted ``MISSING``, never both. A head starts at
       its play-out start, or at most 128 cycles after E. The old symbol plays whole, and
       ``UNDERRUN`` and ``IRQ_STATUS.UNDERRUN`` follow its deadline in the stepped time.
     - head choice after a step ("Play-out across a step")
   * - ``dl_step_back_early``
     - Carrier 0 alone at 273 PRBs, one layer and a DL window of 128,000 cycles. The PHY holds
       symbol m on radio TX past its air time, and a PPS steps time back by 5,000 cycles during
       the hold. A U-plane PRB of m + 6 that arrives while m is still read from the ring counts
       ``EARLY`` and its PRB ``MISSING``, and one sent once m has left radio TX plays.
     - play-out head while a symbol started before a step is still read ("U-plane reception")
   * - ``dl_head_pop_race``
     - Carrier 0 alone at 273 PRBs and one layer. For slot x, U-plane of PRBs 0 to 199 of symbol
       1 arrives, then a 14-symbol section of 200 PRBs, 60 one-PRB sections over PRBs 200 to 259
       of symbols 2 to 13, which keep the stream busy, a one-symbol section on symbol 2 that
       overlaps the first and a target over PRBs 200 to 272 of symbol 1, back to back on the
       640-cycle grid. A PPS edge at
       a fixed cycle after the frames steps time forward, so symbol 0 is passed over and symbol
       1, the new head, starts at its play-out start S. The target is due in T, 3 cycles before
       ``o_irq`` rises for the overlap, after the hold that follows the step. S comes from a ``TIME_CYCLE`` read after the step. A calibration round with S far
       after T gives T, and the other rounds place the step so that T - S runs from -3 to 4, and
       once 60. A target with S <= T - 2 must be rejected as ``DL_REJ_LATE`` and any other
       accepted, with its PRBs, which have no U-plane, in ``MISSING``. Symbol 1 plays the 200 PRBs
       and zeros above them, with its first beat the same number of cycles after S in every
       round, and ``MISSING`` counts the 200 PRBs in symbol 0 and every allocated PRB of symbols 2
       to 13.
     - play-out head against a queued DL section without a passed-over first symbol ("Play-out
       head against a queued DL section")
   * - ``sect_queue_full_lanes``
     - Carrier 0 at 273 PRBs and 2 layers. A full-band 14-symbol section of layer 0, then 1,360
       sections over the same PRBs and symbols, back to back with no idle cycle, so the record
       queue of layer 0 fills after about 550 of them. From the 560th on, every 8 of them are
       followed by a DL section of layer 1, a UL section of layer 1 or a DL U-plane frame of layer
       1. Each flood section is counted once, as ``CPLANE_DROP`` or ``DL_REJ_OVERLAP``, and some
       as drops. No frame is lost at the ingress, every section of the other lanes is accepted,
       and every other counter follows the model. Symbols 0 and 1 play layer 1 exactly, and the
       UL sections leave as 20 exact packets. Once the queue has drained, a section of layer 0 in
       the next slot is accepted and plays.
     - a full record queue drops its own sections and holds up no other lane ("Sections")
   * - ``car_slot_edge``
     - Carrier 0 alone at 273 PRBs and one layer. In five rounds, a ``CAR_CFG0`` write takes 8
       PRBs off the carrier with ``PREADY`` 2 or 1 cycles before the strobe of symbol 0 of slot s
       + 1, in that cycle, a cycle after it, or long before. Sections of symbol 0 of s + 2, one
       over the PRBs that both sizes hold and one over the 8 cut PRBs, arrive in s + 1 with their
       U-plane. A write in slot s applies to s + 2, so the second section and its U-plane are
       malformed and symbol 0 plays the new size. A write in s + 1 leaves s + 2 at the old size.
       The model, told the slot of the write by that rule, must agree on every counter and on
       radio TX. A ``STATUS`` read or a second write then takes the pending state one cycle
       before or in the first cycle after the strobe that ends the change, or a cycle later. The
       read shows ``CAR_PENDING`` and the write ends with ``PSLVERR`` and reason 14 exactly when
       the sample comes before that first cycle. Forward steps skip the idle parts of each round
       and never pass the slot that ends a change.
     - slot of a carrier change at the slot boundary, and the end of a pending change
       ("Configuration changes")
   * - ``ul_open_max_edge``
     - Carrier 0 at 24 PRBs, 2 layers and 9 bits, with the UL window opening 284,960 cycles
       (463,803 ns) before air time, the largest that the ``UL_OPEN`` rule accepts, and a close of
       0 to 1,000 cycles drawn in each of six rounds. In each round, sections of symbol 0 of slot
       s are sent with the last byte of one 1 to 20 cycles, and of four others 20 to 270 cycles,
       after air(s, 0) − open, which is the strobe that ends symbol 0 of s − 1. All of them are
       accepted, ``UL_REJ_SLOT`` and ``UL_REJ_LATE`` stay 0, and their 30 packets leave exact with
       the model. Half way through, a commit of the UL group with an open of 285,280 cycles
       (464,323 ns) and one of 284,961 cycles are refused with reason 12 and
       ``IRQ_STATUS.CFG_REJECT``, and every UL window word reads its active value. ``+ul_open_ns``
       runs the rounds at another open.
     - the UL window that the ``UL_OPEN`` rule accepts against the slots of the UL section table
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
   * - ``ul_rx_back_to_back``
     - Carrier 0 alone at 8 PRBs, 2 layers and 9 bits, with UL sections on PRBs 0 to 7 of 6
       symbols. The PHY holds back the last PRB of each of the first 5 symbols, so that its
       ``tlast`` comes 0, 10, 20, 30 and 45 idle cycles before the first beat of the next symbol.
       The gaps seen on radio RX are checked, and all 18 frames must be exact with the model.
     - next radio RX packet of a carrier right after its ``tlast`` ("Radio ports")
   * - ``ul_rx_back_to_back_two_carriers``
     - Carrier 0 as in ``ul_rx_back_to_back`` and carrier 1 at 1 PRB and 1 layer, with the next
       symbol 20 cycles after its strobe. Carrier 0's last PRB is held back so that carrier 1's
       packet ends 0, 5 and 20 idle cycles before carrier 0's next packet, which then starts 25, 30
       and 45 cycles after carrier 0's own ``tlast``. In a fourth symbol carrier 1's packet is held
       back and ends right before carrier 0's next one. All held packets start in their own symbol
       period, and all 20 frames must be exact with the model.
     - next radio RX packet of a carrier with the other carrier's packet between them ("Radio
       ports")
   * - ``ul_small_frames``
     - The sectioning of ``dl_small_frames`` as 64 UL sections of 14 symbols per stream, with the
       bring-up windows and shaper and both carriers at full allocation on radio RX, so every symbol
       sends 512 packets of 4 or 5 PRBs. Each stream's section at the top of the band arrives first,
       so its packets wait for the carrier's last PRB. Every packet leaves in its window, exact, with
       consecutive IDs. The test prints the symbol's wire bytes (88,800 with the per-frame overhead, 99.6% of a
       symbol at 20 Gb/s), each symbol's completion, checked against 30 us, and the largest 2 us
       burst against rate × interval + bucket.
     - small frames at full load, uplink completion, burst bound
   * - ``ul_small_frames_no_gap``
     - ``ul_small_frames`` with the MAC model's line spacing off in both directions, so the MAC
       takes a beat in every cycle that it is not stalled.
     - egress frames back to back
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
   * - ``ul_step_sect_gone``
     - The steps of ``dl_step_sect_gone`` on the UL C-plane, with radio RX idle between them so
       that slot x is still ahead of the last captured symbol. No packet of the lost sections
       leaves, and the sections sent again for symbols 2 and 3 leave as 8 exact packets.
     - corner case time step, section slot emptied by a step, uplink
   * - ``ul_step_sect_kept``
     - Both carriers. UL sections of symbols 0 to 3 of slot x. Symbol 0 is captured and its 4
       packets leave, then a step back to the end of slot x - 1 moves the UL table to x - 1 and x.
       Capture refuses the 4 symbols up to symbol 0 of x (8 in ``UL_SYM_DISCARD``), and slot x
       keeps its sections, so symbols 1 to 3 leave as 12 exact packets.
     - corner case time step, section slot kept by a step, uplink
   * - ``ul_step_rx_window``
     - Both carriers. UL sections of symbols 0 to 3 of slot x, then a forward step that lands 100
       cycles after the air time of symbol 1, past its strobe, and radio RX sends symbol 0 from 400
       cycles after that air time. Symbol 0 has no delivery timing, so both packets count in
       ``UL_SYM_DISCARD`` and the UL commit aimed at x stays pending with no late flag. Symbols 1
       to 3 leave as 12 exact packets with the beams still uncommitted. The commit applies at the
       boundary into x + 1 with ``UL_LATE_COMMIT``, and a section of symbol 0 of x + 1 leaves as 4
       exact packets with the new weights. ``STEP_DISCARD`` stays 0.
     - corner case time step, radio RX timing after a step
   * - ``ul_step_rx_before_strobe``
     - Both carriers. UL sections of symbols 0 to 3 of slot x, then a forward step that lands 1,300
       cycles (over the 2 us ToD hold) before the strobe of symbol 1, and radio RX sends symbol 0
       4,000 cycles after that strobe. It is captured, the UL commit aimed at x applies in time
       with no late flag, nothing is discarded, and all 16 packets leave exact.
     - corner case time step, radio RX timing after a step
   * - ``ul_step_held_buffer``
     - Carrier 0 at 273 PRBs, 4 layers and 9 bits. Symbol 5 of slot x has 64 UL sections on each
       layer, 63 of one PRB and one of 210 PRBs (4 packets), 268 packets in all. A forward step
       into symbol 2 of slot x + 2 has its PPS edge 40 cycles after the first radio RX beat of the
       symbol, while the transmit scheduler still reads the list of layer 0, and takes slot x out
       of the UL table. ``STEP_DISCARD`` must equal the model's packets of the symbol that never
       left, at least the 201 of layers 1 to 3. Full-band sections of symbol 5 of x + 2, sent 10
       cycles after the edge, land in the buffer and rows of the lists still being read, and leave
       as 24 exact packets.
     - corner case time step, UL sections not yet read by the transmit scheduler
   * - ``ul_step_frames``
     - Carrier 0 at 96 PRBs, 4 layers and 9 bits, 8 packets per symbol, guard 2 us. The step
       latency is measured as in ``ul_pop_race``. In each round the MAC holds ``tready`` low from
       before the symbol's first frame, keeps its first beat waiting 100 MAC cycles and stalls it
       200 cycles after 16 beats. A calibration round without a step fixes that first beat
       against the strobe. Nine rounds then step forward with N 8 cycles before the first beat
       and 60 to 1,400 cycles after it. Six steps are 50 us, past every deadline of the symbol,
       and three are 6.5 us, short of them. By N + 1,500 ``STEP_DISCARD`` is final, and every
       packet is sent once or counted once in ``STEP_DISCARD``, ``TX_DROP_GRANT`` or
       ``TX_DROP_RELEASE``. The counts show where the packets were when the step landed:
       ``STEP_DISCARD`` for the transmit scheduler, ``TX_DROP_RELEASE`` after a large step or a
       frame first presented from N + R on after a small one for the egress store, and a frame
       sent across N after a large step for the crossing FIFO or the MAC port. Each place must be
       reached by a round that aimed at it, some frame must be in time only before its step, and a
       small step drops nothing at release. The window check runs throughout.
     - corner case time step, UL frames waiting at egress, no packet after its window
   * - ``capture_step_inflight``
     - Carrier 0 at 24 PRBs, 4 layers and 9 bits. Symbol n = (s, k) has sections over PRBs 0 to 21
       and 22 to 23 on each layer, and its radio RX packet ends a set number of idle cycles (0, 5,
       10, 20 and 40, one round each) before N, the first cycle of a forward step whose "now" in N
       is air(n + 15). Radio RX starts n + 14 in N, so its capture takes the buffer half of n
       while the last PRBs of n are still on their way for the small gaps. Every packet of n is
       sent exact or counted in ``STEP_DISCARD`` or ``TX_DROP_RELEASE``, the 16 packets of n + 14
       (one-PRB sections on PRBs 0 to 2 and one over the rest) and those of n + 16 and n + 17
       leave exact, and ``UL_SYM_DISCARD`` follows the model.
     - interface specification "Time steps" (capture half started again by a forward step)
   * - ``ul_section_after_capture``
     - The rounds of ``ul_late_after_strobe`` with "now" in N at the end of m, so the strobe that
       ends m comes in N and radio RX starts m in the stepped time. In the first round the target
       leaves its queue after N + 1 and is rejected as ``UL_REJ_LATE``. In the second, N is 300
       cycles after the T that the first round found, so the target is in the table before the
       capture of m can start, and it leaves with the other sections of m as exact packets.
     - interface specification "Time step against a queued UL section" (late test)
   * - ``ul_late_after_strobe``
     - Carrier 0 at 273 PRBs, 4 layers and 9 bits. Every layer has a 48-PRB section of
       m = (s + 1, k). On one layer a later section (PRBs 200 to 272 of m + 1), a section
       over PRBs 0 to 199 of m + 1, a section that overlaps it and the target (the last 25 PRBs
       of m) arrive back to back. A forward step follows with N 55 cycles after
       the first frame, 6 cycles after the target's last MAC beat, and "now" in N 2 or 4 cycles
       (one round each) before the end of m. The target leaves its queue (T, 3 cycles before
       ``o_irq`` rises for the overlap) after E + 1, E being the strobe that ends m, so it is
       counted once in ``UL_REJ_LATE`` and makes no packet. The other sections of m and those of
       m + 1 leave as exact packets. The target is rejected when the end of its checks
       (K = T + 4) is E + 2 or later, and a round whose K falls from E to E + 3 fails.
     - interface specification "Time step against a queued UL section" (late test)
   * - ``ul_late_step_past``
     - The rounds of ``ul_late_after_strobe`` with "now" in N 2,000 cycles past the end of m, so
       the step itself ends m and m is not captured. A target that leaves its queue after N + 1
       is rejected as ``UL_REJ_LATE``. In the second round N is 300 cycles after the T that the
       first round found, and the target is accepted but makes no packet and is not counted. The
       sections of m + 1 leave as exact packets.
     - interface specification "Time step against a queued UL section" (late test)
   * - ``ul_late_long_section``
     - The stimulus of ``ul_late_after_strobe`` with the section over PRBs 0 to 199 taking all 14
       symbols of slot s + 1 and N 356 cycles after the first frame. In the first round "now" in N
       is 2,000 cycles past the end of m, and in the second it is 2 cycles before it. The 14-symbol
       section leaves its queue before the overlap and the target and is written before the overlap
       is checked, so its checks end by N - 1 (K = T' + 17 with its own T' at most T - 2), and a
       round in which they could end later fails. The step passes its first symbol, and it must
       make no packets of the symbols passed over and exact packets of every symbol captured after
       the step (m + 1, and m in the second round). The target leaves its queue about 20 cycles
       before N and is accepted, with no packet in the first round and exact packets in the second.
       The later section's packets of m + 1 leave exact in both rounds.
     - interface specification "Time step against a queued UL section", "Time steps"
   * - ``ul_late_written_in_capture``
     - Carrier 0 at 240 to 273 PRBs, 1 layer and 8 to 12 bits, MTU 9,000, a 25,000 Mb/s shaper
       with a 65,535-byte bucket and ``WIN_UL_CLOSE`` 0. On stream 0 of slot s, section B
       (symbols k + 1 to k + 3, PRBs 200 to 229) arrives a symbol ahead of section A (symbols k to
       13, PRBs 0 to 199), and section C (symbols k + 1 and k + 2, PRBs 230 up) follows A back to
       back. A PPS edge 12 to 29 cycles after the last MAC beat of A steps time forward so that
       "now" in N is air(s, k + 1) - 2, the strobe that ends k comes in E = N + 2, and radio RX
       presents k 5 to 12 cycles after E. Eight rounds sweep k from 4 to 7, the carrier, the PPS
       offset and the radio RX offset. A must be rejected as ``UL_REJ_LATE`` in E + 2 or later
       (4 cycles before ``o_irq`` rises) and make no packets, or be accepted and leave every packet
       exact. The test prints the outcome of each round, and every frame is checked against the
       model, B, C and the later symbols of A included.
     - interface specification "Time step against a queued UL section" (late test)
   * - ``ul_step_double_hold``
     - Carrier 0 at 64 PRBs, 4 layers and 9 bits. Symbol (x, 13) has 64 one-PRB sections per layer.
       A forward step lands in symbol 1 of slot y with N1 40 cycles after the symbol's first beat,
       while its lists are read, and a second forward step into symbol 4 of y follows 1,370 or
       1,395 cycles later (one round each). The ToD hold of 2 us and setup of 100 ns keep two steps
       of different ToD at least 1,291 cycles apart. All 256 packets are counted in
       ``STEP_DISCARD``, which holds its value from N2 + 1,500 on, and sections of symbols 8 and 9
       of y sent between the steps and of symbol 10 after the second leave exact. The
       specification gives no rule of its own for two steps in one hold, so the rules of each
       step are checked.
     - interface specification "Time steps", two steps within the hold of the UL section lists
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
   * - ``ul_beam_uncommitted``
     - UL beam 17 is committed for slot x. Once that commit has applied, beam 17 gets a new row
       and beam 900, never committed, gets a row, and a commit aimed at x + 1 is written. Layer 0
       on beam 17 and layer 1 on beam 900 are captured in symbols 4, 12 and 13 of x and 0 and 1
       of x + 1. Every packet is exact, the model's layer 1 payload is zero in slot x and not in
       x + 1, the commit is still pending after symbol 13 of x is captured and applies without the
       late flag.
     - uncommitted bank never read, uplink
   * - ``ul_edf_order``
     - Both carriers at 100 PRBs, 4 layers and 9-bit BFP, shaper at 20,000 Mb/s with a 3,000-byte
       bucket, txwin 62 us. Symbol n has full-band UL sections on carrier 1 and symbol n + 1 on
       carrier 0. The MAC stalls for 16,000 MAC cycles after the first frame of n, so the frame
       then presented is cut and counted, and the rest of n and all of n + 1 wait together. The
       MAC model's deadline-order check must see no frame of n + 1 ahead of one of n, the last frame
       of n must leave after n + 1 has been captured, and the one cut frame is the only drop.
     - EDF across streams
   * - ``car_widths``, ``car_widths_16``
     - Both carriers at 48 PRBs and 2 layers, with DL and UL sections and DL U-plane on every
       stream. The widths of carriers 0 and 1 are (10, 13) at bring-up and (8, 15) written in slot
       s_w just after lock, or (11, 16) and (16, 14) in ``car_widths_16``. ``STATUS`` shows both
       changes pending. Symbols 1 and 13 of slot s_w + 1 are sent after the write and keep the old
       widths, and symbol 0 of slot s_w + 2 takes the new ones. Every radio TX packet and UL packet
       is exact, the model's packets carry the planned widths, and the 48-PRB sections split at the
       1,500-byte MTU into the planned number of frames.
     - BFP widths per carrier at run time, both directions
   * - ``ul_range_race``
     - The rounds of ``dl_range_race`` on the UL C-plane, with capture in the slot before the
       section's. The UL table follows the backward step at once, so a section still between its
       two checks is slot-rejected and one already in the table is emptied. The model must agree on
       every counter, and at least one round is slot-rejected. No round can be range-rejected,
       because the write comes after the step. The new size leaves in the last slot's packets.
     - ``UL_REJ_SLOT`` of a section caught by a backward step between its two checks
   * - ``ul_range_step``
     - A UL section of slot x whose PRBs fit carrier 0 arrives in its window behind 56 sections of
       slot x, a marker that overlaps one of them and 64 sections of slot x − 1 over 12 symbols each,
       all sent back to back, so it waits in the record queue of its stream. Once the marker's
       overlap is counted, a PPS steps time back into slot x − 2, a ``CAR_CFG0`` write there takes
       16 PRBs off the carrier from slot x on, and a second PPS 1,366 cycles after the first steps
       forward into slot x − 1 while the sections of slot x − 1 still hold the queue. The section
       must be range-rejected, and the model, told of the write and both steps before it checks the
       section, must agree on every counter. ``IRQ_STATUS.SECT_REJECT``, ``o_irq`` and ``STATUS``
       follow, and the sections of slot x − 1 leave as 768 exact packets.
     - ``UL_REJ_RANGE``, carrier change between two time steps while a section waits in its queue
   * - ``ul_layer_cut``
     - The queue of ``ul_range_step`` on layer 3 of carrier 0 at 80 PRBs and 4 layers, with a
       14-symbol target over PRBs 56 to 79 of slot x. The ``CAR_CFG0`` write between the two steps
       cuts the carrier to 3 layers from slot x on. The target must leave its queue after the second
       step, as ``o_irq`` shows, and be range-rejected, and the model, told of the write and both
       steps before it checks the target, agrees on every counter. The sections of slot x − 1 leave
       as 768 exact packets with consecutive IDs, sections of layers 0 to 2 for slot x sent after
       the steps leave as 12 exact packets, a later section of layer 3 is not for us, and nothing
       else of layer 3 is sent. Once the cut has applied, 4 layers are written again and sections
       of layers 0 and 3 leave in slot x + 3.
     - ``UL_REJ_RANGE``, layer removed while a section waits in its queue
   * - ``ul_pop_race``
     - In symbol 1 of slot x − 1, a 14-symbol section of slot x, a 12-symbol section and 60 sections
       of slot x − 1, a one-symbol section that overlaps the last of them and a 4-PRB target for
       slot x arrive back to back. A PPS steps time back into slot x − 2, where a ``CAR_CFG0``
       write takes 2 PRBs off slot x, and a second PPS steps forward into symbol 2 of x − 1. A UL
       write cannot meet the pop itself, because it must come before the step that brings slot x
       back into the table, so the rounds move that step instead. The offset of a round is N − T,
       with N the first cycle whose "now" holds the stepped time, found from the step latency that
       ``TIME_CYCLE`` reads show and the skew of ``TIME_CYCLE`` against the testbench's time, and T
       the cycle in which the target is due to leave its queue. After a calibration round with the
       step long before the pop, one round runs at each offset from −5 to 1 and one at 20. A
       target due in N + 2 or later must be range-rejected against slot x with its new size, and
       one due earlier slot-rejected, as the interface specification gives the cycle in which the
       UL table takes a step. The sections of slot x − 1 still queued at the step start in symbol
       2, which has not ended, so the UL late test rejects none of them. The model agrees on every
       counter, and in every round the sections of slot x − 1 leave as exact packets of symbols 2
       to 13.
     - ``UL_REJ_RANGE`` and ``UL_REJ_SLOT``, carrier change against a queued section
   * - ``ul_step_unread_lists``
     - Carrier 0 at 16 PRBs with 16 one-PRB sections per layer and carrier 1 at 273 PRBs with 49
       sections per layer (three of 45 PRBs, the rest of 3), 4 layers and 16 bits each, 272 packets
       per symbol at the 1,500-byte MTU. In each of 9 trials the sections are for symbol 13 of a
       slot, and a forward step lands in symbol 1 of the next slot, which takes the trial's slot
       out of the UL table while the packets already handed to egress are still inside their
       window. N, the first cycle of the stepped time, is placed 4, 20, 100 or 250 cycles after
       the first radio RX beat of carrier 0, or 2, 4, 20, 100 or 250 cycles after that of carrier
       1. N comes from the step latency that ``TIME_CYCLE`` reads show, and reads around every
       trial step must agree. For every carrier whose first beat came in N − 4 or earlier, the
       packets sent, ``TX_DROP_GRANT``, ``TX_DROP_RELEASE`` and ``STEP_DISCARD`` must add up to the
       packets that the specification makes of its sections, which the model must also make, and
       no stream may send or drop more than its own. A carrier whose first beat came later makes no
       packets and counts once in ``UL_SYM_DISCARD``.
     - interface specification "Time steps" (``STEP_DISCARD``, the N − 4 and N − 3 to N − 1 rules)
       and "Where requests meet" (time step against the first beat of a radio RX packet)
   * - ``ul_step_first_beat``
     - Carrier 0 alone at 24 PRBs and 2 layers, with the UL window opening 284,960 cycles before
       air time and play-out 15,360 cycles before it. After the step latency and the skew of
       ``TIME_CYCLE`` are measured as in ``ul_pop_race``, nine rounds each take symbol 0 of a slot
       s. Sections of (s, 0) are accepted, and sections of (s + 1, 0) arrive in the first 80
       cycles after the strobe that ends (s, 0), when their window opens, because symbol 0 is
       22,240 cycles long. Radio RX sends (s, 0) with its first beat 4,090 cycles after that
       strobe, and a PPS steps time forward so that the first beat comes from 6 cycles before N to
       2 after it, one offset per round, where N is the first cycle of the stepped time, and "now"
       in N is the air time of (s + 1, 1). The strobe that ends (s + 1, 0) therefore comes in N,
       and a packet that starts in N or later has its timing. The model is told N before the first
       beat. A first beat in N − 4 or earlier makes the packets of (s, 0), all counted in
       ``STEP_DISCARD``, one in N − 3 to N − 1 is counted in ``UL_SYM_DISCARD`` and makes nothing,
       and one in N or later makes the packets of (s + 1, 0), which leave exact. ``UL_SYM_DISCARD``, ``STEP_DISCARD``, ``TX_DROP_GRANT``,
       ``TX_DROP_RELEASE`` and the frames sent must equal the model's in every round.
     - corner case time step, radio RX first beat against a step
   * - ``ul_unfit_drop``
     - Carrier 0 at 273 PRBs, 4 layers and 9 bits, two rounds. Sections of symbols 2 and 3 of slot
       y cover every PRB of every layer, and symbol 2 leaves whole. 1,500 cycles after the first
       beat of symbol 3, a PPS steps time back into symbol 12 of slot y − 2, and a ``CAR_CFG0``
       write there gives slot y 100 PRBs, 2 layers and 12 bits in the first round and disables the
       carrier in the second. Symbol 3 keeps the configuration it took: its packets that left
       before the step are exact at the old size and width, the rest count in ``STEP_DISCARD``,
       and ``TX_DROP_GRANT`` stays 0. When time comes back to slot y, capture refuses the symbols
       up to symbol 3 and takes the later ones with the new configuration and none of the old
       sections. Sections of symbol 6 sent again over PRBs 0 to 39 of each layer leave as exact
       packets at 12 bits on the layers that remain. Those of removed layers or a disabled carrier,
       one past the new size and one at the old width are malformed or not for us, as the model
       gives. By the interface specification no port sequence lets a section meet a capture whose
       configuration it does not fit, so the model's drop rule for such sections is checked by
       ``dv/model/model_check.py`` only.
     - carrier change that meets a backward step, uplink
   * - ``probe_dl_mix``
     - Both carriers at 273 PRBs, 4 layers and 9 bits, with the PHY holding radio TX ``tready`` low on
       one cycle in ten. Symbols 4 to 13 of slot x and 0 to 7 of x + 1 come in pairs, each one burst
       at line rate of random sections over up to four pieces of the band (some PRBs left out, one or
       both symbols) and U-plane in chunks of 1 to 80 PRBs shuffled over both carriers and symbols.
       Some chunks are never sent, some are sent twice, some cover unallocated PRBs, and a random
       half of the streams send their C-plane after their U-plane. New rows for all 16 beams are
       written while play-out runs, and their commit completes a random 3 cycles around the boundary
       into x + 1. A forward step then passes over symbol 2 of x + 1 while symbol 1 may still play,
       landing at least 9,920 cycles before the next play-out start, and a backward step of 5 to
       25 us follows the next burst. A reader takes random counters through APB all along, which
       never go back and, for ``RX_FRAMES``, lie between the frames sent 256 cycles before the read
       and after it. Every counter of the model is compared at quiet points between bursts and at the
       end, every carrier-symbol is exact, and ``RX_FRAMES`` equals the good frames sent. A symbol
       that plays at a step is finished, so the deadline check is off for it alone, and ``UNDERRUN``
       may count only such symbols.
     - combined run, DL
   * - ``probe_ul_wrap``
     - Carrier 0 at 273 PRBs and 9 bits and carrier 1 at 273 PRBs and 16 bits, 4 layers each, with
       MAC stalls inside frames and 20 us stalls between them on 3% of frames. Random sections of
       symbols 6 to 11 of slot 5,119 leave at the 1,500-byte MTU. The MTU becomes 9,000 bytes once
       they are sent, between two captures, and full-band sections of carrier 1 in symbols 0 to 3 of
       slot 0 split at it. A PPS falls at the frame-ID wrap on the long-CP symbol 0, new UL rows are
       written during capture, and their commit completes a random 3 cycles around the boundary into
       slot 0. Counters are read under traffic as in ``probe_dl_mix``, with ``TX_FRAMES`` between the
       frames the MAC took 256 cycles before the read and after it. Every packet leaves exact or is
       counted as a drop, ``TX_FRAMES`` and ``RX_FRAMES`` match the port counts, and the model's
       packets include 53-PRB and 30-PRB splits at 1,500 bytes and 187-PRB splits at 9,000 bytes.
     - combined run, UL
   * - ``probe_ul_mtu_queued``
     - Carrier 0 at 273 PRBs, 1 layer and 16 bits, shaper at 3,200 Mb/s with a 9,100-byte bucket. A
       full-band section is captured at the 1,500-byte MTU, and the MTU becomes 9,000 bytes 2,800
       cycles into that capture. The packets were made when the capture started, so they must leave
       as 9 packets of 30 PRBs and one of 3, and the next symbol's as 187 and 86.
     - MTU change against queued packets
   * - ``ul_mtu_change``
     - Carrier 0 at 273 PRBs, 1 layer and 16 bits with sections of 200 and 73 PRBs over 9 symbols,
       shaper at 3,200 Mb/s with a 9,100-byte bucket, so that packets of earlier symbols wait at
       most commits. Before the capture of each symbol after the first, an ``ETH_SA_HI`` write
       commits a new MTU, alternating 9,000 and 1,500 bytes, with ``PREADY`` 2,000 cycles before
       the first radio RX beat of that symbol, in its cycle, one cycle after it, or 3,000 cycles
       after it during capture. Each symbol's packets in the model are the split of the table of
       PRBs per packet at the MTU of the last commit whose ``PREADY`` came in or before that beat's
       cycle, and every frame at the MAC port is exact with the model, so packets made before a
       change keep their split.
     - interface specification "Packets" and "Where requests meet" (``ETH_MTU`` change against a
       capture start)
   * - ``ul_bucket_oversize``
     - Both carriers at 273 PRBs, 4 layers and 9 bits, MTU 9,000 and a 20,000 Mb/s shaper with an
       18,000-byte bucket. Stream 0 has three sections of 73 to 100 PRBs and the other streams
       sections of 53 PRBs, over 3 symbols. The first symbol leaves whole, with 3 jumbo frames.
       Just after the first radio RX beat of the second, the MTU becomes 1,500 and
       ``SHAPER_BUCKET`` is written with 1,519 bytes, refused for ``BUCKET`` because 1,514-byte
       frames take 1,520 bytes of whole beats, and then with 1,520. Stream 0's packets of that
       symbol were made at 9,000 bytes. Each is dropped when it reaches its grant, as the model
       says, and 2,000 cycles after the symbol's last PRB ``TX_DROP_GRANT`` matches the model and
       ``IRQ_STATUS.TX_DROP`` is set. Every other frame leaves exact, 1,514-byte frames included,
       each symbol completes within 30 us of its last RE, and the burst check restarts at the change
       with the new bucket. In a later symbol, at MTU 9,000 with a 7,680-byte bucket, streams 0 and
       1 each have one 7,674-byte frame ready with the symbol's last PRB. Once one has started at the
       MAC port, the MTU becomes 1,500 and the bucket 1,520 bytes while the other waits at the head
       for tokens. It must be dropped within 300 cycles, counted as the model says.
     - interface specification "Packets" and "Where requests meet" (bucket below a waiting frame),
       ``BUCKET`` in whole beats
   * - ``ul_bucket_pending_car``
     - Carrier 0 at 60 PRBs, 1 layer and 9 bits. In slot s_w ``CAR_CFG0`` is written with 16 bits
       and then ``SHAPER_BUCKET`` with 1,472 bytes, which the check accepts against the written
       width. A 60-PRB section in the last symbol of slot s_w + 1, still captured at 9 bits, makes
       a 53-PRB packet of 1,514 bytes (1,520 in whole beats) and one of 7 PRBs. The first is
       dropped at its grant and the second leaves exact, so ``TX_DROP_GRANT`` is 1 and the model
       agrees.
     - bucket accepted while a carrier change is pending ("Packets")
   * - ``ul_vlan_change``
     - Both carriers at 273 PRBs, 1 layer and 9 bits with a full-band section over 13 symbols, and
       a 3,700 Mb/s shaper with a 1,600-byte bucket, so that carrier 0's packets still wait for
       tokens when carrier 1's capture starts. Before each capture after the first, an
       ``ETH_SA_HI`` write flips ``vlan_en``, five times each way, with ``PREADY`` in the cycle of
       carrier 1's first radio RX beat, one cycle either side, 2,000 cycles before it or 3,000
       after it, and twice against carrier 0's first beat. Each carrier-symbol's packets in the
       model carry the tag exactly when the setting in force at its first beat is on, with the
       length that follows, and every frame at the MAC port is exact with the model and within the
       burst bound.
     - interface specification "Packets" and "Where requests meet" (``vlan_en`` change against a
       capture start)
   * - ``probe_reset_mix``
     - Carrier 0 at 273 PRBs, 2 layers and 9 bits and carrier 1 at 120 PRBs, 2 layers and 12 bits,
       random DL and UL sections and DL bursts as in ``probe_dl_mix``, and MAC stalls inside frames.
       Carrier 0 has one full-band UL section per layer over symbols 4 and 5, so that uplink frames
       leave while symbol 5 is captured. The burst of symbols 8 and 9 waits with MAC RX idle until
       an uplink frame has taken 64 bytes and has 64 beats still to come, and then starts with its
       longest U-plane frame. A MAC-domain reset starts once 400 bytes of that frame are in, 4 cycles
       into a stall of the uplink frame, so both frames are open at the MAC ports at every seed. An
       APB read runs in the first core cycle after it and the rest of the burst resumes in the first
       MAC cycle. Every carrier-symbol up to the next slot is exact, every counter of the model
       matches, ``RX_RESET_LOSS`` equals the received frames cut, ``TX_RESET_LOSS`` is at least 1,
       and every uplink packet left or is counted as a drop or a reset loss. A
       core-domain reset of 600 cycles then starts in a burst while radio RX captures, with an APB
       read, radio RX beats and a received frame in the first cycle after it. A second bring-up
       with other sizes and widths runs traffic of both directions, exact, with the model's counters
       matched (``NOT_FOR_US`` may be higher by the frames that started around the reset).
     - reset of each domain under traffic of both carriers and directions
   * - ``reset_mac_tx_frames``
     - Carrier 0 at 100 PRBs and 2 layers, 20 uplink frames per symbol. In the packets of each of
       8 symbols a MAC-domain reset comes either while the MAC holds ``tready`` low on a tlast beat or
       0, 2, 4 or 6 MAC cycles after the MAC took a tlast. After each reset ``TX_FRAMES``, read with
       the port idle for 16 MAC cycles, equals the frames whose tlast the MAC took without ``tuser``,
       and a frame held on its tlast beat is in ``TX_RESET_LOSS``. At the end every packet of the
       model left or is counted as a drop or a reset loss.
     - ``TX_FRAMES`` and ``TX_RESET_LOSS`` across MAC-domain resets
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
   * - ``reset_core_mac_side``
     - Carrier 0 at 100 PRBs, 2 layers and 9 bits, with a 2,000 Mb/s shaper and a 1,600-byte
       bucket so that uplink frames wait. A core reset of 300 cycles starts while the MAC holds
       ``tready`` low on the tlast beat of an uplink frame. Four received frames start during the
       reset, the last ending after it, and radio RX beats run from 24 cycles before its end to 24
       after. The held frame completes
       with ``tuser`` low and its sequence ID, no other frame follows it, and every counter reads 0,
       ``TX_FRAMES`` and ``RX_FRAMES`` included. A radio RX packet after an idle cycle then counts
       once in ``UL_SYM_DISCARD``, and frames that start after the reset are counted as the model
       says. After a second bring-up the IDs go on from the held frame, every packet leaves exact,
       and ``TX_FRAMES`` and ``RX_FRAMES`` count only what started after the reset.
     - core reset against both MAC ports and radio RX
   * - ``reset_core_pps``
     - A core reset of a locked block ends while ``i_pps`` is high. That PPS is ignored: for more
       than a slot there is no strobe, ``IRQ_STATUS.LOCK`` and ``STATUS.locked`` stay clear and
       ``TIME_CYCLE`` reads 0. The next PPS locks. A second core reset ends one cycle before
       ``i_pps`` rises, and that PPS locks at the position of its ToD, with ``TIME_CYCLE`` and the
       strobes following it.
     - PPS at the end of a core reset
   * - ``ul_reset_mid_rx``
     - Carrier 0 at 10 PRBs, 2 layers and 9 bits, locked and capturing. In each of nine rounds a
       radio RX packet of a captured symbol is cut by a core reset of 16 to 24 cycles at a random
       beat. The PHY goes on with the packet, leaves one idle cycle 1 to 8 beats after the reset and
       sends the rest to its tlast, so the first beat after the idle cycle is on antennas 0 to 3 in
       half the rounds and 4 to 7 in the others. The beats before the idle cycle are ignored, and
       the block is unlocked with its carrier disabled, so ``UL_SYM_DISCARD`` reads 1 after the
       remainder and 3 after two whole packets, the second right after the tlast of the first,
       with every other counter 0. No assertion of the design may fire. A new bring-up follows
       each round, and its two-symbol uplink run leaves exact with consecutive sequence IDs.
     - core reset in the middle of a radio RX packet, the first packet after the reset
   * - ``reset_mac_rx_drop``
     - Carrier 0 at 100 PRBs, one layer and 9 bits. While symbol m plays, the MAC domain is reset
       for 300 MAC cycles and the MAC model keeps sending. A section of m + 1 over PRBs 0 to 49 and
       its U-plane start and end inside the reset and must be dropped. A section over PRBs 0 to 99
       starts in the first MAC cycle after the reset and is accepted, and m + 1 plays exactly from
       the U-plane sent after it, with no duplicate or missing PRB. ``RX_FRAMES`` counts only the
       frames that started outside the reset, ``RX_RESET_LOSS`` stays 0 and every counter matches
       the model.
     - MAC RX during a MAC-domain reset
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

``full_load`` is not in ``tests.list``. ``dv/run_tests.sh`` starts it first, with seed 46, so that
the other tests of ``make test`` run beside its 40 slots, and ``make full-load`` runs it alone.

``+slots=N`` shortens the run to N slots, and the targets are checked in the same way. Before its
final checks the test prints one line per target, and ``dv/run_tests.sh`` repeats these lines after
the test list:

.. code-block:: none

   target DL sustained load: 0 ingress drops and 0 underruns over 40 slots, against zero of each
   over 40 slots: met
   target UL completion: worst X us (N cycles, symbol S) over 560 symbols, against at most 30 us: met
   target UL burst bound: peak B bytes in a 2 us window, against at most 23000 bytes (rate x 2 us +
   bucket): met

A shortened run reports the sustained-load target as not shown. The closing line has this form:

.. code-block:: none

   full_load: ingress drops 0, underruns 0, worst UL completion N cycles (X us), burst peak B bytes
   of bound M, rate R cycles/s, wall W s, cpu C s (Q cycles/s)

The burst peak is the largest byte count at the MAC TX port in any 2 us window, and the bound is
rate × 2 us + bucket. The rate is core cycles simulated per second of wall time over the whole run,
and the second rate is per second of processor time, which other work on a shared machine changes
far less. Both depend on the machine, so they are printed and not checked.

Reduced layout sizes
--------------------

The units that layout takes at the reduced sizes ("Layout", "Reduced sizes") must pass a top-level
test at those sizes. ``make test`` builds the top level a second time with ``GFH_LAYOUT_REDUCED``,
under ``top_reduced/`` in the build folder and at ``-O1`` to keep the build short. The C model takes
the same sizes and the reset layer count from the define, and the testbench takes them from
``gfh_pkg``. The register check ``regs_reduced`` also runs at these sizes.

``dv/tb/tests_reduced.list`` names the tests of this build, with the seeds of ``tests.list``. Each
reports as ``<name>_reduced``. Each configures one carrier, within the reduced sizes:

.. list-table::
   :header-rows: 1

   * - Run
     - Configuration
     - Checks
   * - ``dl_basic_reduced``
     - 12 PRBs, 2 layers, 9-bit BFP, beams 17 and 100
     - every carrier-symbol bit-exact with the model, model counters, clean DL counters
   * - ``ul_basic_reduced``
     - 8 PRBs, 2 layers, 9-bit BFP, UL beams 17, 100 and 101
     - 6 UL packets bit-exact with the model, model counters
   * - ``dl_carrier1_reduced``
     - ``dl_basic`` on carrier 1 alone
     - as ``dl_basic_reduced``

The other tests of ``tests.list`` are not run at these sizes.

The testbench writes the stream byte of every message it sends with the layout of the interface
specification, carrier in bit 2 and layer in bits 1:0, at both sizes.

Coverage
--------

``make coverage`` builds the unit and top-level testbenches again under ``coverage/`` in the build
folder, with Verilator's ``--coverage-line`` and ``--coverage-user`` and the define ``GFH_COVERAGE``,
which adds the cover module ``gfh_tb_cover`` to ``tb_top``. Its per-cycle C++ is compiled at
``-O1`` and its start-up code at ``-O0``, because the code that registers the coverage points takes
many minutes at ``-O1``.
The unit testbenches build beside the top level, three builds at a time.
``dv/run_tests.sh`` then runs every unit test and every test of ``tests.list`` with its seed, and
each writes its own coverage file. The four longest tests come first in ``tests.list``, so that the
others run beside them. ``dv/coverage_report.py`` merges them with ``verilator_coverage``,
writes the merged data and an annotated copy of the sources with every point to ``coverage/report``,
and prints the figures per unit and in total, the exclusions and the cover points with their hit
counts.

We count the figures as follows.

- Only points in files under ``rtl/`` count, and a unit is a folder of ``rtl/``. Points are merged
  over instances, so a point is covered when any instance reached it.
- A line is a source line that Verilator attaches to a statement block, an ``if`` arm or a ``case``
  item. It is covered when one of those points ran.
- A branch is an arm of an ``if`` or an item of a ``case``, which the annotation marks ``if``,
  ``elsif``, ``else`` or ``case``. The ``else`` that Verilator adds to an ``if`` without one counts,
  and so does ``default``.
- Arms of the ``?:`` operator (``cond_then`` and ``cond_else`` in the annotation) are printed in a
  third column and are not held to the target.
- Exclusions are listed in ``dv/coverage_waivers.txt``, one a line, as ``file | point | source text |
  reason``. The point is the annotation's kind, ``*`` for every point of the line, or ``cover`` for a
  cover point. An exclusion that matches nothing fails the run.
- Verilator 5.052 never counts an ``if`` arm that ends in ``return``. Such arms are excluded, and the
  reason gives the count that shows the arm ran, or why it cannot.

``make coverage`` fails when lines or branches over all units are below 90%, when no point of
``rtl/`` is in the data, when a cover point was not hit, when an excluded point or cover point was
hit, when a test failed or did not run (the summary of ``dv/run_tests.sh`` says so) unless the
README lists it as a known issue, when a test's coverage file is missing (a failing test writes
none), or when a line of any coverage file or of the exclusion file cannot be parsed.

The cover points sample the ports of ``gfh_top`` and, through hierarchical references, the internal
signals that they name below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Hit when
   * - ``c_uplane_before_cplane``
     - a DL C-plane record reaches the section table for a stream and slot whose U-plane the parser
       has already passed on
   * - ``c_frame_wrap_long_cp``
     - the strobe of slot 0 symbol 0 follows the strobe of slot 5,119 symbol 13
   * - ``c_step_forward_mid_slot``, ``c_step_backward_mid_slot``
     - a time step moves "now" forward or back from a position that is not the start of a slot
   * - ``c_dl_commit_before_boundary``, ``_in_``, ``_after_``
     - a ``BEAM_COMMIT`` write completes 1 to 3 cycles before, in, or 1 to 3 cycles after the cycle
       in which "now" equals the play-out start of symbol 0 of its target slot
   * - ``c_ul_commit_before_boundary``, ``_in_``, ``_after_``
     - the same for ``UL_BEAM_COMMIT`` against the first radio RX beat of symbol 0 of its target slot
   * - ``c_mtu_split_1500``, ``c_mtu_split_9000``
     - a granted packet of k PRBs (table "PRBs per packet" of the interface specification) is followed
       by the next packet of its section, at each MTU
   * - ``c_status_<reason>``
     - ``STATUS.REASON`` changes to each of the codes 1 to 3 and 5 to 14
   * - ``c_count_<counter>``, ``c_count_s<s>_<counter>``
     - each counter with a source increments, the per-stream ones on every stream s
   * - ``c_prb_early``, ``_late``, ``_duplicate``, ``_missing``
     - the DL counter of that kind increments on any stream
   * - ``c_dl_cplane_queue_full``, ``c_ul_cplane_queue_full``
     - a C-plane record finds the record queue of its stream full
   * - ``c_tx_queue_full``
     - a UL section finds the transmit queue of its stream full
   * - ``c_shaper_zero_tokens``
     - after the first grant, tokens less the bytes in flight fall below one beat
   * - ``c_shaper_bucket_depth``
     - the tokens equal the bucket depth
   * - ``c_edf_tie``
     - two eligible queue heads of the transmit scheduler carry the same deadline
   * - ``c_release_drop``
     - the egress store drops a frame at release
   * - ``c_mac_side_cut``
     - the MAC side ends a frame whose first beat waited more than 128 MAC cycles
   * - ``c_mac_reset_mid_rx_frame``, ``c_mac_reset_mid_tx_frame``
     - a MAC-domain reset starts while a frame is open at MAC RX or at MAC TX
   * - ``c_core_reset_mid_rx_frame``, ``c_core_reset_mid_tx_frame``
     - a core-domain reset alone starts while a frame is open at MAC RX or at MAC TX

Reason code 4 is not used, so it has no cover point. ``DL_REJ_RANGE`` is reached only by
``dl_range_race`` and ``dl_layer_cut``, in which a backward time step lets a ``CAR_CFG`` write reach
a section's slot between its two checks. ``UL_REJ_RANGE`` needs more. The UL window opens less than a slot before
air time, so a write can reach the slot of a section that has passed the receive checks only after a
backward step, and that step also moves the UL table below the section's slot. A forward step must
then bring the slot back before the section's table check, and two PPS edges with different ToD are
at least 2.1 us apart. ``ul_range_step`` keeps the section in its record queue that long, behind 64
sections of 12 symbols each, which the table takes about 33 cycles apiece to write. The lane tests
the range again when the section leaves its queue, so ``ul_range_step`` hits ``c_count_ul_rej_range``,
and ``ul_layer_cut`` does the same with a layer that the write removes.

``c_tx_queue_full`` is excluded. A UL stream copies at most 64 sections per symbol into its
transmit queue, and the scheduler drops a late head whether or not it could be granted. Under the
``UL_TXWIN`` rule the sections of symbol n are late more than 4,096 cycles before the capture of symbol
n + 2 copies more, and the 512 late heads of 8 streams are dropped well within that, so a queue holds
at most 128 sections. This rests on reading the design, not on a proof, and the run fails if the point
is ever hit. ``cov_ul_stall_drops`` stalls the MAC over three symbols of 64 sections without filling
the queue. A full stream queue is covered by the C-plane record queues.

These tests were added for points that the other tests did not reach.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Checks
   * - ``cov_ul_commit_pending``
     - While a UL commit is pending, a UL weight write and a second UL commit end with ``PSLVERR``,
       reason 13 and ``COMMIT_ERR``. UL weight reads and DL writes and commits go on.
   * - ``cov_underrun``
     - The PHY holds radio TX ``tready`` low for 9,800 cycles, so the carrier-symbol ends after
       air − 5 us and before its air time. It is exact, ``UNDERRUN`` counts the one late packet and
       ``IRQ_STATUS.UNDERRUN`` is set.
   * - ``cov_stream_counters``
     - On every DL stream a malformed frame, C-plane and U-plane sequence gaps and early, late,
       duplicate, missing and unscheduled PRBs, and on every UL stream a malformed C-plane message and
       a C-plane sequence gap. All counters match the model, which must predict each of them.
   * - ``cov_cplane_queue_full``
     - Per direction, 600 full-band 14-symbol sections that overlap an accepted one arrive back to back
       on one stream. Each is counted once, as a C-plane drop or an overlap, and the accepted sections
       play and leave as the model says.
   * - ``cov_ul_stall_drops``
     - 64 one-packet UL sections over 3 symbols on every layer of carrier 1, while the MAC stalls for
       60,000 MAC cycles after the first frame. Every packet leaves or is counted as a drop, and every
       stream of the carrier drops at grant and at release.
   * - ``cov_mac_reset_tx``
     - MAC-domain reset while an uplink jumbo frame is on MAC TX. ``TX_RESET_LOSS`` counts it, and
       every packet leaves or is counted as a drop or a loss.
   * - ``cov_core_reset_stall``
     - Core-domain reset while the MAC holds ``tready`` low inside an uplink frame. The frame ends
       with the error flag.
   * - ``cov_dl_write_stall``
     - A full-band frame at width 8 for the next symbol arrives while a symbol plays, so the jitter
       buffer holds the decompressor back, then the symbol after comes as 273 single-PRB frames
       padded to 60 bytes. All three symbols are exact and nothing is dropped or missing.

The figures below come from ``make coverage`` in the run of ``.ci/run`` on a clean clone of commit
932933f, over 130 runs (the tests of ``tests.list`` that are not listed as known issues, and the 6
unit testbenches). The ``?:`` arms are not held to the target. The two branches of the play-out that no test
reaches are the saturation arms of the counters behind the rebase-length and section-write
assertions, which are not synthesized and have no exclusion.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Unit
     - Lines
     - Branches
     - ``?:`` arms
   * - ``bf``
     - 151 of 151, 100%
     - 54 of 54, 100%
     - 6 of 6
   * - ``common``
     - 122 of 122, 100%
     - 52 of 52, 100%
     - 4 of 4
   * - ``csr``
     - 483 of 483, 100%
     - 222 of 222, 100%
     - 43 of 44
   * - ``egress``
     - 475 of 475, 100%
     - 202 of 202, 100%
     - 24 of 24
   * - ``ingress``
     - 549 of 552, 99.5%
     - 212 of 215, 98.6%
     - 54 of 54
   * - ``jb``
     - 310 of 314, 98.7%
     - 128 of 131, 97.7%
     - 10 of 10
   * - ``playout``
     - 389 of 389, 100%
     - 173 of 175, 98.9%
     - 38 of 40
   * - ``sect``
     - 490 of 490, 100%
     - 158 of 158, 100%
     - 48 of 48
   * - ``time``
     - 79 of 79, 100%
     - 22 of 22, 100%
     - 10 of 12
   * - ``top``
     - 5 of 5, 100%
     - none
     - none
   * - ``txsched``
     - 376 of 376, 100%
     - 112 of 112, 100%
     - 16 of 16
   * - ``ulcap``
     - 341 of 341, 100%
     - 122 of 122, 100%
     - 14 of 14
   * - total
     - 3,770 of 3,777, 99.8%
     - 1,457 of 1,465, 99.5%
     - 267 of 272, 98.2%

The 33 exclusions remove 36 points, each with its reason in ``dv/coverage_waivers.txt``:

- 16 points of the constant functions of ``gfh_const_mult`` and ``gfh_cmac``, which run only at
  elaboration;
- 8 ``default`` items of state and mode cases whose registers are reset and only take listed values;
- 6 ``if`` arms that end in ``return``, which Verilator 5.052 never counts;
- 4 arms of assertion-only code and of a guard that an assertion rules out;
- 2 arms that the design cannot reach (lock lost while play-out waits, and the capture PRB counter
  at its top value).

Formal proofs
-------------

``make formal`` runs SymbiYosys on the jobs in ``formal/``. Each harness binds a checker into the
real RTL, states its properties as immediate assertions over registered history, and cuts free
what the property does not depend on. The same properties are concurrent assertions at the end of
the module, so every top-level test checks them as well. A failed, unknown or timed-out task fails
the target. The times in the table are from one ``make formal``, which took 79 s and 109 s of CPU
time in all, with two tasks at a time on a shared machine.

Every task is proved by k-induction, so no result is bounded by its depth. The base case checks
the first k cycles from reset, and the induction step shows that any k cycles in which the
assertions hold are followed by one more in which they hold. k is the depth that the supporting
invariants of the harness need for the induction step. The sizes are small, as the table says,
and the harness text below gives what each proof assumes.

.. list-table::
   :header-rows: 1
   :widths: 18 34 14 10 24

   * - Task
     - Design under proof
     - Mode
     - Time
     - Assertions in the RTL
   * - ``jb_bitmap_ring``
     - ``gfh_dl_jb`` ring slots against the head, every symbol index
     - prove, k = 4
     - 10 s
     - ``a_ring_layout``
   * - ``jb_bitmap_bitmap``
     - ``gfh_dl_jb`` with ``NPRB_MAX`` = 2, window pipeline and six of the eight banks cut
     - prove, k = 8
     - 43 s
     - ``a_keep_once``, ``a_valid_kept``, ``a_written_valid``, ``a_write_bound``
   * - ``shaper_bound_bound``
     - ``gfh_tx_sched`` and ``gfh_shaper``, packet choice and late verdict cut, setting fixed
     - prove, k = 8
     - 31 s
     - ``a_burst_bound``, ``a_grant_covered``
   * - ``shaper_bound_settings``
     - the same with the setting free within the register checks
     - prove, k = 8
     - 3 s
     - ``a_grant_not_in_debt``
   * - ``egr_seq_seq``
     - ``gfh_egr_mac_side``
     - prove, k = 12
     - 2 s
     - ``a_id_consecutive``

The bitmap proof follows one PRB of stream 5, of any symbol within 8 of the period wrap. Inside
its window and ring it is kept exactly when it was not kept already since its symbol entered the
ring, so none is lost at the decision and none is kept twice. A read of the head shows it valid
only when it was kept, and always once its third word is written, which happens within 6 cycles
of being queued. This holds across releases and rebases. The harness takes these rules of its
neighbours as given:

- words of a PRB reach the decision stage in order 0, 1, 2 with nothing between them;
- reads of a carrier are at least 8 cycles apart;
- a symbol that leaves the ring does not return within 8 cycles, nor within 8 cycles of a word of
  its PRB being queued while it is out, nor while that PRB is half way through the decision
  stage. Play-out never moves the head back onto the 6 symbols behind it, releases at most every
  6 cycles and rebases at most every 9, so a return needs a later rebase or two releases.

The ring layout (slot head_pos + k serves symbol head + k) is proved on its own and assumed by
the bitmap task, because its modular sums slow every step of the bitmap proof.

The shaper proof takes grants, departures of up to 3 beats a cycle, release drops and the
packet of each grant free, except that nothing departs or is dropped that is not in flight. A
frame cut at the MAC port shows as the departure of its discarded beats. With the rate and bucket
fixed for the run, the bytes that depart, 8 per beat, over any n cycles are at most rate × (n − 1)
+ bucket, checked against a bucket of the same rate and depth that starts full. This is the count
the shaper sees from the crossing FIFO's read pointer. The output register of the MAC side and the
clock crossing are outside the proof, and the testbench burst check covers the MAC TX port itself.

The ``settings`` task lets the rate and bucket change at any cycle, within the register checks.
It proves that a packet is granted only when the tokens less the bytes in flight that the decision
saw were not negative. The grant compares the available tokens signed, because a ``SHAPER_BUCKET``
write can leave them below the bytes in flight.

The sequence proof follows one stream. A frame that completes at the MAC TX port without the error
flag carries, in the ID byte of its beat 2, one more than the last completed frame of its stream,
and 0 first after a MAC-domain reset. ``tready``, core-domain resets (which cut the frame on the
port), MAC-domain resets and the 128-cycle first-beat cut are free. Frames come from the crossing
FIFO whole, of at least 8 beats, with one stream and an empty ID byte in beat 2, and the FIFO is
empty after a reset of either domain. Frames dropped at release never reach this module.

Mutants
-------

``make mutants`` checks that the tests catch 31 deliberate one-line faults in the RTL, 30 drawn and
one added. They are listed in ``dv/mutants/mutants.tsv`` with file, line, old and new text, class,
the test that must catch each, and the outcome. ``dv/mutants/draw.py`` drew the lines once with
``shuf`` from a fixed random stream: one control and one data line from every folder of ``rtl/``
(``top`` has no data line), and the rest of each half from all folders. It picks each fault from a
fixed list of operators. Comments, declarations, checks, reset loads, port tie-offs, code that
simulation does not build and lines that repeat in their file are not drawn. A later draw only fills
the share of a row that has left, with a new id.

M31 was not drawn. It is a fault in the frame-first flag of the BFP decompressor's exponent-overflow
count that passed every test of ``make test`` on commit aa6699a, which had no test of exponents
above 16 − w. It stays in the table with ``dl_exp_overflow``, the test written for it. ``draw.py``
counts it in the control half, so a later draw would fill one control row fewer.

``dv/mutants/run.sh`` runs every listed test on the unchanged RTL first. It then copies the RTL once
per row, applies the fault at its line, or at its only match if lines have moved, and runs the row's
test, ``JOBS`` rows at a time. A failing check, an assertion or the cycle watchdog kills a mutant. The
target fails when a testbench does not build on the unchanged RTL, on a fault that does not build
or whose old text is gone, on a test that fails on the unchanged RTL, on a row left without a
result, on a time-out (four times the test's unchanged run time plus 2 minutes, counted in processor
time), on a survivor that is neither proved equivalent nor waived, and when more than two rows of the table are
waived. Each row builds in its own folder with relative paths and ``--output-groups 0``, so ccache
usually recompiles only the one or two C++ files that change. The unchanged testbenches build side by
side, because a unit build keeps few cores busy. Row ids given after ``--`` run only those rows and
their tests.

The outcomes below are from ``make mutants`` in the run of ``.ci/run`` on commit 932933f: 28 killed,
M30 proved equivalent with eqy, and M19 (padding past the end of a frame) and M21 (a compare that
differs only at an air time no symbol has) waived with their reasons. The tests in the table below
catch six rows that the earlier tests missed.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Checks
   * - ``ing`` (unit)
     - 600 DL U-plane messages of 1 to 8 PRBs, a quarter of them tagged, at line rate in bursts,
       while ``i_up_ready`` falls in runs of up to 48 cycles. Every payload byte and context field
       arrives in order.
   * - ``dl_sect_overlap_later``
     - Sections that overlap an accepted one only in their second or third symbol are rejected,
       and the section counters and ``IRQ_STATUS.SECT_REJECT`` follow the model.
   * - ``ul_small_stall``
     - UL sections of 1 and 2 PRBs with 50 us MAC stalls between frames. No frame leaves after its
       window, and every packet leaves or is counted as a drop.
   * - ``ul_slot_fields``
     - UL packets of symbol 13 of slot 7 and symbol 0 of slot 8 of a frame, exact with the model.
   * - ``ul_step_discard``
     - A 1,000 Mb/s shaper holds two of the three packets of a 120-PRB section when a 20 us backward
       step comes. ``STEP_DISCARD`` counts exactly the packets that never leave.
   * - ``dl_exp_overflow``
     - Frames with exponents above 16 − w in their first PRB and in several PRBs each count once
       in their layer's ``MALFORMED`` (M31).

The table below gives every row's outcome in that run, so the target passed. The ``a_slack`` check
of ``gfh_tx_sched`` skips the cycle of a time step, so ``ul_step_discard`` passes on the unchanged
RTL and kills M14. The run times of the mutants are in "CI run time".

.. list-table::
   :header-rows: 1
   :widths: 8 34 10 30 18

   * - Row
     - File
     - Class
     - Test
     - Outcome
   * - M01
     - ``bf/gfh_weight_store.sv``
     - control
     - ``dl_beam_after_reset``
     - killed
   * - M02
     - ``csr/gfh_csr.sv``
     - control
     - ``dl_basic``
     - killed
   * - M03
     - ``egress/gfh_egr_store.sv``
     - control
     - ``ul_basic``
     - killed
   * - M04
     - ``ingress/gfh_ing_parser.sv``
     - control
     - ``ing``
     - killed
   * - M05
     - ``jb/gfh_dl_jb.sv``
     - control
     - ``jb``
     - killed
   * - M06
     - ``playout/gfh_playout_timeline.sv``
     - control
     - ``dl_basic``
     - killed
   * - M07
     - ``sect/gfh_sect_lane.sv``
     - control
     - ``dl_sect_reject``
     - killed
   * - M08
     - ``time/gfh_time_base.sv``
     - control
     - ``time_lock``
     - killed
   * - M09
     - ``top/gfh_top.sv``
     - control
     - ``csr_reset_values``
     - killed
   * - M10
     - ``txsched/gfh_tx_sched.sv``
     - control
     - ``ul_basic``
     - killed
   * - M11
     - ``ulcap/gfh_bfp_comp.sv``
     - control
     - ``comp``
     - killed
   * - M12
     - ``egress/gfh_egr_mac_side.sv``
     - control
     - ``ul_basic``
     - killed
   * - M13
     - ``playout/gfh_playout_timeline.sv``
     - control
     - ``dl_basic``
     - killed
   * - M14
     - ``txsched/gfh_tx_copy.sv``
     - control
     - ``ul_step_discard``
     - killed
   * - M15
     - ``egress/gfh_egr_store.sv``
     - control
     - ``ul_small_stall``
     - killed
   * - M16
     - ``bf/gfh_bf_chain.sv``
     - data
     - ``bf``
     - killed
   * - M17
     - ``csr/gfh_csr_cfg.sv``
     - data
     - ``dl_basic``
     - killed
   * - M18
     - ``egress/gfh_egr_sym_split.sv``
     - data
     - ``ul_slot_fields``
     - killed
   * - M19
     - ``ingress/gfh_ing_store.sv``
     - data
     - ``dl_basic``
     - waived
   * - M20
     - ``jb/gfh_jb_window.sv``
     - data
     - ``jb``
     - killed
   * - M21
     - ``playout/gfh_playout_timeline.sv``
     - data
     - ``dl_basic``
     - waived
   * - M22
     - ``sect/gfh_sect_lane.sv``
     - data
     - ``dl_sect_overlap_later``
     - killed
   * - M23
     - ``time/gfh_const_mult.sv``
     - data
     - ``time_lock``
     - killed
   * - M24
     - ``txsched/gfh_edf_min.sv``
     - data
     - ``ul_two_carriers``
     - killed
   * - M25
     - ``ulcap/gfh_ul_capture.sv``
     - data
     - ``ul_basic``
     - killed
   * - M26
     - ``jb/gfh_jb_window.sv``
     - data
     - ``jb``
     - killed
   * - M27
     - ``bf/gfh_weight_store.sv``
     - data
     - ``dl_two_carriers``
     - killed
   * - M28
     - ``egress/gfh_egr_store.sv``
     - data
     - ``ul_basic``
     - killed
   * - M29
     - ``ulcap/gfh_ul_capture.sv``
     - data
     - ``ul_basic``
     - killed
   * - M30
     - ``ulcap/gfh_bfp_comp.sv``
     - data
     - ``comp``
     - equivalent
   * - M31
     - ``ingress/gfh_bfp_decomp.sv``
     - control
     - ``dl_exp_overflow``
     - killed

Not checked here
----------------

- Frames that reach the MAC side within a few cycles of a core reset may be dropped there or
  counted late by the core, so ``reset_core_traffic`` does not compare counters with the model.

Requirements trace
------------------

Every feature, target and rule of the requirements is listed below with the top-level tests of
``tests.list`` that check it, as their code or the rows above say, and the make target that measured
each figure. ``full_load`` is run by ``make test`` and ``make full-load`` and is not in ``tests.list``.
Unit testbenches, proofs and cover points are named where they add to the top level. "Not found"
means that no top-level test checks the item, and the last column then says what is missing.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Requirement
     - Top-level tests
     - Make target, figure or gap
   * - Ingress: crossing FIFO, parser, classifier, sequence-gap and malformed counters
     - ``dl_malformed_gap``, ``cov_stream_counters``, ``eth_vlan``, ``dl_cplane_burst``,
       ``dl_cplane_burst_no_gap``, ``reset_mac_traffic``
     - ``make test``, unit ``ing``
   * - Time base: counters from ToD and 1PPS, window strobes, resync on a step
     - ``time_lock``, ``time_wrap_pps``, ``time_step``
     - ``make test``
   * - Section table: two slot buffers, 64 sections per layer-symbol, validation, overlaps rejected
     - ``dl_sect_reject``, ``ul_sect_reject``, ``dl_sect_overlap_later``, ``dl_cplane_64``,
       ``ul_seq_wrap``, ``dl_range_race``, ``ul_range_race``, ``ul_range_step``, ``dl_pop_race``,
       ``ul_pop_race``, ``dl_width_queue``
     - ``make test``
   * - DL jitter buffer: 6-symbol ring per stream, per-PRB bitmap, early, late and missing counts,
       zero fill
     - ``dl_early_late_dup``, ``dl_missing``, ``dl_random_order``, ``cov_stream_counters``,
       ``cov_dl_write_stall``, ``dl_accepted_cut``
     - ``make test``, unit ``jb``, ``make formal`` (``jb_bitmap``)
   * - BFP decompressor, 4 REs per clock, exponent above 16 − w counted once per frame
     - ``dl_widths``, ``dl_full_size``, ``dl_two_carriers``, ``full_load``, ``dl_exp_overflow``
     - ``make test``
   * - DL beamformer: 16 complex MACs, 1,024 beams per carrier, shadow-banked weights
     - ``dl_basic``, ``dl_two_carriers``, ``dl_beam_partial``, ``dl_beam_after_reset``,
       ``dl_beam_uncommitted``
     - ``make test``, unit ``bf``
   * - Play-out scheduler: inside the play-out window, no stall inside a symbol
     - PHY model deadline check and radio TX gap assertion in every test, ``dl_phy_backpressure``,
       ``cov_underrun``, ``dl_step_forward``, ``dl_step_backward``
     - ``make test``
   * - UL combiner: 8 antennas to 4 layers per carrier, own weights
     - ``ul_basic``, ``ul_two_carriers``, ``ul_commit_race``, ``cov_ul_commit_pending``
     - ``make test``, unit ``comb``
   * - UL capture and compressor: 2-symbol buffer, per-PRB exponent search
     - ``ul_basic``, ``ul_two_carriers``, ``ul_width_change``, ``ul_jumbo``, ``ul_frame_wrap``,
       ``car_widths``, ``car_widths_16``, ``ul_step_first_beat``, ``ul_unfit_drop``,
       ``ul_rx_back_to_back``, ``ul_rx_back_to_back_two_carriers``
     - ``make test``, unit ``comp`` at every width
   * - Transmit scheduler: EDF across streams and sections, MTU split, shaper, late packets dropped
       and counted
     - ``ul_two_carriers``, ``ul_mtu_split``, ``ul_jumbo``, ``ul_shaper``, ``ul_window_drop``,
       ``ul_mac_stall``, ``ul_small_stall``, ``cov_ul_stall_drops``, ``ul_edf_order``,
       ``ul_bucket_oversize``, ``ul_bucket_pending_car``
     - ``make test``. EDF order across streams is checked by the MAC model in every test: no UL
       frame follows one of a later symbol. Every packet of symbol n is captured before any of
       symbol n + 1 and has the earlier deadline, and the egress store releases frames in order.
       Order among packets of one symbol is free, because their deadlines are equal.
       ``ul_edf_order`` makes both symbols wait together behind a MAC stall
   * - Egress: header builder, crossing FIFO
     - ``ul_basic``, ``eth_vlan``, ``ul_slot_fields``, ``ul_small_frames_no_gap``,
       ``reset_mac_traffic``, ``reset_core_traffic``, ``cov_mac_reset_tx``, ``ul_vlan_change``
     - ``make test``
   * - CSR block: APB4 registers, counters, interrupts
     - ``csr_reset_values``, ``csr_apb_errors``, ``csr_random``, ``csr_access_bound``,
       ``cov_stream_counters``, ``time_lock``
     - ``make test``, ``regs`` header check
   * - Target: DL sustained load over 40 slots
     - ``full_load``, and over 2 symbols ``dl_two_carriers``, ``dl_small_frames``
     - ``make test`` (``full_load``): 0 ingress drops, 0 underruns over 40 slots
   * - Target: UL completion within 30 us
     - ``full_load``, ``ul_two_carriers``, ``ul_small_frames``
     - ``make test`` (``full_load``): worst 2.54 us over 560 symbols
   * - Target: UL burst bound over any 2 us
     - ``full_load``, ``ul_shaper``, ``ul_small_frames``, burst check in every test
     - ``make test`` (``full_load``): peak 6,160 of 23,000 bytes. ``make formal``
       (``shaper_bound``)
   * - Target: numerical accuracy, bit-exact and below −65 dB
     - every scoreboard, ``dl_widths``
     - ``make numerics``: −85.98 to −86.00 dB at widths 8 to 16, −85.99 dB against the source at 16
   * - Invariant: every PRB of a section delivered once, or counted missing and zero-filled
     - ``dl_missing``, ``dl_early_late_dup``, ``dl_step_forward``, ``dl_step_backward``, radio
       scoreboard in every test
     - ``make formal`` (``jb_bitmap``, k = 4 and 8)
   * - Invariant: egress sequence IDs consecutive per stream, modulo 256
     - MAC model check in every test, ``ul_seq_wrap``, ``reset_mac_traffic``,
       ``reset_core_traffic``, ``ul_mac_stall``
     - ``make formal`` (``egr_seq``, k = 12)
   * - Invariant: no packet leaves after its window closes
     - MAC model check in every test, ``ul_window_drop``, ``ul_mac_stall``, ``ul_small_stall``,
       ``cov_ul_stall_drops``, ``ul_step_frames``
     - ``make test``
   * - Corner case: U-plane before its C-plane
     - ``dl_uplane_first``, ``probe_dl_mix``
     - cover point ``c_uplane_before_cplane``
   * - Corner case: frame-ID wrap on a long-CP symbol
     - ``time_wrap_pps``, ``dl_frame_wrap``, ``ul_frame_wrap``, ``probe_ul_wrap``
     - cover point ``c_frame_wrap_long_cp``
   * - Corner case: time step in mid-slot
     - ``time_step``, ``dl_step_forward``, ``dl_step_backward``, ``ul_step_backward``,
       ``ul_step_discard``, ``ul_step_unread_lists``, ``ul_step_held_buffer``,
       ``ul_step_frames``, ``probe_dl_mix``
     - cover points ``c_step_*_mid_slot``
   * - Corner case: beam commit racing the slot boundary
     - ``dl_commit_race``, ``ul_commit_race``, ``dl_commit_step``, ``probe_dl_mix``,
       ``probe_ul_wrap``
     - cover points ``c_dl_commit_*``, ``c_ul_commit_*``
   * - Corner case: section that needs an MTU split
     - ``ul_mtu_split``, ``ul_jumbo``, ``probe_ul_wrap``, ``probe_ul_mtu_queued``,
       ``ul_mtu_change``
     - cover points ``c_mtu_split_1500``, ``c_mtu_split_9000``
   * - Rounding to nearest, saturation, no wrap, no silent zero, one rounding in the MACs
     - ``dl_widths`` (saturation at 15 and 16), every UL test bit-exact with the model
     - units ``comp``, ``bf``, ``comb`` for corner values and ties
   * - Core reset alone, in mid-traffic, access in the first cycle after it
     - ``reset_core_traffic`` (APB, radio RX and MAC RX), ``csr_apb_after_reset``,
       ``cov_core_reset_stall``, ``probe_reset_mix``
     - ``make test``
   * - MAC reset alone, in mid-traffic, access in the first cycle after it
     - ``reset_mac_traffic`` (APB and MAC RX), ``cov_mac_reset_tx``, ``probe_reset_mix``,
       ``reset_mac_tx_frames``
     - ``make test``
   * - APB bring-up forms: ``CAR_CFG``, ``WIN_DL``, ``SHAPER``, ``BEAM``, ``BEAM_COMMIT``
     - ``csr_bringup``, ``dl_basic``
     - ``make test``
   * - Reject: worst-case load over 96% of the port
     - ``csr_reject`` (``DL_LOAD``), ``csr_random``
     - ``make test``
   * - Reject: window past the buffer depth
     - ``csr_reject`` (``DL_OPEN``, ``UL_OPEN``, ``UL_TXWIN``), ``csr_random``
     - ``make test``
   * - Reject reason in a status register
     - ``csr_reject``, ``csr_random``
     - ``make test``
   * - Beam commit: shadow bank, next slot boundary, uncommitted bank never read
     - ``dl_beam_partial``, ``dl_beam_after_reset``, ``dl_beam_uncommitted``,
       ``dl_commit_first_symbol``, ``ul_commit_first_symbol``, ``csr_commit_pending``,
       ``cov_ul_commit_pending``, ``dl_commit_step``, ``ul_beam_uncommitted``
     - ``make test``
   * - MTU split at 1,500 and 9,000 bytes
     - ``ul_mtu_split`` and ``full_load`` (1,500), ``ul_jumbo`` (9,000)
     - ``make test``
   * - BFP width 8 to 16 per carrier at run time
     - ``dl_widths`` (carrier 0, a core reset between widths), ``dl_width_change``,
       ``ul_width_change`` (9 to 12), ``ul_jumbo`` (16), ``car_widths`` and ``car_widths_16``
       (both carriers and directions, (10, 13) to (8, 15) and (11, 16) to (16, 14) at run time)
     - ``make test``
   * - 1PPS and ToD resynchronization
     - ``time_lock``, ``time_step``, ``time_wrap_pps``, ``dl_frame_wrap``
     - ``make test``
   * - Both carriers
     - ``dl_two_carriers``, ``ul_two_carriers``, ``dl_small_frames``, ``ul_small_frames``,
       ``csr_access_bound``, ``full_load``
     - ``make test``

For this table the run of ``.ci/run`` on a clean clone of commit 932933f measured ``full_load``
(seed 46), ``csr_access_bound`` and the numerical target again, all in ``make test``. ``full_load``
passed with the figures above (0 drops, 0 underruns, worst UL completion 2.54 us, burst peak 6,160
bytes). ``csr_access_bound`` passed with a longest access of 30 cycles, and the numerical target
gave the figures above. The other figures are taken from the runs named in the sections above and
were not repeated. Note that a 25GbE line carries at most 6,250 bytes in 2 us, so the 2 us burst
figure of ``full_load`` cannot reach its bound of 23,000 bytes. The burst check over all intervals and
``ul_shaper`` (1,000 Mb/s, 1,600-byte bucket) are the runs that could miss it.

The release rules outside the tests (``make synth``, ``make sta-top``, ``make pnr`` and
``make gate``) are tracked in the README, section "Release status", and their runs are in the
synthesis, layout and gate-level notes.

CI run time
-----------

``make ci`` starts ``test``, ``lint``, ``elab`` and ``formal`` at once. Coverage and the mutants run
beside them and beside each other at the lowest priority (``nice -n 19``), so they take the cores
that the 40-slot run and the other tests leave idle without slowing them down. On two cores they
mostly wait until ``make test`` ends. The time limits of the tests and mutants count processor time,
which a run that waits for a core does not use. Every Verilator build compiles through one ccache in
``build/ccache``, so the simulator runtime is compiled once per run and the mutant builds reuse every
file that their fault leaves unchanged.

.. list-table::
   :header-rows: 1

   * - Run
     - Cores
     - Wall time
     - CPU time
   * - ``.ci/run`` (``make ci``) on a clean clone of commit 932933f, empty ``HOME``, 138 passing
       runs in ``make test``
     - 8 (``JOBS=8``), nothing else running
     - 33.4 min
     - 233.1 min
   * - ``.ci/run`` (``make ci``) on a clean clone of commit bf596f4, empty ``HOME``, 137 passing
       runs in ``make test``
     - 8 (``JOBS=8``), beside one layout run for its first 26 minutes
     - 31.6 min
     - 183.3 min
   * - ``.ci/run`` (``make ci``) on a clean clone of commit e9324f6, empty ``HOME``, 137 passing
       runs in ``make test``
     - 8 (``JOBS=8``), beside two to three layout runs
     - 46.8 min
     - 174.3 min
   * - ``.ci/run`` (``make ci``) on a clean clone of commit c9394fa, empty ``HOME``, 137 passing
       runs in ``make test``
     - 8 (``JOBS=8``), beside three layout runs, ``make sta-top`` and gate-level builds
     - 61 min
     - 192 min
   * - ``.ci/run`` (``make ci``) on a clean clone of commit 09a1bac, empty ``HOME``, 114 passing
       runs in ``make test`` and no known issue
     - 4 (``JOBS=4``), beside two layout runs (6 cores), gate-level and layout-check builds and
       other tests on 8 cores
     - 58.5 min
     - 204.7 min
   * - ``.ci/run`` (``make ci``) on a clean clone of commit 5d12878, empty ``HOME``, 111 passing
       runs in ``make test`` and no known issue
     - 4 (``JOBS=4``), beside two layout runs (6 cores), synthesis, gate-level builds and other
       tests on 8 cores
     - 55.8 min
     - 173.0 min
   * - ``.ci/run`` (``make ci``) on a clean clone of commit 0685de5, empty ``HOME``, 102 passing
       runs in ``make test`` and 1 listed known issue
     - 4 (``JOBS=4``), beside two layout runs (6 cores), synthesis and other tests, load 11 to 20
       on 8 cores
     - 58.0 min
     - 176.4 min
   * - ``.ci/run`` (``make ci``) on a clean clone of commit 2393c0b, empty ``HOME``, 87 top-level
       tests
     - 8 (``JOBS=8``), layout runs stopped throughout, gate-level runs of 2 cores beside it for
       about 12 of its minutes
     - 30.5 min
     - 175.5 min
   * - ``.ci/run`` on a clean clone of commit 83f0586, targets one after another
     - 6 of 8 (``JOBS=6``), load 7 to 15
     - 53.7 min
     - 116.1 min
   * - lint, elab, test and coverage, commit 66e1d53, pinned to 2 cores
     - 2 (``JOBS=2``)
     - 48.3 min
     - 90.0 min
   * - formal and mutants, commit 1bdf9a8, pinned to 2 cores
     - 2 (``JOBS=2``)
     - 19.7 min
     - 37.2 min

The 932933f run is the latest of the whole command, on 8 cores that nothing else used, and all six
targets passed in it. The runs between it and the 2393c0b run shared the machine with other work,
so their wall times say little about an idle one. The 2393c0b run is the last one on 8 idle cores
before the changes below. The CPU times are those of ``.ci/run`` and everything it started. The
command has not been timed on 2 cores.

Nearly all of the 2393c0b run's processor time went to simulation and to C++ compiles:

.. list-table::
   :header-rows: 1

   * - Part of the 2393c0b run
     - CPU time
     - Make target
   * - 40-slot run
     - 17.1 min
     - ``make test``
   * - Other unit and top-level tests
     - 32.5 min
     - ``make test``
   * - The same tests in the instrumented build
     - 51.2 min
     - ``make coverage``
   * - Proofs
     - 1.9 min
     - ``make formal``
   * - Builds, mutants, lint, elaboration and reports
     - about 73 min
     - all

We timed single pieces at ``JOBS=2`` on this machine with two layout runs (6 cores) and other work
busy beside them. The load was 12 to 15 on 8 cores, so a single run can vary by 30% in CPU time and
only runs side by side are compared.

.. list-table::
   :header-rows: 1

   * - Piece
     - CPU time
     - Wall time
     - Make target
   * - Top-level testbench build, C++ ``-O2``
     - 408 s
     - 4.0 min
     - ``make test``
   * - The same at ``-O1`` (not adopted, its runs took about 7% longer side by side)
     - 204 s
     - 2.4 min
     -
   * - Top-level coverage build at ``-O1``
     - 252 s
     - 2.7 min
     - ``make coverage``
   * - The same at ``-O2`` (not adopted, its runs were no faster)
     - 510 s
     - 6.4 min
     -
   * - Beamformer unit testbench build, ``-O2``
     - 73 s
     - 1.2 min
     - ``make test``
   * - Simulator runtime (four files at ``-O2``), compiled in every build before
     - 25 s
     -
     - all
   * - Mutant baseline (top level and ingress unit) and rows M02, M04 and M14, empty cache
     - 592 s
     - 6.2 min
     - ``make mutants``
   * - Baseline and row M02 again, cache filled
     - 69 s
     - 1.1 min
     - ``make mutants``
   * - Baseline (top level, ingress and compressor units) and rows M02, M04 and M11, in the cache
       of a test build
     - 377 s
     - 3.8 min
     - ``make mutants``
   * - Lint at both sizes
     - 31 s
     - 0.5 min
     - ``make lint``
   * - Elaboration checks
     - 54 s
     - 0.9 min
     - ``make elab``
   * - ``dl_beam_partial`` in the test build and in the coverage build
     - 60 s and 97 s
     -
     - ``make test``, ``make coverage``

Three earlier runs of ``make mutants`` alone, whose commits this note does not give, had the
outcomes of "Mutants":

- With ``JOBS=8`` on a clean clone, on an 8-core machine shared with other work, in 36 minutes.
  Seven rows (M02, M05, M14, M18, M22, M23 and M24) built their testbench in full with one job
  each, which took up to 23 minutes. Rows have built with two jobs each since then.
- With ``JOBS=3`` and the unchanged testbenches built side by side, in 33.7 minutes and 70.7 minutes
  of CPU time. Rows took 12 s to 88 s to build from the cache, and seven rows 3 to 11 minutes in
  full.
- With ``JOBS=3`` and the mutant builds at ``-O1``, in 28.5 minutes and 44.6 minutes of CPU time.

A mutant row whose fault leaves the design's main header alone costs about 25 s of Verilator time
and a few recompiled files. A row that changes the header (M14, M18 and M23) misses the cache in
every file and takes as long as a baseline build.

A profile of the 40-slot run puts 78% of its time in the design's clocked logic and concurrent
assertions, which Verilator evaluates together, 9% in the sampling and assertion-control calls of
the assertions and under 4% in the testbench processes and the C model. The C++ optimization level
hardly changes it, so its rate is bound by the design and its assertions, not by the testbench.

These changes followed:

- Every build goes through one ccache, and the simulator runtime is always compiled at ``-O2``, so
  it is compiled once per run for the plain builds and once for the instrumented ones.
- ``make test`` builds the unit testbenches and the register check beside the top level, so the
  40-slot run no longer waits for five unit builds and the register build one after another.
- Coverage and the mutants run side by side rather than one after the other, so the mutants use
  the cores that the longest coverage runs leave idle.

Measured the same way, the builds of ``make test`` (top level, five units and the register check)
went from 786 s of CPU time and 7.9 minutes to 739 s and 5.8 minutes, and the builds of
``make coverage`` from 623 s and 4.7 minutes to 562 s and 4.3 minutes. Coverage runs with the
``-O2`` runtime took as long as before, within the noise of three runs side by side. On 8 cores the
wall time should fall further, because the mutants of the 2393c0b run started only when coverage
ended and took its last 8.3 minutes. On 2 cores ``make ci`` takes at least half its processor time,
and the older 2-core runs above already used 127 CPU minutes.

Resets and meeting requests
---------------------------

The reset rules of the interface specification ("Clocks and resets", "MAC TX counters", "Radio ports"
and "PPS and time of day") and the rows of its table "Where requests meet" are listed below with the
tests that check them. For the reset rows we read the code of each test named, and the other rows
rest on the descriptions of the tests above. Every test also runs the reset
assertions of the testbench (nothing on radio TX or MAC TX, radio RX ``tready`` and ``PREADY`` low
during a reset of their domain), which the table does not repeat.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Rule
     - Tests and how
   * - MAC-domain reset cuts an ingress frame, counted in ``RX_RESET_LOSS``
     - ``probe_reset_mix``, counter against the frames the MAC model cut
   * - MAC-domain reset: released frames not completed are lost in ``TX_RESET_LOSS``, frames not
       released are sent after it, IDs restart at 0
     - ``reset_mac_traffic``, ``reset_mac_tx_frames``, ``cov_mac_reset_tx``, with the sequence check
       of the MAC model restarting at the reset
   * - MAC RX beats during a MAC-domain reset are dropped, and a frame that starts in the first
       MAC cycle after it is taken
     - ``reset_mac_rx_drop`` (``RX_FRAMES``, sections, radio TX), ``reset_mac_traffic`` and
       ``probe_reset_mix`` (first cycle only)
   * - MAC RX after a reset shorter than 8 MAC cycles, or one that follows the previous within 16
     - not tested, because the outcome is free
   * - Core reset: a frame that starts at MAC RX during it is dropped
     - ``reset_core_mac_side``, every counter 0 after the reset. ``probe_reset_mix`` allows such
       frames in ``NOT_FOR_US``
   * - Core reset: a MAC TX frame in progress ends with ``tuser`` and takes no ID
     - ``reset_core_traffic``, ``cov_core_reset_stall``
   * - Core reset: a frame whose tlast beat is on the port completes, takes its ID, and is not in
       ``TX_FRAMES``. Only frames started after the reset are counted
     - ``reset_core_mac_side``
   * - Core reset: radio RX beats during it are ignored, and the first packet after it starts
       after an idle cycle or a tlast
     - ``reset_core_mac_side`` (``UL_SYM_DISCARD``), ``ul_reset_mid_rx`` (a packet cut by the
       reset and continued after it)
   * - After a core reset the block is unlocked, messages are counted as outside every window, and
       nothing plays until a PPS
     - ``reset_core_mac_side`` (counters against the model), ``reset_core_pps`` (no strobe,
       ``TIME_CYCLE`` 0), the strobe check of the timing model in every test
   * - A PPS with ``i_pps`` high as the core reset ends is ignored
     - ``reset_core_pps``
   * - An access in the first cycle after a core reset
     - ``csr_apb_after_reset`` (APB read and write), ``reset_core_traffic`` and ``probe_reset_mix``
       (APB, radio RX and MAC RX), ``reset_core_pps`` (PPS edge one cycle after)
   * - An access in the first cycle after a MAC-domain reset
     - ``reset_mac_traffic`` (APB and MAC RX), ``probe_reset_mix``, ``reset_mac_rx_drop`` (MAC RX),
       the MAC model's ``tready`` in every MAC reset
   * - A reset of both domains acts on ``TX_FRAMES`` as a core reset
     - not tested beyond power-up
   * - Beam commit before, in or after its boundary
     - ``dl_commit_race``, ``ul_commit_race``
   * - Weight write or second commit while a commit is pending
     - ``csr_commit_pending``, ``cov_ul_commit_pending``
   * - APB weight write against play-out or capture reads
     - ``csr_access_bound``, with radio TX and the uplink packets compared with the model
   * - C-plane section against the play-out start of its first symbol
     - ``dl_sect_reject`` (after the close), ``dl_cplane_burst`` and ``dl_small_frames`` (in time)
   * - Duplicate PRB, U-plane before its section, overlapping sections of one stream
     - ``dl_early_late_dup``, ``dl_uplane_first``, ``dl_sect_reject``, ``ul_sect_reject``,
       ``dl_sect_overlap_later``
   * - Two uplink packets with equal deadlines
     - order free, deadline order at the MAC model in every test, cover point ``c_edf_tie``
   * - ``CAR_CFG`` write while earlier slots use the old value
     - ``dl_width_change``, ``ul_width_change``, ``car_widths``, ``car_widths_16``
   * - ``CAR_CFG`` write against a section leaving its record queue, or due in that cycle
     - ``dl_pop_race``, ``ul_pop_race``, ``dl_width_queue``
   * - ``CAR_CFG`` write against accepted DL sections
     - ``dl_accepted_cut``
   * - Time step against a UL section leaving its record queue
     - ``ul_pop_race``
   * - Time step against the first beat of a radio RX packet
     - ``ul_step_first_beat``, ``ul_step_unread_lists``
   * - ``CAR_CFG`` write against the first beat of a UL carrier-symbol
     - no port sequence reaches it (see ``ul_unfit_drop``), ``dv/model/model_check.py`` only
   * - ``ETH_MTU`` and ``vlan_en`` changes against the first beat of a UL carrier-symbol
     - ``ul_mtu_change``, ``probe_ul_mtu_queued``, ``ul_vlan_change``
   * - ``SHAPER_BUCKET`` below a waiting frame
     - ``ul_bucket_oversize``
   * - Forward time step against a UL frame in the egress store or at release
     - ``ul_step_frames``
   * - ``CAR_CFG`` write while that carrier's change is pending
     - ``csr_car_pending``, ``csr_random``
   * - Time step while a symbol plays, or shortly before the play-out start of the new head
     - ``dl_step_head_window``, ``probe_dl_mix``
   * - DL section leaving its record queue against the start of its first symbol
     - ``dl_head_pop_race``
   * - Forward time step over the first symbol of a queued DL section
     - ``dl_step_queued_walk``
   * - U-plane of symbol m + 6 while m, started before a step, is still read
     - ``dl_step_back_early``
   * - PPS at the frame-ID wrap
     - ``time_wrap_pps``, ``dl_frame_wrap``, ``ul_frame_wrap``, ``probe_ul_wrap``

The requirements' targets, invariants and corner cases are traced in the section above. We found a
test for each of them, and none is added here.
