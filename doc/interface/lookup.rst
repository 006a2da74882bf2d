Lookup
------

gg_lkp sits between the merge and the stream filters. It takes one item per
cycle on ``psfp_lkp_item`` and hands the same item to gg_psfp on
``lkp_psfp_item`` six cycles later. It never stalls. For a frame it
identifies the stream, looks up the DA and the SA in the FDB, learns, checks
VLAN membership and builds the destination mask. Commits to its five tables
arrive as ITEM_CMD items and are applied in the same order. Every item
therefore sees each table exactly as the items ahead of it in merge order left
it, and none of the changes made by the items behind it.

Ports
~~~~~

======================  =====  ============================================================
Port                    Dir    Meaning
======================  =====  ============================================================
``psfp_lkp_item``       in     Item from the merge, one per cycle. At most every second cycle
                               holds an ITEM_FRAME.
``lkp_psfp_item``       out    The same item six cycles later, with the lookup fields filled
                               in for frames.
``csr_lkp_cfg``         in     Only ``age_period`` is used.
``lkp_csr_rsp``         out    Answer to a READ of one of the five lookup tables.
``lkp_csr_learn_fail``  out    One-cycle pulse for a frame whose learn found its set full.
``lkp_init_done``       out    High from the end of table clearing on.
======================  =====  ============================================================

If an item arrives in cycle T, it leaves in cycle T + 6. A READ that arrives in
cycle T is answered in cycle T + 6, and ``lkp_csr_rsp`` is zero in every other
cycle. A failed learn of a frame that arrives in cycle T pulses
``lkp_csr_learn_fail`` in cycle T + 5. Items of kind NOP, SWEEP and CMD leave
unchanged. A frame leaves with the fields below set, and everything else
unchanged.

================  ================================================================
Field             Value for a frame
================  ================================================================
fwd.stream_hit    The frame matched a stream entry
fwd.stream        Handle of that entry, zero on a miss
fwd.dst_mask      Destination ports, described below
fwd.untag_mask    Untagged mask of the classified VID
fwd.vid           Classified VID
fwd.rx_prio       Received priority
fwd.prio          Equal to rx_prio (gg_psfp may change it later)
eof.drop          DROP_VLAN_INGRESS or DROP_NO_DEST when it was DROP_NONE, else kept
================  ================================================================

A frame that arrives with ``eof.drop`` already set keeps its drop reason. Its
fwd fields carry no meaning, and it never learns or refreshes an entry.

Classification
~~~~~~~~~~~~~~

The ingress port's TBL_PORT_IN entry gives a PVID and a default priority. A
frame tagged with a nonzero VID keeps that VID, and any other frame (untagged,
or priority-tagged with VID 0) gets the PVID. A tagged frame, priority-tagged
included, takes its PCP as received priority, and an untagged frame takes the
default priority. The classified VID and received priority are used for every
lookup below.

Forwarding decision
~~~~~~~~~~~~~~~~~~~

The first matching rule decides the mask. In every case the ingress port is
then removed and bits at and above NUM_PORTS are cleared.

========================  ====================================================
Case                      Destination mask
========================  ====================================================
Direct frame              Port ``eof.direct_port`` only
Link-local DA             Host port only
Filtered at ingress       Empty, and the drop is DROP_VLAN_INGRESS
DA found in the FDB       The entry's ports AND the VLAN member mask
DA not found              The VLAN member mask
========================  ====================================================

A direct frame comes from the host port (NUM_PORTS − 1) with ``eof.direct``
set. A link-local DA is one of 01-80-C2-00-00-00 to 01-80-C2-00-00-0F. A frame
is filtered at ingress when its port has ingress filtering enabled and is not a
member of the classified VID. Unknown unicast, broadcast and multicast DAs
without a static entry are not found, so they flood to the VLAN.

A frame that was DROP_NONE and ends with an empty mask is marked DROP_NO_DEST.
So a direct frame to its own host port, or to a port number at or above
NUM_PORTS, is dropped that way. Direct and link-local frames are exempt from
ingress filtering. A learned entry points to one port and a static entry to a
mask. The DA lookup uses the table before the frame's own learn, so a frame
whose DA equals its SA sees its own entry only if it was there already.

Stream identification
~~~~~~~~~~~~~~~~~~~~~

The stream key is (DA, classified VID, received priority). The hashed table
has 256 sets of four ways. A way matches when it is valid and its key equals
the frame's key, and the lowest matching way wins. Only when no way matches,
the 32 ternary entries are searched. A ternary entry matches when it is valid
and the key agrees with its value on every bit set in its mask, and the lowest
matching index wins. An entry with a zero mask therefore matches every frame.

Learning
~~~~~~~~

