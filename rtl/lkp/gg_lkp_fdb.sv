// Forwarding database with learning and aging. Two copies of the set RAM let a
// frame read its DA set and its SA set in the same cycle. Every change (learn,
// station move, hit refresh, commit, aging visit) is a read-modify-write of one
// whole set, decided in stage 4 and written to both copies in stage 5. Writes
// still in flight are forwarded to the sets read by later items, so every item
// sees the table exactly as left by the items ahead of it.
module gg_lkp_fdb
  import gg_pkg::*;
  import gg_lkp_pkg::*;
#(
    parameter int NUM_PORTS = 13
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      init_busy,
    input  logic      [FDB_SET_W-1:0] init_index,
    input  logic      [         31:0] age_period,
    input  logic                      frame_s2,
    input  logic                      slot_s2,
    input  logic                      cmd_valid_s2,
    input  gg_cmd_t                   cmd_s2,
    input  logic      [    MAC_W-1:0] da_s2,
    input  logic      [    MAC_W-1:0] sa_s2,
    input  gg_port_t                  in_port_s2,
    input  logic      [    VID_W-1:0] vid_s2,
    input  logic      [FDB_SET_W-1:0] da_set_s2,
    input  logic      [FDB_SET_W-1:0] sa_set_s2,
    input  logic                      learn_s2,
    input  logic                      filtered_s4,
    input  logic                      no_learn_s4,
    output logic                      da_hit_s5,
    output gg_pmask_t                 da_mask_s5,
    output logic                      learn_fail_s5,
    output gg_rsp_t                   rsp_s5
);

  localparam gg_pmask_t PORT_LIMIT = gg_pmask_t'({NUM_PORTS{1'b1}});
  localparam int ROW_W = $bits(fdb_row_t);
  localparam int PENDING_W = 4;

  typedef enum logic [2:0] {
    OP_NONE,
    OP_FRAME,
    OP_WRITE,
    OP_READ,
    OP_AGE
  } op_e;

  function automatic fdb_entry_t entry_from_cmd(logic [CMD_DATA_W-1:0] data);
    fdb_entry_t entry;
    entry.valid = data[CMD_FDB_VALID_BIT];
    entry.is_static = data[CMD_FDB_STATIC_BIT];
    entry.hit = data[CMD_FDB_HIT_BIT];
    entry.vid = data[CMD_VID_LSB+:VID_W];
    entry.mac = data[CMD_MAC_LSB+:MAC_W];
    if (entry.is_static) begin
      entry.dest = data[CMD_FDB_MASK_LSB+:MAX_PORTS] & PORT_LIMIT;
    end else begin
      entry.dest = gg_pmask_t'(data[CMD_FDB_PORT_LSB+:PORT_W]);
    end
    return entry;
  endfunction

  function automatic gg_pmask_t entry_mask(logic is_static, gg_pmask_t dest);
    return is_static ? dest : gg_pmask_t'(1) << dest[PORT_W-1:0];
  endfunction

  function automatic logic [CMD_DATA_W-1:0] entry_to_cmd(fdb_entry_t entry);
    logic [CMD_DATA_W-1:0] data;
    data = '0;
    data[CMD_MAC_LSB+:MAC_W] = entry.mac;
    data[CMD_VID_LSB+:VID_W] = entry.vid;
    data[CMD_FDB_VALID_BIT] = entry.valid;
    data[CMD_FDB_STATIC_BIT] = entry.is_static;
    data[CMD_FDB_HIT_BIT] = entry.hit;
    data[CMD_FDB_MASK_LSB+:MAX_PORTS] = entry_mask(entry.is_static, entry.dest);
    if (!entry.is_static) begin
      data[CMD_FDB_PORT_LSB+:PORT_W] = entry.dest[PORT_W-1:0];
    end
    return data;
  endfunction

  // Aging timer, one set visit per period
  logic [31:0] age_timer_q;
  logic [PENDING_W-1:0] age_pending_q;
  logic [FDB_SET_W-1:0] age_set_q;
  logic age_tick;
  logic age_visit_s2;

  assign age_tick = age_period != '0 && age_timer_q == '0;
  assign age_visit_s2 = slot_s2 && age_pending_q != '0 && !init_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_timer_q <= '0;
    end else if (age_period == '0) begin
      age_timer_q <= '0;
    end else if (age_tick) begin
      age_timer_q <= age_period - 1'b1;
    end else begin
      age_timer_q <= age_timer_q - 1'b1;
    end
  end

  // Ticks wait here for a free slot, so none is lost unless 15 are waiting.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_pending_q <= '0;
    end else if (age_period == '0) begin
      age_pending_q <= '0;
    end else if (age_tick && !age_visit_s2) begin
      if (age_pending_q != '1) begin
        age_pending_q <= age_pending_q + 1'b1;
      end
    end else if (!age_tick && age_visit_s2) begin
      age_pending_q <= age_pending_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_set_q <= '0;
    end else if (age_visit_s2) begin
      age_set_q <= age_set_q + 1'b1;
    end
  end

  // Stage 2: operation and reads
  op_e op_s2;
  logic [FDB_SET_W-1:0] set_a_s2;

  always_comb begin
    op_s2 = OP_NONE;
    set_a_s2 = age_set_q;
    if (frame_s2) begin
      op_s2 = OP_FRAME;
      set_a_s2 = da_set_s2;
    end else if (cmd_valid_s2 && cmd_s2.table_id == TBL_FDB) begin
      op_s2 = (cmd_s2.op == CMD_WRITE) ? OP_WRITE : OP_READ;
      set_a_s2 = cmd_s2.index[FDB_WAY_W+:FDB_SET_W];
    end else if (age_visit_s2) begin
      op_s2 = OP_AGE;
    end
  end

  fdb_row_t ram_a_s3;
  fdb_row_t ram_b_s3;
  logic write_en;
  logic [FDB_SET_W-1:0] write_set;
  fdb_row_t write_row;

  gg_ram_1r1w #(
      .DEPTH(FDB_SETS),
      .WIDTH(ROW_W)
  ) u_ram_a (
      .clk    (clk),
      .rd_en  (op_s2 != OP_NONE),
      .rd_addr(set_a_s2),
      .rd_data(ram_a_s3),
      .wr_en  (write_en),
      .wr_addr(write_set),
      .wr_data(write_row)
  );

  gg_ram_1r1w #(
      .DEPTH(FDB_SETS),
      .WIDTH(ROW_W)
  ) u_ram_b (
      .clk    (clk),
      .rd_en  (op_s2 == OP_FRAME),
      .rd_addr(sa_set_s2),
      .rd_data(ram_b_s3),
      .wr_en  (write_en),
      .wr_addr(write_set),
      .wr_data(write_row)
  );

  // Stages 3 and 4: operation fields
  op_e op_s3;
  op_e op_s4;
  logic [FDB_SET_W-1:0] set_a_s3;
  logic [FDB_SET_W-1:0] set_a_s4;
  logic [FDB_SET_W-1:0] set_b_s3;
  logic [FDB_SET_W-1:0] set_b_s4;
  logic [MAC_W-1:0] da_s3;
  logic [MAC_W-1:0] da_s4;
  logic [MAC_W-1:0] sa_s3;
  logic [MAC_W-1:0] sa_s4;
  logic [VID_W-1:0] vid_s3;
  logic [VID_W-1:0] vid_s4;
  gg_port_t in_port_s3;
  gg_port_t in_port_s4;
  logic learn_s3;
  logic learn_s4;
  logic [FDB_WAY_W-1:0] way_s3;
  logic [FDB_WAY_W-1:0] way_s4;
  logic index_ok_s3;
  logic index_ok_s4;
  fdb_entry_t cmd_entry_s3;
  fdb_entry_t cmd_entry_s4;
  fdb_row_t ram_a_s4;
  fdb_row_t ram_b_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s3 <= OP_NONE;
      op_s4 <= OP_NONE;
    end else begin
      op_s3 <= op_s2;
      op_s4 <= op_s3;
    end
  end

  always_ff @(posedge clk) begin
    set_a_s3 <= set_a_s2;
    set_a_s4 <= set_a_s3;
    set_b_s3 <= sa_set_s2;
    set_b_s4 <= set_b_s3;
    da_s3 <= da_s2;
    da_s4 <= da_s3;
    sa_s3 <= sa_s2;
    sa_s4 <= sa_s3;
    vid_s3 <= vid_s2;
    vid_s4 <= vid_s3;
    in_port_s3 <= in_port_s2;
    in_port_s4 <= in_port_s3;
    learn_s3 <= learn_s2;
    learn_s4 <= learn_s3;
    way_s3 <= cmd_s2.index[FDB_WAY_W-1:0];
    way_s4 <= way_s3;
    index_ok_s3 <= cmd_s2.index < CMD_INDEX_W'(FDB_SETS * FDB_WAYS);
    index_ok_s4 <= index_ok_s3;
    cmd_entry_s3 <= entry_from_cmd(cmd_s2.data);
    cmd_entry_s4 <= cmd_entry_s3;
    ram_a_s4 <= ram_a_s3;
    ram_b_s4 <= ram_b_s3;
  end

  // Writes in flight. A set read in stage 2 misses the writes of the three
  // items that were in stages 5 to 7 by the time it reaches stage 4.
  logic write_en_s5;
  logic write_en_s6;
  logic write_en_s7;
  logic [FDB_SET_W-1:0] write_set_s5;
  logic [FDB_SET_W-1:0] write_set_s6;
  logic [FDB_SET_W-1:0] write_set_s7;
  fdb_row_t write_row_s5;
  fdb_row_t write_row_s6;
  fdb_row_t write_row_s7;

  // Stage 4: lookups
  fdb_row_t row_a_s4;
  fdb_row_t row_b_s4;
  logic da_hit_s4;
  gg_pmask_t da_mask_s4;
  logic sa_hit_s4;
  logic [FDB_WAY_W-1:0] sa_way_s4;
  logic free_s4;
  logic [FDB_WAY_W-1:0] free_way_s4;

  always_comb begin
    if (write_en_s5 && write_set_s5 == set_a_s4) begin
      row_a_s4 = write_row_s5;
    end else if (write_en_s6 && write_set_s6 == set_a_s4) begin
      row_a_s4 = write_row_s6;
    end else if (write_en_s7 && write_set_s7 == set_a_s4) begin
      row_a_s4 = write_row_s7;
    end else begin
      row_a_s4 = ram_a_s4;
    end
  end

  always_comb begin
    if (write_en_s5 && write_set_s5 == set_b_s4) begin
      row_b_s4 = write_row_s5;
    end else if (write_en_s6 && write_set_s6 == set_b_s4) begin
      row_b_s4 = write_row_s6;
    end else if (write_en_s7 && write_set_s7 == set_b_s4) begin
      row_b_s4 = write_row_s7;
    end else begin
      row_b_s4 = ram_b_s4;
    end
  end

  always_comb begin
    da_hit_s4 = 1'b0;
    da_mask_s4 = '0;
    sa_hit_s4 = 1'b0;
    sa_way_s4 = '0;
    free_s4 = 1'b0;
    free_way_s4 = '0;
    for (int w = FDB_WAYS - 1; w >= 0; w--) begin
      if (row_a_s4[w].valid && row_a_s4[w].mac == da_s4 && row_a_s4[w].vid == vid_s4) begin
        da_hit_s4  = 1'b1;
        da_mask_s4 = entry_mask(row_a_s4[w].is_static, row_a_s4[w].dest);
      end
      if (row_b_s4[w].valid && row_b_s4[w].mac == sa_s4 && row_b_s4[w].vid == vid_s4) begin
        sa_hit_s4 = 1'b1;
        sa_way_s4 = FDB_WAY_W'(w);
      end
      if (!row_b_s4[w].valid) begin
        free_s4 = 1'b1;
        free_way_s4 = FDB_WAY_W'(w);
      end
    end
  end

  // Stage 4: set update
  logic write_en_s4;
  logic [FDB_SET_W-1:0] write_set_s4;
  fdb_row_t write_row_s4;
  logic learn_fail_s4;
  fdb_entry_t learned_s4;
  logic sa_static_s4;
  logic sa_fresh_s4;
  gg_pmask_t sa_dest_s4;

  assign learned_s4 = '{
          valid: 1'b1,
          is_static: 1'b0,
          hit: 1'b1,
          vid: vid_s4,
          mac: sa_s4,
          dest: gg_pmask_t'(in_port_s4)
      };
  assign sa_static_s4 = row_b_s4[sa_way_s4].is_static;
  assign sa_fresh_s4 = row_b_s4[sa_way_s4].hit;
  assign sa_dest_s4 = row_b_s4[sa_way_s4].dest;

  always_comb begin
    write_en_s4   = 1'b0;
    write_set_s4  = set_a_s4;
    write_row_s4  = row_a_s4;
    learn_fail_s4 = 1'b0;
    case (op_s4)
      OP_FRAME: begin
        write_set_s4 = set_b_s4;
        write_row_s4 = row_b_s4;
        if (learn_s4 && !filtered_s4 && !no_learn_s4) begin
          if (sa_hit_s4) begin
            if (!sa_static_s4 && (!sa_fresh_s4 || sa_dest_s4 != gg_pmask_t'(in_port_s4))) begin
              write_en_s4 = 1'b1;
              write_row_s4[sa_way_s4] = learned_s4;
            end
          end else if (free_s4) begin
            write_en_s4 = 1'b1;
            write_row_s4[free_way_s4] = learned_s4;
          end else begin
            learn_fail_s4 = 1'b1;
          end
        end
      end
      OP_WRITE: begin
        write_en_s4 = index_ok_s4;
        write_row_s4[way_s4] = cmd_entry_s4;
      end
      OP_AGE: begin
        write_en_s4 = 1'b1;
        for (int w = 0; w < FDB_WAYS; w++) begin
          if (!row_a_s4[w].is_static) begin
            if (row_a_s4[w].hit) begin
              write_row_s4[w].hit = 1'b0;
            end else begin
              write_row_s4[w].valid = 1'b0;
            end
          end
        end
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_en_s5 <= 1'b0;
      write_en_s6 <= 1'b0;
      write_en_s7 <= 1'b0;
      learn_fail_s5 <= 1'b0;
      rsp_s5 <= '0;
    end else begin
      write_en_s5 <= write_en_s4;
      write_en_s6 <= write_en_s5;
      write_en_s7 <= write_en_s6;
      learn_fail_s5 <= learn_fail_s4;
      rsp_s5 <= '0;
      if (op_s4 == OP_READ) begin
        rsp_s5.valid <= 1'b1;
        if (index_ok_s4) begin
          rsp_s5.data <= entry_to_cmd(row_a_s4[way_s4]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    write_set_s5 <= write_set_s4;
    write_set_s6 <= write_set_s5;
    write_set_s7 <= write_set_s6;
    write_row_s5 <= write_row_s4;
    write_row_s6 <= write_row_s5;
    write_row_s7 <= write_row_s6;
    da_hit_s5 <= da_hit_s4;
    da_mask_s5 <= da_mask_s4;
  end

  // Stage 5: write both copies; clearing after reset takes the port
  always_comb begin
    write_en  = write_en_s5;
    write_set = write_set_s5;
    write_row = write_row_s5;
    if (init_busy) begin
      write_en  = 1'b1;
      write_set = init_index;
      write_row = '0;
    end
  end

endmodule
