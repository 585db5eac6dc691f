Play-out scheduler
==================

``gfh_playout`` owns the downlink timeline. It decides which symbol the jitter buffer head holds and
when it starts, reads each PRB's section entries, ring words and weight rows one PRB ahead, feeds the
beamformer at one beat per cycle and puts the result into an output FIFO in front of the radio TX port.
It has three parts:

- ``gfh_playout_timeline`` keeps the head symbol, its start time, rebases after lock and time steps,
  counts passed-over symbols and checks deadlines.
- ``gfh_playout_fetch`` issues PRBs against FIFO credit and forms the beamformer beats.
- ``gfh_playout_fifo`` is the output FIFO, 64 beats in a ``gfh_ram_1r1w`` with a three-entry flop skid
  buffer that drives the port.

The beamformer sits outside, between the fetch and the FIFO.

Symbol timeline
---------------

The head is held as slot, symbol in slot, symbol index and air time. Symbol m may start once "now"
reaches air(m) − playout. We compare now + playout with air(m) instead, so the per-symbol work is only
the air time of the next symbol, air(m) + 21,920 (or 22,240 after symbol 0), reduced modulo the period.
The compare has four register stages (the sum, its reduction into the period, the difference and the
reached test), so a symbol that is not held back starts 4 cycles after "now" reaches its play-out start.

A symbol starts only when the jitter buffer reports the same head (``i_head_sym``) and the deadline
queue has room. At the start:

- the carrier configurations for the symbol's slot are taken once from ``car_cfg_for_slot`` and held
  for the whole symbol,
- ``o_ws_boundary`` pulses with the slot if this is symbol 0,
- a symbol whose two carriers are both disabled sends nothing and is released at once.

The fetch reports when the last ring word of the symbol has been read. The timeline then pulses
``o_release``, moves the head on by one and remembers that position as the symbol after the last one
played. ``o_cons_slot`` follows the head's slot.

Sections that enter late
~~~~~~~~~~~~~~~~~~~~~~~~

A DL section can leave its record queue after play-out has started or passed over its first symbol,
and if it were written into the table then, no count would see it. The timeline therefore drives
``o_open_sym``, the head symbol while it waits and the one after it from the cycle after it starts,
and the lanes reject a section of the consumer slot whose first symbol is below it. The value reaches
the lanes through one register in the section table, so a lane can still take a section of the
symbol in the cycle after it starts.

Writes to the table take up to 300 cycles after the lane takes a section (``SECT_WRITE_MAX``), so a
count can still meet one in progress:

- The count of a played symbol waits in ``ST_WRITTEN`` until every lane that was writing three cycles
  after the start, as ``i_sect_busy`` shows, has gone idle once. Those lanes hold every section that
  can still name the symbol. Only a symbol of fewer than 13 PRBs over both carriers is read in less
  time than that, so the wait is seen on no full-size symbol.
- The walk over passed-over symbols waits until no lane writes. ``o_sect_hold`` keeps the lanes from
  taking sections while the head is chosen, so the wait ends within one section write.

Played symbol count
~~~~~~~~~~~~~~~~~~~

A section accepted before a ``CAR_CFG`` write cut its slot keeps its whole allocation in the table,
but play-out only visits the PRBs and layers of the new configuration. We count the rest as missing
from two figures per stream instead of searching the table:

- the fetch counts, per stream, the allocated PRBs of enabled layers that it reads (played or counted
  missing), cleared at ``i_sym_go``,
- in the ``o_release`` cycle and the one after, the timeline asks the ``ls`` port for the allocation
  counts of carrier 0 and carrier 1 of the symbol, while ``o_cons_slot`` still holds its slot.

When the counts return four cycles later, the difference for each stream goes to ``MISSING``. The
fetch's figure is used only for a carrier enabled in the symbol, so a symbol with neither carrier
enabled, which never starts the fetch, counts its whole allocation. The next ``i_sym_go`` comes at
least six cycles after ``o_release``, after both counts have been taken. The difference is never
negative because allocation bits are only added while the slot stays in the table, and the table's
count includes a section from its first map word on. The cost is 72 counter bits in the fetch and
two extra ``ls`` requests per symbol, which never meet a walk request.

