Design review
=============

The plan was reviewed against the requirements before any RTL was written, by
reviewers who had no part in it and worked concrete cases through it. A second
review of the same plan followed later. Each row below is a case that broke the
plan, the fix now in the design and the test or run that covers it. The test
names are those of ``make test``, ``make formal`` and ``make coverage``.

Severity is one of data corruption, hang, wrong result and missed target.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - 64-byte broadcasts flood eight oversubscribed 1 Gb/s ports. A cell can
       sit on up to 12 queues, so the queue entry pool empties while cell
       admission still admits, and replication stalls or pops an empty free
       list.
     - data corruption or hang
     - Queue entries are admitted like cells, per egress port with a reserve
       and a dynamic threshold, in the replication cycle. A refused copy is a
       counted drop before the copy count is set.
     - top_flood_oversubscribed and top_flood_oversubscribed_c1024; the entry
       pool assertions in gg_qm_chk; the queue order proof.
   * - DR-2
     - A long frame with a new SA ends after a short frame to that SA was
       looked up at header time, so the short frame floods where the merge
       order says unicast. A stream-table commit during a frame splits the
       same way.
     - wrong result
     - Lookup runs after the merge, in merge order, and every lookup-table
       commit enters that order. The idle latency budget grows to 40 cycles.
     - top_learn_in_flight, compared frame by frame with the model.
   * - DR-3
     - Burst time 160 us, L/CIR 1.2 ms, instance idle 10 ms. Clamping to
       now minus margin minus burst time gives E = a + 0.9 ms and a residence
       discard where the model forwards.
     - wrong result
     - The sweep clamps to a fixed horizon now - H. The specification bounds
       margin + max(burst time, maximum frame x tpb) by H.
     - top_ats_idle_wrap; ats_directed.
   * - DR-4
     - A meter idle for 16.8 ms sees its refill interval wrap to 23 us and
       drops a conforming frame. A gate open for 9.5 ms compares a frame
       8.5 ms after the change as earlier and applies the old state.
     - wrong result
     - The ordered sweep refills meters to now - H keeping every fraction bit,
       and marks old gate changes as settled.
     - top_meter_idle_wrap, top_gate_idle_wrap.
   * - DR-5
     - A class 5 head waits 9 ms behind class 7 traffic. With 40-bit E it
       looks like the future, so the port stalls 7.8 ms and a later head is
       ranked ahead of it.
     - wrong result and stall
     - Head E carries 8 epoch bits, so heads order exactly for up to 2.1 s.
     - top_head_wait_wrap.
   * - DR-6
     - A shaped multicast frame to eight idle ports becomes eligible on all of
       them at once. First-cell reads are granted one per cycle, so the eighth
       copy starts 21 cycles after E.
     - missed target
     - Selection runs a lead ahead of the projected start, the descriptor and
       first cell are fetched early and the first beat is held until E.
     - top_ats_multicast_start, which reports E to first beat on every port.
   * - DR-7
     - With the next frame chosen a frame ahead, shaper credit is judged 13 or
       more cycles before the start, so a frame goes out with negative credit
       and a class whose credit turns positive is skipped.
     - wrong result
     - Every condition is judged at the projected start, credit is projected
       with slope x lead constants, and the first beat waits for the start
       time.
     - top_cbs_back_to_back; tx_cbs.
   * - DR-8
     - Two ports read the same multicast cell in adjacent cycles and the
       read-modify-write of its read count loses one count, so the cell leaks.
     - data corruption
     - The read count RAM has a bypass for adjacent reads of one cell.
     - bm_directed and bm_random; the cell conservation proof; gg_bm_chk.
   * - DR-9
     - Per-port frame and octet counters kept as separate words need 345 M
       updates per second at the worst frame rate.
     - lost counts
     - Every counter event updates a frame and an octet count together in one
       wide entry.
     - top_counter_full_load; csr_default and csr_large (counters at full
       event rate).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-10
     - Two frames wait in one shaped queue behind higher classes for 10 ms.
       When the first leaves, the second is loaded as the new head and its
       40-bit E, now 10 ms old, is extended with the current epoch and looks
       6.78 ms in the future.
     - wrong result and stall
     - E is extended with the epoch when the descriptor is written, while it
       is still close to now, and heads load the stored 48-bit value.
     - top_head_wait_wrap, top_ats_elig_wrap.
   * - DR-11
     - A frame that just fits its gate window is selected 32 cycles ahead.
       The MAC then holds tready low 100 cycles longer than estimated, and the
       frame starts late and runs past the gate close.
     - wrong result
     - Every dequeue under a running gate list carries a latest start. A frame
       that misses it is dropped and counted (DR-16).
     - top_tas_late_start; tx_tas_late_start and tx_tas_mac_stall.
   * - DR-12
     - On an idle port a class 5 frame with E 32 cycles ahead is preselected.
       A class 7 frame that arrives one cycle later waits for it, about 3,900
       cycles.
     - wrong result and missed target
     - The dequeue is committed only 24 cycles before the projected start.
       Until then a head that is not yet eligible stays in gg_qm, and every
       head valid by then competes. A higher class that arrives in those last
       24 cycles still waits (listed as a known issue).
     - top_preselect_replace; tx_preselect and tx_preselect_ats.
   * - DR-13
     - Broadcasts from the five 10 Gb/s ports refuse about 800 M copies per
       second once the queues are full, more than the counter pipeline can
       update, so drops go uncounted.
     - lost counts
     - Refused frames and octets collect in flops per egress port and drain
       in turn into the counter RAM. The snapshot includes what is pending.
     - top_refused_copies_count; csr_large (refused copies on every port in
       every cycle).
   * - DR-14
     - A frame without an ATS instance is queued behind a shaped frame of the
       same port and priority with E = a, earlier than the E ahead of it, so E
       decreases within the shaped queue.
     - wrong result
     - Each ingress port and priority can name a default scheduler group.
       Frames without an instance take E = max(a, group time) and update it.
       Instances fed from that port and priority must use the same group.
     - top_default_group; ats_directed (default groups).

