// Gongga-ATS switch core top level
module gg_top
  import gg_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    parameter int NUM_INST = 512,
    parameter int NUM_CELLS = 4096,
    parameter bit EN_SGATE = 1'b1,
    parameter bit EN_CBS = 1'b1,
    parameter bit EN_TAS = 1'b1,
    parameter bit EN_FRER = 1'b1,
    parameter bit EN_PREEMPT = 1'b1,
    parameter bit EN_CUT = 1'b1,
    parameter logic [MAX_PORTS-1:0] PMAC_PORTS = gg_pmac_default(NUM_PORTS)
) (
    input logic clk,
    input logic rst_n,

    // Receive MAC client interfaces
    input  logic [NUM_PORTS-1:0]             rx_tvalid,
    output logic [NUM_PORTS-1:0]             rx_tready,
    input  logic [NUM_PORTS-1:0][BEAT_W-1:0] rx_tdata,
    input  logic [NUM_PORTS-1:0][KEEP_W-1:0] rx_tkeep,
    input  logic [NUM_PORTS-1:0]             rx_tlast,
    input  logic [NUM_PORTS-1:0]             rx_tuser,
    input  logic [     PORT_W:0]             host_rx_tdest,

    // Transmit MAC client interfaces
    output logic [NUM_PORTS-1:0]             tx_tvalid,
    input  logic [NUM_PORTS-1:0]             tx_tready,
    output logic [NUM_PORTS-1:0][BEAT_W-1:0] tx_tdata,
    output logic [NUM_PORTS-1:0][KEEP_W-1:0] tx_tkeep,
    output logic [NUM_PORTS-1:0]             tx_tlast,
    output logic [NUM_PORTS-1:0]             tx_tuser,
    output logic [   PORT_W-1:0]             host_tx_tid,

    // pMAC receive interfaces
    input  logic [NUM_PORTS-1:0]             pmac_rx_tvalid,
    output logic [NUM_PORTS-1:0]             pmac_rx_tready,
    input  logic [NUM_PORTS-1:0][BEAT_W-1:0] pmac_rx_tdata,
    input  logic [NUM_PORTS-1:0][KEEP_W-1:0] pmac_rx_tkeep,
    input  logic [NUM_PORTS-1:0]             pmac_rx_tlast,
    input  logic [NUM_PORTS-1:0]             pmac_rx_tuser,

    // pMAC transmit interfaces
    output logic [NUM_PORTS-1:0]             pmac_tx_tvalid,
    input  logic [NUM_PORTS-1:0]             pmac_tx_tready,
    output logic [NUM_PORTS-1:0][BEAT_W-1:0] pmac_tx_tdata,
    output logic [NUM_PORTS-1:0][KEEP_W-1:0] pmac_tx_tkeep,
    output logic [NUM_PORTS-1:0]             pmac_tx_tlast,
    output logic [NUM_PORTS-1:0]             pmac_tx_tuser,

    // MAC merge control
    output logic [NUM_PORTS-1:0] mm_hold_req,
    input  logic [NUM_PORTS-1:0] mm_preempt_active,

    // Register slave
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [CSR_ADDR_W-1:0] s_axil_awaddr,
    input  logic [           2:0] s_axil_awprot,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    input  logic [CSR_DATA_W-1:0] s_axil_wdata,
    input  logic [           3:0] s_axil_wstrb,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    output logic [           1:0] s_axil_bresp,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    input  logic [CSR_ADDR_W-1:0] s_axil_araddr,
    input  logic [           2:0] s_axil_arprot,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,
    output logic [CSR_DATA_W-1:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,

    output logic irq
);

  localparam int NUM_RSP = 6 + 2 * NUM_PORTS;
  localparam int PMAC_COUNT = gg_pmac_count(PMAC_PORTS);
  localparam int NUM_PMAC = EN_PREEMPT ? PMAC_COUNT : 0;
  localparam int NUM_SRC = NUM_PORTS + NUM_PMAC;
  localparam logic [MAX_PORTS-1:0] PMAC_MASK = EN_PREEMPT ? PMAC_PORTS : '0;

  // Preemption ports must be network ports, four at most
  localparam logic [MAX_PORTS-1:0] PMAC_ALLOWED = MAX_PORTS'((32'd1 << (NUM_PORTS - 1)) - 32'd1);
  localparam bit PMAC_PORTS_OK = !EN_PREEMPT ||
      (PMAC_COUNT <= MAX_PMAC && (PMAC_PORTS & ~PMAC_ALLOWED) == '0);

  if (!PMAC_PORTS_OK) begin : g_bad_pmac_ports
    $fatal(
        1, "PMAC_PORTS %h: at most four network ports below port %0d", PMAC_PORTS, NUM_PORTS - 1
    );
  end

  logic rst_n_sync;

  // Time and configuration
  gg_time_t tb_now;
  logic [EPOCH_W-1:0] tb_epoch;
  gg_ptp_time_t tb_ptp_now;
  logic [MS_W-1:0] tb_ms_count;
  gg_time_t tb_ms_time;
  gg_cfg_t csr_cfg;
  logic csr_tb_ptp_step_valid;
  logic signed [PTP_TIME_W-1:0] csr_tb_ptp_step;
  logic csr_tb_ts_pop_in;
  logic csr_tb_ts_pop_out;
  logic tb_csr_ts_valid_in;
  logic tb_csr_ts_valid_out;
  gg_port_t tb_csr_ts_port_in;
  gg_port_t tb_csr_ts_port_out;
  gg_ts_evt_t tb_csr_ts_in;
  gg_ts_evt_t tb_csr_ts_out;
  logic [1:0] tb_csr_ts_overflow;

  // Commands and read-back
  logic csr_psfp_cmd_valid;
  logic psfp_csr_cmd_ready;
  gg_cmd_t csr_psfp_cmd;
  logic csr_dcmd_valid;
  gg_cmd_t csr_dcmd;
  gg_rsp_t [NUM_RSP-1:0] unit_csr_rsp;
  gg_rsp_t csr_rsp;

  // Initialization
  logic lkp_init_done;
  logic psfp_init_done;
  logic ats_init_done;
  logic bm_init_done;
  logic qm_init_done;
  logic csr_init_done;
  logic frer_init_done;
  logic init_done;

  // Receive to buffer and merge
  logic [NUM_SRC-1:0] rx_bm_alloc_req;
  logic [NUM_SRC-1:0] bm_rx_alloc_gnt;
  logic [NUM_SRC-1:0] bm_rx_alloc_ok;
  gg_cell_t [NUM_SRC-1:0] bm_rx_alloc_cell;
  logic [NUM_SRC-1:0] rx_bm_wr_req;
  gg_wr_req_t [NUM_SRC-1:0] rx_bm_wr;
  logic [NUM_SRC-1:0] bm_rx_wr_gnt;
  gg_word_t [NUM_SRC-1:0] rx_bm_wr_data;
  logic [NUM_SRC-1:0] rx_psfp_last;
  logic [NUM_SRC-1:0] rx_psfp_eof_valid;
  logic [NUM_SRC-1:0] psfp_rx_eof_ready;
  gg_eof_t [NUM_SRC-1:0] rx_psfp_eof;
  logic [NUM_SRC-1:0] rx_tb_ts_valid;
  gg_ts_evt_t [NUM_SRC-1:0] rx_tb_ts;

  // Ingress pipeline
  gg_item_t psfp_lkp_item;
  gg_item_t lkp_psfp_item;
  gg_item_t psfp_ats_item;
  gg_psfp_pkg::psfp_stage_t psfp_frer_stage;
  gg_psfp_pkg::psfp_stage_t frer_psfp_stage;
  logic frer_psfp_stream_en;
  gg_item_t ats_qm_item;
  logic qm_psfp_credit;
  logic lkp_csr_learn_fail;

  // Queues, selection and transmit
  logic qm_bm_disc_valid;
  logic bm_qm_disc_ready;
  gg_disc_t qm_bm_disc;
  logic [CELL_W:0] bm_qm_free_cells;
  gg_head_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] qm_txsel_head;
  logic [NUM_SRC-1:0] txsel_qm_deq_valid;
  gg_deq_t [NUM_SRC-1:0] txsel_qm_deq;
  logic [NUM_SRC-1:0] qm_tx_copy_valid;
  gg_copy_t [NUM_SRC-1:0] qm_tx_copy;
  logic [NUM_SRC-1:0] tx_qm_release_valid;
  gg_release_t [NUM_SRC-1:0] tx_qm_release;
  logic [NUM_SRC-1:0] txsel_tx_start_valid;
  logic [NUM_SRC-1:0] txsel_tx_start_drop;
  gg_etime_t [NUM_SRC-1:0] txsel_tx_start_time;
  logic [NUM_SRC-1:0] txsel_tx_start_bounded;
  gg_etime_t [NUM_SRC-1:0] txsel_tx_start_latest;
  logic [NUM_SRC-1:0][TPB_W-1:0] txsel_tx_tpb;
  logic [NUM_SRC-1:0] tx_txsel_ready;
  logic [NUM_SRC-1:0] tx_txsel_started;
  logic [NUM_SRC-1:0] tx_txsel_dropped;
  logic [NUM_SRC-1:0] tx_txsel_busy;
  gg_class_t [NUM_SRC-1:0] tx_txsel_busy_class;
  gg_etime_t [NUM_SRC-1:0] tx_txsel_busy_end;
  logic [NUM_SRC-1:0] tx_bm_rd_req;
  gg_rd_req_t [NUM_SRC-1:0] tx_bm_rd;
  logic [NUM_SRC-1:0] bm_tx_rd_gnt;
  logic [NUM_SRC-1:0] bm_tx_rd_valid;
  gg_word_t [NUM_SRC-1:0] bm_tx_rd_data;
  logic [NUM_SRC-1:0] bm_tx_link_valid;
  gg_cell_t [NUM_SRC-1:0] bm_tx_link;
  logic [NUM_SRC-1:0] tx_tb_ts_valid;
  gg_ts_evt_t [NUM_SRC-1:0] tx_tb_ts;
  logic [NUM_PORTS-1:0][PORT_W-1:0] tx_tid;

  // Counter events
  logic qm_csr_in_evt_valid;
  gg_in_evt_t qm_csr_in_evt;
  logic [NUM_PORTS-1:0] qm_csr_drop_valid;
  gg_len_t qm_csr_drop_len;
  logic [NUM_PORTS-1:0] txsel_csr_hold_evt;
  logic [NUM_SRC-1:0] tx_csr_evt_valid;
  gg_len_t [NUM_SRC-1:0] tx_csr_evt_len;
  logic [NUM_SRC-1:0] tx_csr_drop_valid;
  gg_len_t [NUM_SRC-1:0] tx_csr_drop_len;
  logic frer_csr_evt_valid;
  gg_frer_evt_t frer_csr_evt;
  logic frer_csr_latent;

  // Cut-through
  gg_cut_cfg_t csr_cut_cfg;
  gg_frontier_t [NUM_SRC-1:0] rx_tx_frontier;
  logic qm_tx_cut_end_valid;
  gg_cut_end_t qm_tx_cut_end;
  logic [NUM_SRC-1:0] tx_csr_cut_evt_valid;
  gg_cut_evt_e [NUM_SRC-1:0] tx_csr_cut_evt;
  logic [NUM_PORTS-1:0] rx_csr_bound_evt;

  // Reset synchronizer
  gg_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync)
  );

  // Initialization done
  assign init_done = lkp_init_done & psfp_init_done & ats_init_done & bm_init_done &
      qm_init_done & csr_init_done & frer_init_done;

  // Time base
  gg_tb #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_SRC   (NUM_SRC),
      .PMAC_PORTS(PMAC_MASK)
  ) u_tb (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .csr_tb_cfg           (csr_cfg),
      .csr_tb_ptp_step_valid(csr_tb_ptp_step_valid),
      .csr_tb_ptp_step      (csr_tb_ptp_step),
      .rx_tb_ts_valid       (rx_tb_ts_valid),
      .rx_tb_ts             (rx_tb_ts),
      .tx_tb_ts_valid       (tx_tb_ts_valid),
      .tx_tb_ts             (tx_tb_ts),
      .csr_tb_ts_pop_in     (csr_tb_ts_pop_in),
      .csr_tb_ts_pop_out    (csr_tb_ts_pop_out),
      .tb_csr_ts_valid_in   (tb_csr_ts_valid_in),
      .tb_csr_ts_valid_out  (tb_csr_ts_valid_out),
      .tb_csr_ts_port_in    (tb_csr_ts_port_in),
      .tb_csr_ts_port_out   (tb_csr_ts_port_out),
      .tb_csr_ts_in         (tb_csr_ts_in),
      .tb_csr_ts_out        (tb_csr_ts_out),
      .tb_csr_ts_overflow   (tb_csr_ts_overflow),
      .tb_now               (tb_now),
      .tb_epoch             (tb_epoch),
      .tb_ptp_now           (tb_ptp_now),
      .tb_ms_count          (tb_ms_count),
      .tb_ms_time           (tb_ms_time)
  );

  // Registers, commits and counters
  always_comb begin
    csr_rsp = '0;
    for (int i = 0; i < NUM_RSP; i++) begin
      csr_rsp.valid = csr_rsp.valid | unit_csr_rsp[i].valid;
      csr_rsp.data  = csr_rsp.data | unit_csr_rsp[i].data;
    end
  end

  gg_csr #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_INST  (NUM_INST),
      .NUM_CELLS (NUM_CELLS),
      .EN_PREEMPT(EN_PREEMPT),
      .EN_CBS    (EN_CBS),
      .EN_TAS    (EN_TAS),
      .EN_CUT    (EN_CUT),
      .PMAC_PORTS(PMAC_MASK),
      .NUM_SRC   (NUM_SRC)
  ) u_csr (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .init_done            (init_done),
      .csr_init_done        (csr_init_done),
      .s_axil_awvalid       (s_axil_awvalid),
      .s_axil_awready       (s_axil_awready),
      .s_axil_awaddr        (s_axil_awaddr),
      .s_axil_awprot        (s_axil_awprot),
      .s_axil_wvalid        (s_axil_wvalid),
      .s_axil_wready        (s_axil_wready),
      .s_axil_wdata         (s_axil_wdata),
      .s_axil_wstrb         (s_axil_wstrb),
      .s_axil_bvalid        (s_axil_bvalid),
      .s_axil_bready        (s_axil_bready),
      .s_axil_bresp         (s_axil_bresp),
      .s_axil_arvalid       (s_axil_arvalid),
      .s_axil_arready       (s_axil_arready),
      .s_axil_araddr        (s_axil_araddr),
      .s_axil_arprot        (s_axil_arprot),
      .s_axil_rvalid        (s_axil_rvalid),
      .s_axil_rready        (s_axil_rready),
      .s_axil_rdata         (s_axil_rdata),
      .s_axil_rresp         (s_axil_rresp),
      .irq                  (irq),
      .csr_cfg              (csr_cfg),
      .csr_psfp_cmd_valid   (csr_psfp_cmd_valid),
      .psfp_csr_cmd_ready   (psfp_csr_cmd_ready),
      .csr_psfp_cmd         (csr_psfp_cmd),
      .csr_dcmd_valid       (csr_dcmd_valid),
      .csr_dcmd             (csr_dcmd),
      .unit_csr_rsp         (csr_rsp),
      .tb_now               (tb_now),
      .tb_epoch             (tb_epoch),
      .tb_ptp_now           (tb_ptp_now),
      .csr_tb_ptp_step_valid(csr_tb_ptp_step_valid),
      .csr_tb_ptp_step      (csr_tb_ptp_step),
      .csr_tb_ts_pop_in     (csr_tb_ts_pop_in),
      .csr_tb_ts_pop_out    (csr_tb_ts_pop_out),
      .tb_csr_ts_valid_in   (tb_csr_ts_valid_in),
      .tb_csr_ts_valid_out  (tb_csr_ts_valid_out),
      .tb_csr_ts_port_in    (tb_csr_ts_port_in),
      .tb_csr_ts_port_out   (tb_csr_ts_port_out),
      .tb_csr_ts_in         (tb_csr_ts_in),
      .tb_csr_ts_out        (tb_csr_ts_out),
      .tb_csr_ts_overflow   (tb_csr_ts_overflow),
      .lkp_csr_learn_fail   (lkp_csr_learn_fail),
      .qm_csr_in_evt_valid  (qm_csr_in_evt_valid),
      .qm_csr_in_evt        (qm_csr_in_evt),
      .qm_csr_drop_valid    (qm_csr_drop_valid),
      .qm_csr_drop_len      (qm_csr_drop_len),
      .tx_csr_evt_valid     (tx_csr_evt_valid),
      .tx_csr_evt_len       (tx_csr_evt_len),
      .tx_csr_drop_valid    (tx_csr_drop_valid),
      .tx_csr_drop_len      (tx_csr_drop_len),
      .txsel_csr_hold_evt   (txsel_csr_hold_evt),
      .csr_cut_cfg          (csr_cut_cfg),
      .tx_csr_cut_evt_valid (tx_csr_cut_evt_valid),
      .tx_csr_cut_evt       (tx_csr_cut_evt),
      .rx_csr_bound_evt     (rx_csr_bound_evt),
      .frer_csr_evt_valid   (frer_csr_evt_valid),
      .frer_csr_evt         (frer_csr_evt),
      .frer_csr_latent      (frer_csr_latent)
  );

  // Receive ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rx
    gg_rx #(
        .PORT_ID(p),
        .HOST   (p == NUM_PORTS - 1),
        .EN_CUT (EN_CUT)
    ) u_rx (
        .clk              (clk),
        .rst_n            (rst_n_sync),
        .init_done        (init_done),
        .csr_rx_cfg       (csr_cfg),
        .csr_dcmd_valid   (csr_dcmd_valid),
        .csr_dcmd         (csr_dcmd),
        .tb_now           (tb_now),
        .tb_ptp_now       (tb_ptp_now),
        .csr_cut_cfg      (csr_cut_cfg),
        .txsel_rx_tpb     (txsel_tx_tpb[p]),
        .s_tvalid         (rx_tvalid[p]),
        .s_tready         (rx_tready[p]),
        .s_tdata          (rx_tdata[p]),
        .s_tkeep          (rx_tkeep[p]),
        .s_tlast          (rx_tlast[p]),
        .s_tuser          (rx_tuser[p]),
        .s_tdest          ((p == NUM_PORTS - 1) ? host_rx_tdest : '0),
        .rx_bm_alloc_req  (rx_bm_alloc_req[p]),
        .bm_rx_alloc_gnt  (bm_rx_alloc_gnt[p]),
        .bm_rx_alloc_ok   (bm_rx_alloc_ok[p]),
        .bm_rx_alloc_cell (bm_rx_alloc_cell[p]),
        .rx_bm_wr_req     (rx_bm_wr_req[p]),
        .rx_bm_wr         (rx_bm_wr[p]),
        .bm_rx_wr_gnt     (bm_rx_wr_gnt[p]),
        .rx_bm_wr_data    (rx_bm_wr_data[p]),
        .rx_psfp_last     (rx_psfp_last[p]),
        .rx_psfp_eof_valid(rx_psfp_eof_valid[p]),
        .psfp_rx_eof_ready(psfp_rx_eof_ready[p]),
        .rx_psfp_eof      (rx_psfp_eof[p]),
        .rx_tb_ts_valid   (rx_tb_ts_valid[p]),
        .rx_tb_ts         (rx_tb_ts[p]),
        .rx_tx_frontier   (rx_tx_frontier[p]),
        .rx_csr_bound_evt (rx_csr_bound_evt[p])
    );
  end

  // pMAC receive interfaces, sources NUM_PORTS and up
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_pmac_rx
    if (PMAC_MASK[p]) begin : g_on
      localparam int SOURCE = NUM_PORTS + gg_pmac_index(PMAC_MASK, p);

      // The pMAC unit never cuts through
      logic bound_evt;
      logic unused_bound;

      assign unused_bound = bound_evt;

      gg_rx #(
          .PORT_ID(p),
          .HOST   (1'b0),
          .PMAC   (1'b1),
          .EN_CUT (EN_CUT)
      ) u_rx (
          .clk              (clk),
          .rst_n            (rst_n_sync),
          .init_done        (init_done),
          .csr_rx_cfg       (csr_cfg),
          .csr_dcmd_valid   (csr_dcmd_valid),
          .csr_dcmd         (csr_dcmd),
          .tb_now           (tb_now),
          .tb_ptp_now       (tb_ptp_now),
          .csr_cut_cfg      (csr_cut_cfg),
          .txsel_rx_tpb     (txsel_tx_tpb[SOURCE]),
          .s_tvalid         (pmac_rx_tvalid[p]),
          .s_tready         (pmac_rx_tready[p]),
          .s_tdata          (pmac_rx_tdata[p]),
          .s_tkeep          (pmac_rx_tkeep[p]),
          .s_tlast          (pmac_rx_tlast[p]),
          .s_tuser          (pmac_rx_tuser[p]),
          .s_tdest          ('0),
          .rx_bm_alloc_req  (rx_bm_alloc_req[SOURCE]),
          .bm_rx_alloc_gnt  (bm_rx_alloc_gnt[SOURCE]),
          .bm_rx_alloc_ok   (bm_rx_alloc_ok[SOURCE]),
          .bm_rx_alloc_cell (bm_rx_alloc_cell[SOURCE]),
          .rx_bm_wr_req     (rx_bm_wr_req[SOURCE]),
          .rx_bm_wr         (rx_bm_wr[SOURCE]),
          .bm_rx_wr_gnt     (bm_rx_wr_gnt[SOURCE]),
          .rx_bm_wr_data    (rx_bm_wr_data[SOURCE]),
          .rx_psfp_last     (rx_psfp_last[SOURCE]),
          .rx_psfp_eof_valid(rx_psfp_eof_valid[SOURCE]),
          .psfp_rx_eof_ready(psfp_rx_eof_ready[SOURCE]),
          .rx_psfp_eof      (rx_psfp_eof[SOURCE]),
          .rx_tb_ts_valid   (rx_tb_ts_valid[SOURCE]),
          .rx_tb_ts         (rx_tb_ts[SOURCE]),
          .rx_tx_frontier   (rx_tx_frontier[SOURCE]),
          .rx_csr_bound_evt (bound_evt)
      );
    end else begin : g_off
      logic unused_rx;

      assign unused_rx = ^{
              pmac_rx_tvalid[p],
              pmac_rx_tdata[p],
              pmac_rx_tkeep[p],
              pmac_rx_tlast[p],
              pmac_rx_tuser[p]
          };
      assign pmac_rx_tready[p] = 1'b0;
    end
  end

  // Merge, stream filters, gates and meters
  gg_psfp #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_SRC   (NUM_SRC),
      .PMAC_PORTS(PMAC_MASK),
      .NUM_INST  (NUM_INST),
      .EN_SGATE  (EN_SGATE),
      .EN_CUT    (EN_CUT)
  ) u_psfp (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .psfp_init_done     (psfp_init_done),
      .tb_now             (tb_now),
      .tb_ptp_now         (tb_ptp_now),
      .rx_psfp_last       (rx_psfp_last),
      .rx_psfp_eof_valid  (rx_psfp_eof_valid),
      .psfp_rx_eof_ready  (psfp_rx_eof_ready),
      .rx_psfp_eof        (rx_psfp_eof),
      .csr_psfp_cmd_valid (csr_psfp_cmd_valid),
      .psfp_csr_cmd_ready (psfp_csr_cmd_ready),
      .csr_psfp_cmd       (csr_psfp_cmd),
      .psfp_lkp_item      (psfp_lkp_item),
      .lkp_psfp_item      (lkp_psfp_item),
      .psfp_ats_item      (psfp_ats_item),
      .qm_psfp_credit     (qm_psfp_credit),
      .psfp_frer_stage    (psfp_frer_stage),
      .frer_psfp_stage    (frer_psfp_stage),
      .frer_psfp_stream_en(frer_psfp_stream_en),
      .csr_cut_cfg        (csr_cut_cfg),
      .psfp_csr_rsp       (unit_csr_rsp[0])
  );

  // Frame replication and elimination, between the stream gate and the meter
  gg_frer #(
      .NUM_INST(NUM_INST),
      .EN_FRER (EN_FRER)
  ) u_frer (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .frer_init_done     (frer_init_done),
      .tb_ms_count        (tb_ms_count),
      .tb_ms_time         (tb_ms_time),
      .lkp_psfp_item      (lkp_psfp_item),
      .psfp_frer_stage    (psfp_frer_stage),
      .frer_psfp_stage    (frer_psfp_stage),
      .frer_psfp_stream_en(frer_psfp_stream_en),
      .frer_csr_evt_valid (frer_csr_evt_valid),
      .frer_csr_evt       (frer_csr_evt),
      .frer_csr_latent    (frer_csr_latent),
      .frer_csr_rsp       (unit_csr_rsp[5+2*NUM_PORTS])
  );

  // Stream identification, forwarding and learning
  gg_lkp #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_INST (NUM_INST)
  ) u_lkp (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .lkp_init_done     (lkp_init_done),
      .csr_lkp_cfg       (csr_cfg),
      .psfp_lkp_item     (psfp_lkp_item),
      .lkp_psfp_item     (lkp_psfp_item),
      .lkp_csr_learn_fail(lkp_csr_learn_fail),
      .lkp_csr_rsp       (unit_csr_rsp[1])
  );

  // Asynchronous traffic shaping
  gg_ats #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_INST (NUM_INST)
  ) u_ats (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .ats_init_done(ats_init_done),
      .psfp_ats_item(psfp_ats_item),
      .ats_qm_item  (ats_qm_item),
      .ats_csr_rsp  (unit_csr_rsp[2])
  );

  // Cell buffer
  gg_bm #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_SRC   (NUM_SRC),
      .PMAC_PORTS(PMAC_MASK),
      .NUM_CELLS (NUM_CELLS),
      .EN_CUT    (EN_CUT)
  ) u_bm (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .bm_init_done    (bm_init_done),
      .csr_dcmd_valid  (csr_dcmd_valid),
      .csr_dcmd        (csr_dcmd),
      .bm_csr_rsp      (unit_csr_rsp[3]),
      .rx_bm_alloc_req (rx_bm_alloc_req),
      .bm_rx_alloc_gnt (bm_rx_alloc_gnt),
      .bm_rx_alloc_ok  (bm_rx_alloc_ok),
      .bm_rx_alloc_cell(bm_rx_alloc_cell),
      .rx_bm_wr_req    (rx_bm_wr_req),
      .rx_bm_wr        (rx_bm_wr),
      .bm_rx_wr_gnt    (bm_rx_wr_gnt),
      .rx_bm_wr_data   (rx_bm_wr_data),
      .tx_bm_rd_req    (tx_bm_rd_req),
      .tx_bm_rd        (tx_bm_rd),
      .bm_tx_rd_gnt    (bm_tx_rd_gnt),
      .bm_tx_rd_valid  (bm_tx_rd_valid),
      .bm_tx_rd_data   (bm_tx_rd_data),
      .bm_tx_link_valid(bm_tx_link_valid),
      .bm_tx_link      (bm_tx_link),
      .qm_bm_disc_valid(qm_bm_disc_valid),
      .bm_qm_disc_ready(bm_qm_disc_ready),
      .qm_bm_disc      (qm_bm_disc),
      .bm_qm_free_cells(bm_qm_free_cells)
  );

  // Queues and replication
  gg_qm #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_CELLS (NUM_CELLS),
      .NUM_SRC   (NUM_SRC),
      .PMAC_PORTS(PMAC_MASK),
      .EN_CUT    (EN_CUT)
  ) u_qm (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .qm_init_done       (qm_init_done),
      .tb_now             (tb_now),
      .tb_epoch           (tb_epoch),
      .csr_qm_cfg         (csr_cfg),
      .csr_dcmd_valid     (csr_dcmd_valid),
      .csr_dcmd           (csr_dcmd),
      .qm_csr_rsp         (unit_csr_rsp[4]),
      .ats_qm_item        (ats_qm_item),
      .qm_psfp_credit     (qm_psfp_credit),
      .qm_bm_disc_valid   (qm_bm_disc_valid),
      .bm_qm_disc_ready   (bm_qm_disc_ready),
      .qm_bm_disc         (qm_bm_disc),
      .bm_qm_free_cells   (bm_qm_free_cells),
      .qm_txsel_head      (qm_txsel_head),
      .txsel_qm_deq_valid (txsel_qm_deq_valid),
      .txsel_qm_deq       (txsel_qm_deq),
      .qm_tx_copy_valid   (qm_tx_copy_valid),
      .qm_tx_copy         (qm_tx_copy),
      .tx_qm_release_valid(tx_qm_release_valid),
      .tx_qm_release      (tx_qm_release),
      .qm_csr_in_evt_valid(qm_csr_in_evt_valid),
      .qm_csr_in_evt      (qm_csr_in_evt),
      .qm_csr_drop_valid  (qm_csr_drop_valid),
      .qm_csr_drop_len    (qm_csr_drop_len),
      .qm_tx_cut_end_valid(qm_tx_cut_end_valid),
      .qm_tx_cut_end      (qm_tx_cut_end)
  );

  // Transmit ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_tx
    // pMAC channel of the port's selection, source NUM_PORTS and up
    logic txsel_qm_deq_valid_p;
    gg_deq_t txsel_qm_deq_p;
    logic tx_txsel_ready_p;
    logic tx_txsel_started_p;
    logic tx_txsel_dropped_p;
    logic tx_txsel_busy_p;
    gg_class_t tx_txsel_busy_class_p;
    gg_etime_t tx_txsel_busy_end_p;
    logic txsel_tx_start_valid_p;
    logic txsel_tx_start_drop_p;
    gg_etime_t txsel_tx_start_time_p;
    logic txsel_tx_start_bounded_p;
    gg_etime_t txsel_tx_start_latest_p;
    logic [TPB_W-1:0] txsel_tx_tpb_p;

    if (PMAC_MASK[p]) begin : g_pmac
      localparam int SOURCE = NUM_PORTS + gg_pmac_index(PMAC_MASK, p);

      assign txsel_qm_deq_valid[SOURCE] = txsel_qm_deq_valid_p;
      assign txsel_qm_deq[SOURCE] = txsel_qm_deq_p;
      assign tx_txsel_ready_p = tx_txsel_ready[SOURCE];
      assign tx_txsel_started_p = tx_txsel_started[SOURCE];
      assign tx_txsel_dropped_p = tx_txsel_dropped[SOURCE];
      assign tx_txsel_busy_p = tx_txsel_busy[SOURCE];
      assign tx_txsel_busy_class_p = tx_txsel_busy_class[SOURCE];
      assign tx_txsel_busy_end_p = tx_txsel_busy_end[SOURCE];
      assign txsel_tx_start_valid[SOURCE] = txsel_tx_start_valid_p;
      assign txsel_tx_start_drop[SOURCE] = txsel_tx_start_drop_p;
      assign txsel_tx_start_time[SOURCE] = txsel_tx_start_time_p;
      assign txsel_tx_start_bounded[SOURCE] = txsel_tx_start_bounded_p;
      assign txsel_tx_start_latest[SOURCE] = txsel_tx_start_latest_p;
      assign txsel_tx_tpb[SOURCE] = txsel_tx_tpb_p;
    end else begin : g_express
      logic unused_channel;

      assign tx_txsel_ready_p = '0;
      assign tx_txsel_started_p = '0;
      assign tx_txsel_dropped_p = '0;
      assign tx_txsel_busy_p = '0;
      assign tx_txsel_busy_class_p = '0;
      assign tx_txsel_busy_end_p = '0;
      assign unused_channel = ^{
              txsel_qm_deq_valid_p,
              txsel_qm_deq_p,
              txsel_tx_start_valid_p,
              txsel_tx_start_drop_p,
              txsel_tx_start_time_p,
              txsel_tx_start_bounded_p,
              txsel_tx_start_latest_p,
              txsel_tx_tpb_p
          };
    end

    gg_txsel #(
        .PORT_ID (p),
        .EN_CBS  (EN_CBS),
        .EN_TAS  (EN_TAS),
        .PMAC    (PMAC_MASK[p]),
        .PMAC_SRC(PMAC_MASK[p] ? NUM_PORTS + gg_pmac_index(PMAC_MASK, p) : 0),
        .NUM_SRC (NUM_SRC)
    ) u_txsel (
        .clk                     (clk),
        .rst_n                   (rst_n_sync),
        .tb_now                  (tb_now),
        .tb_epoch                (tb_epoch),
        .tb_ptp_now              (tb_ptp_now),
        .csr_dcmd_valid          (csr_dcmd_valid),
        .csr_dcmd                (csr_dcmd),
        .txsel_csr_rsp           (unit_csr_rsp[5+p]),
        .qm_txsel_head           (qm_txsel_head[p]),
        .txsel_qm_deq_valid      (txsel_qm_deq_valid[p]),
        .txsel_qm_deq            (txsel_qm_deq[p]),
        .tx_txsel_ready          (tx_txsel_ready[p]),
        .tx_txsel_started        (tx_txsel_started[p]),
        .tx_txsel_dropped        (tx_txsel_dropped[p]),
        .tx_txsel_busy           (tx_txsel_busy[p]),
        .tx_txsel_busy_class     (tx_txsel_busy_class[p]),
        .tx_txsel_busy_end       (tx_txsel_busy_end[p]),
        .txsel_tx_start_valid    (txsel_tx_start_valid[p]),
        .txsel_tx_start_drop     (txsel_tx_start_drop[p]),
        .txsel_tx_start_time     (txsel_tx_start_time[p]),
        .txsel_tx_start_bounded  (txsel_tx_start_bounded[p]),
        .txsel_tx_start_latest   (txsel_tx_start_latest[p]),
        .txsel_tx_tpb            (txsel_tx_tpb[p]),
        .txsel_qm_deq_valid_p    (txsel_qm_deq_valid_p),
        .txsel_qm_deq_p          (txsel_qm_deq_p),
        .tx_txsel_ready_p        (tx_txsel_ready_p),
        .tx_txsel_started_p      (tx_txsel_started_p),
        .tx_txsel_dropped_p      (tx_txsel_dropped_p),
        .tx_txsel_busy_p         (tx_txsel_busy_p),
        .tx_txsel_busy_class_p   (tx_txsel_busy_class_p),
        .tx_txsel_busy_end_p     (tx_txsel_busy_end_p),
        .txsel_tx_start_valid_p  (txsel_tx_start_valid_p),
        .txsel_tx_start_drop_p   (txsel_tx_start_drop_p),
        .txsel_tx_start_time_p   (txsel_tx_start_time_p),
        .txsel_tx_start_bounded_p(txsel_tx_start_bounded_p),
        .txsel_tx_start_latest_p (txsel_tx_start_latest_p),
        .txsel_tx_tpb_p          (txsel_tx_tpb_p),
        .mm_preempt_active       (mm_preempt_active[p]),
        .mm_hold_req             (mm_hold_req[p]),
        .txsel_csr_hold_evt      (txsel_csr_hold_evt[p])
    );

    gg_tx #(
        .PORT_ID     (p),
        .HOST        (p == NUM_PORTS - 1),
        .URGENT_WORDS(gg_urgent_words(gg_bounded_sources(NUM_PORTS, NUM_SRC, EN_CUT))),
        .EN_CUT      (EN_CUT),
        .NUM_SRC     (NUM_SRC),
        .CUT_BOUND   (gg_urgent_read_bound(gg_bounded_sources(NUM_PORTS, NUM_SRC, EN_CUT)))
    ) u_tx (
        .clk                   (clk),
        .rst_n                 (rst_n_sync),
        .init_done             (init_done),
        .tb_now                (tb_now),
        .tb_epoch              (tb_epoch),
        .tb_ptp_now            (tb_ptp_now),
        .csr_dcmd_valid        (csr_dcmd_valid),
        .csr_dcmd              (csr_dcmd),
        .tx_csr_rsp            (unit_csr_rsp[5+NUM_PORTS+p]),
        .csr_tx_cfg            (csr_cfg),
        .qm_tx_copy_valid      (qm_tx_copy_valid[p]),
        .qm_tx_copy            (qm_tx_copy[p]),
        .csr_cut_cfg           (csr_cut_cfg),
        .rx_tx_frontier        (rx_tx_frontier),
        .qm_tx_cut_end_valid   (qm_tx_cut_end_valid),
        .qm_tx_cut_end         (qm_tx_cut_end),
        .txsel_tx_start_valid  (txsel_tx_start_valid[p]),
        .txsel_tx_start_drop   (txsel_tx_start_drop[p]),
        .txsel_tx_start_time   (txsel_tx_start_time[p]),
        .txsel_tx_start_bounded(txsel_tx_start_bounded[p]),
        .txsel_tx_start_latest (txsel_tx_start_latest[p]),
        .txsel_tx_tpb          (txsel_tx_tpb[p]),
        .tx_txsel_ready        (tx_txsel_ready[p]),
        .tx_txsel_started      (tx_txsel_started[p]),
        .tx_txsel_dropped      (tx_txsel_dropped[p]),
        .tx_txsel_busy         (tx_txsel_busy[p]),
        .tx_txsel_busy_class   (tx_txsel_busy_class[p]),
        .tx_txsel_busy_end     (tx_txsel_busy_end[p]),
        .tx_qm_release_valid   (tx_qm_release_valid[p]),
        .tx_qm_release         (tx_qm_release[p]),
        .tx_bm_rd_req          (tx_bm_rd_req[p]),
        .tx_bm_rd              (tx_bm_rd[p]),
        .bm_tx_rd_gnt          (bm_tx_rd_gnt[p]),
        .bm_tx_rd_valid        (bm_tx_rd_valid[p]),
        .bm_tx_rd_data         (bm_tx_rd_data[p]),
        .bm_tx_link_valid      (bm_tx_link_valid[p]),
        .bm_tx_link            (bm_tx_link[p]),
        .m_tvalid              (tx_tvalid[p]),
        .m_tready              (tx_tready[p]),
        .m_tdata               (tx_tdata[p]),
        .m_tkeep               (tx_tkeep[p]),
        .m_tlast               (tx_tlast[p]),
        .m_tuser               (tx_tuser[p]),
        .m_tid                 (tx_tid[p]),
        .tx_csr_evt_valid      (tx_csr_evt_valid[p]),
        .tx_csr_evt_len        (tx_csr_evt_len[p]),
        .tx_csr_drop_valid     (tx_csr_drop_valid[p]),
        .tx_csr_drop_len       (tx_csr_drop_len[p]),
        .tx_csr_cut_evt_valid  (tx_csr_cut_evt_valid[p]),
        .tx_csr_cut_evt        (tx_csr_cut_evt[p]),
        .tx_tb_ts_valid        (tx_tb_ts_valid[p]),
        .tx_tb_ts              (tx_tb_ts[p])
    );
  end

  assign host_tx_tid = tx_tid[NUM_PORTS-1];

  // pMAC transmit units, sources NUM_PORTS and up
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_pmac_tx
    if (PMAC_MASK[p]) begin : g_on
      localparam int SOURCE = NUM_PORTS + gg_pmac_index(PMAC_MASK, p);

      // The eMAC unit of the port answers the port's table reads
      gg_rsp_t rsp;
      logic [PORT_W-1:0] tid;
      logic unused_tx;

      assign unused_tx = ^{rsp, tid};

      gg_tx #(
          .PORT_ID     (p),
          .HOST        (1'b0),
          .PMAC        (1'b1),
          .URGENT_WORDS(gg_urgent_words(gg_bounded_sources(NUM_PORTS, NUM_SRC, EN_CUT))),
          .EN_CUT      (EN_CUT),
          .NUM_SRC     (NUM_SRC),
          .CUT_BOUND   (gg_urgent_read_bound(gg_bounded_sources(NUM_PORTS, NUM_SRC, EN_CUT)))
      ) u_tx (
          .clk                   (clk),
          .rst_n                 (rst_n_sync),
          .init_done             (init_done),
          .tb_now                (tb_now),
          .tb_epoch              (tb_epoch),
          .tb_ptp_now            (tb_ptp_now),
          .csr_dcmd_valid        (csr_dcmd_valid),
          .csr_dcmd              (csr_dcmd),
          .tx_csr_rsp            (rsp),
          .csr_tx_cfg            (csr_cfg),
          .qm_tx_copy_valid      (qm_tx_copy_valid[SOURCE]),
          .qm_tx_copy            (qm_tx_copy[SOURCE]),
          .csr_cut_cfg           (csr_cut_cfg),
          .rx_tx_frontier        (rx_tx_frontier),
          .qm_tx_cut_end_valid   (qm_tx_cut_end_valid),
          .qm_tx_cut_end         (qm_tx_cut_end),
          .txsel_tx_start_valid  (txsel_tx_start_valid[SOURCE]),
          .txsel_tx_start_drop   (txsel_tx_start_drop[SOURCE]),
          .txsel_tx_start_time   (txsel_tx_start_time[SOURCE]),
          .txsel_tx_start_bounded(txsel_tx_start_bounded[SOURCE]),
          .txsel_tx_start_latest (txsel_tx_start_latest[SOURCE]),
          .txsel_tx_tpb          (txsel_tx_tpb[SOURCE]),
          .tx_txsel_ready        (tx_txsel_ready[SOURCE]),
          .tx_txsel_started      (tx_txsel_started[SOURCE]),
          .tx_txsel_dropped      (tx_txsel_dropped[SOURCE]),
          .tx_txsel_busy         (tx_txsel_busy[SOURCE]),
          .tx_txsel_busy_class   (tx_txsel_busy_class[SOURCE]),
          .tx_txsel_busy_end     (tx_txsel_busy_end[SOURCE]),
          .tx_qm_release_valid   (tx_qm_release_valid[SOURCE]),
          .tx_qm_release         (tx_qm_release[SOURCE]),
          .tx_bm_rd_req          (tx_bm_rd_req[SOURCE]),
          .tx_bm_rd              (tx_bm_rd[SOURCE]),
          .bm_tx_rd_gnt          (bm_tx_rd_gnt[SOURCE]),
          .bm_tx_rd_valid        (bm_tx_rd_valid[SOURCE]),
          .bm_tx_rd_data         (bm_tx_rd_data[SOURCE]),
          .bm_tx_link_valid      (bm_tx_link_valid[SOURCE]),
          .bm_tx_link            (bm_tx_link[SOURCE]),
          .m_tvalid              (pmac_tx_tvalid[p]),
          .m_tready              (pmac_tx_tready[p]),
          .m_tdata               (pmac_tx_tdata[p]),
          .m_tkeep               (pmac_tx_tkeep[p]),
          .m_tlast               (pmac_tx_tlast[p]),
          .m_tuser               (pmac_tx_tuser[p]),
          .m_tid                 (tid),
          .tx_csr_evt_valid      (tx_csr_evt_valid[SOURCE]),
          .tx_csr_evt_len        (tx_csr_evt_len[SOURCE]),
          .tx_csr_drop_valid     (tx_csr_drop_valid[SOURCE]),
          .tx_csr_drop_len       (tx_csr_drop_len[SOURCE]),
          .tx_csr_cut_evt_valid  (tx_csr_cut_evt_valid[SOURCE]),
          .tx_csr_cut_evt        (tx_csr_cut_evt[SOURCE]),
          .tx_tb_ts_valid        (tx_tb_ts_valid[SOURCE]),
          .tx_tb_ts              (tx_tb_ts[SOURCE])
      );
    end else begin : g_off
      logic unused_ready;

      assign unused_ready = pmac_tx_tready[p];
      assign pmac_tx_tvalid[p] = 1'b0;
      assign pmac_tx_tdata[p] = '0;
      assign pmac_tx_tkeep[p] = '0;
      assign pmac_tx_tlast[p] = 1'b0;
      assign pmac_tx_tuser[p] = 1'b0;
    end
  end

endmodule
