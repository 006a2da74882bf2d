Registers
---------

Software reaches the core through a 32-bit AXI4-Lite slave with 16-bit byte
addresses. Every register is one 32-bit word at a word-aligned offset, and
address bits 1:0 are ignored. Every write writes all 32 bits.

Bus timing
~~~~~~~~~~

The slave is registered. Every output (the five ready and valid signals, BRESP,
RDATA, RRESP and ``irq``) comes from flops, and no input reaches an output in
the same cycle.

The slave holds up to two write addresses and up to two write data words that
are not yet performed. AWREADY is high in a cycle when ``init_done`` is high and
fewer than two write addresses are waiting, and WREADY likewise for the data.
Neither looks at AWVALID or WVALID. The k-th address handshake pairs with the
k-th data handshake, so AW and W can come in either order, together, or with
any gap between them. A write that is paired but not yet performed still holds
its address and data entries. For example, while BREADY stays low after a
write, two more complete writes fill both buffers, and AWREADY and WREADY are
low until the first of them is performed. A write performed in its handshake
cycle takes no entry.

Writes are performed in order, one per cycle at most. We call the cycle in
which a write is performed its write cycle H. It is the first cycle in which
all of these hold:

#. both handshakes of the write have happened, in cycle H or earlier,
#. every earlier write was performed before cycle H,
#. BVALID is low, or BREADY is high,
#. the write is not held by a busy table command (see Table commands).

The write takes effect at the end of cycle H, so a register reads its new value,
and drives it to the units, from cycle H + 1. BVALID is asserted in cycle H + 1
with that write's response.

When AW and W of a write are handshaken together and nothing holds the write,
H is the handshake cycle. For example, with AWVALID and WVALID raised together
in cycle 10 and BREADY high, both handshakes happen in cycle 10, the write is
performed in cycle 10 and BVALID is high in cycle 11. With AW in cycle 10 and W
in cycle 13, H is 13 and BVALID comes in cycle 14.

With BREADY held high the slave performs one write every cycle, as long as the
address and data of each write arrive in the same cycle or one channel runs at
most one write ahead of the other. A channel that runs further ahead sees its
ready fall until the other catches up. A held write also holds every write
behind it, and the two-entry buffers then fill and drop the readies.

ARREADY is high when ``init_done`` is high and no read is in progress. A read
is in progress from its AR handshake in cycle T up to and including its R
handshake. The read is performed in cycle R, the first cycle after T in which
every write whose two handshakes both came in cycle T or earlier was performed
in an earlier cycle. RVALID is asserted in cycle R + 2 and held until RREADY. The next AR
handshake can happen in the cycle after the R handshake. When no such write
waits, R = T + 1 and RVALID is high in cycle T + 3.

A read therefore returns the state left by exactly those writes whose two
handshakes both came in the same cycle as its AR handshake or earlier. A write
whose data or address handshake comes later is not seen, even if it is
performed while the read waits. Side effects of a read (the NOW1 and PTP_NOW1
latches, timestamp pops) happen in cycle R.

An address that is not listed below gets SLVERR. A read of it returns zero and a
write to it changes nothing. A write to a read-only register is ignored and gets
OKAY. WSTRB, AWPROT and ARPROT are ignored.

Until the top-level ``init_done`` is asserted, AWREADY, WREADY and ARREADY stay
low and ``irq`` stays low. An access offered earlier, even in the first cycle
after reset, waits and completes once initialization is done. For example, a
write whose AW and W are offered in cycle 0 is handshaken and performed in
cycle N (reset section) and gets BVALID in cycle N + 1.

Register map
~~~~~~~~~~~~

