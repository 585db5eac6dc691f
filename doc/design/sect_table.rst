Section table
=============

The section table keeps the C-plane sections of two slots per direction and answers per-PRB
questions from play-out (DL) and capture (UL). Both directions use the same RTL,
``gfh_sect_table``, with the parameter ``UL`` selecting the uplink instance. An instance has one
pipeline of arrival checks shared by all records, followed by eight lanes, one per stream
(lane ``4 * carrier + layer``). Every lane has its own record queue, writer and storage, so the
eight streams are written in parallel and a busy stream never delays another.

Structure
---------

=================== ================================================================
Module              Contents
=================== ================================================================
``gfh_sect_table``  consumer slot and stream size registers, carrier hold, request
                    registers, eight lanes, list output registers, counters
``gfh_sect_admit``  lock, slot, window and range checks (7 cycles, one record a cycle), queue
                    room of each lane
``gfh_sect_queue``  record queue of one lane
``gfh_sect_lane``   writer, slot buffers and read ports of one stream
``gfh_sect_pkg``    storage sizes and the queued record
=================== ================================================================

Every RAM is a ``gfh_ram_1r1w`` instance. The sizes below are per lane, and an instance has
eight lanes.

==================== ===================== ========================================
Store                Shape                 Contents
==================== ===================== ========================================
record queue         128 x 70 bits         queued sections, 128 at most
allocation rows      28 x 273 bits         one row per buffer and symbol
map                  504 x 176 bits        18 words per row, 16 ``{alloc, beam_id}``
section list (UL)    1,792 x 40 bits       64 ``ul_sect_t`` per row, arrival order
counts               28 x (9 + 7) bits     allocated PRBs and sections per row (flops)
tags                 2 x (13 + 1) bits     slot index and valid bit per buffer (flops)
row valid bits       28 bits               flops
held copies (UL)     2 x (1 + 13 + 14)     held bit, old tag and old row valid bits per
                     bits                  buffer (flops)
==================== ===================== ========================================

Row ``r`` is ``14 * buffer + symbol``. Map word ``w`` of row ``r`` is at address ``18 * r + w``
and holds PRBs ``16 * w`` to ``16 * w + 15``. List entry ``i`` of row ``r`` is at ``64 * r + i``.

Slot buffers
------------

The buffer of slot ``s`` is ``s[0]``. The period of 5,120 slots is even, so the consumer slot
``c`` and the next slot ``c + 1`` always use different buffers. Every cycle a lane compares each
buffer's tag with the slot that buffer should hold (``c`` or ``c + 1``, whichever has its
parity) and retags a buffer that disagrees.

We clear a retagged buffer with per-row valid bits, not with a sweep. Retagging sets the tag and
clears the 14 valid bits of the buffer in one cycle. A row whose valid bit is clear reads as
empty everywhere: its allocation row counts as zero in the check pass, its counts read as zero,
and lookups return ``alloc = 0``. The first section written into such a row writes all 18 map
words, with zeros outside its PRB range, and the valid bit is set together with the last word.
Stale map words of the previous slot therefore never become visible.

A lane does not retag the buffer its writer is working on. The retag waits until the section is
finished, at most one section time (about 280 cycles). During that time the buffer still holds
the old slot, which the ports no longer answer for (see Read ports).

Held lists
----------

After a time step the transmit scheduler may still have to read the lists of carrier-symbols
captured before the step, while the step has already taken their slot out of the table. The UL
lanes therefore keep the lists of a retagged buffer readable until the copier has read them. The
copier counts every packet of those sections in ``STEP_DISCARD``.

- The copier drives ``i_list_hold`` while it reads capture starts that a flush marked. The flush
  reaches it in N + 1 and the marks show from N + 2, so ``gfh_sect_table`` adds the step cycle and
  the one after it and registers the result. The lanes see the hold from N + 1, the cycle in which
  they retag for the stepped consumer slot.
- A buffer retagged during the hold copies its old tag and its 14 row valid bits aside. The retag
  itself is unchanged, so lookups, new sections and list reads after the hold see the new slot,
  and it is empty.
- A section of the new slot leaves its queue in the same cycle as without the hold and gets the
  same slot, range, overlap and FULL tests. Only its write pass waits in ``S_HELD`` until the hold
  ends, so the counts and list entries of the old slot stay untouched.
- A list request during the hold is answered from the held copy when its slot equals the held
  tag, and from the buffer as it stands otherwise. The consumer slot test is skipped, because
  every list the copier reads during the hold belongs to a capture from before the step.
