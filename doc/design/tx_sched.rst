Transmit scheduler
==================

``gfh_tx_sched`` decides which UL packet egress builds next. Each capture start turns the UL section
lists of that carrier-symbol into descriptors, one per section, in 8 per-stream queues. The queue
heads are cut into packets of at most k PRBs. A pipelined minimum over the heads whose next packet is
fully captured picks the earliest deadline, and the grant stage drops the packet if it would leave
after its deadline, or grants it when the token bucket and the egress store allow.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``gfh_tx_copy``
     - capture start queue (4 events), symbol decode and deadline, list reads, packets per section
   * - ``gfh_tx_queue``
     - one stream: descriptor RAM (``gfh_ram_1r1w``, 128 × 85 bits), head register, packet
       preparation, readiness and deadline key
   * - ``gfh_edf_min``
     - three-level minimum tree over the 8 heads
   * - ``gfh_shaper``
     - token bucket, beats in flight, available bytes
   * - ``gfh_tx_sched``
     - grant pipeline and decision, grant register, counters

Descriptors
-----------

A descriptor (``ul_desc_t``) holds the symbol index, section ID, start PRB, PRB count, width, MTU,
tag setting and deadline. Within a stream the descriptors of one symbol arrive in list order and
symbols arrive in capture order, so each queue is already in deadline order.

On a capture start (c, n) the copier decodes n without a divider. slot = (n × 74,899) >> 20 is exact
over the whole period, the symbol is n − 14 × slot, and the deadline is slot × 307,200 + the end of
the symbol in its slot + txwin, reduced modulo P once. This takes 6 cycles. The PRB count, layers,
width, MTU and tag setting come with the capture start (``i_cap_start_cfg``) and are kept in its
queue entry. The copier never reads the carrier registers, because a ``CAR_CFG`` write after a
backward time step can change n's slot while the capture start waits, and the packets must match the
PRBs that capture wrote. Neither the copier nor the queues read ``ETH_MTU`` or ``vlan_en`` either. A
section is counted and cut at the MTU of its capture start, so a change of the MTU never splits a
queued section again, and the packet count that a flush adds to ``C_STEP_DISCARD`` stays exact. Its
packets are sized with the tag setting of the capture start, which travels on in the grant to the
frame builder, so the length that is paced and checked is the length of the frame that is built.

For each of the 4 layers the copier reads list entry 0, which also returns the count, and then the
rest of the list back to back. A layer with c entries takes c + 2 × ``SECT_LIST_LAT`` = c + 6
cycles, so a capture start takes at most 8 + 4 × 70 = 288 cycles, against the 24 cycles that separate the starts of the two carriers at the
least. The queue of capture starts holds 4. Capture starts come at most two per symbol period, plus
two after a time step, so it cannot fill.

Layers at or above the captured layer count are read too, so that a section left on such a layer is
counted. A section is unfit when start + count is past ``stream_prb`` of the captured configuration,
the function of the section table's package that gives the stream's PRB count, or 0 on a layer at
or above the captured layers. An unfit section goes out with ``o_desc_unfit`` and is counted in the
stream's ``CU_TX_DROP_GRANT`` instead of being queued, ahead of any flush. The section table admits
such a section only in the few cycles between a ``CAR_CFG`` write and the table following the time
step that made the write possible.

The copier also computes the packet count of each section, ceil(num / k), by comparing num with the
multiples 1k to 9k. A descriptor for a full queue is dropped and counted in the stream's
``CU_TX_DROP_GRANT``. A queue holds two full symbols of 64 sections.

Packets and readiness
---------------------

A queue keeps its head in the RAM until the head's last packet is gone. The head register holds the
next packet's start PRB and the PRBs left. Free-running stages after the head compute, in 4 cycles:
k = ``prbs_per_packet(jumbo, width)`` from the head descriptor, the packet size min(k, left), its
last PRB, L = 30 (34 for a tagged descriptor) + size × ``prb_bytes(width)`` padded to 60, and
ceil(L / 8). A head
counts as prepared 4 cycles after it last changed. ``a_packet_mtu`` checks every packet that leaves
the head against k of its own descriptor, and ``a_packet_count`` checks that the packets the copier
counted run out exactly when the queue empties.

The next packet of stream s (carrier c) is ready when ``i_progress_sym[c][h]`` differs from its
symbol n, where h is the parity of n (its capture buffer half), which means capture has moved on to a
later symbol in that half, or ``i_progress[c][h]`` is past its last PRB. The pair is kept per half
because the last PRBs of n can still be on their way to the buffer after the capture of n + 1 has
started.

Selection
---------

Every cycle each queue forms its key, deadline − (now − P/2) modulo P. This is an unsigned number
that orders deadlines within half a period of now the same way as the folded difference. Below the
key sit 3 rank bits, (s − last served − 1) modulo 8, so that equal deadlines go round-robin. The tree
takes the prepared and ready heads and returns the winner 3 cycles later with the head generation it
saw. A queue steps its generation whenever its head changes.