Time-aware gate review
----------------------

These cases broke the first design of the time-aware gate. They use a 1 Gb/s
port running a list of four 8 us entries, with class 0 open in all four and
class 7 open in entries 1 and 3.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-15
     - The guard band is judged within the current 8 us entry, so a 1,518-byte
       class 0 frame (12.3 us) never fits, although class 0 is open for the
       whole cycle. Class 0 never sends a frame above about 960 bytes, its
       queue fills and every later class 0 frame is refused.
     - wrong result
     - A frame is judged against the time at which its class's gate next
       closes, across consecutive open entries and the cycle boundary. A
       walker runs one entry ahead and keeps the close time of every open
       class, and a class open in every entry is never held. Entries must
       last at least 512 ns.
     - top_tas_long_open_span, top_tas_admin_swap; tx_tas_long_span,
       tx_tas_swap.
   * - DR-16
     - The MAC holds tready low longer than estimated and a 1,518-byte frame
       misses its latest start. gg_tx keeps it and the selector waits for an
       entry that holds it. None does, so the port never transmits again.
     - hang
     - A copy that misses its latest start is dropped. Its cells are read and
       freed through the buffer, its egress accounting is released as for a
       sent copy, and it is counted as TX_GATE_DROP. Selection goes on at
       once. A head above the maximum SDU of its class (TBL_TAS_MAXSDU) is
       dropped the same way, so a head that fits no window cannot block its
       class.
     - top_tas_late_drop; tx_tas_late_drop, tx_tas_late_start,
       tx_tas_mac_stall, tx_tas_maxsdu.
   * - DR-17
     - A class 3 frame misses its latest start at the end of its window, and
       the next entry opens only class 7 for 20 us. Class 7 frames wait behind
       the class 3 frame in gg_tx for the whole protected window.
     - wrong result
     - The missed class 3 frame is dropped when the output is free, and
       class 7 frames start behind its drain, within about 0.6 us of the
       window opening for a 1,518-byte frame.
     - top_tas_protected_window; tx_tas_protected.
   * - DR-18
     - A list of four 6 us entries (gates 0x0f, 0xf0, 0x55, 0xaa) is replaced
       at a cycle boundary S by one of 10, 10 and 4 us (0xc3, 0x3c, 0xff). A
       390-byte class 3 frame starts 2 us before S. The walker judges it
       against the old list, where class 3 stays open until S + 6 us, but the
       new entry 0 closes class 3 at S, 2 us into the frame.
     - wrong result
     - While a change is pending, every window is cut at the swap, unless the
       new list's entry 0 opens the class, and then it ends with that entry.
       Before the swap is placed the cut lies at the earliest possible swap.
       Software writes a change at least one frame time before its swap.
     - top_tas_admin_swap; tx_tas_swap_waiting.
   * - DR-19
     - The MAC takes every beat at once, and class 1 frames of 95 bytes queue
       back to back on the 1 Gb/s port. Each first beat is accepted before
       the frame ahead has left the wire, and the estimated end is counted
       from that beat, so the wire falls behind the estimates by some cycles
       per frame. The last frame before the class 1 close fits its gate by
       the estimate but ends 527 ns after the close on the wire.
     - wrong result
     - The selector keeps the wire end of the frames it has started, each
       one starting at the later of its first beat and the wire end of the
       one ahead, and judges the gate from the later of J and that wire end.
       The next commit waits three cycles after a start, so the wire end is
       known when it is judged.
     - tx_tas_wire; top_random_classes_i2048 under ``make coverage``.
   * - DR-20
     - A 1 Gb/s port runs eight 4 us entries, class 1 open in entries 0 to 3
       and class 7 in 4 to 7. gPTP time steps by +112 us, 2 us into entry 0.
       The engine catches up 28 entries faster than the walker can walk
       them, the walker waits for an entry index that has passed, and no
       frame is committed for the 13 us of class 7 left in the entry it lands
       in.
     - hang
     - The walker drops its walk at an entry change that it has not reached
       and holds every commit. Once the engine shows an entry that has not
       ended, the walker walks that entry itself, within list_len + 4 cycles.
       Every entry is shown for at least five cycles.
     - top_tas_ptp_step_long, top_tas_ptp_step; tx_tas_ptp_step.
   * - DR-21
     - One ATS class on one port has two shaped-queue heads. A is eligible,
       with E in epoch 255 at 0xFF_FFFF_FF00, and B has E in epoch 0 at
       0x00_0000_1000, just after the epoch wraps. The minimum tree compares
       the extended E as plain numbers, offers B, and A waits until B is
       eligible.
     - wrong order
     - The tree compares E modulo 2^48 by the sign of the difference. Heads
       lie within 2^47 units of each other, so the order holds across the
       wrap.
     - qm_mintree.