==========  ==============  ======  ============  ==========================================
Offset      Name            Access  Reset         Contents
==========  ==============  ======  ============  ==========================================
0x0000      ID              RO      0x4747_0103   Core identifier and version 1.3
0x0004      BUILD           RO      build         NUM_PORTS, NUM_INST and preemption
0x0008      BUILD_CELLS     RO      build         NUM_CELLS
0x000C      STATUS          RO      0x0000_0001   Initialization and busy flags
0x0010      IRQ_STATUS      W1C     0x0000_0000   Sticky interrupt causes
0x0014      IRQ_ENABLE      RW      0x0000_0000   Interrupt enables, one per cause
0x0020      MAX_FRAME_LEN   RW      0x0000_05EE   Maximum frame length in bytes (1,518)
0x0024      AGE_PERIOD      RW      0x0000_0000   FDB aging period, used by the lookup
0x0028      TIME_INCR       RW      0x0320_0000   Local time increment per cycle
0x002C      PTP_INCR        RW      0x0320_0000   gPTP time increment per cycle
0x0030      PTP_STEP0       RW      0x0000_0000   gPTP step, bits 31:0
0x0034      PTP_STEP1       RW      0x0000_0000   gPTP step, bits 63:32
0x0038      PTP_STEP2       RW      0x0000_0000   gPTP step, bits 79:64, a write applies it
0x0040      NOW0            RO      \-            Local time bits 31:0, a read latches NOW1
0x0044      NOW1            RO      0x0000_0000   Latched local time bits 39:32 and epoch
0x0048      PTP_NOW0        RO      \-            gPTP time bits 31:0, a read latches the rest
0x004C      PTP_NOW1        RO      0x0000_0000   Latched gPTP time bits 63:32
0x0050      PTP_NOW2        RO      0x0000_0000   Latched gPTP time bits 79:64
0x0060      STAGE0..7       RW      0x0000_0000   Staged entry, STAGEk holds bits 32k+31:32k
0x0080      CMD             RW      0x0000_0000   Table command, a write starts it
0x0090      CNT_CTRL        RW      0x0000_0000   Counter snapshot
0x0094      CNT_SEL         RW      0x0000_0000   Counter entry shown in the window
0x00A0      CUT_CTRL        RW      0x0000_0000   Cut-through enable per network port
0x00B0      CUT_MASK0..3    RO      build         Cut-through priority masks, four ports a word
0x0100      CNT_DATA0..15   RO      \-            Counter window, 16 words up to 0x013C
0x0140      TS_IN_INFO      RO      \-            Ingress timestamp head, a read pops it
0x0144      TS_IN_TIME0     RO      0x0000_0000   Popped ingress timestamp bits 31:0
0x0148      TS_IN_TIME1     RO      0x0000_0000   Popped ingress timestamp bits 63:32
0x014C      TS_IN_TIME2     RO      0x0000_0000   Popped ingress timestamp bits 79:64
0x0150      TS_OUT_INFO     RO      \-            Egress timestamp head, a read pops it
0x0154      TS_OUT_TIME0    RO      0x0000_0000   Popped egress timestamp bits 31:0
0x0158      TS_OUT_TIME1    RO      0x0000_0000   Popped egress timestamp bits 63:32
0x015C      TS_OUT_TIME2    RO      0x0000_0000   Popped egress timestamp bits 79:64
==========  ==============  ======  ============  ==========================================

Fields that are not listed in the tables below read as zero.

Identification and status
~~~~~~~~~~~~~~~~~~~~~~~~~

==============  ======  ===============================================================
Register        Bits    Field
==============  ======  ===============================================================
ID              31:16   0x4747
ID              15:0    Version, 0x0103 (1.3, the release with cut-through forwarding)
BUILD           7:0     NUM_PORTS
BUILD           10:8    NUM_PMAC, the number of preemption ports (0 to 4)
BUILD           14      EN_CUT
BUILD           15      EN_PREEMPT
BUILD           31:16   NUM_INST
BUILD_CELLS     31:0    NUM_CELLS
STATUS          0       init_done, always 1 when software can read it
STATUS          1       cmd_busy, a table command is in flight
STATUS          2       snap_busy, a counter snapshot is being taken
STATUS          3       cmd_error, the last command was refused (see Table commands)
==============  ======  ===============================================================

Global configuration
~~~~~~~~~~~~~~~~~~~~

These registers drive ``csr_cfg`` from cycle H + 1 of their write.

==============  ======  ===============================================================
Register        Bits    Field
==============  ======  ===============================================================
MAX_FRAME_LEN   13:0    Longest accepted frame in bytes, without FCS. A longer frame is
                        dropped as oversize. The reset value is the tagged 802.1Q
                        maximum of 1,522 bytes less the FCS.
AGE_PERIOD      31:0    Aging period of the FDB. Its unit and effect are given in the
                        lookup section.
TIME_INCR       31:0    Local time added per cycle, unsigned, 8 integer and 24 fraction
                        bits of ns. The reset value is 3.125 ns.
PTP_INCR        31:0    gPTP time added per cycle, same format and reset value.
PTP_STEP0..2    79:0    Signed gPTP step, 64 integer and 16 fraction bits of ns, in two's
                        complement. PTP_STEP2 holds bits 79:64 in its bits 15:0.