- A second retag of a held buffer keeps the first copy. The writer has put nothing into that
  buffer since, so the slot of the second tag had no sections in it.

The hold ends once the copier has read the last marked capture start. The copier holds the capture
start it is reading and four more in its queue, at most 288 cycles each, so the hold is over by
cycle N + 1,440. A section written into a held buffer waits for up to that long, and the
interface specification allows a section of the UL table that much more time after a step. A
second step within the hold can also delay the retag of a buffer whose writer waits in ``S_HELD``
by the rest of the hold. Without a step the hold never rises, so normal operation keeps its
timing and throughput. The DL instance has no held copies and ignores ``i_list_hold``.

The assertions are ``a_hold_bound`` (the hold is over 1,440 cycles after the last step),
``a_held_copy_kept`` (a held copy does not change while it is held), ``a_held_only_in_hold`` (a
buffer is held only during a hold) and ``a_held_not_written`` (the write pass never runs in a held
buffer).

Arrival checks
--------------

Every record is judged in a fixed order, and the first test that fails gives the outcome. Tests 2
to 5 run in ``gfh_sect_admit``, which takes one record a cycle and needs 7 cycles. Test 1 is
applied in its last stage, tests 6 to 8 run in the lane when the record leaves its queue, and
tests 9 to 11 when its check pass ends. Each rejected section adds one to its counter and pulses
``IRQ_SECT_REJECT``.

===== ================================================================== ========================
Order Test                                                               Outcome
===== ================================================================== ========================
1     the stream's queue holds 128 records                               dropped, ``C_CPLANE_DROP``
                                                                         or ``C_UL_CPLANE_DROP``
2     time base not locked, ``i_cons_valid`` low, slot not ``c`` or      ``*_REJ_SLOT``
      ``c + 1``, or arrival before ``air - open``
3     arrival after ``air - close``                                      ``*_REJ_LATE``
4     empty PRB or symbol range, ``start_sym + num_sym > 14``,           ``*_REJ_RANGE``
      ``start_prb + num_prb`` past the carrier's ``prb``, layer not
      below the carrier's ``layers``, or width not the carrier's, all
      taken with ``car_cfg_for_slot`` for the slot
5     none of the above                                                  queued
6     slot no longer ``c`` or ``c + 1`` when the lane takes the record   ``*_REJ_SLOT``
7     slot ``c`` and ``start_sym`` below ``i_open_sym``, the first       ``*_REJ_LATE``
      symbol that play-out has not started (DL) or whose capture
      cannot have started (UL)
8     ``end_prb`` not below the stream's size for the slot when the      ``*_REJ_RANGE``
      lane takes the record, the size being the carrier's ``prb``, or 0
      where the stream's layer is off
9     a PRB of the range already allocated in any of its symbols         ``*_REJ_OVERLAP``
10    64 sections already in any of its symbols                          ``*_REJ_FULL``
11    UL only: test 7 again, with ``i_cons_slot`` and ``i_open_sym`` of  ``UL_REJ_LATE``
      the cycle in which the check pass ends
===== ================================================================== ========================

A record that finds its queue full is dropped whatever the later tests would say, and it counts only
as a drop. The receive checks of the ingress drop a message with a bad symbol or PRB range or the
wrong width as ``MALFORMED``, and one for a layer the carrier does not have as ``NOT_FOR_US``,
before it becomes a record. Tests 4 and 8 therefore fail only for a section whose slot gets another
carrier configuration after the receive checks. Test 4 takes ``i_car`` of the cycle in which the
record is presented on ``i_rec``, registered and used in stage 1, and catches a ``CAR_CFG`` write in the few cycles between the
receive checks and the table. Test 8 catches one that applies while the record waits in its queue.
Test 8 does not repeat the width test. A record is taken 9 cycles or more after it was presented, so
test 8 sees every write that test 4 sees. The DL instance uses ``cfg.dl_open`` and ``cfg.dl_close``,
and the UL instance uses ``cfg.ul_open`` and ``cfg.ul_close``. Test 2 uses the lock and consumer
slot of the cycle in which the record is presented on ``i_rec``. The queue count includes the record
waiting at its head but not the one the writer is working on.

