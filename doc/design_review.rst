Design review
=============

The architecture plan was reviewed twice against the requirements, by reading, before the RTL was
written, and the landed RTL and testbench were reviewed later against the specification. Each
finding of the plan reviews was shown with a failing case on the plan as it then stood. The tables
give the case, its severity, the change made, and the test or run that would have failed without the
change.
Test names are top-level tests (``make test``) unless a make target is named.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Time values live in [0, P) with P = 1,572,864,000 cycles but differences were 31-bit, so a PRB
       for frame 0 arriving just before the wrap looked 0.93 s early, symbol 0 of frame 0 never started,
       and a PPS at the wrap looked like a step.
     - high
     - Every time sum and difference is reduced modulo P, symbols modulo 71,680 and slots modulo 5,120,
       with signed differences folded to ±P/2.
     - ``time_wrap_pps``, ``dl_frame_wrap``
   * - A full-band 14-symbol section was written one map entry at a time (about 3,850 cycles) while the
       parser waited, so the 16 KB ingress store overflowed and late sections missed play-out.
     - high
     - The parser never waits. Each stream has its own record queue of 128 sections and its own writer,
       and the map holds 16 PRBs per word with read-modify-write only at the edge words.
     - ``dl_cplane_burst``
   * - The packet FIFOs needed RAM written in the MAC clock and read in the core clock, which the
       single-port and 1R1W macros cannot do, and a 64-bit single port needs over one access per cycle.
     - high
     - Small flop-based crossing FIFOs, and 16 KB frame stores in the core domain on 128-bit
       single-port RAM (0.82 accesses per cycle).
     - ``make synth`` (the stores map to RAM macros), ``dl_cplane_burst`` (line-rate bursts, no drop)
   * - Weight writes went to the copy not selected, so after commits of A then B a one-antenna update
       radiated {C0, A1..A7}, and after reset a partial write merged into uninitialized RAM.
     - high
     - The first write to a clean entry merges into the selected row, or zeros if never committed, and
       writes the shadow. Later writes merge into the shadow.
     - ``dl_beam_partial``, ``dl_beam_after_reset``
   * - A reset of one domain flushed frames that held sequence IDs and were counted in flight, leaving a
       sequence gap and an in-flight count that never fell, and a core reset left the MAC a frame
       without ``tlast``.
     - high
     - Frames stay in the core-domain store until sent, IDs are stamped on the MAC side for completed
       frames only, in-flight bytes follow the crossing FIFO's synchronized pointer, and a core reset
       ends a TX frame with ``tlast`` and the error flag.
     - ``reset_mac_traffic``, ``reset_core_traffic``
   * - The MAC held ``tready`` low for 50 us with ten granted frames queued, all left late, and dropping
       them would have left gaps in IDs assigned at grant.
     - high
     - A second window check at release from the store, frame by frame, with IDs stamped after it, and a
       stated within-frame stall bound that the guard covers.
     - ``ul_mac_stall``
   * - A forward step of 10 us moved the head past a symbol with sections, whose PRBs were neither played
       nor counted, and a backward step of 40 us played a symbol twice.
     - high
     - The head moves to the first symbol whose play-out start is ahead, never back onto one of the last
       6 played, and passed-over symbols count their allocated PRBs missing.
     - ``dl_step_forward``, ``dl_step_backward``
   * - The token update (add rate, subtract departures, compare with the cap) took about 2.3 ns in a
       single-cycle loop.
     - medium
     - One add and a mux per cycle, with the cap compare computed in parallel.
     - ``make synth``, where the transmit scheduler meets setup at the slow corner (figures in the
       synthesis note)
   * - Three full-size 40-slot targets, coverage and mutants would not fit the CI time at tens of kHz.
     - medium
     - One 40-slot run measures the three targets with both directions loaded, coverage reuses it and
       mutants map to short tests.
     - ``full_load`` in ``make test``, started first so that the other tests run beside it. It
       simulates 15,000 to 17,000 cycles per second of processor time on the shared machine, short of
       the 40,000 budget, and its 40 slots take 12 to 14 minutes of one core.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A mantissa width changed at run time applied at once, so captured 9-bit PRBs left as 12-bit
       packets and DL frames already in flight were dropped as malformed.
     - high
     - ``CAR_CFG`` applies from slot s_w + 2. Messages, play-out and capture use the value of their own
       slot, and each uplink packet carries the width of its capture.
     - ``dl_width_change``, ``ul_width_change``
   * - 64 sections per layer-symbol need one frame each, and a single writer at about 56 to 110 cycles
       per section fell 33 us behind a line-rate burst and dropped queued sections.
     - high
     - Each stream has its own writer, map bank and queue of 128 records, so the 8 streams are written in
       parallel.
     - ``dl_cplane_64``
   * - After a backward step the captured symbol index repeats, lands in the same buffer half, and its
       packets mix two symbols and are sent twice.
     - high
     - Capture never takes a symbol index that is not ahead of the last captured one, and a step drops
       and counts every queued uplink packet.
     - ``ul_step_backward``
   * - A beam written but not committed made the entry look written, so play-out read the never-written
       selected copy and radiated power-up RAM contents.
     - high
     - A committed bit, set when the entry's first commit applies, and zeros for consumer reads and
       first-write merges while it is clear.
     - ``dl_beam_uncommitted``
   * - A time step over a pending commit skipped its target boundary, leaving it pending for 2.56 s and
       refusing every weight write meanwhile.
     - medium
     - A pending commit whose target lies behind the boundary slot applies at that boundary with the
       late flag.
     - ``dl_commit_step``

