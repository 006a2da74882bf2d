// Sequence generation counters. A counter is read one stage before its
// update, and the value written in the cycle of a read is forwarded to it.
module gg_frer_gen
  import gg_pkg::*;
#(
    parameter  int NUM_FUNCS = 256,
    localparam int FUNC_AW   = $clog2(NUM_FUNCS)
) (
    input logic clk,
    input logic rst_n,

    // Clearing after reset
    input logic               init_write,
    input logic [FUNC_AW-1:0] init_index,

    // Read stage
    input logic               item_valid_s3,
    input logic               read_s3,
    input logic [FUNC_AW-1:0] func_s3,

    // Update stage: a frame takes the number, a commit sets it
    input  logic             number_s4,
    input  logic             write_s4,
    input  logic [SEQ_W-1:0] write_value_s4,
    output logic [SEQ_W-1:0] value_s4,
    output logic             gen_wr_en
);

  logic hit_s3;
  logic hit_s4;
  logic [FUNC_AW-1:0] func_s4;
  logic [SEQ_W-1:0] value_ram_s4;
  logic [SEQ_W-1:0] written_q;
  logic update_s4;
  logic [SEQ_W-1:0] value_next_s4;
  logic [FUNC_AW-1:0] gen_wr_addr;
  logic [SEQ_W-1:0] gen_wr_data;

  assign update_s4 = number_s4 | write_s4;
  assign hit_s3 = update_s4 && func_s4 == func_s3;

  gg_ram_1r1w #(
      .DEPTH(NUM_FUNCS),
      .WIDTH(SEQ_W)
  ) u_next (
      .clk    (clk),
      .rd_en  (read_s3),
      .rd_addr(func_s3),
      .rd_data(value_ram_s4),
      .wr_en  (gen_wr_en),
      .wr_addr(gen_wr_addr),
      .wr_data(gen_wr_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_s4 <= 1'b0;
    end else begin
      hit_s4 <= hit_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (item_valid_s3) begin
      func_s4 <= func_s3;
    end
  end

  assign value_s4 = hit_s4 ? written_q : value_ram_s4;
  assign value_next_s4 = write_s4 ? write_value_s4 : value_s4 + 1'b1;

  always_ff @(posedge clk) begin
    if (update_s4) begin
      written_q <= value_next_s4;
    end
  end

  always_comb begin
    if (init_write) begin
      gen_wr_en   = 1'b1;
      gen_wr_addr = init_index;
      gen_wr_data = '0;
    end else begin
      gen_wr_en   = update_s4;
      gen_wr_addr = func_s4;
      gen_wr_data = value_next_s4;
    end
  end

endmodule
