// Widths, records and enums shared by the Gongga-ATS units
package gg_pkg;

  // Build limits. Record fields are sized for the largest build; a smaller
  // build ties the upper bits to zero and synthesis removes them.
  localparam int MAX_PORTS = 16;
  localparam int PORT_W = 4;
  localparam int MAX_CELLS = 16384;
  localparam int CELL_W = 14;
  localparam int MAX_INST = 2048;
  localparam int INST_W = 11;
  localparam int GROUP_W = 10;

  // Beats, words and cells
  localparam int BEAT_W = 64;
  localparam int KEEP_W = 8;
  localparam int WORD_W = 256;
  localparam int WORD_BYTES = 32;
  localparam int CELL_BYTES = 128;
  localparam int WORDS_PER_CELL = 4;
  localparam int NUM_BANKS = 4;
  localparam int WORD_IDX_W = 2;
  localparam int WORD_CNT_W = 3;
  localparam int LEN_W = 14;
  localparam int CELL_CNT_W = 8;
  localparam int COPY_W = 5;

  // Time
  localparam int TIME_W = 40;
  localparam int TIME_FRAC_W = 16;
  localparam int EPOCH_W = 8;
  localparam int ETIME_W = TIME_W + EPOCH_W;
  localparam int PTP_TIME_W = 80;
  localparam int TPB_W = 28;
  localparam int CBS_W = 24;
  localparam int INCR_W = 32;

  // Classes and queues
  localparam int NUM_CLASSES = 8;
  localparam int CLASS_W = 3;
  localparam int ATS_CLASS_HI = 6;
  localparam int ATS_CLASS_LO = 5;
  localparam int SHAPED_QUEUES = 16;
  localparam int SQ_W = 4;

  // Headers
  localparam int MAC_W = 48;
  localparam int VID_W = 12;
  localparam int PCP_W = 3;
  localparam int ETYPE_W = 16;
  localparam logic [ETYPE_W-1:0] ETYPE_VLAN = 16'h8100;
  localparam logic [ETYPE_W-1:0] ETYPE_PTP = 16'h88f7;
  localparam int HDR_MIN_BYTES = 14;

  // Frame replication and elimination
  localparam logic [ETYPE_W-1:0] ETYPE_RTAG = 16'hf1c1;
  localparam int RTAG_BYTES = 6;
  localparam int SEQ_W = 16;
  localparam int FRER_HIST_W = 32;
  localparam int FRER_FUNC_W = GROUP_W;
  localparam int FRER_LOST_W = 6;
  localparam int MS_W = 32;
  // Pipeline cycles gg_frer adds between the stream gate and the meter
  localparam int FRER_LAT = 3;
  // One millisecond of local time, 10^6 ns with 16 fraction bits
  localparam logic [TIME_W-1:0] MS_TIME = TIME_W'(64'd1_000_000 << TIME_FRAC_W);

  // Tables
  localparam int STREAM_SETS = 256;
  localparam int STREAM_WAYS = 4;
  localparam int STREAM_TCAM = 32;
  localparam int FDB_SETS = 2048;
  localparam int FDB_WAYS = 4;
  localparam int NUM_VLANS = 4096;
  localparam int NUM_SGATES = 32;
  localparam int SGATE_W = 5;
  localparam int SGATE_LIST = 16;
  localparam int TAS_LIST = 64;
  localparam int TS_FIFO_DEPTH = 16;

  // Configuration access
  localparam int CMD_DATA_W = 256;
  localparam int CMD_INDEX_W = 16;
  localparam int CSR_ADDR_W = 16;
  localparam int CSR_DATA_W = 32;

  // Flow control between units
  localparam int QM_IN_CREDITS = 32;
  // Records a receive unit queues before the merge takes them. The merge's
  // order FIFO is sized from it.
  localparam int RX_RECORD_DEPTH = 4;
  localparam int QM_HEAD_LAT = 4;
  localparam int BM_WALKER_WAIT = 6;

  // Cut-through. Frames of CUT_MIN_BYTES or more can be cut through. The read
  // pipe is the grant of a read op to its first beat on the wire, with the
  // largest tag-edit shift, and the allowance is added to the reception bound.
  localparam int CUT_MIN_BYTES = 129;
  localparam int CUT_TAG_GROWTH = 4;
  localparam int CUT_READ_PIPE = 8;
  localparam int CUT_RX_ALLOW_NS = 2048;

  // Every unit clears its RAM state in exactly this many cycles after reset
  localparam int INIT_MIN_CYCLES = 4096;

  // Ordered sweep horizon H, 2^38 local time units (2^22 ns, 4.19 ms). It must
  // stay below half the 40-bit wrap.
  localparam int SWEEP_HORIZON_LOG2 = 38;

  // Frame preemption
  localparam int MAX_PMAC = 4;
  localparam logic [MAX_PORTS-1:0] PMAC_PORTS_10G = 16'h0f00;

  // Preemption counter kinds, entry index port x PMAC_KINDS + kind
  localparam int PMAC_KINDS = 4;
  localparam int PMAC_KIND_RX = 0;
  localparam int PMAC_KIND_TX = 1;
  localparam int PMAC_KIND_LIMIT = 2;
  localparam int PMAC_KIND_HOLD = 3;

  typedef logic [TIME_W-1:0] gg_time_t;
  typedef logic [ETIME_W-1:0] gg_etime_t;
  typedef logic [PTP_TIME_W-1:0] gg_ptp_time_t;
  typedef logic [PORT_W-1:0] gg_port_t;
  typedef logic [MAX_PORTS-1:0] gg_pmask_t;
  typedef logic [CELL_W-1:0] gg_cell_t;
  typedef logic [LEN_W-1:0] gg_len_t;
  typedef logic [WORD_W-1:0] gg_word_t;
  typedef logic [INST_W-1:0] gg_inst_t;
  typedef logic [GROUP_W-1:0] gg_group_t;
  typedef logic [CLASS_W-1:0] gg_class_t;

  // Why a frame is dropped, in the order the pipeline decides it
  typedef enum logic [3:0] {
    DROP_NONE = 4'd0,
    DROP_RX_ERROR = 4'd1,
    DROP_RX_OVERSIZE = 4'd2,
    DROP_RX_RUNT = 4'd3,
    DROP_RX_NOBUF = 4'd4,
    DROP_VLAN_INGRESS = 4'd5,
    DROP_NO_DEST = 4'd6,
    DROP_SDU = 4'd7,
    DROP_BLOCKED = 4'd8,
    DROP_GATE = 4'd9,
    DROP_RED = 4'd10,
    DROP_RESIDENCE = 4'd11,
    DROP_FRER_DUP = 4'd12,
    DROP_FRER_ROGUE = 4'd13,
    DROP_FRER_NOSEQ = 4'd14,
    DROP_RX_PMAC_LIMIT = 4'd15
  } gg_drop_e;

  typedef enum logic [1:0] {
    COLOR_GREEN = 2'd0,
    COLOR_YELLOW = 2'd1,
    COLOR_RED = 2'd2
  } gg_color_e;

  // Parsed header
  typedef struct packed {
    logic [MAC_W-1:0] da;
    logic [MAC_W-1:0] sa;
    logic vlan_tagged;
    logic [VID_W-1:0] vid;
    logic [PCP_W-1:0] pcp;
    logic dei;
    logic [ETYPE_W-1:0] etype;
    logic ptp;
    logic [3:0] ptp_msg_type;
    logic [15:0] ptp_seq_id;
    logic rtag;
    logic [SEQ_W-1:0] rtag_seq;
  } gg_hdr_t;

  // End-of-frame record from gg_rx
  typedef struct packed {
    gg_port_t port;
    gg_cell_t head_cell;
    gg_cell_t tail_cell;
    logic [CELL_CNT_W-1:0] cell_cnt;
    gg_len_t len;
    gg_time_t arrival;
    gg_time_t t_eof;
    gg_hdr_t hdr;
    logic direct;
    gg_port_t direct_port;
    logic pmac;
    logic header;
    logic announced;
    gg_drop_e drop;
  } gg_eof_t;

  // Configuration tables. Ordered tables act on frames and are committed in
  // merge order; direct tables are written in the cycle of the commit.
  typedef enum logic [4:0] {
    TBL_STREAM_HASH = 5'd0,
    TBL_STREAM_TCAM = 5'd1,
    TBL_FDB = 5'd2,
    TBL_VLAN = 5'd3,
    TBL_PORT_IN = 5'd4,
    TBL_FILTER = 5'd5,
    TBL_SGATE = 5'd6,
    TBL_SGATE_GCL = 5'd7,
    TBL_METER = 5'd8,
    TBL_ATS_INST = 5'd9,
    TBL_ATS_GROUP = 5'd10,
    TBL_ATS_PORT_GROUP = 5'd11,
    TBL_FRER_STREAM = 5'd12,
    TBL_FRER_GEN = 5'd13,
    TBL_FRER_RECOV = 5'd14,
    TBL_PORT_OUT = 5'd16,
    TBL_SQ_MAP = 5'd17,
    TBL_CBS = 5'd18,
    TBL_TAS = 5'd19,
    TBL_TAS_GCL = 5'd20,
    TBL_BM_ADMIT = 5'd21,
    TBL_QM_ADMIT = 5'd22,
    TBL_TAS_MAXSDU = 5'd23,
    TBL_PREEMPT = 5'd24
  } gg_table_e;

  function automatic logic gg_table_ordered(gg_table_e table_id);
    return table_id < TBL_PORT_OUT;
  endfunction

  // Egress port entry (TBL_PORT_OUT), read by gg_qm, gg_txsel and gg_tx
  typedef struct packed {
    logic [CMD_DATA_W-66:0] reserved;
    logic tx_enable;
    logic [NUM_CLASSES*PCP_W-1:0] pcp_remap;
    logic [NUM_CLASSES*CLASS_W-1:0] prio_to_class;
    logic [15:0] rate_mbps;
  } gg_port_out_t;

  // Preemption port entry (TBL_PREEMPT), bits 37:0
  localparam int PMAC_LIMIT_W = 22;
  localparam int PMAC_LIMIT_LSB = 16;
  // 524,288 ns, the arrival margin of the configuration bounds
  localparam logic [PMAC_LIMIT_W-1:0] PMAC_LIMIT_RESET = 22'h08_0000;

  typedef struct packed {
    logic [PMAC_LIMIT_W-1:0] rx_limit_ns;
    logic [5:0] reserved;
    logic [1:0] add_frag_size;
    logic [NUM_CLASSES-1:0] preemptable;
  } gg_preempt_t;

  typedef enum logic {
    CMD_WRITE = 1'b0,
    CMD_READ  = 1'b1
  } gg_cmd_op_e;

  typedef struct packed {
    gg_cmd_op_e op;
    gg_table_e table_id;
    logic [CMD_INDEX_W-1:0] index;
    logic [CMD_DATA_W-1:0] data;
  } gg_cmd_t;

  // Read-back of one table entry, returned by the table's owner
  typedef struct packed {
    logic valid;
    logic [CMD_DATA_W-1:0] data;
  } gg_rsp_t;

  // Ingress pipeline item, from the merge through gg_lkp, gg_psfp and gg_ats
  // to gg_qm. Each unit fills its own fields and passes the rest on.
  typedef enum logic [1:0] {
    ITEM_NOP   = 2'd0,
    ITEM_FRAME = 2'd1,
    ITEM_CMD   = 2'd2,
    ITEM_SWEEP = 2'd3
  } gg_item_e;

  typedef struct packed {
    // lookup
    logic stream_hit;
    gg_inst_t stream;
    gg_pmask_t dst_mask;
    gg_pmask_t untag_mask;
    logic [VID_W-1:0] vid;
    logic [PCP_W-1:0] rx_prio;
    logic [PCP_W-1:0] prio;
    // filtering and policing
    gg_color_e color;
    logic ats_en;
    gg_inst_t ats_inst;
    // replication and elimination
    logic frer_en;
    logic seq_valid;
    logic [SEQ_W-1:0] seq;
    gg_pmask_t encode_mask;
    logic sq_en;
    logic [SQ_W-1:0] sq;
    // cut-through decision, kept per receive interface
    logic cut;
    // shaping
    gg_time_t elig;
  } gg_fwd_t;

  typedef struct packed {
    gg_item_e kind;
    gg_time_t now;
    gg_eof_t eof;
    gg_fwd_t fwd;
    gg_cmd_t cmd;
    logic [CMD_INDEX_W-1:0] sweep_index;
  } gg_item_t;

  // Frame descriptor, written once at the head cell index
  typedef struct packed {
    gg_cell_t tail_cell;
    logic [CELL_CNT_W-1:0] cell_cnt;
    gg_len_t len;
    gg_etime_t elig;
    logic [COPY_W-1:0] copies;
    gg_port_t in_port;
    logic [VID_W-1:0] vid;
    logic [PCP_W-1:0] rx_prio;
    logic [PCP_W-1:0] prio;
    logic vlan_tagged;
    gg_color_e color;
    gg_pmask_t untag_mask;
    logic frer_en;
    logic rtag_stored;
    logic seq_valid;
    logic [SEQ_W-1:0] seq;
    gg_pmask_t encode_mask;
    logic cut;
    logic pending;
    logic error;
  } gg_desc_t;

  // A frame copy handed from gg_qm to one port's gg_tx
  typedef struct packed {
    gg_cell_t  head_cell;
    gg_class_t tclass;
    gg_desc_t  desc;
  } gg_copy_t;

  // Cell op requests to gg_bm
  typedef struct packed {
    gg_cell_t cell_index;
    gg_cell_t next_cell;
    logic link_en;
    logic urgent;
    logic [WORD_CNT_W-1:0] words;
  } gg_wr_req_t;

  typedef struct packed {
    gg_cell_t cell_index;
    logic first;
    logic urgent;
    logic [WORD_CNT_W-1:0] words;
    logic [COPY_W-1:0] copies;
    gg_port_t in_port;
  } gg_rd_req_t;

  typedef struct packed {
    gg_cell_t head_cell;
    logic [CELL_CNT_W-1:0] cell_cnt;
    logic [COPY_W-1:0] copies;
    gg_port_t in_port;
  } gg_disc_t;

  // Heads offered by gg_qm to one port's gg_txsel, one per class. For an
  // ATS class the head is the winner of the shaped queues' minimum tree.
  typedef struct packed {
    logic valid;
    gg_len_t len;
    gg_etime_t elig;
    logic [SQ_W-1:0] shaped_queue;
    logic pending;
  } gg_head_t;

  typedef struct packed {
    gg_class_t tclass;
    logic [SQ_W-1:0] shaped_queue;
  } gg_deq_t;

  // Egress accounting release of one transmitted copy
  typedef struct packed {
    gg_class_t tclass;
    logic [CELL_CNT_W-1:0] cell_cnt;
  } gg_release_t;

  // Write frontier of one receive interface. It shows the frame in progress
  // from its first cell's allocation and, once the frame has ended, its end
  // until the next frame's first cell is taken.
  typedef struct packed {
    logic active;
    gg_cell_t head_cell;
    logic [CELL_CNT_W-1:0] cells;
    logic ended;
    gg_len_t len;
    logic error;
  } gg_frontier_t;

  // End of a cut-through frame, broadcast by gg_qm once its descriptor is complete
  typedef struct packed {
    gg_cell_t head_cell;
    gg_cell_t tail_cell;
    logic [CELL_CNT_W-1:0] cell_cnt;
    gg_len_t len;
    logic error;
  } gg_cut_end_t;

  // Cut-through configuration derived by gg_csr. rate_ok[e][i] is set when
  // egress port e is no faster than ingress port i, rate_quarter[e][i] when
  // four times its rate is at most port i's.
  typedef struct packed {
    gg_pmask_t enable;
    logic [MAX_PORTS-1:0][NUM_CLASSES-1:0] prio_mask;
    logic [MAX_PORTS-1:0][MAX_PORTS-1:0] rate_ok;
    logic [MAX_PORTS-1:0][MAX_PORTS-1:0] rate_quarter;
  } gg_cut_cfg_t;

  // Cut-through copy outcomes counted per egress port
  typedef enum logic [1:0] {
    CUT_EVT_SENT = 2'd0,
    CUT_EVT_ERROR = 2'd1,
    CUT_EVT_UNDERRUN = 2'd2,
    CUT_EVT_FLUSH = 2'd3
  } gg_cut_evt_e;

  // PTP event timestamp capture
  typedef struct packed {
    logic [3:0]   msg_type;
    logic [15:0]  seq_id;
    gg_ptp_time_t ts;
  } gg_ts_evt_t;

  // Counter events
  typedef struct packed {
    gg_port_t in_port;
    gg_len_t len;
    gg_drop_e drop;
    logic stream_hit;
    gg_inst_t stream;
    gg_color_e color;
    logic pmac;
  } gg_in_evt_t;

  typedef struct packed {
    logic [15:0] frames;
    logic [LEN_W+15:0] octets;
  } gg_drop_evt_t;

  // Recovery function event, one per item at most
  typedef struct packed {
    logic [FRER_FUNC_W-1:0] func;
    logic passed;
    logic discarded;
    logic out_of_order;
    logic rogue;
    logic tagless;
    logic reset;
    logic latent_reset;
    logic [FRER_LOST_W-1:0] lost;
  } gg_frer_evt_t;

  // TBL_FRER_STREAM, bits 47:0
  typedef struct packed {
    gg_pmask_t encode_mask;
    logic gen_en;
    logic [14-FRER_FUNC_W:0] reserved_gen;
    logic [FRER_FUNC_W-1:0] gen_func;
    logic recov_en;
    logic [14-FRER_FUNC_W:0] reserved_recov;
    logic [FRER_FUNC_W-1:0] recov_func;
  } gg_frer_stream_t;

  // TBL_FRER_RECOV configuration, bits 127:0
  typedef struct packed {
    logic [15:0] latent_reset_period;
    logic [15:0] latent_test_period;
    logic [31:0] latent_threshold;
    logic [23:0] reserved_paths;
    logic [7:0] latent_paths;
    logic [15:0] reset_timeout;
    logic [1:0] reserved_history;
    logic [5:0] history_len;
    logic [SQ_W-1:0] sq;
    logic sq_en;
    logic latent_en;
    logic take_no_seq;
    logic match_alg;
  } gg_frer_recov_cfg_t;

  // TBL_FRER_RECOV state as read back, bits 255:128
  typedef struct packed {
    logic [31:0] latent_diff;
    logic [MS_W-1:0] last_pass_ms;
    logic [FRER_HIST_W-1:0] history;
    logic [13:0] reserved;
    logic latent_error;
    logic take_any;
    logic [SEQ_W-1:0] recov_seq;
  } gg_frer_recov_state_t;

  // Global registers driven by gg_csr
  typedef struct packed {
    gg_len_t max_frame_len;
    logic [31:0] age_period;
    logic [INCR_W-1:0] time_incr;
    logic [INCR_W-1:0] ptp_incr;
  } gg_cfg_t;

  // Preemption ports: the 10 Gb/s ports below the host port
  function automatic logic [MAX_PORTS-1:0] gg_pmac_default(int num_ports);
    logic [MAX_PORTS-1:0] network;
    network = '0;
    for (int p = 0; p < MAX_PORTS; p++) begin
      network[p] = p < num_ports - 1;
    end
    return PMAC_PORTS_10G & network;
  endfunction

  function automatic int gg_pmac_count(logic [MAX_PORTS-1:0] mask);
    int count;
    count = 0;
    for (int p = 0; p < MAX_PORTS; p++) begin
      count += int'(mask[p]);
    end
    return count;
  endfunction

  // Port of the index-th set bit, ascending
  function automatic int gg_pmac_port(logic [MAX_PORTS-1:0] mask, int index);
    int seen;
    int port;
    seen = 0;
    port = 0;
    for (int p = 0; p < MAX_PORTS; p++) begin
      if (mask[p]) begin
        if (seen == index) begin
          port = p;
        end
        seen++;
      end
    end
    return port;
  endfunction

  // Index of a port among the set bits, -1 if its bit is clear
  function automatic int gg_pmac_index(logic [MAX_PORTS-1:0] mask, int port);
    int seen;
    int index;
    seen  = 0;
    index = -1;
    for (int p = 0; p < MAX_PORTS; p++) begin
      if (mask[p]) begin
        if (p == port) begin
          index = seen;
        end
        seen++;
      end
    end
    return index;
  endfunction

  function automatic int gg_init_cycles(int num_cells);
    return (num_cells > INIT_MIN_CYCLES) ? num_cells : INIT_MIN_CYCLES;
  endfunction

  // Longest wait of an urgent read, from its first eligible cycle to its grant. Every
  // other source goes ahead once and a due walker takes one slot in BM_WALKER_WAIT + 2.
  function automatic int gg_urgent_read_bound(int num_src);
    return ((BM_WALKER_WAIT + 2) * num_src - 1) / (BM_WALKER_WAIT + 1);
  endfunction

  // Watermark of the transmit word FIFO, in words with those in flight, below which a
  // continuing read is urgent. The words left cover the bound at one beat per cycle.
  function automatic int gg_urgent_words(int num_src);
    return (gg_urgent_read_bound(num_src) + 9) / 4 + 1;
  endfunction

  // Sources of the buffer's bounded class: every transmit interface and, with
  // cut-through, the write ops of every network port's frame in progress
  function automatic int gg_bounded_sources(int num_ports, int num_src, bit en_cut);
    return en_cut ? num_src + num_ports - 1 : num_src;
  endfunction

  // Cells counted per copy at a cut-through frame's admission
  function automatic logic [CELL_CNT_W-1:0] gg_cut_bound_cells(gg_len_t max_len);
    return CELL_CNT_W'((32'(max_len) + 32'(CELL_BYTES - 1)) >> $clog2(CELL_BYTES));
  endfunction

  // Signed modulo compare of local times: a is later than b
  function automatic logic gg_time_after(gg_time_t a, gg_time_t b);
    gg_time_t diff;
    diff = a - b;
    return diff != '0 && !diff[TIME_W-1];
  endfunction

endpackage