Frame replication and elimination
---------------------------------

The plan for IEEE 802.1CB frame replication and elimination was reviewed in the
same way by one reviewer who had no part in it and got only the requirements
and the plan. The reviewer also recomputed the idle latency with gg_frer as 44
planned cycles, within the limit of 48.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - FR-1
     - Compound stream S arrives on ports 1 and 2 at priority 3. Queued as if
       from port 1, its copies that came in on port 2 share shaped queue
       (1, 3) with stream T from port 1, so E can fall within the queue and T
       is delayed by traffic from another upstream source. Overwriting the
       ingress port also releases port 2's admission count against port 1.
     - wrong result
     - The recovery function names a shaped queue of its own, which software
       keeps unused by any ingress port and priority, with the instance in a
       scheduler group of its own. The descriptor keeps the real ingress port.
     - top_frer_shaped_queue.
   * - FR-2
     - The meter runs ahead of elimination. A talker babbling at twice its
       contract on both paths has every second copy red, which skips recovery
       and never eliminates its twin, so twice the contract leaves. With the
       meter set to the contract instead, a conforming burst loses both
       copies of its later frames.
     - wrong result
     - The order is filter, gate, recovery and generation, meter, shaper. The
       meter sees one frame per number and is set for the compound stream's
       contract.
     - top_frer_meter.
   * - FR-3
     - Latent periods on a 2^32 ns time base. The default latent reset period
       of 30 s wraps to a deadline 65 ms in the past, so the sweep clears the
       difference every 39 us and a dead path is never flagged.
     - wrong result
     - gg_tb keeps a millisecond tick and a 32-bit millisecond count that
       drive the reset timer and the latent periods. A frame uses the count in
       force at its t_eof.
     - top_frer_latent_standard, top_frer_latent, top_frer_timer; frer unit
       tests.
   * - FR-4
     - Take-no-sequence passes a tagless frame whose encode mask names port 3.
       The transmit port inserts an R-TAG with a made-up number, and
       downstream drops it as rogue or later eliminates the real frame with
       that number.
     - wrong result
     - The descriptor carries "has a number", and a tag is inserted or
       rewritten only when it is set.
     - top_frer_tagless.
   * - FR-5
     - History length 1 makes every in-order frame (delta 1) rogue, so the
       stream carries one frame per reset timeout.
     - wrong result
     - History lengths 2 to 32. A commit of another length is refused with an
       error.
     - top_frer_history; csr_default.

