// Records local to the transmit path
package gg_tx_pkg;
  import gg_pkg::*;

  typedef enum logic [1:0] {
    EDIT_NONE = 2'd0,
    EDIT_INSERT = 2'd1,
    EDIT_STRIP = 2'd2,
    EDIT_REWRITE = 2'd3
  } gg_edit_e;

  // The tag edit works on 2-byte units
  localparam int UNIT_W = 16;
  localparam int UNITS_PER_BEAT = BEAT_W / UNIT_W;
  localparam int UNIT_CNT_W = 4;

  // Tag edit of one frame. The VLAN mode and the R-TAG flags give the units
  // removed behind the SA (skip) and the units sent there (tags). The need
  // counts are the units that must be queued before the first beat goes, with
  // one or two source beats pushed, so that the frame runs without a gap.
  typedef struct packed {
    gg_edit_e mode;
    logic rtag_send;
    logic [SEQ_W-1:0] seq;
    logic [2:0] skip;
    logic [UNIT_CNT_W-1:0] need_one;
    logic [UNIT_CNT_W-1:0] need_two;
    logic [PCP_W-1:0] pcp;
    logic yellow;
    logic [VID_W-1:0] vid;
  } gg_edit_t;

  // Frame at the MAC side
  typedef struct packed {
    gg_class_t tclass;
    logic [4:0] etype_pos;
    gg_port_t in_port;
  } gg_tx_frame_t;

  // Length fields of a frame in the transmit pipeline. A cut-through copy
  // whose end is not yet known is open and shows the longest length.
  typedef struct packed {
    logic cut;
    logic open;
    logic error;
    logic [CELL_CNT_W-1:0] cell_cnt;
    gg_len_t len;
    gg_len_t drop_len;
    gg_len_t out_len;
    logic [KEEP_W-1:0] last_keep;
    gg_time_t duration;
  } gg_tx_size_t;

  // Why a frame runs through the pipeline with the MAC side cut off
  typedef enum logic [1:0] {
    DRAIN_DROP = 2'd0,
    DRAIN_FLUSH = 2'd1,
    DRAIN_ERROR = 2'd2,
    DRAIN_UNDERRUN = 2'd3
  } gg_drain_e;

  // Start window of a committed frame
  typedef struct packed {
    gg_etime_t not_before;
    logic bounded;
    gg_etime_t latest;
    logic drop;
  } gg_start_t;

  // Bytes of a frame held in its cells. An errored cut-through frame can
  // report a length past its last stored cell (oversize, a refused cell, the
  // reception bound), and its copies read and drain only what is stored.
  function automatic gg_len_t gg_stored_len(gg_len_t len, logic [CELL_CNT_W-1:0] cells);
    logic [LEN_W+CELL_CNT_W-1:0] stored;
    stored = (LEN_W + CELL_CNT_W)'(cells) << $clog2(CELL_BYTES);
    return (stored < (LEN_W + CELL_CNT_W)'(len)) ? LEN_W'(stored) : len;
  endfunction

  function automatic logic gg_etime_after(gg_etime_t a, gg_etime_t b);
    gg_etime_t diff;
    diff = a - b;
    return diff != '0 && !diff[ETIME_W-1];
  endfunction

endpackage
