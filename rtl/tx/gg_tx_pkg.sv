// Records local to the transmit path
package gg_tx_pkg;
  import gg_pkg::*;

  typedef enum logic [1:0] {
    EDIT_NONE = 2'd0,
    EDIT_INSERT = 2'd1,
    EDIT_STRIP = 2'd2,
    EDIT_REWRITE = 2'd3
  } gg_edit_e;

  // Tag edit of one frame
  typedef struct packed {
    gg_edit_e mode;
    logic [PCP_W-1:0] pcp;
    logic yellow;
    logic [VID_W-1:0] vid;
  } gg_edit_t;

  // Frame at the MAC side
  typedef struct packed {
    gg_class_t tclass;
    logic [CELL_CNT_W-1:0] cell_cnt;
    gg_len_t len;
    gg_len_t out_len;
    logic [KEEP_W-1:0] last_keep;
    logic out_tagged;
    gg_port_t in_port;
    gg_time_t duration;
  } gg_tx_frame_t;

  // Start window of a committed frame
  typedef struct packed {
    gg_etime_t not_before;
    logic bounded;
    gg_etime_t latest;
    logic drop;
  } gg_start_t;

  function automatic logic gg_etime_after(gg_etime_t a, gg_etime_t b);
    gg_etime_t diff;
    diff = a - b;
    return diff != '0 && !diff[ETIME_W-1];
  endfunction

endpackage
