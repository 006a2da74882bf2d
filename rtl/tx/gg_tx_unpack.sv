// Word to beat unpacking for one transmit port.
// An open cut-through copy runs on a length past every real frame until its
// end is known. A frame that stops being stored right after a full cell can
// have every stored beat taken before its errored end arrives, so when the
// end shows that nothing is left we close the frame with one beat of one unit
// that takes no word. That copy is errored and always drained.
module gg_tx_unpack
  import gg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic     word_valid,
    input  gg_word_t word_data,
    output logic     word_pop,

    input  logic    frame_valid,
    input  gg_len_t frame_len,
    output logic    frame_pop,

    output logic              beat_valid,
    input  logic              beat_ready,
    output logic [BEAT_W-1:0] beat_data,
    output logic [       1:0] beat_index,
    output logic              beat_last,
    output logic [       2:0] beat_units
);

  localparam int BEAT_IDX_W = LEN_W - 3;

  logic [BEAT_IDX_W-1:0] beat_idx_q;
  logic [BEAT_IDX_W-1:0] beat_total;
  logic [1:0] lane;
  logic [2:0] last_bytes;
  logic src_last;
  logic src_none;
  logic src_valid;
  logic take;
  logic take_word;

  assign beat_total = BEAT_IDX_W'((frame_len + LEN_W'(7)) >> 3);
  assign lane = beat_idx_q[1:0];
  assign src_none = beat_idx_q >= beat_total;
  assign src_last = beat_idx_q == beat_total - 1'b1 || src_none;
  assign last_bytes = frame_len[2:0];
  assign src_valid = frame_valid && (word_valid || src_none);
  assign take = src_valid && (!beat_valid || beat_ready);
  assign take_word = take && !src_none;

  assign word_pop = take_word && (lane == 2'd3 || src_last);
  assign frame_pop = take && src_last;

  // Beat counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_idx_q <= '0;
    end else if (take) begin
      beat_idx_q <= src_last ? '0 : beat_idx_q + 1'b1;
    end
  end

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else if (!beat_valid || beat_ready) begin
      beat_valid <= src_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (take_word) begin
      beat_data <= word_data[lane*BEAT_W+:BEAT_W];
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      beat_index <= (beat_idx_q > BEAT_IDX_W'(3)) ? 2'd3 : beat_idx_q[1:0];
      beat_last  <= src_last;
      if (src_none) begin
        beat_units <= 3'd1;
      end else begin
        beat_units <= (!src_last || last_bytes == '0) ? 3'd4 : 3'((4'(last_bytes) + 4'd1) >> 1);
      end
    end
  end

endmodule
