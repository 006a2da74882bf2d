// Cell conservation proof harness for gg_bm
module formal_bm
  import gg_pkg::*;
#(
    parameter int NUM_PORTS = 4,
    parameter int NUM_CELLS = 16
) (
    input logic                            clk,
    input logic                            cmd_valid,
    input gg_cmd_t                         cmd,
    input logic       [NUM_PORTS-1:0]      alloc_req,
    input logic       [NUM_PORTS-1:0]      wr_req,
    input gg_wr_req_t [NUM_PORTS-1:0]      wr,
    input logic       [NUM_PORTS-1:0]      rd_req,
    input gg_rd_req_t [NUM_PORTS-1:0]      rd,
    input logic                            disc_valid,
    input gg_disc_t                        disc,
    input logic       [NUM_PORTS-1:0][2:0] new_copies,
    input logic       [NUM_PORTS-1:0]      new_cut
);

  localparam int CIDX_W = $clog2(NUM_CELLS);

  // Reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  logic                     bm_init_done;
  logic     [NUM_PORTS-1:0] live;
  gg_rsp_t                  bm_csr_rsp;
  logic     [NUM_PORTS-1:0] alloc_gnt;
  logic     [NUM_PORTS-1:0] alloc_ok;
  gg_cell_t [NUM_PORTS-1:0] alloc_cell;
  logic     [NUM_PORTS-1:0] wr_gnt;
  logic     [NUM_PORTS-1:0] rd_gnt;
  logic     [NUM_PORTS-1:0] rd_valid;
  gg_word_t [NUM_PORTS-1:0] rd_data;
  logic     [NUM_PORTS-1:0] link_valid;
  gg_cell_t [NUM_PORTS-1:0] link;
  logic                     disc_ready;
  logic     [     CELL_W:0] free_cells;

  // Nothing is offered before initialization ends, so the state at that point
  // is known and the proof can start from it.
  assign live = {NUM_PORTS{bm_init_done}};

  // Requests as the unit sees them
  logic cmd_valid_in;
  logic [NUM_PORTS-1:0] alloc_req_in;
  logic [NUM_PORTS-1:0] wr_req_in;
  gg_wr_req_t [NUM_PORTS-1:0] wr_in;
  logic [NUM_PORTS-1:0] rd_req_in;
  gg_rd_req_t [NUM_PORTS-1:0] rd_in;
  logic disc_valid_in;
  logic [NUM_PORTS-1:0][2:0] new_copies_in;
  logic [NUM_PORTS-1:0] new_cut_in;

`ifdef WARM_START
  // Warm start. Port 0 allocates, writes and reads every cell once, one cell
  // at a time, and the solver takes over WARM_CYCLES cycles after
  // initialization. The never-used counter has then run out, so every later
  // allocation comes from the free list and reuses a cell.
  localparam int WARM_CYCLES = 128;

  logic [7:0] warm_count_q;
  logic [CIDX_W:0] warm_cell_q;
  logic [1:0] warm_step_q;
  logic warm;

  assign warm = warm_count_q != 8'(WARM_CYCLES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_count_q <= '0;
      warm_cell_q  <= '0;
      warm_step_q  <= '0;
    end else if (bm_init_done && warm) begin
      warm_count_q <= warm_count_q + 8'd1;
      case (warm_step_q)
        2'd0: if (alloc_gnt[0] && alloc_ok[0]) warm_step_q <= 2'd1;
        2'd1: if (wr_gnt[0]) warm_step_q <= 2'd2;
        2'd2:
        if (rd_gnt[0]) begin
          warm_step_q <= 2'd0;
          warm_cell_q <= warm_cell_q + 1'b1;
        end
        default: warm_step_q <= 2'd0;
      endcase
    end
  end

  always_comb begin
    cmd_valid_in = cmd_valid && !warm;
    alloc_req_in = warm ? '0 : alloc_req;
    wr_req_in = warm ? '0 : wr_req;
    wr_in = wr;
    rd_req_in = warm ? '0 : rd_req;
    rd_in = rd;
    disc_valid_in = disc_valid && !warm;
    new_copies_in = new_copies;
    new_cut_in = warm ? '0 : new_cut;
    if (warm && warm_cell_q != (CIDX_W + 1)'(NUM_CELLS)) begin
      new_copies_in[0] = 3'd1;
      alloc_req_in[0] = warm_step_q == 2'd0;
      wr_req_in[0] = warm_step_q == 2'd1;
      wr_in[0] = '0;
      wr_in[0].cell_index = CELL_W'(warm_cell_q[CIDX_W-1:0]);
      wr_in[0].words = 3'd4;
      rd_req_in[0] = warm_step_q == 2'd2;
      rd_in[0] = '0;
      rd_in[0].cell_index = CELL_W'(warm_cell_q[CIDX_W-1:0]);
      rd_in[0].first = 1'b1;
      rd_in[0].words = 3'd4;
    end
  end
`else
  assign cmd_valid_in = cmd_valid;
  assign alloc_req_in = alloc_req;
  assign wr_req_in = wr_req;
  assign wr_in = wr;
  assign rd_req_in = rd_req;
  assign rd_in = rd;
  assign disc_valid_in = disc_valid;
  assign new_copies_in = new_copies;
  assign new_cut_in = new_cut;