Frame preemption
----------------

The plan for frame preemption (IEEE 802.1Qbu with the IEEE 802.3br MAC merge in
the MAC) was reviewed in the same way by one reviewer who had no part in it and
got only the requirements and the plan. The reviewer also noted that the read
grant bound of gg_bm was derived for 13 readers and had to be derived again
for the 17 of the default build, which the buffer section now does.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - FP-1
     - A 1,500-byte preemptable class 0 frame starts just before a
       Set-And-Hold-MAC entry and is cut, and its last 900 bytes go out after
       the release while class 0 is closed, in class 1's window. A frame
       committed during the hold goes out whole after the release, unchecked.
       On an inactive port the hold still stalls the pMAC and blocks every
       express commit for the whole window.
     - wrong result (gate overrun, express window lost)
     - For a preemptable class the hold rise counts as a close. A frame
       committed under the hold is judged from the release. The hold output
       is the list's hold while preemption is active.
     - top_preempt_hold_release, top_preempt_hold_inactive; the proof
       txsel_preempt (hold low while inactive).
   * - FP-2
     - With a wire end per channel, an idle preemptable channel judges an
       800-byte frame against a close 0.9 us away while a 1,500-byte express
       frame has just started, and the frame ends 1 us after its close. With
       64-byte frames, which cannot be cut, adding an express frame and a
       preemption overhead each time runs the estimate 14 % ahead of the
       wire, and a gated class loses the tail of every window.
     - wrong result, missed target
     - One wire model per port. A preemptable frame is judged from the later
       of its projected start and the port's wire end. An express frame moves
       a preemptable frame's end only while the model shows that frame can
       still be cut. The piece that cannot be cut enters the express
       first-beat bound and guard band.
     - top_preempt_gated_drift and top_preempt_gated_drift_afs3,
       top_preempt_line_rate and top_preempt_line_rate_afs3.
   * - FP-3
     - An express copy reaches gg_qm one cycle after the port's preemptable
       channel dequeued. gg_qm hides every head of the port for up to 19
       cycles and the selector's spacing is per port, so the express first
       beat comes near cycle 59.
     - missed target
     - Head refresh, hiding, dequeue spacing and the quiet time after a start
       or drop are per channel. gg_qm serves the express dequeue first in a
       tie, and the refresh bound is restated for NUM_PORTS + NUM_PMAC
       sources.
     - top_preempt_latency; qm_sources.
   * - FP-4
     - Stream S in preemptable class 2 has F1 committed behind a long frame.
       Software sets class 2 express, and F2 goes out on the idle express
       channel ahead of F1. A scoreboard per interface passes.
     - wrong result (stream reordered)
     - A class stays bound to its channel while it has frames committed or in
       progress there. A status change applies once that count is zero. The
       scoreboard checks stream order on the modeled wire.
     - top_preempt_status_change; the proof txsel_preempt (no class on both
       channels).
   * - FP-5
     - The link partner preempts frame P after 60 bytes and holds it for 9 ms.
       E = a falls outside the 2^39 compare window, so gg_qm places E 7.8 ms
       ahead and the class stalls, and with an ATS instance the wrapped
       compare passes P where the model discards it.
     - hang, wrong result
     - A pMAC frame whose t_eof − a exceeds a per-port limit is a counted drop
       with a code of its own. The specification caps the limit within the
       horizon H with the pipeline margin and the burst term.
     - top_preempt_rx_limit, top_preempt_rx_limit_long.