A frame learns when all of the following hold: it arrived with DROP_NONE, its
port has learning enabled, the SA is unicast (bit 0 of the first octet clear),
the frame is not a direct frame, it was not dropped by ingress filtering, and
the stream entry it was identified by (if any) has no_learn clear. Frames that
end with DROP_NO_DEST still learn. The SA is looked up with the
classified VID in the set given by the FDB hash.

=============================================  ===========================================
SA lookup result                               Action
=============================================  ===========================================
Static entry found                             Nothing. Static entries never change.
Learned entry found, same port, hit bit set    Nothing
Learned entry found, hit clear or other port   Port set to the ingress port (station
                                               move) and hit bit set
Not found, the set has an invalid way          The lowest invalid way gets a learned
                                               entry with the hit bit set
Not found, all four ways valid                 ``lkp_csr_learn_fail`` pulses
=============================================  ===========================================

A frame that does not learn leaves the FDB exactly as it was. It makes no
entry, moves no station and does not set the hit bit of its SA's entry. Its
DA lookup and destination mask are the same as for a frame that learns.

A header item (``eof.header`` set, Cut-through forwarding) is looked up like
a frame and leaves with the same fields, but it never learns. It makes no
entry, moves no station, sets no hit bit and never pulses
``lkp_csr_learn_fail``. Aging is not affected, because it uses only the slots
of NOP and SWEEP items. The frame learns at its EOF record, which the lookup
takes like any other frame, also when the frame is cut through. The filter
stage then drops the record's own forwarding result in favour of the one kept
from the header item (Stream filters, gates and meters, Cut-through decision).

The no_learn flag is meant for the member streams of a compound stream (see
Frame replication and elimination). Their frames carry one SA on two or more
ingress ports, so learning from them would move the SA from port to port. The
flag belongs to the entry that identified the frame, so a hashed hit uses the
flag of the matching way and a ternary hit that of the matching ternary entry.
A frame that matches no stream entry learns as usual.

A learn is seen by the very next item. For example, frame A from port 2 with
SA 02-00-00-00-10-01 arrives in cycle T, and frame B from port 5 with that
address as DA arrives in cycle T + 2. B is sent to port 2 only (if port 2 is a
member of its VLAN), while a frame ahead of A would have been flooded. This
holds however long the frames were, because only the merge order counts.

Aging
~~~~~

Aging visits one FDB set at a time, sets 0 to 2,047 in turn, starting with set
0 after reset. ``age_period`` is the number of cycles between visits, so a full
round takes 2,048 × ``age_period`` cycles. Zero stops aging. While
``age_period`` is nonzero, a tick occurs in the first cycle with a nonzero
value and then every ``age_period`` cycles. (The count in progress finishes
before a new value takes over.) Each tick makes one visit pending, and up to 15
can wait. The visit is made by the next item of kind NOP or SWEEP. An item of
that kind arriving in cycle T carries the visit if a tick before cycle T + 2 is
still waiting. The visit takes its place in merge order like any other item.

A visit looks at each valid, learned way of the set. If its hit bit is set, the
bit is cleared. If it is clear, the entry is invalidated. Static entries are
never touched.

An entry is refreshed when it is learned, moved, or its SA is seen (table above).
It is removed at the second visit of its set after its last refresh. With
visits on time, that is between 2,048 × ``age_period`` and 2 × 2,048 ×
``age_period`` cycles after the refresh. A visit can be late by the cycles
until the next NOP or SWEEP item, which is at most one cycle while no commits
fill the gaps between frames. For example, ``age_period`` = 23,437,500 gives
a round of 150 s at 320 MHz, so an idle station is removed between 150 s and
300 s after it was last seen. An entry written by software with the hit bit clear is removed at
the first visit of its set.

Tables
~~~~~~

Every table is written and read by ITEM_CMD items, in merge order. A WRITE
replaces the whole entry. A READ answers with the entry as the items ahead of
it left it, learning and aging included. A WRITE to an index outside the table
is ignored, and a READ there is answered with zero data. Bits of a port mask at
and above NUM_PORTS are stored as zero. Data bits not listed are ignored on
WRITE and read as zero.

======================  ===============================  ==================================
Table                   Index                            Size
======================  ===============================  ==================================
TBL_STREAM_HASH (0)     set × 4 + way                    256 sets × 4 ways
TBL_STREAM_TCAM (1)     entry, lowest has priority       32
TBL_FDB (2)             set × 4 + way                    2,048 sets × 4 ways
TBL_VLAN (3)            VID                              4,096
TBL_PORT_IN (4)         port                             NUM_PORTS
======================  ===============================  ==================================

TBL_STREAM_HASH and TBL_STREAM_TCAM entries:

