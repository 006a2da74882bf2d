Registers
---------

Software reaches the core through a 32-bit AXI4-Lite slave with 16-bit byte
addresses. Every register is one 32-bit word at a word-aligned offset, and
address bits 1:0 are ignored. The slave takes one read and one write at a
time. WSTRB is ignored, so every write writes all 32 bits. AWPROT and ARPROT
are ignored.

Bus timing
~~~~~~~~~~

AWREADY and WREADY are asserted together, and only in a cycle in which
AWVALID and WVALID are both high and no write response is waiting. We call the
cycle of that handshake the write cycle H. The write takes effect at the end of
cycle H, so a register reads its new value, and drives it to the units, from
cycle H + 1. BVALID is asserted in cycle H + 1.

ARREADY is high whenever no read is in progress. If the AR handshake happens in
cycle T, the read is performed in cycle T + 1 and RVALID is asserted in cycle
T + 3. The next AR handshake can happen in the cycle after the R handshake.

A read and a write that arrive together are both accepted, and the write is
performed first. In general a read returns the state left by every write whose
handshake came in the same cycle as its own AR handshake or earlier.

An address that is not listed below gets SLVERR. A read of it returns zero and a
write to it changes nothing. A write to a read-only register is ignored and gets
OKAY.

Until the top-level ``init_done`` is asserted, AWREADY, WREADY and ARREADY stay
low and ``irq`` stays low. An access offered earlier, even in the first cycle
after reset, waits and completes once initialization is done.

Register map
~~~~~~~~~~~~

==========  ==============  ======  ============  ==========================================
Offset      Name            Access  Reset         Contents
==========  ==============  ======  ============  ==========================================
0x0000      ID              RO      0x4747_0100   Core identifier and version 1.0
0x0004      BUILD           RO      build         NUM_PORTS and NUM_INST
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
ID              15:0    Version, 0x0100
BUILD           7:0     NUM_PORTS
BUILD           31:16   NUM_INST
BUILD_CELLS     31:0    NUM_CELLS
STATUS          0       init_done, always 1 when software can read it
STATUS          1       cmd_busy, a table command is in flight
STATUS          2       snap_busy, a counter snapshot is being taken
STATUS          3       cmd_error, the last command failed (see Table commands)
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
is performed (T + 1) and latches bits 39:32 and ``tb_epoch`` of the same cycle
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
====  ==============  ==============================================================

Table commands
~~~~~~~~~~~~~~

Every table entry is 256 bits. Software writes the entry into STAGE0 to STAGE7
and then writes CMD. The write of CMD hands the whole entry to the table's owner
in one command, so a table never holds half an entry. A READ command brings an
entry back into the staging registers.

=====  ======  ===============================================================
Bits   Field   Meaning
=====  ======  ===============================================================
15:0   index   Entry index within the table
20:16  table   Table id (gg_table_e, below)
24     op      0 WRITE, 1 READ
30     error   Read only. The last command had an unknown table id or got no
               answer.
31     busy    Read only. A command is in flight.
=====  ======  ===============================================================

====  ====================  =======
Id    Table                 Kind
====  ====================  =======
0     TBL_STREAM_HASH       ordered
1     TBL_STREAM_TCAM       ordered
2     TBL_FDB               ordered
3     TBL_VLAN              ordered
4     TBL_PORT_IN           ordered
5     TBL_FILTER            ordered
6     TBL_SGATE             ordered
7     TBL_SGATE_GCL         ordered
8     TBL_METER             ordered
9     TBL_ATS_INST          ordered
10    TBL_ATS_GROUP         ordered
11    TBL_ATS_PORT_GROUP    ordered
16    TBL_PORT_OUT          direct
17    TBL_SQ_MAP            direct
18    TBL_CBS               direct
19    TBL_TAS               direct
20    TBL_TAS_GCL           direct
21    TBL_BM_ADMIT          direct
22    TBL_QM_ADMIT          direct
23    TBL_TAS_MAXSDU        direct
====  ====================  =======

Ids 12 to 15 and 24 to 31 are unknown. A command with an unknown id is not
issued. It completes in cycle H + 1 with error set, and a READ leaves the
staging registers unchanged.

Let the CMD write cycle be H. The command is issued in cycle H + 1:

* For an ordered table, ``csr_psfp_cmd_valid`` is asserted in cycle H + 1 and
  held until a cycle A in which ``psfp_csr_cmd_ready`` is high. The command
  enters the merge order in cycle A (H + 1 if the merge is ready at once), and
  the merge section defines where it falls among the frames of that cycle.
* For a direct table, ``csr_dcmd_valid`` is high in cycle H + 1 only, and every
  unit sees the command in that cycle.