Grant pipeline
--------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - winner's packet fields from its queue
   * - 2
     - bytes = 8 × beats in flight + L + 24, slack = key − P/2 − guard − 11
   * - 3 to 5
     - cycles = ceil(bytes × 0.196608) as four partial products of bytes with floor(0.196608 × 2^32),
       two adds, and a final add of 2^32 − 1 before the shift
   * - 6
     - late = cycles > slack, oversize = 8 × ceil(L / 8) > bucket, room = available bytes ≥ 8 ×
       ceil(L / 8) and store free ≥ L, head unchanged
   * - decision
     - late or oversize: drop. Otherwise room, an empty grant register and no hold-off: grant.

The key was sampled 11 cycles before the decision, so the slack equals time_diff(deadline, now) −
guard in the decision cycle. An assertion checks this against the time base. The constant
0.196608 × 2^32 is rounded down and the product rounded up, which gives the exact ceiling for every
byte count below 2^17.

An oversize packet is one that tokens can never cover, because the bucket was lowered below its
frame, or the MTU or tag setting changed, after it was made. It is dropped as soon as it is the
candidate, since waiting would hold the head of the order until the packet is late and stall every
stream behind it. The compare is registered in stage 6 from the bucket setting of that cycle, so
the decision only ORs one more flag into the drop, and the token loop is untouched.
``a_grant_fits_bucket`` and ``a_oversize_dropped`` check both sides.

The head check of stage 6 is a cycle old. A decision in the previous cycle on the same stream, and a
flush in this or the previous cycle, therefore void the candidate. A voided or waiting candidate is
simply picked again.

After a grant, and after egress takes it, grants pause for 4 cycles so that the next decision sees the
new beats in flight, available bytes and store space. Drops do not pause.

The tree keeps picking the granted stream until its head changes, so the candidates behind a grant
are void, and the next stream's candidate reaches the decision 10 cycles after the grant. That is
one grant per 10 cycles, about 61 packets per us, above the 25 to 29 per us of the egress builder
at 4 and 5 PRBs. One stream alone gets a packet every 16 cycles: 7 for the next head to be loaded
and prepared, 3 in the tree and 6 in the grant pipeline.

Shaper
------

Tokens are bytes with 24 fraction bits. With d the beats departed in the cycle:

  tokens ← min(tokens + inc, bucket) − 8d

The loop is one add and a mux. The cap test (tokens ≥ bucket − inc) runs beside the add, and the two
results, tokens + inc − 8d and bucket − 8d, use terms registered a cycle earlier from ``i_departed_beats``
and the configuration. Beats in flight rise by ceil(L / 8) at the grant and fall with departures and
with ``i_rel_drop_beats``. The grant only selects between two sums formed beforehand.

A grant needs floor(tokens) − 8 × in flight ≥ 8 × ceil(L / 8). Departures lower both sides equally,
so tokens never fall below the bytes in flight and the bucket never goes negative. Any interval then
carries at most rate × t + bucket bytes at the MAC port, however long the MAC stalls. Tokens start at
0 after reset.

Time steps
----------

``i_flush`` empties every queue and head, and marks the capture starts still waiting and the one being
copied, whose remaining sections are counted instead of queued. A descriptor that reaches the copier
output in the flush cycle is counted as well, since the queues empty in that cycle. Each queue keeps the number of packets
it still has to send, so the flush adds exactly the queued packets to ``C_STEP_DISCARD``. A flush can
discard more than a counter increment carries in one cycle, so the total is paid out at up to 511 per
cycle. Capture sends no start in the flush cycle or the two after it, which ``a_no_start_at_flush``
checks here. A grant already in the grant register stays.

The marked capture starts are counted from the section lists, which the step may already have
taken out of the table. The copier drives ``o_list_hold`` while the capture start it reads or the
one at the front of its queue is marked, and the section table answers list reads from a held copy
of such a slot until the hold falls (see the section table note). Capture sends no start in the
flush cycle or the two after it, so marked starts are always ahead of unmarked ones, which
``a_marked_in_front`` checks. Every section of a carrier-symbol captured before the step is
therefore queued and flushed, counted as it is read, or dropped as unfit. The copier reads a marked
capture start as fast as any other, so the last one is read by cycle N + 1,440.

.. list-table::
   :header-rows: 1

   * - Counter or flag
     - Event
   * - ``CU_TX_DROP_GRANT`` of the stream
     - a packet dropped at the decision (late or oversize), or a section refused by a full queue or
       unfit for its capture
   * - ``C_STEP_DISCARD``
     - packets dropped by a flush
   * - ``IRQ_TX_DROP``
     - either drop above

Verification
------------

The scheduler has no testbench of its own. The top-level tests check it through the MAC port:
``ul_basic`` the packets of a captured symbol, ``ul_mtu_split`` and ``ul_jumbo`` the split into packets
of k PRBs, ``ul_seq_wrap`` consecutive sequence IDs, ``ul_window_drop`` the drops of late packets,
``ul_mac_stall`` drops and deadlines under MAC stalls, ``ul_shaper`` the burst bound, and
``ul_step_backward`` the flush and ``STEP_DISCARD``, and ``ul_step_unread_lists`` and
``ul_step_held_buffer`` the count of sections not yet read at the step. ``ul_bucket_oversize`` drops
frames left above a lowered bucket, and ``ul_vlan_change`` keeps the tag setting of packets made
before a change. The burst check at the MAC port runs in every
test. Synthesis and timing figures of this unit are in the synthesis note (``make synth``).