==============  ======  ===============================================================

A write to PTP_STEP2 applies the step held in PTP_STEP0, PTP_STEP1 and the new
PTP_STEP2 once. Software writes PTP_STEP0 and PTP_STEP1 first. The timing is
given in the time base section.

Time
~~~~

A read of NOW0 returns bits 31:0 of ``tb_now`` in the cycle in which the read
is performed (R) and latches bits 39:32 and ``tb_epoch`` of the same cycle
into NOW1. A read of PTP_NOW0 likewise returns bits 31:0 of ``tb_ptp_now`` and
latches bits 79:32 into PTP_NOW1 and PTP_NOW2. Software reads the low word
first, so the words it gets belong to one cycle.

==============  ======  ===============================================================
Register        Bits    Field
==============  ======  ===============================================================
NOW0            31:0    Local time bits 31:0 (16 fraction bits, 16 integer bits of ns)
NOW1            7:0     Local time bits 39:32
NOW1            15:8    Epoch, the count of local time wraps
PTP_NOW0        31:0    gPTP time bits 31:0 (16 fraction bits, 16 integer bits of ns)
PTP_NOW1        31:0    gPTP time bits 63:32
PTP_NOW2        15:0    gPTP time bits 79:64
==============  ======  ===============================================================

Interrupt
~~~~~~~~~

IRQ_STATUS holds one sticky bit per cause. A bit is set in every cycle in which
its cause is present, and writing 1 to it clears it. When a set and a clear
meet in one cycle, the set wins. The two FIFO bits therefore come back at once
while their FIFO still holds an entry, so software empties the FIFO before it
clears them. IRQ_ENABLE has the same layout. ``irq`` is a level. It is asserted
in cycle t + 1 when some bit is set in both IRQ_STATUS and IRQ_ENABLE in cycle
t, and it stays low until ``init_done``.

====  ==============  ==============================================================
Bit   Name            Set when
====  ==============  ==============================================================
0     CMD_DONE        a table command completes
1     SNAP_DONE       a counter snapshot completes
2     TS_IN_AVAIL     the ingress timestamp FIFO is not empty
3     TS_OUT_AVAIL    the egress timestamp FIFO is not empty
4     TS_IN_OVF       an ingress timestamp was dropped because the FIFO was full
5     TS_OUT_OVF      an egress timestamp was dropped because the FIFO was full
6     LEARN_FAIL      the lookup reports a failed learn (``lkp_csr_learn_fail``)
7     FRER_LATENT     a latent error test finds an error (``frer_csr_latent``)
====  ==============  ==============================================================

Table commands
~~~~~~~~~~~~~~

Every table entry is 256 bits. Software writes the entry into STAGE0 to STAGE7
and then writes CMD. The write of CMD hands the whole entry to the table's owner
in one command, so a table never holds half an entry. A READ command brings an
entry back into the staging registers. One command is in flight at a time.

=====  ======  ===============================================================
Bits   Field   Meaning
=====  ======  ===============================================================
15:0   index   Entry index within the table
20:16  table   Table id (gg_table_e, below)
24     op      0 WRITE, 1 READ
30     error   Read only. The last command was refused (below).
31     busy    Read only. A command is in flight.
=====  ======  ===============================================================

The size of every table depends only on NUM_PORTS and NUM_INST. It does not
change when a build leaves out the stream gates, the shaper or the time-aware
gate. The sizes in the default build are given in brackets.