``gfh_sect_admit`` keeps that count for every lane itself, so the push into a lane leaves a flop and
no path runs from a lane output back into a lane through the glue. A push adds one in the cycle it
is decided. A take, which the lane shows a cycle later as a reject output or as the rise of
``o_busy``, removes one in the cycle it shows, and a take shown in the decision cycle already frees
its entry for that decision. The lane reports the late reject of test 11 on its own output
(``o_rej_late_end``), because that record was taken when its writer started. The count is thus that
of the queue in the decision cycle, with the pushes still on their way, and the full test is made
one cycle before the record reaches its lane.
The push and its record are registered together and reach the lane in the cycle after the decision.
The count register and two flags beside it (count at 128 and at 127) take the push and take of the
previous cycle from registers, the push being ``o_push``. The full test of the decision cycle is
one of the two flags, or neither, picked by those registered steps, and the next flags are chosen
the same way, with a compare of the count with 126 for the step up. The push decision therefore
ends at flops and the full test never follows an adder. ``a_full_flag`` and ``a_near_full_flag``
check the registered and the picked flags against the count.

The air time of the first symbol is ``slot * 307,200 + sym_offset(start_sym)``. The product is
built from shifts (``2^18 + 2^15 + 2^13 + 2^12``) over two pipeline stages. The sum is always
below the period, so it needs no reduction. The lead ``(air - arrival) mod P`` takes two stages.
The first forms ``air - arrival`` and ``air - arrival + P`` side by side, and the second picks one
by the sign of the difference. A lead in the upper half of the period is an arrival after air time
and counts as late. Otherwise the record is late when the lead is below ``close`` and early when it
is above ``open``.

The three compares of the lead (half period, ``close`` and ``open``) are made in the second stage
and registered, so the decision stage only combines flags. ``gfh_sect_table`` passes ``open`` and
``close`` to the compares straight from ``i_cfg``, without the register that the decision stage
would otherwise see, so a compare made a cycle early still uses the window of the decision cycle.
``a_window_flags`` checks the flags against the lead and the registered window of the decision
cycle.

Writer
------

A lane takes one section at a time through two pipelined passes.

- The check pass reads the allocation row of every symbol of the section, one row a cycle. The
  PRB range is a 273-bit mask, registered when the record leaves the queue, and the overlap test
  is a masked OR-reduce of the registered row. The FULL test compares the row's section count
  with 64.
- The write pass walks the map words of each symbol, one word a cycle. A row in use gets only the
  words from ``start_prb / 16`` to ``end_prb / 16``. The two edge words are read first and merged,
  and the words between them are written whole. A fresh row gets all 18 words. The first word of
  a symbol also reads the allocation row again, and two cycles later the lane writes ``row | mask``,
  updates the counts and, in the UL instance, writes the list entry at the old section count.

The passes run back to back with no gap between rows or words. A section of ``S`` symbols that
writes ``W`` map words takes ``6 + S + W`` cycles, for example 34 cycles for 4 PRBs inside one
map word over 14 symbols in rows in use, and 272 cycles for a full-band 14-symbol section. A
rejected section takes ``6 + S`` cycles.