Code review of the landed design
--------------------------------

A later review read the RTL and the testbench against the specification. Each point below got its RTL
change where one was needed and a top-level test that would fail on the design as it was, or that
shows that the behaviour holds.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A ``CAR_CFG`` write to a carrier whose previous change had not yet applied held ``PREADY`` low
       for up to 3 slots (1.5 ms), which stalls every other master behind the same APB bridge.
     - high
     - The write ends in its normal wait states with ``PSLVERR``, reason ``CAR_PENDING`` (14) and
       ``IRQ_STATUS.CAR_PENDING``, and changes nothing. ``STATUS[12:11]`` show the pending change per
       carrier. The register map states the longest access, 30 cycles with ``PREADY``.
     - ``csr_car_pending``, ``csr_access_bound``, and the assertion ``a_apb_access_bound`` in every
       test
   * - No top-level test sent a section that the table must reject, so the overlap check could not
       fail a test.
     - medium
     - No RTL change was needed. The specification now states how the U-plane PRBs of a rejected
       section are counted, and that a PRB range past the carrier is dropped by the receive checks
       first.
     - ``dl_sect_reject``, ``ul_sect_reject``
   * - A beam commit whose APB write completed in the boundary cycle of its target slot, or up to 5
       cycles after it (DL) or 4 (UL), applied at that boundary, because the consumers raise the
       boundary strobe that many cycles late.
     - high
     - The weight store holds a new commit back from the boundary check for the strobe's latency, so
       a write completing in the boundary cycle or later applies at the next boundary, late.
     - ``dl_commit_race``, ``ul_commit_race`` (offsets −3 to +3 cycles)
   * - The 64-section tests sent one U-plane frame per stream, so the per-frame cost of every stage at
       the section limit was untested in both directions.
     - medium
     - No stage falls short. Measured per-frame budgets are in the unit notes.
     - ``dl_small_frames``, ``ul_small_frames``
   * - The reference model had no configuration check, so the expected reasons of ``csr_reject``
       were written out from the register rules. With the model's check, staged Ethernet word
       writes were seen to take 5 access cycles where the register map gives 3.
     - medium
     - The model checks every configuration write. Plain staged words are written in the access's
       last cycle and end in 3 cycles.
     - ``csr_reject``, ``csr_random`` (2,000 writes near every rule's limit)
   * - ``UL_LOAD`` could never be reported, and the jitter buffer's "ring slot held by another
       symbol" case could not occur.
     - low
     - Reason code 4 is no longer used. The held-slot case is the assertion ``a_slot_not_held`` in
       the jitter buffer, and the specification says so.
     - ``regs``, every DL test (assertion)
   * - The beamformer and combiner missed setup at the slow corner, and the unit runs gave every
       unit-to-unit net a fixed budget that adds up only where the driver is a flop.
     - medium
     - The multiplies of the cell are built from radix-4 Booth partial products and a carry-save
       tree, with the final add in the next stage, and both units meet setup with more than 500 ps
       to spare. The unit netlists are linked under the top level and the paths between units are
       timed.
     - ``make synth``, ``make sta-top`` (no failing path between units)
   * - The decompressor rotated each input beat with a part select whose index subtracts the write
       pointer in 32 bits. Simulation wrapped the out-of-range index, and synthesis gave zero bytes
       in those lanes whenever the write pointer was not a multiple of 8.
     - high
     - The index difference is cast to 3 bits, so synthesis and simulation agree.
     - ``make gate`` (``dl_basic`` on the netlists)
   * - The crossing FIFOs' reset-handshake flags were not reset, so a netlist started from X kept
       ``o_mac_tx_tvalid`` and ``o_mac_tx_tlast`` unknown after reset.
     - high
     - Each side loads its flags with their in-reset state after 16 cycles of its own reset, a state
       that every reachable state has reached by then.
     - ``make gate`` (X check), the reset tests
   * - After a backward time step the model kept the uplink section table at the slot capture was
       last in, and the block moved it with the time base. The specification did not say which.
     - medium
     - The specification takes the time base's slot. The model follows, and the range-reject tests
       sweep a carrier change and a step around a section's two checks.
     - ``dl_range_race``, ``ul_range_race``
   * - The MAC model sent and took frames back to back, without the 24 bytes of preamble, FCS and
       gap of each frame, so uplink completions were measured short.
     - medium
     - The model spaces frames as a 25GbE line does in both directions. Three tests keep the
       back-to-back stress.
     - ``full_load``, ``ul_small_frames``, the ``_no_gap`` tests
   * - A section that passed its range test and then waited in a full record queue while a
       ``CAR_CFG`` write shrank the carrier for its slot was written into the table past the
       carrier's PRBs, because the range was tested only before the queue.
     - medium
     - The lane tests ``end_prb`` again when it takes the section from its queue, against the
       carrier's ``prb`` for the consumer slot or the next, which the table registers per carrier. A
       failing section is counted in ``DL_REJ_RANGE`` or ``UL_REJ_RANGE`` and leaves the table as it
       was.
     - ``ul_range_step``
   * - The specification counted the 4,096 cycles of a radio RX symbol from air(n + 1), while capture
       counts them from the symbol strobe, so after a forward step past that strobe the test expected
       a capture that the block discarded.
     - low
     - The specification counts from the strobe and says that a symbol whose next strobe a step passes
       over is discarded, as the lower PHY, which times its delivery from the same strobe, has no
       timing for it either. The test was corrected to the specification, and a second one covers a
       step that lands before the strobe.
     - ``ul_step_rx_window``, ``ul_step_rx_before_strobe``
   * - The specification did not say whether a section slot emptied by a time step gets its sections
       back when a later step returns to its slot.
     - low
     - It stays empty until sections are sent again. A slot whose tag still matches keeps them.
     - ``dl_step_sect_gone``, ``ul_step_sect_gone``, ``dl_step_sect_kept``, ``ul_step_sect_kept``,
       ``dl_step_back_sect_kept``
   * - The uplink scoreboard checked order within each stream, deadlines and completion, but not the
       deadline order across streams.
     - low
     - The MAC model fails a test when an uplink frame leaves after a frame of a later symbol.
     - ``ul_edf_order`` and every uplink test
   * - A section waiting in its record queue while a ``CAR_CFG`` write removed its layer for its slot
       was still written into the table, because the test at the queue head covered the PRB range
       only.
     - medium
     - The admit stage and the queue head both test the layer against the layer count for the
       section's slot. The table gives a stream whose layer is off the size 0, so the one compare at
       the queue head covers both the range and the layer, and a failing section is counted in
       ``DL_REJ_RANGE`` or ``UL_REJ_RANGE``.
     - ``dl_layer_cut``, ``ul_layer_cut``
   * - A ``CAR_CFG`` write that took effect in the cycle a queued section left its record queue was
       seen one cycle late, because the table registers each stream's size for the consumer slot
       and the next, so the section could pass against the old size.
     - medium
     - The lanes of a carrier take no record in the cycle in which its configuration input changes,
       so the registered size is current in every cycle a record can leave. The specification gives
       the rule in terms of the cycle of ``PREADY`` and how a testbench finds the take cycle.
     - ``dl_pop_race`` (offsets −3 to +3 cycles and −40), ``ul_pop_race``
   * - The multiply-accumulate cell was rebuilt from Booth partial products, a carry-save tree and a
       sign-correction constant, and that netlist had never been simulated, while the X check used
       older netlists of six units.
     - medium
     - The gate-level tests verilate each unit netlist as a hierarchical block, so the beamformer and
       combiner run as netlists beside seven other units. Every netlist used is that of the final
       RTL commit. No difference between RTL and netlist was found.
     - ``make gate`` (``dl_basic``, ``ul_basic`` bit-exact, X check of the whole netlist)
   * - A glue layout placed its parts as macros whose supply pins sit on M6, while the glue grid
       connected macro supply pins on M4 and M5 only, and ``make pnr`` checked signal nets only, so
       the parts could stay unpowered unnoticed.
     - high
     - Parts route signals up to M6, glue runs add M7 stripes with vias onto the parts' M6 pins, and
       the layout check runs ``check_power_grid`` on both supply nets and fails on any supply pin off
       its net, in every run.
     - ``make pnr`` (check of every run), a trial design that passes and fails the check on purpose
   * - The test command ran its six targets one after another, so the cores sat idle during the
       12 to 20 minutes in which the 40-slot run ran alone.
     - low
     - ``make ci`` starts the 40-slot run first and runs the other targets beside it, coverage and
       mutants at the lowest priority. Each target still fails the command on its own failure.
     - ``.ci/run`` timed on a clean clone (test plan, "CI run time")
   * - The two RAM wrappers repeated the macro-shape selection, and the constant functions of
       ``gfh_cmac`` had no coverage exclusion.
     - low
     - One function of ``gfh_ram_pkg`` serves both wrappers, with byte-identical netlists before and
       after. The constant functions are excluded with their reason.
     - ``make elab``, ``make coverage``
   * - A time step that took a UL slot out of the section table lost, uncounted, the packets of the
       sections that the transmit scheduler had not yet read for capture starts from before the step.
     - high
     - While the copier reads capture starts from before a step, a retagged UL buffer keeps its old
       tag and row bits aside for the list reads, and the writer of the new slot waits. The hold ends
       within 1,440 cycles, asserted, and every such packet counts in ``STEP_DISCARD``.
     - ``ul_step_unread_lists``, ``ul_step_held_buffer``
   * - A DL section still in its record queue when a forward step passed its first symbol over could
       enter the table after the passed-over count, so its PRBs of those symbols were neither played
       nor counted.
     - high
     - A DL section leaving its queue after play-out started or passed over its first symbol is
       rejected as ``DL_REJ_LATE``. The queues hold while the new head is chosen, and a count waits
       for the section writes in progress.
     - ``dl_step_queued_walk``, ``dl_step_head_window``, ``dl_step_back_early``
   * - An ``ETH_MTU`` change split packets that were already made and queued at the new MTU.
     - medium
     - Capture takes the MTU with the carrier settings, and every queued section keeps it.
     - ``probe_ul_mtu_queued``, ``ul_mtu_change``
   * - The C model had neither the UL unfit-section drop nor the discard of a first beat in the three
       cycles before a step, so neither RTL rule was checked against the model.
     - medium
     - Both rules are in the model, which judges every radio RX first beat.
     - ``ul_step_first_beat``, ``ul_unfit_drop``, ``make test`` (model self-check)
   * - The clock tree of a glue run drove flops spread between the parts over one long leaf net, and
       the play-out's RAM macros sat against the edge that carries its pins, so layouts stopped in
       clock-tree synthesis and in global routing.
     - medium
     - Glue runs take small clock-tree clusters, and RAM macros a 6 µm halo.
     - ``make pnr``
   * - A ``SHAPER_BUCKET`` written below a frame that already waited (jumbo frames queued before an
       ``ETH_MTU`` change to 1,500 bytes) left that frame without tokens at the head of the deadline
       order, so every stream waited until it was dropped late.
     - high
     - A packet whose frame in whole beats is larger than the bucket is dropped at the grant decision
       and counted in ``TX_DROP_GRANT`` with ``IRQ_STATUS.TX_DROP``, and the packets behind it go on.
     - ``ul_bucket_oversize``
   * - The ``BUCKET`` check compared the bucket with the largest frame unrounded, while the shaper
       spends whole beats, so a bucket of 1,514 to 1,519 bytes was accepted with 1,514-byte frames,
       none of which could ever be granted.
     - medium
     - The check refuses a bucket below 8 × ceil(frame_max / 8).
     - ``ul_bucket_oversize`` (1,519 refused, 1,520 accepted), ``csr_random``
   * - The transmit queue read ``vlan_en`` when a packet left it, so a packet made before a change was
       paced and deadline-checked 4 bytes away from the frame that the egress built.
     - medium
     - Capture takes ``vlan_en`` with the MTU and the carrier settings, and each packet carries it to
       the queue, the shaper, both window checks and the frame builder.
     - ``ul_vlan_change``
   * - No test sent a UL frame across a forward time step past its deadline while it waited in the
       transmit queue, the egress store or the crossing FIFO, and the specification gave no way to
       tell at the ports which frames the egress had released before the step.
     - medium
     - The specification bounds the release through the first beat on MAC TX (R = 430 core cycles),
       and the window check at the MAC port judges a frame in the time it was released in. No RTL
       change was needed.
     - ``ul_step_frames``
   * - The glue runs of the beamformer and combiner held the operand skew lines between their ports
       and sixteen ``gfh_cmac`` parts, and their sparse clock trees reached those flops late, so
       hold repair ran out or the nets into one part missed setup.
     - medium
     - Each unit is four identical chain modules (``gfh_bf_chain``, ``gfh_comb_chain``) that register
       their inputs and outputs and hold their own skew lines, so the glue has no flop between a
       port and a part. Function, latency and rounding are unchanged.
     - ``bf``, ``comb``, ``dl_basic``, ``ul_basic``, ``full_load``, ``make synth``, ``make pnr`` (chain
       and glue runs of both units pass)
   * - A carrier's next radio RX packet may follow the ``tlast`` of its previous one at once, but the
       capture decision of the new packet rewrote the carrier's context, write address and progress
       while the last PRB of the previous symbol was still in the delay line, the combiner and the
       compressors (about 35 cycles). That PRB, and with a gap of 13 to 26 cycles also PRB 0 of the
       next symbol, reached the frames wrong.
     - high
     - Each beat takes its capture flag and buffer half at delay-line stage 4 and carries them to the
       buffer. Width and layers are read per carrier and half, and write address and progress are
       kept per carrier and half, with the transmit scheduler comparing a packet with its own half.
     - ``ul_rx_back_to_back``, ``ul_rx_back_to_back_two_carriers``
   * - The register-file macros of a section lane with their 6 µm halos took more than the core at
       40 % utilization, so the macro placer stopped.
     - low
     - The DL lane is laid out at 20 %, and the UL lane at 30 % with 3 µm halos to keep its detailed
       routing within the build machine's memory.
     - ``make pnr``
   * - A ``SHAPER_BUCKET`` write is checked against the written ``CAR_CFG`` of a carrier whose change
       is still pending, so a bucket accepted then can drop the full frames that the carrier still
       makes with its old setting, and the specification said only a packet made before a change
       could be dropped.
     - low
     - The specification now names this case. The drop is counted in ``TX_DROP_GRANT``, as the C
       model does.
     - ``ul_bucket_pending_car``
   * - A PPS rising in the first cycle after a core reset was ignored, which the specification's
       "already high as the reset ends" did not settle.
     - low
     - The specification says that such a PPS is ignored, because a rising edge needs a low level
       sampled out of reset.
     - ``reset_core_pps``
   * - In the section-table glue, the lane hold came from a compare of the carrier settings, a lane's
       full flag reached its own push through the arrival checks in the same cycle, and the list
       request fanned out from the ports to eight lanes, so the glue missed setup by up to 746 ps
       with the lanes placed.
     - medium
     - Every path between the glue and a lane starts and ends at a flop. The CSR flags a carrier's
       schedule change a cycle ahead, the arrival checks keep a record count per lane, and each UL
       lane has its own list request registers. No cycle at the ports changes.
     - ``sect_queue_full_lanes``, ``dl_head_pop_race``, ``car_slot_edge``, the section, race and
       step tests, ``full_load``
   * - With few cells beside four large chains, the macro placer of the beamformer and combiner glue
       runs could meet the same failure as the section-table glue.
     - low
     - The chains are locked in a 2 × 2 grid (``syn/chain_grid.tcl``) and the core is sized from the
       chain's abstract view.
     - ``make pnr``
   * - The UL section table's late test took its symbol from an input tied to 0, so a UL section
       that a forward time step left in its record queue past the end of its first symbol could
       still be written while capture read that symbol. Its PRBs looked up before the write were
       combined with the weight row last held, or it was neither sent nor counted.
     - high
     - The capture drives the symbol input with the symbol after the last ended one, and the
       table rejects such a section as ``UL_REJ_LATE``, as the specification's "Time step against
       a queued UL section" requires.
     - ``ul_late_after_strobe``, ``ul_late_step_past``, ``ul_section_after_capture``
   * - A 14-symbol UL section accepted just before a forward step that passes its first symbol
       makes only some or none of its packets of the symbols captured after the step, and other
       sections of its stream can lose their packets of the next symbol.
     - high
     - A section accepted before the step is answered to capture from its commit (row below).
     - ``ul_late_long_section``
   * - A forward step left a UL section in its record queue or check pass until capture had
       started its first symbol, in the window that the specification had left open. It was written
       while capture looked up its PRBs and the transmit scheduler copied its lists, so packets
       left with the weight row of another PRB, or not at all and uncounted.
     - high
     - The UL lane repeats the late test in the cycle in which the section's checks end. A section
       that passes is answered to the map lookups and list reads from the writer's record from
       that cycle until its last write is readable.
     - ``ul_late_written_in_capture``, ``ul_late_after_strobe``, ``ul_late_step_past``
   * - ``WIN_UL_OPEN`` at its largest accepted value (285,280 cycles) opened the window of symbol 0
       of slot s while the last ended symbol was still in slot s − 2, so sections arriving in the
       first 320 cycles were rejected as ``UL_REJ_SLOT``.
     - medium
     - The limit is 284,960 cycles (307,200 − 22,240), the slot minus the long first symbol.
     - ``ul_open_max_edge``, ``regs``, ``csr_random``
   * - After a core reset in mid radio RX packet the beat counters ran on the ignored beats, so the
       rest of the packet after the idle cycle got no capture decision and no count, and its beats
       reached the combiner out of pairs.
     - medium
     - The beat counters hold until the stream is synced, and only captured beats reach the
       combiner.
     - ``ul_reset_mid_rx``, ``probe_reset_mix`` with seeds 4120 to 10120, outside ``tests.list``
   * - The reduced layout build reset both carriers to 4 layers, above its two, so every
       configuration write of that build failed with reason RANGE.
     - medium
     - ``CAR_CFG`` resets the layer field to the build's layer count.
     - ``regs_reduced``
   * - The asynchronous clock group removed the Gray pointers and FIFO storage of both crossings
       from timing with nothing else bounding them, the core period was 1,628 ps (614.25 MHz), and
       the timing checks took setup only at the slow corner and hold only at the fast one.
     - medium
     - Each crossing takes a maximum and a minimum delay on its data path ("Synthesis and timing",
       "Clock crossings"), the core period is 1,627.604 ps, and every check takes setup and hold at
       both corners.
     - ``make synth``, ``make pnr`` (the layout check)
   * - The reduced layout build narrowed the message header's layer field with its layer count, so
       the carrier bit of the stream byte moved from bit 2 to bit 1 and every carrier 1 message of
       that build went to a carrier 0 stream.
     - medium
     - The header keeps a two-bit layer field at every size, and a layer past the build's count is
       an unknown stream.
     - ``dl_carrier1_reduced``
   * - The transmit scheduler's key age was fixed at the depth of an eight-stream EDF tree, so in the
       reduced build, with four streams, every grant's slack was one cycle short.
     - low
     - The key age follows the stream width.
     - ``ul_basic_reduced`` (assertion ``a_slack``)
   * - The glue runs of both section tables and of the UL capture missed setup at the core clock,
       because a lane's list entry, the count request and hold fan-out, and the capture buffer's
       read mux each crossed the whole unit in the cycle of a RAM read or a port.
     - medium
     - The UL list entry is registered beside each lane (list latency 3), every lane has its own
       count request and hold registers, and the capture buffer word is registered beside its bank
       with the bank mux after it.
     - ``make pnr`` (the glue runs, not repeated yet), every section and UL test
   * - A crossing FIFO's reset flag was on a false path and zeroed its pointer at the same edge, so a
       flag routed slowly and taken one edge late by its synchronizer reached the peer after the
       pointer jump. The reading side was then open for a cycle against a zero write pointer and
       popped a stale word, into the ingress after a MAC-domain reset or towards MAC TX after a core
       reset.
     - high
     - A side zeroes its Gray pointer one cycle after its flag rises, and every flag and echo takes a
       maximum delay of half a period of its launching clock. The layout and synthesis reports list
       a flag flop that no bounded path reaches as an open crossing.
     - ``fifo`` (unit testbench, flags at their bound and taken late), ``make synth``, ``make pnr``
       (the crossing groups of the ingress and egress)
   * - A read pointer step to zero that took close to its bound reached the write side of a crossing
       FIFO in the same cycle as the echo that a read side sent one cycle later, so the first open
       cycle reported the old pointer's distance to zero in ``o_wr_read_inc``, and the egress counted
       up to three beats as departed that had not left.
     - medium
     - The write side takes the echo only when the read pointer it sees and its previous sample are
       both zero.
     - ``fifo``
   * - The power-up load of a crossing FIFO's flags still acted in the first cycle after a reset of 16
       cycles or more, so a write taken in that cycle moved the pointer with the flag held up for one
       more cycle.
     - low
     - The load acts only while the reset lasts.
     - ``fifo`` (assertion ``a_wr_req_zero``)