``csr_psfp_cmd`` and ``csr_dcmd`` carry op, table, index and the 256 staged
bits (the staged bits are don't-care for a READ).

A command completes as follows, and busy is low and CMD_DONE is set from the
cycle after completion.

==================  ================================================================
Command             Completes in
==================  ================================================================
ordered WRITE       cycle A
direct WRITE        cycle H + 1
READ                the cycle in which ``unit_csr_rsp.valid`` is high. The entry is
                    written into STAGE0 to STAGE7 at the end of that cycle.
READ, no answer     1,024 cycles after issue (after A for an ordered table), with
                    error set and staging unchanged
unknown table       cycle H + 1, with error set
==================  ================================================================

While busy is set, a write to STAGE0 to STAGE7 or to CMD is held off. Its
AWREADY and WREADY stay low until the command completes, and the write is then
performed normally. Other registers, and reads of every register, are served as
usual while a command is in flight. A ``unit_csr_rsp`` that arrives while no
READ is waiting is ignored. Every table has exactly one unit that answers a
READ, and it answers once. A READ that ended in error gives no guarantee for
the next READ, so software treats that error as a fault of the core.

For example, to set the egress entry of port 3 (TBL_PORT_OUT, id 16) software
writes the entry to STAGE0 to STAGE7, then writes 0x0010_0003 to CMD. It then
polls STATUS until cmd_busy is clear, or waits for CMD_DONE. To read the entry
back it writes 0x0110_0003 to CMD, waits the same way, and reads STAGE0 to
STAGE7.

Counters
~~~~~~~~

Counters are 64 bits and wrap at 2^64. They are kept in two sets. Every port
counter entry holds a frame count and an octet count, and every stream entry
holds eight frame counts. An event adds one frame and its length to its entry.
The length is L (no FCS) for the receive kinds, REFUSED and TX_GATE_DROP, and the length
that the transmit port reports for TX.

Every event is counted, at any rate the units can produce it: one ingress event
every two cycles, and a transmitted and a refused copy on every port in every
cycle. Transmitted and refused copies are first summed per port in flops and
reach the counter RAM a few cycles later, which software never sees because
the snapshot includes those sums.

Port counters, one entry per port and kind. The entry index is port × 16 +
kind.

=====  ==============  ====================================================================
Kind   Name            Counts
=====  ==============  ====================================================================
0      RX_GOOD         frames received and queued, ``qm_csr_in_evt`` with drop DROP_NONE
1..11  RX_DROP         frames dropped in the ingress pipeline, kind = drop reason (gg_drop_e)
12     TX              frames transmitted (``tx_csr_evt_valid``)
13     REFUSED         egress copies refused at replication (``qm_csr_drop_valid``)
14     TX_GATE_DROP    copies dropped at transmission by the time-aware gate (``tx_csr_drop_valid``)
15     \-              always zero
=====  ==============  ====================================================================

The receive kinds are counted on the ingress port of the event, TX, REFUSED
and TX_GATE_DROP on the egress port. The drop reasons are DROP_RX_ERROR (1), DROP_RX_OVERSIZE,
DROP_RX_RUNT, DROP_RX_NOBUF, DROP_VLAN_INGRESS, DROP_NO_DEST, DROP_SDU,
DROP_BLOCKED, DROP_GATE, DROP_RED and DROP_RESIDENCE (11).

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

Software reads counters only from a snapshot. A write of 1 to CNT_CTRL bit 0
starts a snapshot. If the write cycle is H, the snapshot holds exactly the
counter events seen at the unit's inputs in cycles H and earlier, for every
counter. That includes refused and transmitted copies that were still
accumulating in flops. CNT_CTRL bit 0 (and STATUS snap_busy) reads 1 until the
copy is complete, then SNAP_DONE is set. Counting goes on without loss while
the copy is taken. A snapshot takes at most max(2 × NUM_INST, 64 × NUM_PORTS)
+ 8 cycles (1,032 in the default build). A start written while a snapshot is running is ignored. The
snapshot bank is zero after reset.

CNT_SEL picks the entry shown in the window at CNT_DATA0 to CNT_DATA15.

====  ======  ===============================================================
Bits  Field   Meaning
====  ======  ===============================================================
15:0  index   Entry index (port × 16 + kind, or stream handle)
31    set     0 port counters, 1 stream counters
====  ======  ===============================================================

A port entry shows its frame count in CNT_DATA0 (low) and CNT_DATA1 (high) and
its octet count in CNT_DATA2 and CNT_DATA3. Words 4 to 15 read zero. A stream
entry shows counter c in CNT_DATA(2c) (low) and CNT_DATA(2c + 1) (high). An
index beyond the set reads zero with OKAY. The window reads the snapshot bank
at each access, so the two halves of a count always agree. Reads during a
snapshot return a mix of old and new values.

For example, the octets received without error on port 2 are read by writing
0x0000_0020 to CNT_SEL and reading CNT_DATA2 and CNT_DATA3.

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