====  ====================  =======  ===================================  ===============
Id    Table                 Kind     Entries                              Owner
====  ====================  =======  ===================================  ===============
0     TBL_STREAM_HASH       ordered  1,024                                lookup
1     TBL_STREAM_TCAM       ordered  32                                   lookup
2     TBL_FDB               ordered  8,192                                lookup
3     TBL_VLAN              ordered  4,096                                lookup
4     TBL_PORT_IN           ordered  NUM_PORTS (13)                       lookup
5     TBL_FILTER            ordered  NUM_INST (512)                       policing
6     TBL_SGATE             ordered  32                                   policing
7     TBL_SGATE_GCL         ordered  512 (32 gates × 16)                  policing
8     TBL_METER             ordered  NUM_INST (512)                       policing
9     TBL_ATS_INST          ordered  NUM_INST (512)                       shaper
10    TBL_ATS_GROUP         ordered  NUM_INST / 2 (256)                   shaper
11    TBL_ATS_PORT_GROUP    ordered  NUM_PORTS × 8 (104)                  shaper
12    TBL_FRER_STREAM       ordered  NUM_INST (512)                       replication
13    TBL_FRER_GEN          ordered  NUM_INST / 2 (256)                   replication
14    TBL_FRER_RECOV        ordered  NUM_INST / 2 (256)                   replication
16    TBL_PORT_OUT          direct   NUM_PORTS (13)                       gg_qm
17    TBL_SQ_MAP            direct   NUM_PORTS × 8 (104)                  gg_qm
18    TBL_CBS               direct   NUM_PORTS × 8 (104)                  gg_txsel
19    TBL_TAS               direct   NUM_PORTS (13)                       gg_txsel
20    TBL_TAS_GCL           direct   NUM_PORTS × 64 (832)                 gg_txsel
21    TBL_BM_ADMIT          direct   NUM_PORTS (13)                       gg_bm
22    TBL_QM_ADMIT          direct   NUM_PORTS (13)                       gg_qm
23    TBL_TAS_MAXSDU        direct   NUM_PORTS × 8 (104)                  transmit
24    TBL_PREEMPT           direct   NUM_PORTS (13)                       gg_txsel, pMAC
                                                                          gg_rx
====  ====================  =======  ===================================  ===============

Ids 15 and 25 to 31 are unknown. TBL_PREEMPT is read back by gg_txsel of the
port, and the pMAC gg_rx of a preemption port takes the reception time limit
(bits 37:16) from every WRITE to its port (receive section).

Let the CMD write cycle be H. The command is checked in cycle H against the
CMD value and the staging registers as they stand in that cycle. It is refused
when any of these holds:

* the table id is unknown,
* the index is equal to or above the table's size,
* it is a WRITE and the staged entry names a stream handle, ATS instance,
  meter, scheduler group, recovery or generation function or port that the
  build does not have, or a history length outside 2 to 32 (next table).

A refused command is not issued. It completes in cycle H + 1 with error set,
no table changes, and the staging registers keep their values. An accepted
command clears error when it completes. A READ is never refused for its
staged bits.

====================  =============  ==========  ==============================================
Table                 Field          Bits        Refused when
====================  =============  ==========  ==============================================
TBL_STREAM_HASH,      handle         74:64       valid (bit 63) is set and handle >= NUM_INST
TBL_STREAM_TCAM
TBL_FDB               port           83:80       valid (bit 60) is set, static (bit 61) is
                                                 clear and port >= NUM_PORTS
TBL_FILTER            meter_id       33:23       meter_en (bit 22) is set and
                                                 meter_id >= NUM_INST
TBL_FILTER            ats_inst       45:35       ats_en (bit 34) is set and ats_inst >= NUM_INST
TBL_ATS_INST          group          73:64       group >= NUM_INST / 2
TBL_ATS_PORT_GROUP    group          9:0         enable (bit 16) is set and
                                                 group >= NUM_INST / 2
TBL_FRER_STREAM       recov_func     9:0         recov_en (bit 15) is set and
                                                 recov_func >= NUM_INST / 2
TBL_FRER_STREAM       gen_func       25:16       gen_en (bit 31) is set and
                                                 gen_func >= NUM_INST / 2
TBL_FRER_RECOV        history_len    13:8        history_len < 2 or history_len > 32
====================  =============  ==========  ==============================================

Port masks (FDB, VLAN) are not checked, because their bits at and above
NUM_PORTS are stored as zero. The 5-bit gate id of a filter and the 4-bit
shaped queue of TBL_SQ_MAP cannot name a gate or queue that is missing. For
example, in the default build a WRITE to TBL_ATS_INST with index 600 is
refused, and so is a WRITE to index 5 whose staged group is 300. A WRITE to
TBL_FRER_RECOV with history_len 1 is refused, while a READ with the same
staged bits is not. In the largest build (NUM_INST = 2,048) every 10-bit
function index exists, so the function checks never refuse.

A build without stream gates, shaper, time-aware gate or FRER keeps the tables
of the missing feature with their full size. A command to them passes the same
checks and is issued as usual. The owner ignores a WRITE and answers a READ
with zero data.

An accepted command is issued in cycle H + 1:

