// Records of the replication and elimination unit
package gg_frer_pkg;
  import gg_pkg::*;

  localparam int HIST_LEN_W = 6;
  localparam int SHIFT_W = $clog2(FRER_HIST_W);
  localparam int STREAM_W = 48;
  localparam int RECOV_CFG_W = 128;

  // Recovery function state as kept in RAM, the latent deadlines included
  typedef struct packed {
    logic [MS_W-1:0] reset_deadline;
    logic [MS_W-1:0] test_deadline;
    logic [31:0] latent_diff;
    logic [MS_W-1:0] last_pass_ms;
    logic [FRER_HIST_W-1:0] history;
    logic latent_error;
    logic take_any;
    logic [SEQ_W-1:0] recov_seq;
  } frer_state_t;

  localparam frer_state_t STATE_RESET = '{take_any: 1'b1, default: '0};

  // What an item does to its recovery function
  typedef struct packed {
    logic frame;
    logic has_tag;
    logic commit;
    logic sweep;
    logic read;
  } frer_op_t;

  // Update stage terms that do not depend on the function state
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic [MS_W-1:0] ms;
    // ms - reset_timeout for a frame, ms - reset_timeout - 2 for a sweep op
    logic [MS_W-1:0] timer_limit;
    logic timer_en;
    logic [FRER_HIST_W-1:0] history_mask;
    logic [HIST_LEN_W-1:0] history_len;
    logic match_alg;
    logic take_no_seq;
    logic latent_en;
    logic [31:0] diff_step;
    logic [31:0] latent_threshold;
    logic [MS_W-1:0] test_deadline;
    logic [MS_W-1:0] reset_deadline;
  } frer_terms_t;

  // Outcome of one item for its recovery function
  typedef struct packed {
    logic passed;
    logic discarded;
    logic out_of_order;
    logic rogue;
    logic tagless;
    logic reset;
    logic latent_reset;
    logic latent_set;
    logic shifted;
    logic [SHIFT_W-1:0] shift;
  } frer_result_t;

endpackage
