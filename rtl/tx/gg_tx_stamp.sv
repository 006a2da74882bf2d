// Egress timestamp and PTP fields of the frame on the MAC side
module gg_tx_stamp
  import gg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         [       4:0] etype_pos,
    input logic                      first_accept,
    input logic                      accept,
    input logic                      last,
    input logic         [BEAT_W-1:0] data,
    input gg_ptp_time_t              tb_ptp_now,

    output logic       event_frame,
    output gg_ts_evt_t stamp
);

  localparam int BEAT_IDX_W = LEN_W - 3;

  logic [BEAT_IDX_W-1:0] out_beat_q;
  gg_ptp_time_t ts_q;
  logic [ETYPE_W-1:0] etype_q;
  logic [3:0] msg_type_q;
  logic [15:0] seq_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_beat_q <= '0;
    end else if (accept) begin
      out_beat_q <= last ? '0 : out_beat_q + 1'b1;
    end
  end

  // The EtherType sits behind the sent tags, at byte 12, 16, 18 or 22. The
  // messageType byte follows it and the sequenceId is 32 bytes further on.
  logic [5:0] msg_pos;
  logic [5:0] seq_pos;
  logic [2:0] etype_next;
  logic [2:0] seq_next;
  logic seq_beat;
  logic [15:0] seq_id;

  assign msg_pos = 6'(etype_pos) + 6'd2;
  assign seq_pos = 6'(etype_pos) + 6'd32;
  assign etype_next = etype_pos[2:0] + 3'd1;
  assign seq_next = seq_pos[2:0] + 3'd1;
  assign seq_beat = out_beat_q == BEAT_IDX_W'(seq_pos[5:3]);
  assign seq_id = {data[{seq_pos[2:0], 3'd0}+:8], data[{seq_next, 3'd0}+:8]};

  always_ff @(posedge clk) begin
    if (first_accept) begin
      ts_q <= tb_ptp_now;
    end
    if (accept) begin
      if (out_beat_q == BEAT_IDX_W'(etype_pos[4:3])) begin
        etype_q <= {data[{etype_pos[2:0], 3'd0}+:8], data[{etype_next, 3'd0}+:8]};
      end
      if (out_beat_q == BEAT_IDX_W'(msg_pos[5:3])) begin
        msg_type_q <= data[{msg_pos[2:0], 3'd0}+:4];
      end
      if (seq_beat) begin
        seq_id_q <= seq_id;
      end
    end
  end

  // Only frames of six beats or more are checked, so the EtherType and
  // messageType always belong to the frame that ends. The sequenceId can be
  // in the last beat, and the stamp then takes it from the beat itself.
  assign event_frame = out_beat_q >= BEAT_IDX_W'(5) && etype_q == ETYPE_PTP && !msg_type_q[3];
  assign stamp = '{msg_type: msg_type_q, seq_id: seq_beat ? seq_id : seq_id_q, ts: ts_q};

endmodule
