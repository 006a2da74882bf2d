// Assertions for the time base and its timestamp FIFOs
module gg_tb_chk
  import gg_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic     [ INCR_W-1:0] time_incr,
    input logic     [       47:0] now_acc,
    input logic     [EPOCH_W-1:0] epoch,
    input logic                   pop_in,
    input logic                   pop_out,
    input logic                   valid_in,
    input logic                   valid_out,
    input logic     [        4:0] count_in,
    input logic     [        4:0] count_out,
    input logic     [   MS_W-1:0] ms_count,
    input gg_time_t               ms_time
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [EPOCH_W-1:0] epoch_carry;

  always_ff @(posedge clk) begin
    epoch_carry <= EPOCH_W'(({1'b0, now_acc} + 49'(time_incr)) >> 48);
  end

  // Local time moves by exactly one increment per cycle
  a_now_step :
  assert property ($past(rst_n) |-> now_acc == 48'($past(now_acc) + 48'($past(time_incr))));
  a_epoch_step :
  assert property ($past(rst_n) |-> epoch == $past(epoch) + EPOCH_W'(epoch_carry));

  // Millisecond count
  logic [MS_W-1:0] ms_count_prev;
  gg_time_t ms_time_prev;
  logic ms_stepped;

  always_ff @(posedge clk) begin
    ms_count_prev <= ms_count;
    ms_time_prev  <= ms_time;
  end

  assign ms_stepped = ms_count != ms_count_prev;

  a_ms_step :
  assert property ($past(rst_n) |-> ms_count - ms_count_prev <= MS_W'(1));
  a_ms_time :
  assert property ($past(rst_n) |-> ms_time == ms_time_prev + (ms_stepped ? MS_TIME : '0));
  a_ms_behind :
  assert property (!gg_time_after(ms_time, now_acc[47:8]));

  // FIFOs
  a_pop_in_valid :
  assert property (pop_in |-> valid_in);
  a_pop_out_valid :
  assert property (pop_out |-> valid_out);
  a_count_in :
  assert property (count_in <= 5'(TS_FIFO_DEPTH));
  a_count_out :
  assert property (count_out <= 5'(TS_FIFO_DEPTH));

endmodule

bind gg_tb gg_tb_chk u_tb_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .time_incr(csr_tb_cfg.time_incr),
    .now_acc  (now_acc_q),
    .epoch    (epoch_q),
    .pop_in   (csr_tb_ts_pop_in),
    .pop_out  (csr_tb_ts_pop_out),
    .valid_in (tb_csr_ts_valid_in),
    .valid_out(tb_csr_ts_valid_out),
    .count_in (u_ts_in.count_q),
    .count_out(u_ts_out.count_q),
    .ms_count (ms_count_q),
    .ms_time  (ms_time_q)
);
