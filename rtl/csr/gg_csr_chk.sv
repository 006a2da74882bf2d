// Assertions for the register block
module gg_csr_chk
  import gg_pkg::*;
#(
    parameter int                   NUM_PORTS  = 13,
    parameter int                   NUM_INST   = 512,
    parameter int                   NUM_CELLS  = 4096,
    parameter logic [MAX_PORTS-1:0] PMAC_PORTS = '0,
    parameter bit                   EN_CUT     = 1'b1,
    parameter int                   NUM_SRC    = NUM_PORTS + gg_pmac_count(PMAC_PORTS)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic csr_init_done,

    input logic                  s_axil_awvalid,
    input logic                  s_axil_awready,
    input logic                  s_axil_wvalid,
    input logic                  s_axil_wready,
    input logic                  s_axil_bvalid,
    input logic                  s_axil_bready,
    input logic [           1:0] s_axil_bresp,
    input logic                  s_axil_arvalid,
    input logic                  s_axil_arready,
    input logic                  s_axil_rvalid,
    input logic                  s_axil_rready,
    input logic [CSR_DATA_W-1:0] s_axil_rdata,
    input logic [           1:0] s_axil_rresp,
    input logic                  irq,

    input logic aw_push,
    input logic aw_full,
    input logic w_push,
    input logic w_full,
    input logic wr_en,
    input logic wr_hold,
    input logic rd_en,
    input logic rd_busy,

    input logic    csr_psfp_cmd_valid,
    input logic    psfp_csr_cmd_ready,
    input gg_cmd_t csr_psfp_cmd,
    input logic    csr_dcmd_valid,
    input logic    cmd_busy,

    input logic                           qm_csr_in_evt_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The length is free, every other field is range-checked.
    input gg_in_evt_t                     qm_csr_in_evt,
    // verilator lint_on UNUSEDSIGNAL
    input logic         [  NUM_PORTS-1:0] txsel_csr_hold_evt,
    input logic                           evt_push,
    input logic                           evt_full,
    input gg_drop_evt_t [3*NUM_PORTS-1:0] acc,
    input logic                           snap_busy,
    input logic                           snap_start,

    input logic        [  NUM_SRC-1:0] tx_csr_evt_valid,
    input gg_cut_cfg_t                 csr_cut_cfg,
    input logic        [  NUM_SRC-1:0] tx_csr_cut_evt_valid,
    input gg_cut_evt_e [  NUM_SRC-1:0] tx_csr_cut_evt,
    input logic        [NUM_PORTS-1:0] rx_csr_bound_evt,

    input logic         frer_csr_evt_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the function index is range-checked.
    input gg_frer_evt_t frer_csr_evt,
    // verilator lint_on UNUSEDSIGNAL
    input logic         frer_push,
    input logic         frer_full
);

  localparam int INIT_CYCLES = gg_init_cycles(NUM_CELLS);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Nothing moves before initialization
  a_no_aw_before_init :
  assert property (!init_done |-> !s_axil_awready && !s_axil_wready);
  a_no_ar_before_init :
  assert property (!init_done |-> !s_axil_arready);
  a_no_irq_before_init :
  assert property (!init_done |-> !irq);

  // Write channel
  a_aw_buffer :
  assert property (aw_push |-> s_axil_awvalid && s_axil_awready && !aw_full);
  a_w_buffer :
  assert property (w_push |-> s_axil_wvalid && s_axil_wready && !w_full);
  a_write_not_held :
  assert property (wr_en |-> !wr_hold);
  a_write_b_free :
  assert property (wr_en |-> !s_axil_bvalid || s_axil_bready);
  a_b_after_write :
  assert property (wr_en |=> s_axil_bvalid);
  a_b_held :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_bresp_legal :
  assert property (s_axil_bvalid |-> s_axil_bresp == 2'b00 || s_axil_bresp == 2'b10);

  // Read channel
  a_r_latency :
  assert property (rd_en |-> ##2 s_axil_rvalid);
  a_r_held :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  a_one_read :
  assert property (s_axil_arvalid && s_axil_arready |=> rd_busy);
  a_no_ar_while_busy :
  assert property (rd_busy |-> !s_axil_arready);
  a_read_while_busy :
  assert property (rd_en |-> rd_busy && !s_axil_rvalid);
  a_no_ar_during_r :
  assert property (s_axil_rvalid |-> !s_axil_arready);
  a_rresp_legal :
  assert property (s_axil_rvalid |-> s_axil_rresp == 2'b00 || s_axil_rresp == 2'b10);

  // Table commands
  a_cmd_held :
  assert property (csr_psfp_cmd_valid && !psfp_csr_cmd_ready |=> csr_psfp_cmd_valid && $stable(
      csr_psfp_cmd
  ));
  a_dcmd_pulse :
  assert property (csr_dcmd_valid |=> !csr_dcmd_valid);
  a_cmd_busy :
  assert property (csr_psfp_cmd_valid || csr_dcmd_valid |-> cmd_busy);

  // Counters
  a_in_evt_rate :
  assert property (qm_csr_in_evt_valid |=> !qm_csr_in_evt_valid);
  a_in_evt_fields :
  assert property (qm_csr_in_evt_valid |->
                   32'(qm_csr_in_evt.in_port) < NUM_PORTS && qm_csr_in_evt.color != 2'd3 &&
                   (!qm_csr_in_evt.stream_hit || 32'(qm_csr_in_evt.stream) < NUM_INST));
  a_in_evt_pmac :
  assert property (qm_csr_in_evt_valid && qm_csr_in_evt.pmac |-> PMAC_PORTS[qm_csr_in_evt.in_port]);
  a_in_evt_limit :
  assert property (qm_csr_in_evt_valid && qm_csr_in_evt.drop == DROP_RX_PMAC_LIMIT |->
                   qm_csr_in_evt.pmac);
  a_hold_evt_port :
  assert property ((txsel_csr_hold_evt & ~PMAC_PORTS[NUM_PORTS-1:0]) == '0);
  a_hold_evt_rate :
  assert property ((txsel_csr_hold_evt & $past(txsel_csr_hold_evt)) == '0);
  a_evt_queue :
  assert property (evt_push |-> !evt_full);
  for (genvar i = 0; i < 3 * NUM_PORTS; i++) begin : g_acc
    a_acc_frames :
    assert property (acc[i].frames != '1);
  end
  a_frer_evt_func :
  assert property (frer_csr_evt_valid |-> 32'(frer_csr_evt.func) < NUM_INST / 2);
  a_frer_evt_queue :
  assert property (frer_push |-> !frer_full);
  a_snap_start_idle :
  assert property (snap_start |-> !snap_busy);

  // Cut-through configuration and events. Only network ports cut through, and
  // a sent copy is also a transmitted one.
  localparam int HOST_PORT = NUM_PORTS - 1;
  localparam gg_pmask_t PRESENT = gg_pmask_t'((32'd1 << NUM_PORTS) - 1);
  localparam gg_pmask_t NETWORK = gg_pmask_t'((32'd1 << HOST_PORT) - 1);

  typedef logic [MAX_PORTS-1:0][NUM_CLASSES-1:0] mask_table_t;
  typedef logic [MAX_PORTS-1:0][MAX_PORTS-1:0] pair_table_t;

  function automatic mask_table_t present_masks();
    mask_table_t masks;
    masks = '0;
    for (int e = 0; e < NUM_PORTS; e++) begin
      masks[e] = '1;
    end
    return masks;
  endfunction

  function automatic pair_table_t present_pairs();
    pair_table_t pairs;
    pairs = '0;
    for (int e = 0; e < NUM_PORTS; e++) begin
      pairs[e] = PRESENT;
    end
    return pairs;
  endfunction

  localparam mask_table_t PRESENT_MASKS = present_masks();
  localparam pair_table_t PRESENT_PAIRS = present_pairs();

  a_cut_enable_ports :
  assert property ((csr_cut_cfg.enable & ~NETWORK) == '0);
  a_cut_absent_ports :
  assert property ((csr_cut_cfg.prio_mask & ~PRESENT_MASKS) == '0 &&
                   (csr_cut_cfg.rate_ok & ~PRESENT_PAIRS) == '0 &&
                   (csr_cut_cfg.rate_quarter & ~PRESENT_PAIRS) == '0);
  a_cut_quarter_ok :
  assert property ((csr_cut_cfg.rate_quarter & ~csr_cut_cfg.rate_ok) == '0);
  for (genvar s = 0; s < NUM_SRC; s++) begin : g_cut_src
    a_cut_sent_tx :
    assert property (tx_csr_cut_evt_valid[s] && tx_csr_cut_evt[s] == CUT_EVT_SENT |->
                     tx_csr_evt_valid[s]);
  end
  a_cut_host_evt :
  assert property (!tx_csr_cut_evt_valid[HOST_PORT] && !rx_csr_bound_evt[HOST_PORT]);
  if (!EN_CUT) begin : g_no_cut
    a_no_cut :
    assert property (csr_cut_cfg == '0 && tx_csr_cut_evt_valid == '0 && rx_csr_bound_evt == '0);
  end

  // Initialization length
  a_init_exact :
  assert property ($rose(rst_n) |-> !csr_init_done [* INIT_CYCLES] ##1 csr_init_done)
  else $error("csr_init_done not raised after exactly %0d cycles", INIT_CYCLES);

endmodule

bind gg_csr gg_csr_chk #(
    .NUM_PORTS (NUM_PORTS),
    .NUM_INST  (NUM_INST),
    .NUM_CELLS (NUM_CELLS),
    .PMAC_PORTS(PMAC_PORTS),
    .EN_CUT    (EN_CUT),
    .NUM_SRC   (NUM_SRC)
) u_csr_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .init_done           (init_done),
    .csr_init_done       (csr_init_done),
    .s_axil_awvalid      (s_axil_awvalid),
    .s_axil_awready      (s_axil_awready),
    .s_axil_wvalid       (s_axil_wvalid),
    .s_axil_wready       (s_axil_wready),
    .s_axil_bvalid       (s_axil_bvalid),
    .s_axil_bready       (s_axil_bready),
    .s_axil_bresp        (s_axil_bresp),
    .s_axil_arvalid      (s_axil_arvalid),
    .s_axil_arready      (s_axil_arready),
    .s_axil_rvalid       (s_axil_rvalid),
    .s_axil_rready       (s_axil_rready),
    .s_axil_rdata        (s_axil_rdata),
    .s_axil_rresp        (s_axil_rresp),
    .irq                 (irq),
    .aw_push             (u_axil.aw_push),
    .aw_full             (u_axil.aw_full),
    .w_push              (u_axil.w_push),
    .w_full              (u_axil.w_full),
    .wr_en               (wr_en),
    .wr_hold             (wr_hold),
    .rd_en               (rd_en),
    .rd_busy             (u_axil.rd_busy_q),
    .csr_psfp_cmd_valid  (csr_psfp_cmd_valid),
    .psfp_csr_cmd_ready  (psfp_csr_cmd_ready),
    .csr_psfp_cmd        (csr_psfp_cmd),
    .csr_dcmd_valid      (csr_dcmd_valid),
    .cmd_busy            (cmd_busy_q),
    .qm_csr_in_evt_valid (qm_csr_in_evt_valid),
    .qm_csr_in_evt       (qm_csr_in_evt),
    .txsel_csr_hold_evt  (txsel_csr_hold_evt),
    .evt_push            (u_cnt.in_evt_valid_q),
    .evt_full            (u_cnt.evt_full),
    .acc                 (u_cnt.acc_q),
    .snap_busy           (u_cnt.snap_busy_q),
    .snap_start          (snap_start_q),
    .tx_csr_evt_valid    (tx_csr_evt_valid),
    .csr_cut_cfg         (csr_cut_cfg),
    .tx_csr_cut_evt_valid(tx_csr_cut_evt_valid),
    .tx_csr_cut_evt      (tx_csr_cut_evt),
    .rx_csr_bound_evt    (rx_csr_bound_evt),
    .frer_csr_evt_valid  (frer_csr_evt_valid),
    .frer_csr_evt        (frer_csr_evt),
    .frer_push           (u_cnt.frer_evt_valid_q),
    .frer_full           (u_cnt.frer_full)
);