* For an ordered table, ``csr_psfp_cmd_valid`` is asserted in cycle H + 1 and
  held until a cycle A in which ``psfp_csr_cmd_ready`` is high. The command
  enters the merge order in cycle A, after the frames whose last beat was
  accepted in cycle A or earlier (merge section).
* For a direct table, ``csr_dcmd_valid`` is high in cycle H + 1 only, and every
  unit sees the command in that cycle.

``csr_psfp_cmd`` and ``csr_dcmd`` carry op, table, index and the 256 staged
bits (the staged bits are don't-care for a READ).

The merge is ready whenever its commit queue holds fewer than four commits. A
commit leaves that queue when the merge issues it, so software that waits for
each command to complete can still find the queue full when frames hold older
commits back. Then A is the cycle after the merge issues the oldest of them.
Otherwise A = H + 1. For example, software that writes CMD with AW and W
together in cycle 500, into an idle merge, has its commit enter the merge
order in cycle 501, behind any frame whose last beat came in cycle 501.

A command completes as follows, and busy is low and CMD_DONE is set from the
cycle after completion.

==================  ================================================================
Command             Completes in
==================  ================================================================
ordered WRITE       cycle A
direct WRITE        cycle H + 1
READ                the cycle in which ``unit_csr_rsp.valid`` is high. The entry is
                    written into STAGE0 to STAGE7 at the end of that cycle.
refused             cycle H + 1, with error set
==================  ================================================================

There is no timeout. Every table has exactly one owner, which answers every
READ that reaches it once, so the answer that completes a READ is always its
own. A direct READ is answered in the cycle that its owner's section gives:
H + 2 for the tables of gg_qm and gg_txsel, and H + 3 for TBL_BM_ADMIT. An
ordered READ is answered a fixed time after the merge issues it on
``psfp_lkp_item`` in cycle I: in cycle I + 6 for the lookup tables, I + 9 for
TBL_FILTER, TBL_SGATE and TBL_SGATE_GCL, I + 11 for the FRER tables, I + 12 for
TBL_METER (which sits behind gg_frer) and I + 19 for the shaper tables. The
merge issues it in cycle A + 2 at the earliest. It is later only while the
merge issues the frames ahead of it (at most 6 × NUM_PORTS, two cycles each)
and one sweep op, and while those frames wait for their records or for credits
from gg_qm (merge section). Under heavy traffic a READ can therefore take long, but it always
completes with its own answer.

While busy is set, a write to STAGE0 to STAGE7 or to CMD is held. It is
performed in the cycle after the command completes at the earliest, and the
writes behind it wait with it (see Bus timing). A ``unit_csr_rsp`` that arrives
while no READ is waiting is ignored.

For example, to set the egress entry of port 3 (TBL_PORT_OUT, id 16) software
writes the entry to STAGE0 to STAGE7, then writes 0x0010_0003 to CMD. It then
polls STATUS until cmd_busy is clear, or waits for CMD_DONE. To read the entry
back it writes 0x0110_0003 to CMD, waits the same way, and reads STAGE0 to
STAGE7.

Cut-through
~~~~~~~~~~~

CUT_CTRL holds the cut-through enable of every network port, bit p for port p.
Bits of the host port (NUM_PORTS - 1) and of ports at or above NUM_PORTS read
zero and ignore writes, so after writing 0xFFFF_FFFF to CUT_CTRL the default
build reads 0x0000_0FFF. The enables drive ``csr_cut_cfg.enable`` from cycle
H + 1 of the write, like the global configuration.

CUT_MASKk shows the cut-through priority masks of ports 4k to 4k + 3, port
4k + j in bits 8j + 7 to 8j. Bit p of a port's mask is set when priority p may
be cut through to that port, following the rule of the cut-through forwarding
section (Decision). We keep the fields that the rule reads, the rate_mbps and
prio_to_class of TBL_PORT_OUT, the enable of TBL_CBS and the max_sdu of
TBL_TAS_MAXSDU, from every accepted direct WRITE, together with MAX_FRAME_LEN.
In a build without the credit-based shaper no class counts as shaped, and in a
build without the time-aware gate no class has a maximum SDU. The host port
gets a mask by the same rule, although its enable is always clear. The masks
of missing ports read zero. After reset every port maps priority p to class p
and has no shaper and no maximum SDU, so each present port reads 0x9F
(priorities 5 and 6 go to the ATS classes), and the default build reads
0x9F9F_9F9F in CUT_MASK0 to CUT_MASK2 and 0x0000_009F in CUT_MASK3.

The same fields give the rate bits of ``csr_cut_cfg``. For present ports e and
i, ``rate_ok[e][i]`` is set when rate_mbps of e is at most that of i, and
``rate_quarter[e][i]`` when four times rate_mbps of e is at most that of i.
Both are clear for missing ports. For example, with port 0 at 10,000 Mb/s and
port 2 at 1,000 Mb/s, ``rate_ok[2][0]`` and ``rate_quarter[2][0]`` are set and
``rate_ok[0][2]`` is clear.

A change takes effect in the masks, in CUT_MASK and in the rate bits from cycle
H + 4, where H is the write cycle of the CMD write that issues the table WRITE
or of the MAX_FRAME_LEN write. Until then they show the state before it, and
all of them change in the same cycle, so ``csr_cut_cfg`` always shows the
masks of one configuration. Note that a read of CUT_MASK performed before
H + 4 returns the old masks, which is the one exception to the read rule of Bus
timing. Software that waits for the command to complete, or reads another
register first, always sees the new masks. Refused commands and READ commands
change nothing.

In a build with EN_CUT = 0, CUT_CTRL and CUT_MASK0 to CUT_MASK3 read zero and
ignore writes, and ``csr_cut_cfg`` is zero.

====================  ======  ===============================================================
Register              Bits    Field
====================  ======  ===============================================================
CUT_CTRL              15:0    Enable of port p in bit p, network ports only
CUT_MASKk             31:0    Mask of port 4k + j in bits 8j + 7:8j, priority p in bit 8j + p
====================  ======  ===============================================================

Counters
~~~~~~~~

Counters are 64 bits and wrap at 2^64. They are kept in five sets. Every port
counter entry, every preemption counter entry and every cut-through entry
holds a frame count and an octet count, every stream entry holds eight frame
counts, and every FRER entry holds the eight counts of one recovery function. An ingress or egress event
adds one frame and its length to its entry.
The length is L (no FCS) for the receive kinds, REFUSED and TX_GATE_DROP
(``tx_csr_drop_len``), and the length that the transmit port reports for TX.

Every event is counted, at any rate the units can produce it: one ingress event
every two cycles, a transmitted and a gate-dropped copy on every transmit
source in every cycle, a refused copy on every port in every cycle, a hold
request on every preemption port every two cycles, one recovery event in
every cycle, and a cut-through event on every transmit source and a reception
bound event on every port in every cycle. A port has two transmit sources when it is a preemption port, its
eMAC unit (source p) and its pMAC unit (source NUM_PORTS + i for the i-th
preemption port in ascending order), so its TX sum can grow by two copies in a
cycle. Transmitted, refused, gate-dropped copies and hold requests are first
summed per port in flops and reach the counter RAM a few cycles later, which
software never sees because the snapshot includes those sums.

Each set has its own read-modify-write pipeline that takes one update per
cycle. An ingress event takes the port pipeline, the stream pipeline and, for
a pMAC event, the preemption pipeline in the cycle it leaves its queue. The
per-port sums are drained, one sum per update, in the cycles that no event
uses. Events come at most every other cycle, so at least half of the cycles of
each pipeline drain sums. A sum is therefore drained at least once every
4 × 3 × NUM_PORTS cycles in the port set (192 at 16 ports, with a snapshot
sweep taking every other free cycle) and every 4 × 2 × NUM_PMAC cycles in
the preemption set, so its 16-bit frame sum holds at most 384 copies and
never overflows. The pMAC sources therefore add nothing to the event queue,
which holds ingress events only, and the sums absorb any transmit rate.

The cut-through set has no events of its own in its pipeline. Its five sums
per port are drained in a fixed turn, one a cycle, so each is drained exactly
once every 5 × NUM_PORTS cycles (80 at 16 ports) and holds at most two events
per cycle of that turn. The turn also copies the set for a snapshot, in the
5 × NUM_PORTS cycles after it starts.

Port counters, one entry per port and kind. The entry index is port × 16 +
kind.

=====  ==============  ====================================================================
Kind   Name            Counts
=====  ==============  ====================================================================
0      RX_GOOD         frames received and queued, ``qm_csr_in_evt`` with drop DROP_NONE
1..11  RX_DROP         frames dropped in the ingress pipeline, kind = drop reason (gg_drop_e)
12     TX              frames transmitted on the eMAC or pMAC interface (``tx_csr_evt_valid``)
13     REFUSED         egress copies refused at replication (``qm_csr_drop_valid``)
14     TX_GATE_DROP    copies dropped at transmission by the time-aware gate, on either
                       interface (``tx_csr_drop_valid``)
15     RX_FRER_DROP    frames dropped by recovery, ``qm_csr_in_evt`` with drop DROP_FRER_DUP,
                       DROP_FRER_ROGUE or DROP_FRER_NOSEQ
=====  ==============  ====================================================================

The receive kinds are counted on the ingress port of the event, TX, REFUSED
and TX_GATE_DROP on the egress port. The drop reasons of kinds 1 to 11 are
DROP_RX_ERROR (1), DROP_RX_OVERSIZE, DROP_RX_RUNT, DROP_RX_NOBUF,
DROP_VLAN_INGRESS, DROP_NO_DEST, DROP_SDU, DROP_BLOCKED, DROP_GATE, DROP_RED
and DROP_RESIDENCE (11). The three recovery drop reasons (12 to 14) share kind
15, because kinds 12 to 14 count egress copies. The port kinds count both
interfaces of a preemption port together. The one exception is the reception
time limit (DROP_RX_PMAC_LIMIT, 15), which has no port kind and counts in
PMAC_LIMIT only.

Stream counters, one entry per stream handle (0 to NUM_INST - 1). They count
``qm_csr_in_evt`` events with stream_hit set.

=======  ===============  ===============================================================
Counter  Name             Counts
=======  ===============  ===============================================================
0        MATCHED          every event of the stream
1        PASSED           events with drop DROP_NONE
2        DROP_SDU         events with drop DROP_SDU
3        DROP_BLOCKED     events with drop DROP_BLOCKED
4        DROP_GATE        events with drop DROP_GATE
5        DROP_RED         events with drop DROP_RED
6        DROP_RESIDENCE   events with drop DROP_RESIDENCE
7        YELLOW           events with color COLOR_YELLOW, whatever their drop
=======  ===============  ===============================================================

An event that recovery dropped counts in MATCHED only (and in YELLOW if it
was yellow).

Preemption counters, one entry per port and kind. The entry index is port × 4
+ kind. Only the entries of preemption ports count, and the others read zero.

=====  ==============  ====================================================================
Kind   Name            Counts
=====  ==============  ====================================================================
0      PMAC_RX         frames received on the pMAC interface and queued, ``qm_csr_in_evt``
                       with pmac set and drop DROP_NONE
1      PMAC_TX         frames transmitted on the pMAC interface (``tx_csr_evt_valid`` of
                       the port's pMAC source)
2      PMAC_LIMIT      frames dropped by the reception time limit, ``qm_csr_in_evt`` with
                       drop DROP_RX_PMAC_LIMIT
3      HOLD            rises of the port's hold request (``txsel_csr_hold_evt``), in the
                       frame count. The octet count stays zero.
=====  ==============  ====================================================================

PMAC_RX and PMAC_TX are also in the port's RX_GOOD and TX counts. A pMAC
frame dropped for any other reason counts in its port drop kind only. For
example, a frame received on the pMAC interface of port 8 and queued adds to
entry 8 × 16 + 0 (RX_GOOD) and to preemption entry 8 × 4 + 0 (PMAC_RX).

FRER counters, one entry per recovery function (0 to NUM_INST / 2 - 1). The
eight counters and what each counts are listed in the counters table of the
frame replication and elimination section. They count the ``frer_csr_evt``
events, at most one per cycle. An event names its function, adds one to each
counter whose flag it carries and adds its lost count to LOST.

Cut-through counters, one entry per port and kind. The entry index is port × 8
+ kind, with the kinds CUT_TX (0), CUT_ERROR (1), UNDERRUN (2), CUT_FLUSH (3)
and RX_BOUND (4) of the counters table of the cut-through forwarding section.
Kinds 5 to 7 read zero. The transmit kinds come from ``tx_csr_cut_evt_valid``
and ``tx_csr_cut_evt`` of each transmit source and count on the source's port,
so a pMAC source counts on its preemption port. RX_BOUND counts
``rx_csr_bound_evt`` of the port.

==================  ===========================================================
Event               Counts
==================  ===========================================================
CUT_EVT_SENT        one frame and ``tx_csr_evt_len`` of the same source and
                    cycle in CUT_TX
CUT_EVT_ERROR       one frame in CUT_ERROR
CUT_EVT_UNDERRUN    one frame in CUT_ERROR and one in UNDERRUN
CUT_EVT_FLUSH       one frame in CUT_FLUSH
bound event         one frame in RX_BOUND
==================  ===========================================================

Only CUT_TX has octets. For example, a copy on the pMAC interface of port 8
that runs out of beats adds one to entries 8 × 8 + 1 and 8 × 8 + 2. In a build
with EN_CUT = 0 the set reads zero.

Software reads counters only from a snapshot. A write of 1 to CNT_CTRL bit 0
starts a snapshot. If the write cycle is H, the snapshot holds exactly the
counter events seen at the unit's inputs in cycles H and earlier, for every
counter. That includes refused and transmitted copies that were still
accumulating in flops. CNT_CTRL bit 0 (and STATUS snap_busy) reads 1 until the
copy is complete, then SNAP_DONE is set. Counting goes on without loss while
the copy is taken. A snapshot takes at most max(2 × NUM_INST, 64 × NUM_PORTS)
+ 8 cycles (1,032 in the default build). The preemption set needs only
16 × NUM_PORTS of them, and the cut-through set 5 × NUM_PORTS + 3. A start
written while a snapshot is
running is ignored. The snapshot bank is zero after reset.

The FRER set is copied in the cycles that bring no recovery event, and it
needs NUM_INST / 2 of them. gg_frer reports at most one event per frame or
sweep op, and the merge issues a frame at most every other cycle and a sweep
op at most every fourth cycle, so at least one cycle in four is free and the
bound above holds. A longer run of events in consecutive cycles delays the
snapshot by up to its length.

CNT_SEL picks the entry shown in the window at CNT_DATA0 to CNT_DATA15.

=====  ========  ===============================================================
Bits   Field     Meaning
=====  ========  ===============================================================
15:0   index     Entry index (port × 16 + kind, stream handle, recovery function,
                 port × 4 + kind or port × 8 + kind)
29     set_high  Adds 4 to the set number
31:30  set       0 port counters, 1 FRER counters, 2 stream counters,
                 3 preemption counters, and with set_high 0 cut-through counters
=====  ========  ===============================================================

The set number is 4 × set_high + set. Sets 0 to 3 keep the codes they had
before set 4 was added, because software that writes zero to bit 29 selects
them as before. Sets 5 to 7 do not exist, and their window reads zero with
OKAY.

A port, preemption or cut-through entry shows its frame count in CNT_DATA0 (low) and
CNT_DATA1 (high) and its octet count in CNT_DATA2 and CNT_DATA3. Words 4 to 15
read zero. A stream
or FRER entry shows counter c in CNT_DATA(2c) (low) and CNT_DATA(2c + 1)
(high). An index beyond the set reads zero with OKAY. CNT_SEL reads back bits
31:29 and 15:0 as written. The window reads the snapshot bank
at each access, so the two halves of a count always agree. Reads during a
snapshot return a mix of old and new values.

For example, the octets received without error on port 2 are read by writing
0x0000_0020 to CNT_SEL and reading CNT_DATA2 and CNT_DATA3. The duplicates
that recovery function 5 discarded are read by writing 0x4000_0005 to CNT_SEL
and reading CNT_DATA2 and CNT_DATA3. The hold requests of port 9 are read by
writing 0xC000_0027 to CNT_SEL and reading CNT_DATA0 and CNT_DATA1. The
underruns of port 9 (entry 9 × 8 + 2) are read by writing 0x2000_004A to
CNT_SEL and reading CNT_DATA0 and CNT_DATA1.

Timestamp FIFOs
~~~~~~~~~~~~~~~

The ingress and egress timestamp FIFOs are read through the same layout at
0x0140 and 0x0150. A read of TS_IN_INFO pops the head of the ingress FIFO,
returns its port and header fields with valid set, and latches its timestamp
into TS_IN_TIME0 to TS_IN_TIME2. If the FIFO is empty, the read returns zero
(valid clear) and the TIME registers keep their values.

======  ======  ===============================================================
Word    Bits    Field
======  ======  ===============================================================
INFO    15:0    PTP sequenceId
INFO    19:16   PTP messageType
INFO    27:24   port
INFO    31      valid, an entry was popped
TIME0   31:0    gPTP timestamp bits 31:0
TIME1   31:0    gPTP timestamp bits 63:32
TIME2   15:0    gPTP timestamp bits 79:64
======  ======  ===============================================================