Rebase
~~~~~~

After lock, and after each time step once the symbol in progress has completed, the head is rebased:

1. The air time of the symbol containing now is built in three cycles as (slot × 75) << 12, which is
   slot × 307,200, plus the symbol offset.
2. The head steps forward one symbol at a time, about five cycles a step, until its play-out start is
   still ahead of now. A play-out setting of 30 µs needs one or two steps.
3. If the result is one of the last 6 symbols played, the head goes to the symbol after the last one
   played instead, so a small backward step waits and nothing is played twice. A backward step of more
   than 6 symbols plays the older symbols again.
4. If the new head is ahead of the old one, the symbols in between are passed over. We walk them from
   the old head and, for each symbol in the two slots the section table holds (``o_cons_slot`` and the
   next), request the allocation counts of both carriers on the ``ls`` port. The counts of every
   layer are added to ``MISSING`` of their streams, whatever the slot's configuration. The walk stops
   at the new head or past those two slots, so it never takes more than 28 symbols. It starts once
   no DL lane is writing a section (see Sections that enter late).
5. ``o_rebase`` pulses with the new head, and ``o_cons_slot`` moves to its slot only now, after the
   counts have returned.

A step that arrives during a rebase is handled by a second rebase right after the first. From step 1
to ``o_rebase`` the timeline raises ``o_sect_hold``, because its head registers then
hold symbols that are not the head.

The rebase starts only once the symbol in progress has been read from the ring, because the head
registers describe that symbol until then. A symbol whose play-out start passes while the old symbol is
still being read is therefore passed over in step 2 and counted in step 4, never skipped without a
count. At most 64 beats of the old symbol are still on their way to the port when the rebase starts,
by the credit limit below.

From the first air-time cycle to ``o_rebase`` a rebase takes at most 106 cycles: 3 for the air time, 3
for each compare and 5 for each forward move (at most 7 within the play-out window limit), 1 to clamp,
up to 57 for the walk over two slots and 7 to drain the counts, and up to 300 more while the walk
waits for a section write. ``a_rebase_bound`` checks it, and ``a_write_bound`` checks the 300 cycles of
each write. With the 4-cycle compare lag, the head is chosen at most 40 cycles after the old symbol's
last beat leaves the port, and a new head whose start has passed starts at most 128 cycles after that
beat, or up to 400 cycles after the head was chosen when the walk waited for a write.

Deadlines
~~~~~~~~~

Each started symbol enters a four-entry queue with its deadline, air(m) − 3,072, and the number of
packets still open. A packet end (``tlast`` taken by the PHY) closes one packet of the oldest entry.
When now reaches the deadline of the oldest entry, each packet still open is counted in ``UNDERRUN``
and ``IRQ_UNDERRUN`` pulses. Later entries are checked when they become the oldest, since their
deadlines are never earlier. The compare runs two cycles behind now, so in the first two cycles after
a step it still judges the old time. A forward step past the deadline of the symbol in progress counts
every packet of it still open, because to the lower PHY that packet is late. We keep this rather than
exempt old entries, which would need a flag per entry and would hide real lateness at the radio. After
a backward step an entry that has not been counted waits for its deadline again, and one that has been
counted is not counted twice.

PRB read-ahead
--------------

A PRB is issued when the FIFO has room for all its 24 beats, counting beats already in flight, and at
least 24 cycles after the previous PRB. Nothing behind the issue point ever waits, and neighbouring PRBs
never meet on a read port or a register. The phases, in cycles after the lookup request, are:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Action
   * - 0
     - section lookup of the 4 layers (``SECT_LK_LAT`` = 4)
   * - 4
     - entries registered
   * - 5 to 8
     - weight row requests for layers 0 to 3 (``WS_RD_LAT`` = 3)
   * - 8 to 11
     - weight rows registered
   * - 9
     - ring word 0 request (``JB_RD_LAT`` = 3)
   * - 12
     - word 0 and the valid bits registered, rows moved to the beat registers, PRB counted
   * - 13 to 36
     - beats 0 to 23 formed, one per cycle
   * - 17, 25
     - ring words 1 and 2 requested by the beat stage, each one word ahead

