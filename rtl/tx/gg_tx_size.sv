// Length fields of the frames in one port's transmit pipeline, by slot.
// We form the fields of a copy at its setup, or for a cut-through copy that
// is still open, when its frame's end is known, and write them to the slot
// the copy took. The unpack, the start window and the MAC side each follow
// their own slot, and a slot is taken again only after its frame left the MAC side.
module gg_tx_size
  import gg_pkg::*;
  import gg_tx_pkg::*;
#(
    parameter int INFO_DEPTH = 4,
    localparam int SLOT_W = $clog2(INFO_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic                  rd_active,
    input logic                  setup_push,
    input logic                  setup_cut,
    input logic                  setup_open,
    input gg_len_t               setup_len,
    input logic [CELL_CNT_W-1:0] setup_cells,
    input logic                  setup_error,
    input logic      [      2:0] setup_skip,
    input logic      [      2:0] setup_tags,
    input logic                  setup_rtag_add,
    input gg_len_t               max_frame_len,
    input logic      [TPB_W-1:0] tpb,

    input logic                  end_valid,
    input gg_len_t               end_len,
    input logic [CELL_CNT_W-1:0] end_cells,
    input logic                  end_error,

    input logic unpack_pop,
    input logic start_release,
    input logic frame_pop,

    output logic              rd_cut,
    output logic              unpack_valid,
    output gg_tx_size_t       unpack_size,
    output gg_tx_size_t       start_size,
    output gg_tx_size_t       head_size,
    output logic [SLOT_W-1:0] read_slot,
    output logic [SLOT_W-1:0] head_slot
);

  localparam int MIN_WIRE_BYTES = 60;
  localparam int OVERHEAD_BYTES = 24;
  localparam int CNT_W = $clog2(INFO_DEPTH + 1);
  // The unpack of an open copy runs on a length past every real frame until
  // the end is known, while its wire time and drain are judged with the
  // longest frame and a tag, as the selector judges its pending head
  localparam gg_len_t OPEN_LEN = gg_len_t'((1 << LEN_W) - 16);

  // Tag edit of the copy being read
  logic [2:0] skip_q;
  logic [2:0] tags_q;
  logic rtag_add_q;
  logic cut_q;

  // An open copy keeps the reader busy until its end is known, so a setup
  // and an end never meet and the reader's state picks the source
  gg_len_t len;
  logic [2:0] skip;
  logic [2:0] tags;
  logic rtag_add;
  gg_len_t out_len;
  gg_len_t open_out_len;
  logic open;
  logic [LEN_W:0] wire_bytes;
  gg_tx_size_t size_new;

  assign len = !rd_active ? (setup_open ? OPEN_LEN : setup_len) : end_len;
  assign skip = !rd_active ? setup_skip : skip_q;
  assign tags = !rd_active ? setup_tags : tags_q;
  assign rtag_add = !rd_active ? setup_rtag_add : rtag_add_q;
  assign open = !rd_active && setup_open;
  assign open_out_len = max_frame_len + LEN_W'(CUT_TAG_GROWTH);
  assign out_len = open ? open_out_len : len + LEN_W'({tags, 1'b0}) - LEN_W'({skip, 1'b0});
  assign wire_bytes = ((out_len < LEN_W'(MIN_WIRE_BYTES)) ? (LEN_W + 1)'(MIN_WIRE_BYTES) :
      (LEN_W + 1)'(out_len)) + (LEN_W + 1)'(OVERHEAD_BYTES);

  always_comb begin
    size_new.cut = !rd_active ? setup_cut : cut_q;
    size_new.open = open;
    size_new.error = !rd_active ? setup_cut && !setup_open && setup_error : end_error;
    size_new.cell_cnt = !rd_active ? setup_cells : end_cells;
    size_new.len = len;
    size_new.drop_len = len + (rtag_add ? LEN_W'(RTAG_BYTES) : '0);
    size_new.out_len = out_len;
    size_new.last_keep = (out_len[2:0] == 3'd0) ? '1 : KEEP_W'((1 << out_len[2:0]) - 1);
    size_new.duration = TIME_W'(wire_bytes * tpb);
  end

  // Slot table
  gg_tx_size_t size_q[INFO_DEPTH];
  logic [SLOT_W-1:0] setup_slot_q;
  logic [SLOT_W-1:0] read_slot_q;
  logic [SLOT_W-1:0] unpack_slot_q;
  logic [SLOT_W-1:0] start_slot_q;
  logic [SLOT_W-1:0] head_slot_q;
  logic [CNT_W-1:0] unpack_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < INFO_DEPTH; i++) begin
        size_q[i] <= '0;
      end
    end else if (setup_push || end_valid) begin
      size_q[!rd_active ? setup_slot_q : read_slot_q] <= size_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_slot_q <= '0;
      read_slot_q  <= '0;
      skip_q       <= '0;
      tags_q       <= '0;
      rtag_add_q   <= 1'b0;
      cut_q        <= 1'b0;
    end else if (setup_push) begin
      setup_slot_q <= setup_slot_q + 1'b1;
      read_slot_q  <= setup_slot_q;
      skip_q       <= setup_skip;
      tags_q       <= setup_tags;
      rtag_add_q   <= setup_rtag_add;
      cut_q        <= setup_cut;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unpack_count_q <= '0;
      unpack_slot_q  <= '0;
      start_slot_q   <= '0;
      head_slot_q    <= '0;
    end else begin
      if (setup_push != unpack_pop) begin
        unpack_count_q <= setup_push ? unpack_count_q + 1'b1 : unpack_count_q - 1'b1;
      end
      if (unpack_pop) begin
        unpack_slot_q <= unpack_slot_q + 1'b1;
      end
      if (start_release) begin
        start_slot_q <= start_slot_q + 1'b1;
      end
      if (frame_pop) begin
        head_slot_q <= head_slot_q + 1'b1;
      end
    end
  end

  assign rd_cut = cut_q;
  assign unpack_valid = unpack_count_q != '0;
  assign unpack_size = size_q[unpack_slot_q];
  assign start_size = size_q[start_slot_q];
  assign head_size = size_q[head_slot_q];
  assign read_slot = read_slot_q;
  assign head_slot = head_slot_q;

endmodule