Code review of release 1.2
--------------------------

A code review of release 1.2 read the RTL, the specification and the test
results against the requirements. Each finding below came with its failing
case, and each is fixed in the design or the regression.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CR-1
     - 64-byte frames back to back on a preemption port leave at 9.973 Gb/s
       with preemption inactive and at 0.997 of the line with FRER streams,
       because every commit waits 8 cycles for the wire model to take the last
       first beat, which leaves half a cycle of a 21.5-cycle frame. An egress
       port slower than its ingress grows its queue without bound. The tests
       passed only because they allowed 0.99 of the line.
     - missed target (loss in a longer run)
     - The selector forms the wire end of an event that starts from the
       model's settled state as one sum in the cycle after the first beat and
       judges from it until the model catches up, so a commit can follow a
       start after 3 cycles, as on other ports. Two assertions check that
       the sum equals the model's result.
     - top_line_rate, top_frer_line_rate, top_preempt_line_rate(_afs3), all
       at 0.999 of the line on every port with a backlog check;
       txsel_line_rate.
   * - CR-2
     - Every buffer reader asks at once, the first-cell reads of every port
       are aligned, every port writes and the discard walker is due. A
       continuing read of a 10 Gb/s copy can then wait 105 cycles, while the
       word FIFO of gg_tx covers 58, so the frame has a gap, which a real MAC
       sends as an underrun.
     - data corruption
     - Continuing reads whose FIFO, with the words in flight, is below a
       watermark are urgent and go ahead of first reads, round robin among
       themselves. Their wait is at most 19 cycles in the default build and
       22 at 16 ports with four preemption ports, which the FIFO covers at
       the line rate.
     - bm_urgent_bound(_s20), tx_urgent_wait(_s20, _full_rate), the proof
       read_bound, a_urgent_bound and a_no_gap in simulation,
       top_bm_read_wait.
   * - CR-3
     - An express dequeue hides every head of its port for up to 20 cycles.
       A waiting credit-based class of the same port, with positive credit
       and its head hidden, is taken for empty and loses its credit, so it
       receives less than its idle slope while another class keeps dequeuing.
     - wrong result
     - A class whose head was valid and was not dequeued keeps waiting while
       its head is hidden, so it earns its idle slope and its credit is never
       reset there. The transmit section states the rule.
     - top_preempt_cbs_hidden(_express, _pmac); txsel_cbs_hidden,
       txsel_cbs_hidden_wait(_pmac).
   * - CR-4
     - The wire model's apply stage adds P + T and P + T + overhead in one
       cycle with the select, the latest path of the full-size layout
       estimate.
     - missed target (timing margin)
     - Both sums move into the stages before the apply cycle, and every 48-bit
       sum of the model uses the split adder. The results are unchanged,
       shown by a sequential equivalence proof of the old and new model.
     - make synth; make pnr-unit UNIT=gg_txsel.
   * - CR-5
     - The shared modules (79.0% of lines), the time base (76.9% of branches)
       and the transmit path (89.8% of branches) were each below the coverage
       target of 90%, hidden by a total 0.9 points over it.
     - missed target
     - Tests of the rate division, the shaper's credit limits, gate lists from
       a base in the past, the shared FIFO and arbiter at their corners. The
       constant functions that only elaboration evaluates are excluded with
       that reason.
     - make coverage (each unit reported on its own); tx_rate,
       tx_cbs_limits, tx_tas_past_base, fifo_arb, top_tas_past_base_all.
   * - CR-6
     - make check needs about 14,000 CPU-seconds, more than CI's 120 minutes
       on a two-core machine, so no change could land there.
     - missed target
     - make check keeps every unit test, directed top-level test, proof,
       mutant row and the default coverage builds. The long tests and the
       tests and coverage builds at the parameter corners move to make
       regress, which runs on every release.
     - .ci/run on two and on eight cores; make regress.