Beat b of a PRB is subcarrier b / 2, antennas 0 to 3 on even beats and 4 to 7 on odd ones. Its layer
inputs come from RE (b / 2) mod 4 of the current ring word, and its weights from the matching half of
each layer's row.

The valid bits returned with word 0 decide the whole PRB for each layer. A layer plays its samples when
it is enabled, allocated and valid, and zero otherwise. An allocated PRB that is not valid counts one
``MISSING`` and a valid PRB that is not allocated counts one ``UNSCHEDULED``, both per stream and once
per PRB. Disabled layers are neither played nor counted here, and the played symbol count takes
their allocation.

The beamformer sideband carries ``tuser`` and ``tlast``: symbol number in [7:4], antenna of lane 0
(0 or 4) in [3:1], carrier in [0], and ``tlast`` on beat 23 of the last PRB of each carrier.

Output FIFO and credit
~~~~~~~~~~~~~~~~~~~~~~

A credit counter adds 24 at each PRB issue and subtracts one for each beat the PHY takes. A PRB is
issued only while it is at most 40, so the 64-entry RAM never overflows. A PRB holds its credit from
its issue until its last beat leaves the port 48 cycles later. With ``tready`` high at most 26 beats
are held when the next PRB is due, so the limit never slows play-out.

The RAM fetch decision does not look at ``tready``, which keeps the port input off the RAM enable. A
word is fetched while at most two are held or on their way, so the third skid entry always has room.
The skid entries are reset, so ``tdata``, ``tuser`` and ``tlast`` are known from reset on.

Hazards
-------

- The release comes when the last ring word of a symbol has been read, while up to 64 of its beats can
  still be on their way to the port (18 cycles before the last beat with ``tready`` high). The ring slot
  is therefore free slightly before the packet has ended.
- The first weight read of a slot goes out seven cycles after ``o_ws_boundary``, so it sees a commit
  applied at that boundary.
- The head may change in the jitter buffer a few cycles after ``o_release`` or ``o_rebase``. Play-out
  waits for ``i_head_sym`` to match, so no ring read goes to the old head.
- A configuration change is taken per symbol at its start, so a symbol never mixes two configurations.

Latencies
---------

With ``tready`` high the pipeline runs at a fixed pace, so these figures follow from the phases above.

.. list-table::
   :header-rows: 1

   * - Item
     - Cycles
   * - Play-out start to first section lookup
     - 7
   * - First lookup to first beat at the port
     - 25
   * - Release to last beat at the port
     - 18
   * - Play-out start to last beat of both carriers at 273 PRBs (546 PRBs, 13,104 beats)
     - 7 + 25 + 13,103 = 13,135

At playout = 30 µs the deadline is 18,432 − 3,072 = 15,360 cycles after the play-out start, so a full
symbol of both carriers with ``tready`` high ends 2,225 cycles before its deadline.

Verification
------------

Play-out has no testbench of its own. The top-level scoreboard compares the radio output of every
carrier-symbol bit-exact with the model, and the PHY model checks that every packet ends 5 us before
air time. ``dl_phy_backpressure`` holds ``tready`` low on one cycle in ten, ``dl_missing`` checks
zero-fill and ``MISSING``, ``dl_full_size`` the full allocation, ``dl_frame_wrap`` the frame-ID wrap,
and ``dl_step_forward`` and ``dl_step_backward`` the rebase after a time step, passed-over symbols
counted missing and no symbol played twice. ``UNDERRUN`` is compared with the testbench's own count
after every test. Synthesis and timing figures of this unit are in the synthesis note (``make synth``).
