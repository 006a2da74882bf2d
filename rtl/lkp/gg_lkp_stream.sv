// Stream identification by DA, VID and PCP. We read the four ways of the hashed
// set in stage 2 and compare them in stage 4. The ternary entries sit in flops
// and are compared in stage 2, the lowest matching index is picked in stage 3,
// and that result is used only when no way of the hashed set matched.
module gg_lkp_stream
  import gg_pkg::*;
  import gg_lkp_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           init_busy,
    input  logic        [STREAM_SET_W-1:0] init_index,
    input  logic                           cmd_valid_s1,
    input  gg_cmd_t                        cmd_s1,
    input  logic                           frame_s2,
    input  logic                           cmd_valid_s2,
    input  gg_cmd_t                        cmd_s2,
    input  stream_key_t                    key_s2,
    input  logic        [STREAM_SET_W-1:0] set_s2,
    output logic                           no_learn_s4,
    output logic                           hit_s5,
    output gg_inst_t                       handle_s5,
    output gg_rsp_t                        rsp_s5
);

  localparam int ENTRY_W = $bits(stream_entry_t);
  localparam int KEY_W = $bits(stream_key_t);

  function automatic stream_entry_t entry_from_cmd(logic [CMD_DATA_W-1:0] data);
    stream_entry_t entry;
    entry.valid = data[CMD_VALID_BIT];
    entry.key = data[KEY_W-1:0];
    entry.no_learn = data[CMD_NO_LEARN_BIT];
    entry.handle = data[CMD_HANDLE_LSB+:INST_W];
    return entry;
  endfunction

  // Commits
  logic hash_write_s1;
  logic hash_read_s2;
  logic tcam_write_s2;
  logic tcam_read_s2;

  assign hash_write_s1 = cmd_valid_s1 && cmd_s1.op == CMD_WRITE &&
      cmd_s1.table_id == TBL_STREAM_HASH &&
      cmd_s1.index < CMD_INDEX_W'(STREAM_SETS * STREAM_WAYS);
  assign hash_read_s2 = cmd_valid_s2 && cmd_s2.op == CMD_READ && cmd_s2.table_id == TBL_STREAM_HASH;
  assign tcam_write_s2 = cmd_valid_s2 && cmd_s2.op == CMD_WRITE &&
      cmd_s2.table_id == TBL_STREAM_TCAM && cmd_s2.index < CMD_INDEX_W'(STREAM_TCAM);
  assign tcam_read_s2 = cmd_valid_s2 && cmd_s2.op == CMD_READ && cmd_s2.table_id == TBL_STREAM_TCAM;

  // Hashed ways
  logic [STREAM_SET_W-1:0] read_set_s2;
  stream_entry_t [STREAM_WAYS-1:0] way_s3;
  stream_entry_t [STREAM_WAYS-1:0] way_s4;

  assign read_set_s2 = frame_s2 ? set_s2 : cmd_s2.index[STREAM_WAY_W+:STREAM_SET_W];

  for (genvar w = 0; w < STREAM_WAYS; w++) begin : g_way
    logic write_en;
    logic [STREAM_SET_W-1:0] write_set;
    stream_entry_t write_entry;

    always_comb begin
      write_en = init_busy;
      write_set = init_index;
      write_entry = '0;
      if (!init_busy && hash_write_s1 && cmd_s1.index[STREAM_WAY_W-1:0] == STREAM_WAY_W'(w)) begin
        write_en = 1'b1;
        write_set = cmd_s1.index[STREAM_WAY_W+:STREAM_SET_W];
        write_entry = entry_from_cmd(cmd_s1.data);
      end
    end

    gg_ram_1r1w #(
        .DEPTH(STREAM_SETS),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .clk    (clk),
        .rd_en  (frame_s2 || hash_read_s2),
        .rd_addr(read_set_s2),
        .rd_data(way_s3[w]),
        .wr_en  (write_en),
        .wr_addr(write_set),
        .wr_data(write_entry)
    );
  end

  always_ff @(posedge clk) begin
    way_s4 <= way_s3;
  end

  // Ternary entries, written in stage 2 so that stage 3 still sees the entry
  // that matched in stage 2 for every frame ahead of the commit
  tcam_entry_t [STREAM_TCAM-1:0] tcam_q;

  for (genvar e = 0; e < STREAM_TCAM; e++) begin : g_tcam
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tcam_q[e].valid <= 1'b0;
      end else if (init_busy) begin
        tcam_q[e] <= '0;
      end else if (tcam_write_s2 && cmd_s2.index[TCAM_W-1:0] == TCAM_W'(e)) begin
        tcam_q[e].valid <= cmd_s2.data[CMD_VALID_BIT];
        tcam_q[e].value <= cmd_s2.data[KEY_W-1:0];
        tcam_q[e].mask <= cmd_s2.data[CMD_MASK_LSB+:KEY_W];
        tcam_q[e].no_learn <= cmd_s2.data[CMD_NO_LEARN_BIT];
        tcam_q[e].handle <= cmd_s2.data[CMD_HANDLE_LSB+:INST_W];
      end
    end
  end

  // Ternary compare
  logic [STREAM_TCAM-1:0] tcam_match_s3;

  always_ff @(posedge clk) begin
    for (int e = 0; e < STREAM_TCAM; e++) begin
      tcam_match_s3[e] <= tcam_q[e].valid && ((key_s2 ^ tcam_q[e].value) & tcam_q[e].mask) == '0;
    end
  end

  // Lowest matching ternary entry
  logic tcam_hit_s3;
  gg_inst_t tcam_handle_s3;
  logic tcam_no_learn_s3;
  logic tcam_hit_s4;
  gg_inst_t tcam_handle_s4;
  logic tcam_no_learn_s4;

  always_comb begin
    tcam_hit_s3 = 1'b0;
    tcam_handle_s3 = '0;
    tcam_no_learn_s3 = 1'b0;
    for (int e = STREAM_TCAM - 1; e >= 0; e--) begin
      if (tcam_match_s3[e]) begin
        tcam_hit_s3 = 1'b1;
        tcam_handle_s3 = tcam_q[e].handle;
        tcam_no_learn_s3 = tcam_q[e].no_learn;
      end
    end
  end

  always_ff @(posedge clk) begin
    tcam_hit_s4 <= tcam_hit_s3;
    tcam_handle_s4 <= tcam_handle_s3;
    tcam_no_learn_s4 <= tcam_no_learn_s3;
  end

  // Key and read-back through the stages
  stream_key_t key_s3;
  stream_key_t key_s4;
  logic hash_read_s3;
  logic hash_read_s4;
  logic tcam_read_s3;
  logic tcam_read_s4;
  logic [CMD_INDEX_W-1:0] index_s3;
  logic [CMD_INDEX_W-1:0] index_s4;
  tcam_entry_t tcam_entry_s3;
  tcam_entry_t tcam_entry_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hash_read_s3 <= 1'b0;
      hash_read_s4 <= 1'b0;
      tcam_read_s3 <= 1'b0;
      tcam_read_s4 <= 1'b0;
    end else begin
      hash_read_s3 <= hash_read_s2;
      hash_read_s4 <= hash_read_s3;
      tcam_read_s3 <= tcam_read_s2;
      tcam_read_s4 <= tcam_read_s3;
    end
  end

  always_ff @(posedge clk) begin
    key_s3 <= key_s2;
    key_s4 <= key_s3;
    index_s3 <= cmd_s2.index;
    index_s4 <= index_s3;
    tcam_entry_s3 <= tcam_q[cmd_s2.index[TCAM_W-1:0]];
    tcam_entry_s4 <= tcam_entry_s3;
  end

  // Stage 4: way compare, hashed hit first
  logic hash_hit_s4;
  gg_inst_t hash_handle_s4;
  logic hash_no_learn_s4;
  stream_entry_t read_way_s4;
  gg_rsp_t rsp_s4;

  always_comb begin
    hash_hit_s4 = 1'b0;
    hash_handle_s4 = '0;
    hash_no_learn_s4 = 1'b0;
    for (int w = STREAM_WAYS - 1; w >= 0; w--) begin
      if (way_s4[w].valid && way_s4[w].key == key_s4) begin
        hash_hit_s4 = 1'b1;
        hash_handle_s4 = way_s4[w].handle;
        hash_no_learn_s4 = way_s4[w].no_learn;
      end
    end

    read_way_s4 = way_s4[index_s4[STREAM_WAY_W-1:0]];
    rsp_s4 = '0;
    if (hash_read_s4) begin
      rsp_s4.valid = 1'b1;
      if (index_s4 < CMD_INDEX_W'(STREAM_SETS * STREAM_WAYS)) begin
        rsp_s4.data[KEY_W-1:0] = read_way_s4.key;
        rsp_s4.data[CMD_VALID_BIT] = read_way_s4.valid;
        rsp_s4.data[CMD_HANDLE_LSB+:INST_W] = read_way_s4.handle;
        rsp_s4.data[CMD_NO_LEARN_BIT] = read_way_s4.no_learn;
      end
    end else if (tcam_read_s4) begin
      rsp_s4.valid = 1'b1;
      if (index_s4 < CMD_INDEX_W'(STREAM_TCAM)) begin
        rsp_s4.data[KEY_W-1:0] = tcam_entry_s4.value;
        rsp_s4.data[CMD_VALID_BIT] = tcam_entry_s4.valid;
        rsp_s4.data[CMD_HANDLE_LSB+:INST_W] = tcam_entry_s4.handle;
        rsp_s4.data[CMD_NO_LEARN_BIT] = tcam_entry_s4.no_learn;
        rsp_s4.data[CMD_MASK_LSB+:KEY_W] = tcam_entry_s4.mask;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_s5 <= '0;
    end else begin
      rsp_s5 <= rsp_s4;
    end
  end

  // The flag goes to the FDB, which makes its learning decision in stage 4
  assign no_learn_s4 = hash_hit_s4 ? hash_no_learn_s4 : tcam_hit_s4 && tcam_no_learn_s4;

  always_ff @(posedge clk) begin
    hit_s5 <= hash_hit_s4 || tcam_hit_s4;
    handle_s5 <= hash_hit_s4 ? hash_handle_s4 : tcam_handle_s4;
  end

endmodule