The check pass reads the row of every symbol before the write pass starts, and the mask covers
both edge PRBs, so a section that shares a single PRB with an accepted one, at either edge or in only
one of its symbols, contains one or lies inside one is rejected without a single write. The table
then reads exactly as before, so the earlier section plays once, and the PRBs of the rejected one
that were received are counted ``UNSCHEDULED`` at play-out where no accepted section allocates them.
A section that only touches an accepted one (its first PRB right after the other's last) shares at
most an edge map word, which the read-modify-write keeps.

This bounds the wait of a section behind a full queue. Sections that do not overlap share at most
their edge words, so 65 sections write at most 100 map words per symbol between them, fresh rows
included. The last of them is therefore in the table within 2,709 cycles of its arrival
(``65 * 20 + 14 * 100`` plus the 9 cycles of checks and queue), and one more cycle for every
lookup of its carrier that meets an edge read. This is the design's bound against the 4,000 cycles
of the specification. A held buffer adds up to 1,440 cycles after a step (see Held lists).

Held section
------------

In the UL lane a section is visible to capture and to the transmit scheduler from its commit, the
cycle in which its check pass ends with no rejection, and not from its writes. After a time step
the write pass of a long section can still run while capture reads its symbols, and a fresh row
reads empty until its last map word. From the commit until the lane is idle again (``S_HELD``,
``S_WRITE`` and ``S_WRITE_WAIT``) the ports answer for the section from its record:

- A lookup of the record's slot whose symbol and PRB lie inside the record's ranges returns
  ``{1, beam_id}`` of the record in place of the map entry. The compare is made in the lane's
  input cycle and registered with the lookup, and the beam is registered a stage later, so the
  output gains one multiplexer. The map holds the same entry once it is written, and the check
  pass has excluded any other owner of those PRBs, so the answer never changes when the write
  lands (``a_held_entry_agrees``).
- A list request of the record's slot for a symbol that is not yet listed gets the stored count
  plus one, and the index equal to the stored count returns the record's entry. A row in use
  lists the section with its first map word, and a fresh row with its valid bit after the last
  word. ``land_sym_r`` follows those writes, so the section is never counted twice. A request
  answered from a held copy is left as it is.

Every write of the section is readable once ``S_WRITE_WAIT`` ends, so the answers from the record
end there. The UL instance does not use the count port (``ls``), which has no such answer.

Test 11 relies on a margin between the lane's view of the time and capture. A first beat presented
in cycle F is mapped with the time base of cycle F, so symbol k is looked up only from a first beat
in or after the strobe cycle E that ends it. That lookup reaches the lane's input in F + 3 (capture
input register, ``o_lk_req``, table request register), and the list reads of k follow the capture
start in F + 4 by the copier's decode. ``i_cons_slot`` and ``i_open_sym`` pass through the capture's
register and the table's, so the lane sees k as ended from E + 2. A section that passes test 11 is
therefore committed in E + 1 or earlier, at least two cycles before the first lookup of its first
symbol. After a step the view moves in N + 2 and lookups in the stepped time reach the lane from
N + 3. We use the view of the commit cycle, because the margin is there, and its compare (slot
equality and a 4-bit symbol compare) runs from flops into the writer's next state. The check pass
of a section taken in cycle T ends in T + S + 3.

Hazards
-------

- The map read port is shared by lookups and the writer's edge reads. A lookup reads the map two
  cycles after its request and always gets the port. An edge read that would meet it waits one
  cycle.
- The next section's check pass must see the rows written by the previous one. The lane returns
  to idle only once the last row write has been issued, and the next check pass starts two
  cycles later.
- Records wait in the queue while the consumer moves on, so the lane repeats the slot test when
  it takes a record (test 6).
- A DL record can wait until play-out has started its first symbol, behind a long queue or across
  a forward time step, and a section written then would be neither played nor counted. The
  timeline drives ``i_open_sym``, the head symbol, or the one after it once the head has started,
  and the lane rejects a record of slot ``c`` whose ``start_sym`` is below it (test 7). While the
  timeline chooses a new head after a step, its head registers hold other symbols, so it raises
  ``i_hold`` for all DL lanes until the new head and ``o_cons_slot`` are in place. The lanes report
  ``o_busy`` while they write, and the timeline counts a symbol only when the lanes that were
  writing as it started have finished, and walks passed-over symbols only when no lane writes.
- A forward step can likewise leave a UL record in its queue or in its check pass after capture of
  its first symbol may have started. The capture drives ``i_open_sym`` of the UL instance with the
  symbol after the last ended one, from the same register as ``o_cons_slot``, so tests 7 and 11
  reject such a record. A section that passes test 11 is answered from its record while it is
  written (see Held section).
- A carrier can shrink or lose a layer for a queued record's slot, so the lane also repeats the
  range test (test 8). ``gfh_sect_table`` registers, for every stream, the size of ``c`` and of
  ``c + 1`` from ``car_cfg_for_slot`` beside the consumer slot registers, as the stream's size in
  both configurations and one choice per carrier and slot. The size is the
  carrier's ``prb``, or 0 where the stream's layer is at or above ``layers``, so one compare of
  ``end_prb`` covers both. The lane compares against both sizes and picks one with its slot match,
  and the pop decision gains only a compare against a flop.
- Those sizes follow ``i_car`` one cycle late, so in the cycle in which ``i_car`` changes they still
  hold the old configuration. The CSR raises ``o_car_load`` of a carrier in the cycle before its
  ``i_car`` changes, and ``gfh_sect_table`` registers it and holds the pops of that carrier's lanes
  for that one cycle (``i_hold``). A record due then leaves a cycle later against the new sizes. A
  ``CAR_CFG`` write with ``PREADY`` in cycle A changes ``i_car`` in cycle A + 1, so every record
  taken in A + 2 or later sees it and every record taken in A or earlier does not, as the interface
  specification requires under "Sections". The clear of a pending change also changes ``i_car`` and
  holds the pops in the same way. We chose the hold over sizes computed from ``i_car`` in the pop
  cycle, which would put the slot compare of ``car_cfg_for_slot`` in front of the pop decision.
  The hold is flagged a cycle ahead rather than found by comparing ``i_car`` with a copy, because
  that compare would run from the table's input port over the long nets to the lanes. The hold
  costs one take per carrier change. ``a_size_current`` checks that in every other cycle the
  registered sizes equal those of the current ``i_car``, ``a_hold_on_change`` that every change of
  ``i_car`` holds the lanes, and ``a_hold_no_pop`` that no record is taken in a held cycle.
