Merge
-----

The merge at the front of gg_psfp puts every frame, every ordered table commit
and every sweep op into one sequence, the merge order, and issues it to the
lookup one item per cycle on ``psfp_lkp_item``. Every later stage keeps this
order and never stalls, so the reference model can follow it from what the
testbench drives and the cycles in which it drives it.

The merge takes records from NUM_SRC = NUM_PORTS + NUM_PMAC receive units.
Source p below NUM_PORTS is port p's eMAC unit, and source NUM_PORTS + i is the
pMAC unit of the i-th preemption port in ascending order. In the default build
the sources are ports 0 to 12 and then the pMAC units of ports 8 to 11
(sources 13 to 16).

Each source has a queue of four EOF records. An order FIFO holds one entry for
every cycle in which at least one ``rx_psfp_last`` pulse or one commit was
seen. The entry is the mask of sources that pulsed, with a flag for a commit
accepted in the same cycle. The commit itself waits in a four-entry commit
queue, together with the local time of the cycle in which it was accepted.

Ports
~~~~~

==================  =========  ==========================  ==========================================
Signal              Direction  Type                        Meaning
==================  =========  ==========================  ==========================================
rx_psfp_last        in         NUM_SRC bits                One-cycle pulse per source in the cycle a
                                                           frame's last beat is accepted.
rx_psfp_eof_valid   in         NUM_SRC bits                EOF record offered.
psfp_rx_eof_ready   out        NUM_SRC bits                Low before ``psfp_init_done`` and while
                                                           the source's record queue (four records)
                                                           is full.
rx_psfp_eof         in         gg_eof_t per source         The record.
csr_psfp_cmd_valid  in         1 bit                       Ordered table commit offered.
psfp_csr_cmd_ready  out        1 bit                       Low before ``psfp_init_done`` and while
                                                           the commit queue (four commits) is full.
csr_psfp_cmd        in         gg_cmd_t                    The commit.
qm_psfp_credit      in         1 bit                       One credit returned by gg_qm.
psfp_lkp_item       out        gg_item_t                   Issued item, from a register, every cycle.
==================  =========  ==========================  ==========================================

Header items
~~~~~~~~~~~~

A header item of the cut-through path (Cut-through forwarding) is a record
like an EOF record, and the merge makes no difference between the two. Its
``rx_psfp_last`` pulse comes in the cycle the receive unit orders it, it waits
in the source's record queue, it is issued as an ITEM_FRAME under the same
rules and it spends a credit. gg_qm returns that credit for every header item,
also for one whose frame is not cut through and which it otherwise ignores.
So a frame that makes a header item takes two frame slots, and the order of
its header item among other records is that of its own pulse.

Merge order
~~~~~~~~~~~

Frames are ordered by the cycle in which their last beat was accepted, and
frames whose last beats fall in one cycle by ascending port, with the eMAC
frame of a port ahead of its pMAC frame. A commit goes
after the frames whose last beat came in its acceptance cycle or earlier, and
before those that came later. The order depends only on the cycles of the
last-beat pulses and of commit acceptance. It does not depend on when gg_rx
releases a record, on credits, or on sweep ops.

For example, if ports 7 and 2 pulse in cycle 100, a commit is accepted in cycle
100, and port 0 pulses in cycle 101, the order is port 2, port 7, the commit,
port 0, even if port 7's record arrives before port 2's. In the default build,
last beats in one cycle on the pMAC interface of port 9, the eMAC interface of
port 12 and both interfaces of port 8 go in the order port 8 eMAC, port 8 pMAC,
port 9 pMAC, port 12.

The acceptance cycle of a commit is the cycle A of the registers section. It is
the cycle after the write cycle H of CMD whenever the commit queue holds fewer
than four commits, which is the usual case for software that waits for each
command to complete. So a CMD write performed in cycle 99 puts its commit
after the frames whose last beat came in cycle 100 or earlier.

Issue rules
~~~~~~~~~~~

In every cycle after ``psfp_init_done`` the merge issues the first of these
that applies:

#. A frame, when the first source of the head entry, in the order above, that
   has not yet gone has its record at the head of its queue, no frame was issued in the previous
   cycle, and at least one credit is held.
#. A sweep op, when the last sweep op was issued seven or more cycles ago.
#. The head entry's commit, once all frames of that entry have gone.
#. A sweep op, when the last sweep op was issued four or more cycles ago.
#. Nothing (ITEM_NOP).

So frames are at least two cycles apart, and sweep ops are never more than
eight cycles apart. With nothing else to do the merge issues a sweep op every
four cycles. The merge starts with QM_IN_CREDITS (32) credits, spends one per
frame, dropped frames included, and gets one back per ``qm_psfp_credit`` pulse.

Items
~~~~~

``item.now`` is ``tb_now`` of the cycle in which the item was chosen, which is
the cycle before it appears on ``psfp_lkp_item``. The other fields are:

==========  ===================================================================
Kind        Fields set by the merge
==========  ===================================================================
ITEM_FRAME  ``eof`` is the record as received. ``fwd`` is zero.
ITEM_CMD    ``cmd`` is the commit. ``eof.t_eof`` is ``tb_now`` of the cycle in
            which the commit was accepted, and the rest of ``eof`` is zero.
ITEM_SWEEP  ``sweep_index``. The rest is zero.
ITEM_NOP    Nothing.
==========  ===================================================================

The sweep index counts up from 0 to max(NUM_INST, NUM_SGATES) - 1 and then
starts again. Every unit reads the one index as its own: ATS instance i, ATS
group i (below NUM_INST / 2), flow meter i and stream gate i (below
NUM_SGATES). A pass over 512 indices takes at most 4,096 cycles (12.8 us).

Timing
~~~~~~

==============================================  ==========================================
Event                                           Earliest appearance on ``psfp_lkp_item``
==============================================  ==========================================
Record accepted in cycle R, last beat at or     Cycle R + 2
before R
Commit accepted in cycle A                      Cycle A + 2
==============================================  ==========================================

Later appearance is due only to the issue rules above. After reset the merge
issues only ITEM_NOP until ``psfp_init_done`` is high.

Limits
~~~~~~

The order FIFO takes a push from every cycle with a last-beat pulse, which
cannot be held back, so it has room for every entry that can be waiting. Each
entry holds a pulse whose record has not been issued yet, or a commit. A source
has at most eight such records, EOF records and header items together, four in
its receive unit's record queue (the unit drops ``s_tready`` while that queue is
full) and four in its record queue in the merge, and at most four commits wait.
So at most NUM_SRC x 8 + 4 entries are in use, and the FIFO has exactly that
depth:

============================  =======  ==========
Build                         NUM_SRC  FIFO depth
============================  =======  ==========
13 ports, 4 preemption ports  17       140
13 ports, no preemption       13       108
4 ports, no preemption        4        36
============================  =======  ==========

Every one of those entries can be in use at once, for example when all sources
end frames in cycles of their own while the merge holds no credit.

A preemption port adds a source with queues of its own, and so eight entries,
although its two interfaces share one wire. Each interface fills its own queue
before its ``s_tready`` drops, so the bound cannot count on the shared wire.
Frames still leave at most one every two cycles. The bound checker asserts that
no push meets a full FIFO, that no source has more than eight records pulsed
and not issued, and that the FIFO never holds more entries than those records
and the waiting commits.