Cut-through forwarding
----------------------

The plan for cut-through forwarding of unshaped classes was reviewed against
the requirements and the whole plan by one reviewer who had no part in it.
Each row below is a fault found in that plan, with the fix that the
specification (cut-through section) now carries.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CT-1
     - A 1,518-byte frame F is cut through from 10G port 8 to idle port 9.
       Port 9 reads head cell H as the only copy and frees it while 11 cells
       are still to come. Port 2 takes H for a short frame G and writes G's
       descriptor at index H. F's EOF record then writes F's length, tail and
       error, and returns F's admission difference, into G's descriptor, and
       G is sent as 12 cells along stale links.
     - data corruption
     - The head cell of a cut-through frame carries one extra reference,
       dropped by gg_qm with a one-cell release after it has written the EOF
       record's length, tail and error into the descriptor. A copy dequeued
       after its writer moved on waits for the completed descriptor or the
       end broadcast.
     - top_cut_reuse (1,024 cells, copies started before their frame's end
       and after the writer's next frame), the cell conservation proof with
       the extra reference, gg_bm_chk a_read_after_write and the cell
       checks in every test.
   * - CT-2
     - 1G port 4 to idle 1G port 5, a 1,000-byte frame: beat 17 is needed
       before the read of cell 1 can return, because the link is written only
       when cell 2 is allocated. The copy drops tvalid inside the frame and
       the MAC aborts it, uncounted. At 10G the slack must cover unbounded
       write and read grant waits.
     - data corruption
     - The write op of a cell writes its link to the next cell, taken at the
       cell's last beat. Writes of cut-through ports and continuing reads of
       cut-through copies are in the buffer's bounded class. The first beat
       waits until the frontier leads by both grant bounds and the read pipe
       at the egress rate. A missing beat ends the copy with tuser and counts
       an underrun.
     - top_cut_underrun, top_cut_latency, top_cut_line_rate (its random
       phase misses the line rate, see the known issues), the proof
       cut_read_order, tx_cut_pause.
   * - CT-3
     - A class with a 500-byte maximum SDU and a 5 us window: a 1,200-byte
       frame judged as 500 bytes overruns the close by about 5 us. A
       maximum-length frame that gains a tag overruns by 4 bytes. Windows
       shorter than a maximum-length frame stall the class.
     - missed target (gate overrun), hang
     - A class maximum SDU below the maximum frame length takes the
       priority out of the port's cut-through mask. The judged length is the
       maximum frame length plus 4. A copy not started when its frame ends
       is judged with its real length.
     - top_cut_gate, top_cut_boundary (a class maximum SDU of exactly the
       maximum frame length).
   * - CT-4
     - A filter with an ATS instance or a meter is committed for F's stream
       while F is on the wire. F's EOF record gets an E after F's start and
       spends bucket state, or is dropped red and counted twice. An errored
       cut-through F also goes to the discard walker, which frees cells a
       second time.
     - data corruption
     - The decision is made once at the header item and kept per receive
       interface. The EOF record applies it, reads none of the tables that
       made it and never goes to the discard walker.
     - top_cut_commit_filter, top_cut_errored_copies.
   * - CT-5
     - A cut-through copy underruns because the receive MAC pauses. Its
       remaining cells go to the one discard walker, which waits for the
       frame's end, while every other discard queues behind it until cells
       leak or the pipeline stalls.
     - hang
     - A copy that ended early reads and releases its own frame's cells as
       they are written, and its port waits. gg_rx ends a frame of a
       cut-through port at the reception bound. A header item with no
       admitted copy falls back to store-and-forward. The host port and the
       pMAC interfaces never cut through.
     - top_cut_mac_stall, top_cut_errored_copies, top_cut_bound_cell (a
       frame ended on a cell boundary after its copy ran dry), tx_cut_empty,
       qm_cut (fallback when every copy is refused, in the queue manager's
       unit testbench).