==========  ===========  ==================================================
Bits        Field        Meaning
==========  ===========  ==================================================
47:0        da           DA, first octet in bits 47:40
59:48       vid          VID
62:60       pcp          Priority
63          valid        Entry in use
74:64       handle       Stream handle
75          no_learn     Frames identified by this entry never learn
175:128     da_mask      Ternary only. DA bits that must match
187:176     vid_mask     Ternary only. VID bits that must match
190:188     pcp_mask     Ternary only. Priority bits that must match
==========  ===========  ==================================================

TBL_FDB entries:

==========  ===========  ====================================================
Bits        Field        Meaning
==========  ===========  ====================================================
47:0        mac          MAC address, first octet in bits 47:40
59:48       vid          VID
60          valid        Entry in use
61          static       Static entry, never learned over and never aged
62          hit          Seen since the last aging visit
79:64       mask         Static. Destination ports. On READ of a learned entry,
                         the one-hot mask of its port
83:80       port         Learned. Destination port. Reads zero for a static entry
==========  ===========  ====================================================

A learned entry can also be written by software (static clear). It then
behaves like one made by learning, and it ages. A READ of an entry made
by learning returns valid set, static clear, the current hit bit, the port, and
the mask with only that port set. Learning never makes two entries with one key,
but software can, and then the lowest way wins.

TBL_VLAN entries hold the member mask in bits 15:0 and the untagged mask in
bits 31:16.

TBL_PORT_IN entries:

==========  ===========  ========================================  ===========
Bits        Field        Meaning                                   Reset value
==========  ===========  ========================================  ===========
11:0        pvid         VID of untagged and priority-tagged       1
                         frames
14:12       def_prio     Received priority of untagged frames      0
15          filter_en    Ingress filtering                         0
16          learn_en     Learning                                  1
==========  ===========  ========================================  ===========

Hash functions
~~~~~~~~~~~~~~

Both hashes XOR equal pieces of the key together. For the FDB, the key is the
60-bit value {VID, MAC} with the MAC in bits 47:0, zero-extended to 66 bits
and cut into six 11-bit pieces, bits 10:0, 21:11 and so on. The set is the XOR
of the six pieces. For the stream table, the key is {PCP, VID, DA} with the DA
in bits 47:0, zero-extended to 64 bits and cut into eight bytes. The set is the
XOR of the eight bytes.

For example, MAC 02-00-00-00-10-01 with VID 1 gives the pieces 0x001, 0x002,
0x000, 0x100, 0x010 and 0x000, so its FDB set is 0x113 (275) and its ways have
indices 1,100 to 1,103. The stream key (DA 02-00-00-00-10-01, VID 1, priority
0) has the bytes 0x01, 0x10, 0x00, 0x00, 0x00, 0x02, 0x01 and 0x00, so its
stream set is 0x12 (18).

Initialization
~~~~~~~~~~~~~~

After reset the unit clears the stream, FDB and VLAN RAMs and the ternary
entries, which takes exactly 4,096 cycles. ``lkp_init_done`` is high from cycle
4,096 on, with cycles counted as under Reset and initialization. After that
every stream, ternary and FDB entry is invalid, every VLAN entry is zero and every port entry
holds the reset values above. Until software writes VLAN entries, every frame
other than a link-local or direct one is dropped with DROP_NO_DEST. Items must
be NOP or SWEEP until ``lkp_init_done`` is high, and the aging ticks of that
time wait like any others.

Implementation
~~~~~~~~~~~~~~

==========================  =================================  =============
RAM                         Words × bits                       Kind
==========================  =================================  =============
FDB sets, two copies        2 × 2,048 × 316                    1R1W
Stream ways                 4 × 256 × 76                       1R1W
VLAN entries                4,096 × 32                         1R1W
Ternary entries             32 × 139                           flops
Port entries                NUM_PORTS × 17                     flops
==========================  =================================  =============

An item classifies in stage 1, reads the RAMs in stage 2, compares all ways in
stage 4 and builds its mask in stage 5. Each frame reads two FDB sets in one
cycle (its DA set from one copy and its SA set from the other), which is why
the FDB is kept twice. Every FDB change is a read-modify-write of a whole set,
decided in stage 4 and written to both copies in stage 5. A set read in stage 2
has not yet seen the writes of the three items ahead of it, so those writes
are forwarded to it in stage 4. Commits to the other tables are written in
stage 1 or 2, early enough that a frame right behind them reads the new entry
and late enough that a frame ahead of them does not. Aging visits use the FDB
only in cycles of NOP and SWEEP items, so they never compete with a frame or a
commit.

The unit testbench runs directed and random items against its
own model of this section, including aging at short periods and builds with 4
and 16 ports.