- In the DL lane, lookups and writes to the same row are not ordered. A lookup during a write
  pass can see a section on some of its symbols and not yet on others.

Read ports
----------

A request answers only for slot ``s`` with ``i_cons_valid`` high and ``s`` equal to
``i_cons_slot`` or ``i_cons_slot + 1`` (modulo 5,120) in the request cycle. Any other request,
and any row whose valid bit is clear, returns the empty answer. List requests during a hold are
the exception (see Held lists).

The slot test of every request is made in the request cycle and registered with it, so the valid
input of a lane is at most one gate behind a flop. For list requests ``a_list_valid_registered``
checks the registered test against the same test made on the registered request.

The lane grid of the DL glue run is 842 µm wide ("Layout", "Misses"), so a net that reaches all
eight lanes is long.
Each lane therefore has its own registers for the count request (loaded only for its carrier),
the list request (loaded only for its stream) and ``i_hold``, placed beside the lane, and the long
nets end at these registers. Lookups share one set of request registers. A list entry leaves the
lane's RAM in the cycle it is read, so the table registers it beside the lane, where only the
requested lane loads a nonzero entry, and the OR of the eight registers drives ``o_list_sect`` in
the next cycle. The count is registered once after its OR, so that it stays with its entry.
``a_list_answer_timed`` checks that no list answer shows without a request ``SECT_LIST_LAT``
cycles before, and ``a_list_one_lane`` that one lane at most loads an entry.

=========== ===================== =================================================================
Port        Latency (cycles)      Answer
=========== ===================== =================================================================
lookup      ``SECT_LK_LAT`` = 4   ``{alloc, beam_id}`` of the four layers of the carrier, empty
                                  is ``alloc = 0`` and ``beam_id = 0``
ls (DL)     ``SECT_LK_LAT`` = 4   allocated PRBs of each layer in the symbol, empty is 0
list (UL)   ``SECT_LIST_LAT`` = 3 entry ``idx`` of the stream's list and ``o_list_count``, the
                                  number of accepted sections (0 when empty). ``o_list_sect`` is
                                  defined only for ``idx < o_list_count``.
=========== ===================== =================================================================

The lists keep the order in which a stream's sections arrived at the table, because a lane
handles its records in queue order.

Write times
-----------

The formula above gives these times from the cycle the first record enters ``i_rec`` to the
cycle the lane is idle again, with no lookup meeting an edge read. They include the 9 cycles of
the arrival checks and the queue.

========================================================== ===========
Case                                                       Cycles
========================================================== ===========
64 sections of 4 PRBs x 14 symbols, one lane, fresh rows   2,423
one 273-PRB 14-symbol section, fresh rows                  281
one 272-PRB 14-symbol section from PRB 1, rows in use      281
========================================================== ===========

A lane is slower than the line for long sections. A C-plane frame can arrive every 12.6 cycles,
and a 14-symbol section of 4 or 5 PRBs takes 34 cycles, or 48 when it crosses a map word. The FULL
test limits a stream to 64 such sections per slot, so the queue of 128 records absorbs a burst of them
at line rate and the last is written at most about 3,300 cycles after the first arrives, inside the
4,000 of the specification. In
``dl_small_frames`` each lane takes 64 sections of 4 or 5 PRBs over 14 symbols among the 512 C-plane
frames of the slot.

The table has no testbench of its own. ``dl_cplane_burst`` sends 16 full-band 14-symbol sections
back to back amid U-plane traffic and checks that none is dropped and no PRB is unscheduled or
missing. ``dl_cplane_64`` and ``ul_seq_wrap`` send 65 sections to one stream and check that the
65th is rejected as full. ``dl_sect_reject`` and ``ul_sect_reject`` send overlapping, adjacent, late
and out-of-table sections and a PRB range past 273. ``ul_step_held_buffer`` steps time while the
lists of a captured symbol with 64 sections on each of 4 layers are being read, and sends sections
into the held buffer right after the step. Synthesis and timing figures of this unit are in the synthesis note (``make synth``).
