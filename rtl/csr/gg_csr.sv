// Register block. The AXI4-Lite front end hands us at most one write and one
// read per cycle, each in bus order. Table commands are range-checked in their
// write cycle and go from the staging registers to the merge or to every unit,
// and READ answers come back into staging. Counters live in gg_csr_cnt, and the
// interrupt is the OR of enabled sticky causes.
module gg_csr
  import gg_pkg::*;
#(
    parameter int                   NUM_PORTS  = 13,
    parameter int                   NUM_INST   = 512,
    parameter int                   NUM_CELLS  = 4096,
    parameter bit                   EN_PREEMPT = 1'b1,
    parameter bit                   EN_CBS     = 1'b1,
    parameter bit                   EN_TAS     = 1'b1,
    parameter bit                   EN_CUT     = 1'b1,
    parameter logic [MAX_PORTS-1:0] PMAC_PORTS = '0,
    parameter int                   NUM_SRC    = NUM_PORTS + gg_pmac_count(PMAC_PORTS)
) (
    input  logic clk,
    // verilator lint_off SYNCASYNCNET
    // The bound checker samples the reset in its disable condition.
    input  logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic init_done,
    output logic csr_init_done,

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
    output logic                  irq,

    output gg_cfg_t csr_cfg,
    output logic    csr_psfp_cmd_valid,
    input  logic    psfp_csr_cmd_ready,
    output gg_cmd_t csr_psfp_cmd,
    output logic    csr_dcmd_valid,
    output gg_cmd_t csr_dcmd,
    input  gg_rsp_t unit_csr_rsp,

    input  gg_time_t                      tb_now,
    input  logic         [   EPOCH_W-1:0] tb_epoch,
    input  gg_ptp_time_t                  tb_ptp_now,
    output logic                          csr_tb_ptp_step_valid,
    output logic signed  [PTP_TIME_W-1:0] csr_tb_ptp_step,
    output logic                          csr_tb_ts_pop_in,
    output logic                          csr_tb_ts_pop_out,
    input  logic                          tb_csr_ts_valid_in,
    input  logic                          tb_csr_ts_valid_out,
    input  gg_port_t                      tb_csr_ts_port_in,
    input  gg_port_t                      tb_csr_ts_port_out,
    input  gg_ts_evt_t                    tb_csr_ts_in,
    input  gg_ts_evt_t                    tb_csr_ts_out,
    input  logic         [           1:0] tb_csr_ts_overflow,

    input logic                       lkp_csr_learn_fail,
    input logic                       qm_csr_in_evt_valid,
    input gg_in_evt_t                 qm_csr_in_evt,
    input logic       [NUM_PORTS-1:0] qm_csr_drop_valid,
    input gg_len_t                    qm_csr_drop_len,
    input logic       [  NUM_SRC-1:0] tx_csr_evt_valid,
    input gg_len_t    [  NUM_SRC-1:0] tx_csr_evt_len,
    input logic       [  NUM_SRC-1:0] tx_csr_drop_valid,
    input gg_len_t    [  NUM_SRC-1:0] tx_csr_drop_len,
    input logic       [NUM_PORTS-1:0] txsel_csr_hold_evt,

    output gg_cut_cfg_t                 csr_cut_cfg,
    input  logic        [  NUM_SRC-1:0] tx_csr_cut_evt_valid,
    input  gg_cut_evt_e [  NUM_SRC-1:0] tx_csr_cut_evt,
    input  logic        [NUM_PORTS-1:0] rx_csr_bound_evt,

    input logic         frer_csr_evt_valid,
    input gg_frer_evt_t frer_csr_evt,
    input logic         frer_csr_latent
);

  // Register offsets
  localparam logic [CSR_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [CSR_ADDR_W-1:0] ADDR_BUILD = 16'h0004;
  localparam logic [CSR_ADDR_W-1:0] ADDR_BUILD_CELLS = 16'h0008;
  localparam logic [CSR_ADDR_W-1:0] ADDR_STATUS = 16'h000c;
  localparam logic [CSR_ADDR_W-1:0] ADDR_IRQ_STATUS = 16'h0010;
  localparam logic [CSR_ADDR_W-1:0] ADDR_IRQ_ENABLE = 16'h0014;
  localparam logic [CSR_ADDR_W-1:0] ADDR_MAX_FRAME_LEN = 16'h0020;
  localparam logic [CSR_ADDR_W-1:0] ADDR_AGE_PERIOD = 16'h0024;
  localparam logic [CSR_ADDR_W-1:0] ADDR_TIME_INCR = 16'h0028;
  localparam logic [CSR_ADDR_W-1:0] ADDR_PTP_INCR = 16'h002c;
  localparam logic [CSR_ADDR_W-1:0] ADDR_PTP_STEP0 = 16'h0030;
  localparam logic [CSR_ADDR_W-1:0] ADDR_PTP_STEP1 = 16'h0034;
  localparam logic [CSR_ADDR_W-1:0] ADDR_PTP_STEP2 = 16'h0038;
  localparam logic [CSR_ADDR_W-1:0] ADDR_NOW0 = 16'h0040;
  localparam logic [CSR_ADDR_W-1:0] ADDR_NOW1 = 16'h0044;
  localparam logic [CSR_ADDR_W-1:0] ADDR_PTP_NOW0 = 16'h0048;
  localparam logic [CSR_ADDR_W-1:0] ADDR_PTP_NOW1 = 16'h004c;
  localparam logic [CSR_ADDR_W-1:0] ADDR_PTP_NOW2 = 16'h0050;
  localparam logic [CSR_ADDR_W-1:0] ADDR_STAGE = 16'h0060;
  localparam logic [CSR_ADDR_W-1:0] ADDR_CMD = 16'h0080;
  localparam logic [CSR_ADDR_W-1:0] ADDR_CNT_CTRL = 16'h0090;
  localparam logic [CSR_ADDR_W-1:0] ADDR_CNT_SEL = 16'h0094;
  localparam logic [CSR_ADDR_W-1:0] ADDR_CUT_CTRL = 16'h00a0;
  localparam logic [CSR_ADDR_W-1:0] ADDR_CUT_MASK = 16'h00b0;
  localparam logic [CSR_ADDR_W-1:0] ADDR_CNT_DATA = 16'h0100;
  localparam logic [CSR_ADDR_W-1:0] ADDR_TS_IN = 16'h0140;
  localparam logic [CSR_ADDR_W-1:0] ADDR_TS_OUT = 16'h0150;

  localparam logic [CSR_DATA_W-1:0] ID_VALUE = 32'h4747_0103;
  localparam logic [LEN_W-1:0] MAX_FRAME_LEN_RESET = LEN_W'(1518);
  localparam logic [INCR_W-1:0] INCR_RESET = 32'h0320_0000;
  localparam int STAGE_WORDS = CMD_DATA_W / CSR_DATA_W;
  localparam int IRQ_W = 8;
  localparam int IRQ_CMD_DONE = 0;
  localparam int IRQ_SNAP_DONE = 1;
  localparam int IRQ_TS_IN_AVAIL = 2;
  localparam int IRQ_TS_OUT_AVAIL = 3;
  localparam int IRQ_TS_IN_OVF = 4;
  localparam int IRQ_TS_OUT_OVF = 5;
  localparam int IRQ_LEARN_FAIL = 6;
  localparam int IRQ_FRER_LATENT = 7;
  localparam int INIT_CYCLES = gg_init_cycles(NUM_CELLS);
  localparam int INIT_W = $clog2(INIT_CYCLES + 1);
  localparam int NUM_PMAC = gg_pmac_count(PMAC_PORTS);
  localparam logic [CSR_DATA_W-1:0] BUILD_VALUE = {
    16'(NUM_INST), EN_PREEMPT, EN_CUT, 3'h0, 3'(NUM_PMAC), 8'(NUM_PORTS)
  };
  localparam int CUT_MASK_WORDS = MAX_PORTS / 4;

  // Source count of the top
  if (NUM_SRC != NUM_PORTS + NUM_PMAC || (!EN_PREEMPT && NUM_PMAC != 0)) begin : g_bad_sources
    $fatal(1, "NUM_SRC %0d does not match PMAC_PORTS %h", NUM_SRC, PMAC_PORTS);
  end

  // Word address with the byte offset dropped
  function automatic logic [CSR_ADDR_W-3:0] word_of(logic [CSR_ADDR_W-1:0] addr);
    return (CSR_ADDR_W - 2)'(addr >> 2);
  endfunction

  function automatic logic in_block(logic [CSR_ADDR_W-1:0] addr, logic [CSR_ADDR_W-1:0] base,
                                    logic [CSR_ADDR_W-3:0] words);
    return word_of(addr) >= word_of(base) && word_of(addr) < word_of(base) + words;
  endfunction

  function automatic logic addr_mapped(logic [CSR_ADDR_W-1:0] addr);
    logic [CSR_ADDR_W-3:0] word;
    word = word_of(addr);
    return word <= word_of(
        ADDR_IRQ_ENABLE
    ) || (word >= word_of(
        ADDR_MAX_FRAME_LEN
    ) && word <= word_of(
        ADDR_PTP_NOW2
    ) && word != word_of(
        16'h003c
    )) || in_block(
        addr, ADDR_STAGE, 14'(STAGE_WORDS)
    ) || word == word_of(
        ADDR_CMD
    ) || word == word_of(
        ADDR_CNT_CTRL
    ) || word == word_of(
        ADDR_CNT_SEL
    ) || word == word_of(
        ADDR_CUT_CTRL
    ) || in_block(
        addr, ADDR_CUT_MASK, 14'(CUT_MASK_WORDS)
    ) || in_block(
        addr, ADDR_CNT_DATA, 14'd16
    ) || in_block(
        addr, ADDR_TS_IN, 14'd8
    );
  endfunction

  // Front end
  logic [CSR_ADDR_W-1:0] wr_addr;
  logic                  wr_hold;
  logic                  wr_error;
  logic                  wr_en;
  logic [CSR_DATA_W-1:0] wr_data;
  logic                  rd_en;
  logic [CSR_ADDR_W-1:0] rd_addr;
  logic [CSR_DATA_W-1:0] rd_data;
  logic                  rd_error_q;
  logic                  unused_axil;

  assign unused_axil = ^{s_axil_awprot, s_axil_arprot, s_axil_wstrb};

  gg_csr_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .wr_addr       (wr_addr),
      .wr_hold       (wr_hold),
      .wr_error      (wr_error),
      .wr_en         (wr_en),
      .wr_data       (wr_data),
      .rd_en         (rd_en),
      .rd_addr       (rd_addr),
      .rd_data       (rd_data),
      .rd_error      (rd_error_q)
  );

  // Write decode
  logic wr_stage;
  logic wr_cmd;
  logic cmd_busy_q;

  assign wr_stage = in_block(wr_addr, ADDR_STAGE, 14'(STAGE_WORDS));
  assign wr_cmd   = word_of(wr_addr) == word_of(ADDR_CMD);
  assign wr_hold  = cmd_busy_q && (wr_stage || wr_cmd);
  assign wr_error = !addr_mapped(wr_addr);

  function automatic logic wr_to(logic en, logic [CSR_ADDR_W-1:0] addr,
                                 logic [CSR_ADDR_W-1:0] target);
    return en && word_of(addr) == word_of(target);
  endfunction

  // Initialization
  logic [INIT_W-1:0] init_count_q;
  logic              init_done_q;
  logic              cnt_clear_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count_q <= '0;
      init_done_q  <= 1'b0;
    end else if (!init_done_q) begin
      init_count_q <= init_count_q + 1'b1;
      if (init_count_q == INIT_W'(INIT_CYCLES - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign csr_init_done = init_done_q && cnt_clear_done;

  // Global configuration
  logic [     LEN_W-1:0] max_frame_len_q;
  logic [          31:0] age_period_q;
  logic [    INCR_W-1:0] time_incr_q;
  logic [    INCR_W-1:0] ptp_incr_q;
  logic [PTP_TIME_W-1:0] ptp_step_q;
  logic                  ptp_step_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_frame_len_q  <= MAX_FRAME_LEN_RESET;
      age_period_q     <= '0;
      time_incr_q      <= INCR_RESET;
      ptp_incr_q       <= INCR_RESET;
      ptp_step_q       <= '0;
      ptp_step_valid_q <= 1'b0;
    end else begin
      ptp_step_valid_q <= wr_to(wr_en, wr_addr, ADDR_PTP_STEP2);
      if (wr_to(wr_en, wr_addr, ADDR_MAX_FRAME_LEN)) begin
        max_frame_len_q <= wr_data[LEN_W-1:0];
      end
      if (wr_to(wr_en, wr_addr, ADDR_AGE_PERIOD)) begin
        age_period_q <= wr_data;
      end
      if (wr_to(wr_en, wr_addr, ADDR_TIME_INCR)) begin
        time_incr_q <= wr_data;
      end
      if (wr_to(wr_en, wr_addr, ADDR_PTP_INCR)) begin
        ptp_incr_q <= wr_data;
      end
      if (wr_to(wr_en, wr_addr, ADDR_PTP_STEP0)) begin
        ptp_step_q[31:0] <= wr_data;
      end
      if (wr_to(wr_en, wr_addr, ADDR_PTP_STEP1)) begin
        ptp_step_q[63:32] <= wr_data;
      end
      if (wr_to(wr_en, wr_addr, ADDR_PTP_STEP2)) begin
        ptp_step_q[79:64] <= wr_data[15:0];
      end
    end
  end

  assign csr_cfg = '{
          max_frame_len: max_frame_len_q,
          age_period: age_period_q,
          time_incr: time_incr_q,
          ptp_incr: ptp_incr_q
      };
  assign csr_tb_ptp_step_valid = ptp_step_valid_q;
  assign csr_tb_ptp_step = ptp_step_q;

  // Entry fields that name a resource of the build
  localparam int STREAM_VALID = 63;
  localparam int STREAM_HANDLE_LSB = 64;
  localparam int FDB_VALID = 60;
  localparam int FDB_STATIC = 61;
  localparam int FDB_PORT_LSB = 80;
  localparam int FILTER_METER_EN = 22;
  localparam int FILTER_METER_LSB = 23;
  localparam int FILTER_ATS_EN = 34;
  localparam int FILTER_ATS_LSB = 35;
  localparam int ATS_INST_GROUP_LSB = 64;
  localparam int PORT_GROUP_LSB = 0;
  localparam int PORT_GROUP_EN = 16;
  localparam int NUM_GROUPS = NUM_INST / 2;
  localparam int FRER_RECOV_FUNC_LSB = 0;
  localparam int FRER_RECOV_EN = 15;
  localparam int FRER_GEN_FUNC_LSB = 16;
  localparam int FRER_GEN_EN = 31;
  localparam int FRER_HISTORY_LSB = 8;
  localparam int FRER_HISTORY_W = 6;
  localparam int FRER_HISTORY_MIN = 2;
  localparam int FRER_HISTORY_MAX = 32;

  // Staging and table commands
  logic       [STAGE_WORDS-1:0][CSR_DATA_W-1:0] stage_q;
  gg_cmd_op_e                                   cmd_op_q;
  logic       [            4:0]                 cmd_table_q;
  logic       [CMD_INDEX_W-1:0]                 cmd_index_q;
  logic                                         cmd_error_q;
  logic                                         cmd_psfp_valid_q;
  logic                                         cmd_direct_valid_q;
  logic                                         cmd_refused_q;
  logic                                         cmd_wait_q;
  logic                                         cmd_refused;
  logic                                         cmd_ordered;
  logic                                         cmd_accept;
  logic                                         cmd_issued_read;
  logic                                         rsp_take;
  logic                                         cmd_done;

  // Staging is final in the CMD write cycle, because one write is performed per
  // cycle and staging writes are held while a command is busy.
  logic       [ CMD_DATA_W-1:0]                 staged;

  assign staged = stage_q;

  always_comb begin
    logic [4:0] table_id;
    logic [CMD_INDEX_W-1:0] index;
    logic index_ok;
    logic entry_ok;
    table_id = wr_data[20:16];
    index = wr_data[CMD_INDEX_W-1:0];

    case (table_id)
      5'(TBL_STREAM_HASH): index_ok = index < CMD_INDEX_W'(STREAM_SETS * STREAM_WAYS);
      5'(TBL_STREAM_TCAM): index_ok = index < CMD_INDEX_W'(STREAM_TCAM);
      5'(TBL_FDB): index_ok = index < CMD_INDEX_W'(FDB_SETS * FDB_WAYS);
      5'(TBL_VLAN): index_ok = index < CMD_INDEX_W'(NUM_VLANS);
      5'(TBL_FILTER), 5'(TBL_METER), 5'(TBL_ATS_INST), 5'(TBL_FRER_STREAM):
      index_ok = index < CMD_INDEX_W'(NUM_INST);
      5'(TBL_SGATE): index_ok = index < CMD_INDEX_W'(NUM_SGATES);
      5'(TBL_SGATE_GCL): index_ok = index < CMD_INDEX_W'(NUM_SGATES * SGATE_LIST);
      5'(TBL_ATS_GROUP), 5'(TBL_FRER_GEN), 5'(TBL_FRER_RECOV):
      index_ok = index < CMD_INDEX_W'(NUM_GROUPS);
      5'(TBL_PORT_IN), 5'(TBL_PORT_OUT), 5'(TBL_TAS), 5'(TBL_BM_ADMIT), 5'(TBL_QM_ADMIT),
          5'(TBL_PREEMPT):
      index_ok = index < CMD_INDEX_W'(NUM_PORTS);
      5'(TBL_ATS_PORT_GROUP), 5'(TBL_SQ_MAP), 5'(TBL_CBS), 5'(TBL_TAS_MAXSDU):
      index_ok = index < CMD_INDEX_W'(NUM_PORTS * NUM_CLASSES);
      5'(TBL_TAS_GCL): index_ok = index < CMD_INDEX_W'(NUM_PORTS * TAS_LIST);
      default: index_ok = 1'b0;
    endcase

    case (table_id)
      5'(TBL_STREAM_HASH), 5'(TBL_STREAM_TCAM): begin
        entry_ok = !staged[STREAM_VALID] || 32'(staged[STREAM_HANDLE_LSB+:INST_W]) < NUM_INST;
      end
      5'(TBL_FDB): begin
        entry_ok = !staged[FDB_VALID] || staged[FDB_STATIC] ||
            32'(staged[FDB_PORT_LSB+:PORT_W]) < NUM_PORTS;
      end
      5'(TBL_FILTER): begin
        entry_ok = (!staged[FILTER_METER_EN] ||
                    32'(staged[FILTER_METER_LSB+:INST_W]) < NUM_INST) &&
            (!staged[FILTER_ATS_EN] || 32'(staged[FILTER_ATS_LSB+:INST_W]) < NUM_INST);
      end
      5'(TBL_ATS_INST): entry_ok = 32'(staged[ATS_INST_GROUP_LSB+:GROUP_W]) < NUM_GROUPS;
      5'(TBL_ATS_PORT_GROUP): begin
        entry_ok = !staged[PORT_GROUP_EN] || 32'(staged[PORT_GROUP_LSB+:GROUP_W]) < NUM_GROUPS;
      end
      5'(TBL_FRER_STREAM): begin
        entry_ok = (!staged[FRER_RECOV_EN] ||
                    32'(staged[FRER_RECOV_FUNC_LSB+:FRER_FUNC_W]) < NUM_GROUPS) &&
            (!staged[FRER_GEN_EN] || 32'(staged[FRER_GEN_FUNC_LSB+:FRER_FUNC_W]) < NUM_GROUPS);
      end
      5'(TBL_FRER_RECOV): begin
        entry_ok = 32'(staged[FRER_HISTORY_LSB+:FRER_HISTORY_W]) >= FRER_HISTORY_MIN &&
            32'(staged[FRER_HISTORY_LSB+:FRER_HISTORY_W]) <= FRER_HISTORY_MAX;
      end
      default: entry_ok = 1'b1;
    endcase

    cmd_refused = !index_ok || (!wr_data[24] && !entry_ok);
    cmd_ordered = gg_table_ordered(gg_table_e'(table_id));
  end

  assign cmd_accept = cmd_psfp_valid_q && psfp_csr_cmd_ready;
  assign cmd_issued_read = cmd_op_q == CMD_READ && (cmd_direct_valid_q || cmd_accept);
  assign rsp_take = (cmd_wait_q || cmd_issued_read) && unit_csr_rsp.valid;
  assign cmd_done = cmd_refused_q || rsp_take ||
      (cmd_op_q == CMD_WRITE && (cmd_direct_valid_q || cmd_accept));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_op_q           <= CMD_WRITE;
      cmd_table_q        <= '0;
      cmd_index_q        <= '0;
      cmd_busy_q         <= 1'b0;
      cmd_error_q        <= 1'b0;
      cmd_psfp_valid_q   <= 1'b0;
      cmd_direct_valid_q <= 1'b0;
      cmd_refused_q      <= 1'b0;
      cmd_wait_q         <= 1'b0;
    end else begin
      cmd_direct_valid_q <= 1'b0;
      cmd_refused_q      <= 1'b0;
      if (wr_to(wr_en, wr_addr, ADDR_CMD)) begin
        cmd_op_q           <= gg_cmd_op_e'(wr_data[24]);
        cmd_table_q        <= wr_data[20:16];
        cmd_index_q        <= wr_data[CMD_INDEX_W-1:0];
        cmd_busy_q         <= 1'b1;
        cmd_psfp_valid_q   <= !cmd_refused && cmd_ordered;
        cmd_direct_valid_q <= !cmd_refused && !cmd_ordered;
        cmd_refused_q      <= cmd_refused;
      end
      if (cmd_accept) begin
        cmd_psfp_valid_q <= 1'b0;
      end
      if (cmd_issued_read && !unit_csr_rsp.valid) begin
        cmd_wait_q <= 1'b1;
      end
      if (cmd_done) begin
        cmd_busy_q  <= 1'b0;
        cmd_wait_q  <= 1'b0;
        cmd_error_q <= cmd_refused_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else if (rsp_take) begin
      stage_q <= unit_csr_rsp.data;
    end else begin
      for (int k = 0; k < STAGE_WORDS; k++) begin
        if (wr_to(wr_en, wr_addr, ADDR_STAGE + CSR_ADDR_W'(4 * k))) begin
          stage_q[k] <= wr_data;
        end
      end
    end
  end

  assign csr_psfp_cmd = '{
          op: cmd_op_q,
          table_id: gg_table_e'(cmd_table_q),
          index: cmd_index_q,
          data: stage_q
      };
  assign csr_psfp_cmd_valid = cmd_psfp_valid_q;
  assign csr_dcmd = csr_psfp_cmd;
  assign csr_dcmd_valid = cmd_direct_valid_q;

  // Counters
  logic                   snap_start_q;
  logic                   snap_busy;
  logic                   snap_done;
  logic [            2:0] cnt_sel_set_q;
  logic [CMD_INDEX_W-1:0] cnt_sel_index_q;
  logic                   cnt_rd_en;
  logic [ CSR_DATA_W-1:0] cnt_rd_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_start_q    <= 1'b0;
      cnt_sel_set_q   <= '0;
      cnt_sel_index_q <= '0;
    end else begin
      snap_start_q <= wr_to(
          wr_en, wr_addr, ADDR_CNT_CTRL
      ) && wr_data[0] && !snap_busy && !snap_start_q;
      // Bit 29 extends the set field past 3, so that sets 0 to 3 keep their
      // codes in bits 31:30.
      if (wr_to(wr_en, wr_addr, ADDR_CNT_SEL)) begin
        cnt_sel_set_q   <= {wr_data[29], wr_data[31:30]};
        cnt_sel_index_q <= wr_data[CMD_INDEX_W-1:0];
      end
    end
  end

  assign cnt_rd_en = rd_en && in_block(rd_addr, ADDR_CNT_DATA, 14'd16);

  gg_csr_cnt #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_INST  (NUM_INST),
      .PMAC_PORTS(PMAC_PORTS),
      .EN_CUT    (EN_CUT)
  ) u_cnt (
      .clk            (clk),
      .rst_n          (rst_n),
      .cnt_clear_done (cnt_clear_done),
      .snap_start     (snap_start_q),
      .snap_busy      (snap_busy),
      .snap_done      (snap_done),
      .rd_en          (cnt_rd_en),
      .rd_set         (cnt_sel_set_q),
      .rd_index       (cnt_sel_index_q),
      .rd_word        (rd_addr[5:2]),
      .rd_data        (cnt_rd_data),
      .in_evt_valid   (qm_csr_in_evt_valid),
      .in_evt         (qm_csr_in_evt),
      .drop_valid     (qm_csr_drop_valid),
      .drop_len       (qm_csr_drop_len),
      .tx_valid       (tx_csr_evt_valid),
      .tx_len         (tx_csr_evt_len),
      .gate_drop_valid(tx_csr_drop_valid),
      .gate_drop_len  (tx_csr_drop_len),
      .hold_valid     (txsel_csr_hold_evt),
      .cut_valid      (tx_csr_cut_evt_valid),
      .cut_evt        (tx_csr_cut_evt),
      .bound_valid    (rx_csr_bound_evt),
      .frer_evt_valid (frer_csr_evt_valid),
      .frer_evt       (frer_csr_evt)
  );

  // Cut-through enables and masks
  gg_pmask_t cut_ctrl;

  if (EN_CUT) begin : g_cut
    gg_csr_cut #(
        .NUM_PORTS(NUM_PORTS),
        .EN_CBS   (EN_CBS),
        .EN_TAS   (EN_TAS)
    ) u_cut (
        .clk           (clk),
        .rst_n         (rst_n),
        .ctrl_wr       (wr_to(wr_en, wr_addr, ADDR_CUT_CTRL)),
        .ctrl_data     (wr_data[MAX_PORTS-1:0]),
        .csr_dcmd_valid(cmd_direct_valid_q),
        .csr_dcmd      (csr_dcmd),
        .max_frame_len (max_frame_len_q),
        .cut_ctrl      (cut_ctrl),
        .csr_cut_cfg   (csr_cut_cfg)
    );
  end else begin : g_no_cut
    assign cut_ctrl = '0;
    assign csr_cut_cfg = '0;
  end

  // Interrupt
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [IRQ_W-1:0] irq_set;
  logic             irq_q;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_CMD_DONE] = cmd_done;
    irq_set[IRQ_SNAP_DONE] = snap_done;
    irq_set[IRQ_TS_IN_AVAIL] = tb_csr_ts_valid_in;
    irq_set[IRQ_TS_OUT_AVAIL] = tb_csr_ts_valid_out;
    irq_set[IRQ_TS_IN_OVF] = tb_csr_ts_overflow[0];
    irq_set[IRQ_TS_OUT_OVF] = tb_csr_ts_overflow[1];
    irq_set[IRQ_LEARN_FAIL] = lkp_csr_learn_fail;
    irq_set[IRQ_FRER_LATENT] = frer_csr_latent;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      if (wr_to(wr_en, wr_addr, ADDR_IRQ_STATUS)) begin
        irq_status_q <= (irq_status_q & ~wr_data[IRQ_W-1:0]) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end
      if (wr_to(wr_en, wr_addr, ADDR_IRQ_ENABLE)) begin
        irq_enable_q <= wr_data[IRQ_W-1:0];
      end
      irq_q <= init_done && ((irq_status_q & irq_enable_q) != '0);
    end
  end

  assign irq = irq_q;

  // Time latches and timestamp pops on read
  logic         [           15:0] now_hi_q;
  logic         [PTP_TIME_W-33:0] ptp_now_hi_q;
  gg_ptp_time_t                   ts_in_time_q;
  gg_ptp_time_t                   ts_out_time_q;
  logic                           rd_now;
  logic                           rd_ptp_now;

  assign rd_now = rd_en && word_of(rd_addr) == word_of(ADDR_NOW0);
  assign rd_ptp_now = rd_en && word_of(rd_addr) == word_of(ADDR_PTP_NOW0);
  assign csr_tb_ts_pop_in = rd_en && word_of(rd_addr) == word_of(ADDR_TS_IN) && tb_csr_ts_valid_in;
  assign csr_tb_ts_pop_out = rd_en && word_of(
      rd_addr
  ) == word_of(
      ADDR_TS_OUT
  ) && tb_csr_ts_valid_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_hi_q      <= '0;
      ptp_now_hi_q  <= '0;
      ts_in_time_q  <= '0;
      ts_out_time_q <= '0;
    end else begin
      if (rd_now) begin
        now_hi_q <= {tb_epoch, tb_now[TIME_W-1:32]};
      end
      if (rd_ptp_now) begin
        ptp_now_hi_q <= tb_ptp_now[PTP_TIME_W-1:32];
      end
      if (csr_tb_ts_pop_in) begin
        ts_in_time_q <= tb_csr_ts_in.ts;
      end
      if (csr_tb_ts_pop_out) begin
        ts_out_time_q <= tb_csr_ts_out.ts;
      end
    end
  end

  function automatic logic [CSR_DATA_W-1:0] ts_info(logic valid, gg_port_t port,
                                                    logic [3:0] msg_type, logic [15:0] seq_id);
    return valid ? {1'b1, 3'b000, port, 4'b0000, msg_type, seq_id} : '0;
  endfunction

  // Read mux
  logic [CSR_DATA_W-1:0] reg_rdata;
  logic [CSR_DATA_W-1:0] reg_rdata_q;
  logic                  rd_window_q;

  always_comb begin
    reg_rdata = '0;
    case (word_of(
        rd_addr
    ))
      word_of(ADDR_ID): reg_rdata = ID_VALUE;
      word_of(ADDR_BUILD): reg_rdata = BUILD_VALUE;
      word_of(ADDR_BUILD_CELLS): reg_rdata = 32'(NUM_CELLS);
      word_of(
          ADDR_STATUS
      ):
      reg_rdata = {28'h0, cmd_error_q, snap_busy || snap_start_q, cmd_busy_q, init_done};
      word_of(ADDR_IRQ_STATUS): reg_rdata = 32'(irq_status_q);
      word_of(ADDR_IRQ_ENABLE): reg_rdata = 32'(irq_enable_q);
      word_of(ADDR_MAX_FRAME_LEN): reg_rdata = 32'(max_frame_len_q);
      word_of(ADDR_AGE_PERIOD): reg_rdata = age_period_q;
      word_of(ADDR_TIME_INCR): reg_rdata = time_incr_q;
      word_of(ADDR_PTP_INCR): reg_rdata = ptp_incr_q;
      word_of(ADDR_PTP_STEP0): reg_rdata = ptp_step_q[31:0];
      word_of(ADDR_PTP_STEP1): reg_rdata = ptp_step_q[63:32];
      word_of(ADDR_PTP_STEP2): reg_rdata = 32'(ptp_step_q[79:64]);
      word_of(ADDR_NOW0): reg_rdata = tb_now[31:0];
      word_of(ADDR_NOW1): reg_rdata = 32'(now_hi_q);
      word_of(ADDR_PTP_NOW0): reg_rdata = tb_ptp_now[31:0];
      word_of(ADDR_PTP_NOW1): reg_rdata = ptp_now_hi_q[31:0];
      word_of(ADDR_PTP_NOW2): reg_rdata = 32'(ptp_now_hi_q[47:32]);
      word_of(
          ADDR_CMD
      ):
      reg_rdata = {cmd_busy_q, cmd_error_q, 5'h00, cmd_op_q, 3'h0, cmd_table_q, cmd_index_q};
      word_of(ADDR_CNT_CTRL): reg_rdata = 32'(snap_busy || snap_start_q);
      word_of(
          ADDR_CNT_SEL
      ):
      reg_rdata = {cnt_sel_set_q[1:0], cnt_sel_set_q[2], 13'h0, cnt_sel_index_q};
      word_of(ADDR_CUT_CTRL): reg_rdata = 32'(cut_ctrl);
      word_of(ADDR_CUT_MASK): reg_rdata = csr_cut_cfg.prio_mask[3:0];
      word_of(ADDR_CUT_MASK) + 1: reg_rdata = csr_cut_cfg.prio_mask[7:4];
      word_of(ADDR_CUT_MASK) + 2: reg_rdata = csr_cut_cfg.prio_mask[11:8];
      word_of(ADDR_CUT_MASK) + 3: reg_rdata = csr_cut_cfg.prio_mask[15:12];
      word_of(
          ADDR_TS_IN
      ):
      reg_rdata = ts_info(tb_csr_ts_valid_in, tb_csr_ts_port_in, tb_csr_ts_in.msg_type,
                          tb_csr_ts_in.seq_id);
      word_of(ADDR_TS_IN) + 1: reg_rdata = ts_in_time_q[31:0];
      word_of(ADDR_TS_IN) + 2: reg_rdata = ts_in_time_q[63:32];
      word_of(ADDR_TS_IN) + 3: reg_rdata = 32'(ts_in_time_q[79:64]);
      word_of(
          ADDR_TS_OUT
      ):
      reg_rdata = ts_info(tb_csr_ts_valid_out, tb_csr_ts_port_out, tb_csr_ts_out.msg_type,
                          tb_csr_ts_out.seq_id);
      word_of(ADDR_TS_OUT) + 1: reg_rdata = ts_out_time_q[31:0];
      word_of(ADDR_TS_OUT) + 2: reg_rdata = ts_out_time_q[63:32];
      word_of(ADDR_TS_OUT) + 3: reg_rdata = 32'(ts_out_time_q[79:64]);
      default: begin
        for (int k = 0; k < STAGE_WORDS; k++) begin
          if (word_of(rd_addr) == word_of(ADDR_STAGE) + (CSR_ADDR_W - 2)'(k)) begin
            reg_rdata = stage_q[k];
          end
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rdata_q <= '0;
      rd_window_q <= 1'b0;
      rd_error_q  <= 1'b0;
    end else if (rd_en) begin
      reg_rdata_q <= reg_rdata;
      rd_window_q <= cnt_rd_en;
      rd_error_q  <= !addr_mapped(rd_addr);
    end
  end

  assign rd_data = rd_window_q ? cnt_rd_data : reg_rdata_q;

endmodule