`endif

  gg_bm #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS),
      .EN_CUT   (1'b1)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .bm_init_done    (bm_init_done),
      .csr_dcmd_valid  (cmd_valid_in && bm_init_done),
      .csr_dcmd        (cmd),
      .bm_csr_rsp      (bm_csr_rsp),
      .rx_bm_alloc_req (alloc_req_in & live),
      .bm_rx_alloc_gnt (alloc_gnt),
      .bm_rx_alloc_ok  (alloc_ok),
      .bm_rx_alloc_cell(alloc_cell),
      .rx_bm_wr_req    (wr_req_in & live),
      .rx_bm_wr        (wr_in),
      .bm_rx_wr_gnt    (wr_gnt),
      .rx_bm_wr_data   ('0),
      .tx_bm_rd_req    (rd_req_in & live),
      .tx_bm_rd        (rd_in),
      .bm_tx_rd_gnt    (rd_gnt),
      .bm_tx_rd_valid  (rd_valid),
      .bm_tx_rd_data   (rd_data),
      .bm_tx_link_valid(link_valid),
      .bm_tx_link      (link),
      .qm_bm_disc_valid(disc_valid_in && bm_init_done),
      .bm_qm_disc_ready(disc_ready),
      .qm_bm_disc      (disc),
      .bm_qm_free_cells(free_cells)
  );

  // Walker ops are not visible at the ports, so we watch its grant
  logic walker_gnt;
  logic [CIDX_W-1:0] walker_cell;

  assign walker_gnt  = dut.op_next.valid && dut.op_next.kind == 2'd2;
  assign walker_cell = dut.op_next.cell_index;

  gg_bm_shadow #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) u_shadow (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_gnt  (alloc_gnt),
      .alloc_ok   (alloc_ok),
      .alloc_cell (alloc_cell),
      .new_copies (new_copies_in),
      .new_cut    (new_cut_in),
      .alloc_count(dut.u_count.g_flops.mem_q[CIDX_W'(alloc_cell[0])]),
      .wr_req     (wr_req_in),
      .wr         (wr_in),
      .wr_gnt     (wr_gnt),
      .rd_req     (rd_req_in),
      .rd         (rd_in),
      .rd_gnt     (rd_gnt),
      .disc_valid (disc_valid_in),
      .disc       (disc),
      .disc_ready (disc_ready),
      .walker_gnt (walker_gnt),
      .walker_cell(walker_cell),
      .free_cells (free_cells),
      .list_fetch (dut.fetch),
      .list_count (dut.list_count_q),
      .list_push  (dut.u_free_list.wr_en),
      .list_cell  (dut.u_free_list.wr_data),
      .env_ok     ()
  );

endmodule
