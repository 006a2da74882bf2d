// Register block and time base testbench
`timescale 1ns / 1ps
module tb_csr;
  import gg_pkg::*;

  parameter int NUM_PORTS = 13;
  parameter int NUM_INST = 512;
  parameter int NUM_CELLS = 4096;
  parameter logic [MAX_PORTS-1:0] PMAC_PORTS = gg_pmac_default(NUM_PORTS);
  parameter bit EN_CBS = 1'b1;
  parameter bit EN_TAS = 1'b1;
  parameter bit EN_CUT = 1'b1;
  localparam int NUM_PMAC = gg_pmac_count(PMAC_PORTS);
  localparam int NUM_SRC = NUM_PORTS + NUM_PMAC;
  localparam int PREEMPT_KINDS = 4;
  localparam int INIT_CYCLES = gg_init_cycles(NUM_CELLS);
  localparam int KINDS = 16;
  localparam int NUM_FUNCS = NUM_INST / 2;

  localparam logic [15:0] A_ID = 16'h0000, A_BUILD = 16'h0004, A_STATUS = 16'h000c;
  localparam logic [15:0] A_IRQS = 16'h0010, A_IRQE = 16'h0014, A_MFL = 16'h0020;
  localparam logic [15:0] A_TINC = 16'h0028, A_PINC = 16'h002c;
  localparam logic [15:0] A_STEP0 = 16'h0030, A_STEP1 = 16'h0034, A_STEP2 = 16'h0038;
  localparam logic [15:0] A_NOW0 = 16'h0040, A_NOW1 = 16'h0044;
  localparam logic [15:0] A_PNOW0 = 16'h0048, A_PNOW1 = 16'h004c, A_PNOW2 = 16'h0050;
  localparam logic [15:0] A_STAGE = 16'h0060, A_CMD = 16'h0080, A_CNTC = 16'h0090;
  localparam logic [15:0] A_CNTS = 16'h0094, A_CNTD = 16'h0100, A_TSIN = 16'h0140;
  localparam logic [15:0] A_CUT_CTRL = 16'h00a0, A_CUT_MASK = 16'h00b0;
  localparam int CUT_KINDS = 5;
  localparam int HOST_PORT = NUM_PORTS - 1;
  localparam logic [31:0] NETWORK_MASK = (32'd1 << HOST_PORT) - 1;

  logic clk = 0;
  logic rst_n = 0;
  always #1.5625 clk = ~clk;

  int unsigned cyc;
  int errors;
  int checks;

  // DUT signals
  logic rst_n_sync;
  logic awvalid = 0, awready, wvalid = 0, wready, bvalid, bready = 0;
  logic [15:0] awaddr = 0, araddr = 0;
  logic [31:0] wdata = 0, rdata;
  logic [1:0] bresp, rresp;
  logic arvalid = 0, arready, rvalid, rready = 0;
  logic irq;
  gg_cfg_t csr_cfg;
  logic psfp_valid, psfp_ready = 0, dcmd_valid;
  gg_cmd_t psfp_cmd, dcmd;
  gg_rsp_t rsp = '0;
  logic step_valid;
  logic signed [PTP_TIME_W-1:0] step;
  logic pop_in, pop_out, ts_valid_in, ts_valid_out;
  gg_port_t ts_port_in, ts_port_out;
  gg_ts_evt_t ts_in, ts_out;
  logic [1:0] ts_ovf;
  gg_time_t tb_now;
  logic [7:0] tb_epoch;
  gg_ptp_time_t tb_ptp_now;
  logic learn_fail = 0;
  logic in_evt_valid = 0;
  gg_in_evt_t in_evt = '0;
  logic [NUM_PORTS-1:0] drop_valid = '0;
  logic [NUM_SRC-1:0] tx_valid = '0, gate_valid = '0;
  gg_len_t drop_len = '0;
  gg_len_t [NUM_SRC-1:0] tx_len = '0, gate_len = '0;
  logic [NUM_PORTS-1:0] hold_evt = '0;
  logic [NUM_PORTS-1:0] rx_ts_valid = '0, tx_ts_valid = '0;
  gg_ts_evt_t [NUM_PORTS-1:0] rx_ts = '0, tx_ts = '0;
  logic csr_init_done;
  logic frer_evt_valid = 0;
  gg_frer_evt_t frer_evt = '0;
  logic frer_latent = 0;
  gg_cut_cfg_t cut_cfg;
  logic [NUM_SRC-1:0] cut_valid = '0;
  gg_cut_evt_e [NUM_SRC-1:0] cut_evt = '{default: CUT_EVT_SENT};
  logic [NUM_PORTS-1:0] bound_evt = '0;

  gg_rst_sync u_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(rst_n_sync)
  );

  gg_tb #(
      .NUM_PORTS(NUM_PORTS)
  ) u_tb (
      .clk(clk),
      .rst_n(rst_n_sync),
      .csr_tb_cfg(csr_cfg),
      .csr_tb_ptp_step_valid(step_valid),
      .csr_tb_ptp_step(step),
      .rx_tb_ts_valid(rx_ts_valid),
      .rx_tb_ts(rx_ts),
      .tx_tb_ts_valid(tx_ts_valid),
      .tx_tb_ts(tx_ts),
      .csr_tb_ts_pop_in(pop_in),
      .csr_tb_ts_pop_out(pop_out),
      .tb_csr_ts_valid_in(ts_valid_in),
      .tb_csr_ts_valid_out(ts_valid_out),
      .tb_csr_ts_port_in(ts_port_in),
      .tb_csr_ts_port_out(ts_port_out),
      .tb_csr_ts_in(ts_in),
      .tb_csr_ts_out(ts_out),
      .tb_csr_ts_overflow(ts_ovf),
      .tb_now(tb_now),
      .tb_epoch(tb_epoch),
      .tb_ptp_now(tb_ptp_now)
  );

  gg_csr #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_INST  (NUM_INST),
      .NUM_CELLS (NUM_CELLS),
      .EN_PREEMPT(1'b1),
      .EN_CBS    (EN_CBS),
      .EN_TAS    (EN_TAS),
      .EN_CUT    (EN_CUT),
      .PMAC_PORTS(PMAC_PORTS),
      .NUM_SRC   (NUM_SRC)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n_sync),
      .init_done(csr_init_done),
      .csr_init_done(csr_init_done),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr(awaddr),
      .s_axil_awprot(3'b000),
      .s_axil_wvalid(wvalid),
      .s_axil_wready(wready),
      .s_axil_wdata(wdata),
      .s_axil_wstrb(4'hf),
      .s_axil_bvalid(bvalid),
      .s_axil_bready(bready),
      .s_axil_bresp(bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr(araddr),
      .s_axil_arprot(3'b000),
      .s_axil_rvalid(rvalid),
      .s_axil_rready(rready),
      .s_axil_rdata(rdata),
      .s_axil_rresp(rresp),
      .irq(irq),
      .csr_cfg(csr_cfg),
      .csr_psfp_cmd_valid(psfp_valid),
      .psfp_csr_cmd_ready(psfp_ready),
      .csr_psfp_cmd(psfp_cmd),
      .csr_dcmd_valid(dcmd_valid),
      .csr_dcmd(dcmd),
      .unit_csr_rsp(rsp),
      .tb_now(tb_now),
      .tb_epoch(tb_epoch),
      .tb_ptp_now(tb_ptp_now),
      .csr_tb_ptp_step_valid(step_valid),
      .csr_tb_ptp_step(step),
      .csr_tb_ts_pop_in(pop_in),
      .csr_tb_ts_pop_out(pop_out),
      .tb_csr_ts_valid_in(ts_valid_in),
      .tb_csr_ts_valid_out(ts_valid_out),
      .tb_csr_ts_port_in(ts_port_in),
      .tb_csr_ts_port_out(ts_port_out),
      .tb_csr_ts_in(ts_in),
      .tb_csr_ts_out(ts_out),
      .tb_csr_ts_overflow(ts_ovf),
      .lkp_csr_learn_fail(learn_fail),
      .qm_csr_in_evt_valid(in_evt_valid),
      .qm_csr_in_evt(in_evt),
      .qm_csr_drop_valid(drop_valid),
      .qm_csr_drop_len(drop_len),
      .tx_csr_evt_valid(tx_valid),
      .tx_csr_evt_len(tx_len),
      .tx_csr_drop_valid(gate_valid),
      .tx_csr_drop_len(gate_len),
      .txsel_csr_hold_evt(hold_evt),
      .csr_cut_cfg(cut_cfg),
      .tx_csr_cut_evt_valid(cut_valid),
      .tx_csr_cut_evt(cut_evt),
      .rx_csr_bound_evt(bound_evt),
      .frer_csr_evt_valid(frer_evt_valid),
      .frer_csr_evt(frer_evt),
      .frer_csr_latent(frer_latent)
  );

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cyc, what);
    end
  endtask

  // Cycle k runs from rising edge k to k + 1; cycle 0 is the first with the
  // synchronized reset high. Inputs change 0.1 ns after an edge and are
  // judged at the falling edge.
  always @(posedge clk) begin
    if (!rst_n_sync) cyc <= 0;
    else cyc <= cyc + 1;
  end

  // Rising edges counted from the first that samples rst_n high
  int unsigned edge_count;
  always @(posedge clk) begin
    if (!rst_n) edge_count <= 0;
    else edge_count <= edge_count + 1;
  end

  task automatic step_in();
    @(posedge clk);
    #0.1;
  endtask

  // Random ready timing knob
  int ready_bias = 50;

  // Bus reference model. It follows the slave rules of the specification from
  // the signals at the ports: it predicts every ready, the write cycle of each
  // write, the cycle each read is performed and the response valids.
  logic [15:0] model_aw_addr[$];
  logic [31:0] model_w_data[$];
  int unsigned model_w_cycle[$];
  bit model_busy;
  bit model_wr_done;
  logic [15:0] model_wr_addr;
  logic [31:0] model_wr_data;
  int unsigned model_wr_cycle;
  int unsigned model_writes;
  int unsigned model_wr_cycles[$];
  bit model_b_valid;
  logic [1:0] model_b_resp;
  bit model_rd_busy;
  bit model_rd_pending;
  int model_rd_wait;
  int unsigned model_rd_due;
  bit model_r_valid;
  logic [1:0] model_r_resp;
  bit model_rd_known;
  logic [31:0] model_rd_value;
  int unsigned model_rd_cycle;
  logic [15:0] model_rd_addr;
  int unsigned model_reads;
  logic [31:0] model_rd_mask;
  logic [31:0] model_regs[logic [15:0]];
  logic [31:0] cmd_word;
  bit cmd_error_model;

  function automatic bit mapped(logic [15:0] addr);
    int word = addr >> 2;
    return word <= 5 || (word >= 8 && word <= 20 && word != 15) || (word >= 24 && word < 32) ||
        word == 32 || word == 36 || word == 37 || word == 40 || (word >= 44 && word < 48) ||
        (word >= 64 && word < 88);
  endfunction

  function automatic bit held_by_command(logic [15:0] addr);
    return (addr >> 2) == (A_CMD >> 2) || ((addr >> 2) >= (A_STAGE >> 2) && (addr >> 2) < (A_STAGE >> 2) + 8);
  endfunction

  function automatic logic [31:0] register_mask(logic [15:0] addr);
    case (addr & 16'hfffc)
      A_MFL: return 32'h3fff;
      A_IRQE: return 32'hff;
      A_CUT_CTRL: return EN_CUT ? NETWORK_MASK : 32'h0;
      16'h0024: return 32'hffff_ffff;
      default: return (held_by_command(addr) && (addr >> 2) != (A_CMD >> 2)) ? 32'hffff_ffff : 0;
    endcase
  endfunction

  // Expected value of a read performed now, with the bits that are checked
  function automatic logic [31:0] read_value(logic [15:0] addr);
    if (addr == A_STATUS) return {28'h0, cmd_error_model, 1'b0, model_busy, 1'b1};
    if (addr == A_CMD)
      return {model_busy, cmd_error_model, 5'h00, cmd_word[24], 3'h0, cmd_word[20:0]};
    return model_regs[addr];
  endfunction

  function automatic logic [31:0] read_mask(logic [15:0] addr);
    return (addr == A_STATUS) ? 32'hb : 32'hffff_ffff;
  endfunction

  always @(negedge clk) begin
    if (!rst_n_sync) begin
      model_aw_addr.delete();
      model_w_data.delete();
      model_w_cycle.delete();
      model_busy = 0;
      model_wr_done = 0;
      model_b_valid = 0;
      model_rd_busy = 0;
      model_rd_pending = 0;
      model_r_valid = 0;
      model_rd_due = '1;
      model_regs.delete();
      model_regs[A_MFL] = 1518;
      model_regs[A_IRQE] = 0;
      model_regs[16'h0024] = 0;
      model_regs[A_CUT_CTRL] = 0;
      for (int k = 0; k < 8; k++) model_regs[A_STAGE+4*k] = 0;
    end else begin
      int complete;

      // Outputs predicted for this cycle
      check(awready == (csr_init_done && model_aw_addr.size() < 2),
            "AWREADY differs from the model");
      check(wready == (csr_init_done && model_w_data.size() < 2), "WREADY differs from the model");
      check(arready == (csr_init_done && !model_rd_busy), "ARREADY differs from the model");
      check(bvalid == model_b_valid, $sformatf("BVALID %0d, model %0d", bvalid, model_b_valid));
      if (bvalid && model_b_valid) check(bresp == model_b_resp, "BRESP differs from the model");
      check(rvalid == model_r_valid, $sformatf("RVALID %0d, model %0d", rvalid, model_r_valid));
      if (rvalid && model_r_valid) begin
        check(rresp == model_r_resp, "RRESP differs from the model");
        if (model_rd_known)
          check((rdata & model_rd_mask) == (model_rd_value & model_rd_mask), $sformatf(
                "read of cycle %0d returned %h, model %h", model_rd_cycle, rdata, model_rd_value));
      end

      // Handshakes of this cycle
      if (awvalid && awready) model_aw_addr.push_back(awaddr);
      if (wvalid && wready) begin
        model_w_data.push_back(wdata);
        model_w_cycle.push_back(cyc);
      end

      // Write performed in this cycle
      model_wr_done = 0;
      if (model_aw_addr.size() > 0 && model_w_data.size() > 0 && (!bvalid || bready) &&
          !(model_busy && held_by_command(
              model_aw_addr[0]
          ))) begin
        model_wr_done = 1;
        model_wr_addr = model_aw_addr.pop_front();
        model_wr_data = model_w_data.pop_front();
        void'(model_w_cycle.pop_front());
        model_wr_cycle = cyc;
        model_writes++;
        model_wr_cycles.push_back(cyc);
      end
      complete = (model_aw_addr.size() < model_w_data.size()) ? model_aw_addr.size() :
          model_w_data.size();

      // Read performed in this cycle, before the write of this cycle lands
      if (arvalid && arready) begin
        model_rd_busy = 1;
        model_rd_pending = 1;
        model_rd_wait = complete;
        model_r_resp = mapped(araddr) ? 2'b00 : 2'b10;
        model_rd_value = 0;
        model_rd_known = model_regs.exists(araddr & 16'hfffc) || (araddr & 16'hfffc) == A_STATUS ||
            (araddr & 16'hfffc) == A_CMD;
        model_rd_addr = araddr & 16'hfffc;
      end else if (model_rd_pending) begin
        if (model_rd_wait == 0) begin
          model_rd_pending = 0;
          model_rd_due = cyc + 2;
          model_reads++;
          if (model_rd_known) begin
            model_rd_value = read_value(model_rd_addr);
            model_rd_mask  = read_mask(model_rd_addr);
          end
          model_rd_cycle = cyc;
        end else if (model_wr_done) begin
          model_rd_wait--;
        end
      end
      if (rvalid && rready) begin
        model_rd_busy = 0;
        model_r_valid = 0;
      end
      if (cyc + 1 == model_rd_due) model_r_valid = 1;

      // Response of this cycle's write, and the register state it leaves
      if (model_wr_done) begin
        model_b_valid = 1;
        model_b_resp  = mapped(model_wr_addr) ? 2'b00 : 2'b10;
        if (model_regs.exists(model_wr_addr & 16'hfffc))
          model_regs[model_wr_addr&16'hfffc] = model_wr_data & register_mask(model_wr_addr);
      end else if (bready) begin
        model_b_valid = 0;
      end
    end
  end

  // AXI4-Lite master, one access at a time. The address and data channels run
  // on their own delays, so either can go first. hs is the cycle of the later
  // handshake, and the model gives the write cycle.
  task automatic axi_write(input logic [15:0] addr, input logic [31:0] data,
                           output logic [1:0] resp, output int unsigned hs);
    int aw_delay = $urandom_range(0, 3);
    int w_delay = $urandom_range(0, 3);
    int unsigned aw_hs, w_hs;
    step_in();
    fork
      begin
        repeat (aw_delay) step_in();
        awaddr  = addr;
        awvalid = 1;
        do @(negedge clk); while (!awready);
        aw_hs = cyc;
        step_in();
        awvalid = 0;
      end
      begin
        repeat (w_delay) step_in();
        wdata  = data;
        wvalid = 1;
        do @(negedge clk); while (!wready);
        w_hs = cyc;
        step_in();
        wvalid = 0;
      end
    join
    hs = (aw_hs > w_hs) ? aw_hs : w_hs;
    while (1) begin
      bready = ($urandom_range(0, 99) < ready_bias);
      @(negedge clk);
      if (bvalid && bready) break;
      step_in();
    end
    resp = bresp;
    step_in();
    bready = 0;
  endtask

  task automatic axi_read(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp, output int unsigned hs);
    repeat ($urandom_range(0, 2)) step_in();
    step_in();
    araddr  = addr;
    arvalid = 1;
    while (1) begin
      @(negedge clk);
      if (arready) break;
      step_in();
    end
    hs = cyc;
    step_in();
    arvalid = 0;
    while (1) begin
      rready = ($urandom_range(0, 99) < ready_bias);
      @(negedge clk);
      if (rvalid && rready) break;
      step_in();
    end
    data = rdata;
    resp = rresp;
    step_in();
    rready = 0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    int unsigned hs;
    axi_write(addr, data, resp, hs);
    check(resp == 2'b00, $sformatf("write 0x%04x response %0d", addr, resp));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    int unsigned hs;
    axi_read(addr, data, resp, hs);
    check(resp == 2'b00, $sformatf("read 0x%04x response %0d", addr, resp));
  endtask

  // Streaming master for the bus tests. Each channel runs on its own: a valid
  // is raised with its own probability, held until the handshake, and the
  // write address channel may start a few cycles before or after the data.
  localparam logic [15:0] BUS_REGS[12] = '{
      A_MFL,
      16'h0024,
      A_IRQE,
      A_STAGE,
      A_STAGE + 4,
      A_STAGE + 8,
      A_STAGE + 12,
      A_STAGE + 16,
      A_STAGE + 20,
      A_STAGE + 24,
      A_STAGE + 28,
      16'h0200
  };

  task automatic stream_writes(input int count, input int aw_start, input int w_start,
                               input int aw_pct, input int w_pct, input int b_pct);
    logic [15:0] addrs[$];
    int unsigned responses = 0;
    for (int i = 0; i < count; i++) addrs.push_back(BUS_REGS[$urandom_range(0, 11)]);
    step_in();
    fork
      begin
        repeat (aw_start) step_in();
        foreach (addrs[i]) begin
          while ($urandom_range(1, 100) > aw_pct) step_in();
          awaddr  = addrs[i];
          awvalid = 1;
          do @(negedge clk); while (!awready);
          step_in();
          awvalid = 0;
        end
      end
      begin
        repeat (w_start) step_in();
        for (int i = 0; i < count; i++) begin
          while ($urandom_range(1, 100) > w_pct) step_in();
          wdata  = $urandom;
          wvalid = 1;
          do @(negedge clk); while (!wready);
          step_in();
          wvalid = 0;
        end
      end
      begin
        while (responses < count) begin
          bready = $urandom_range(1, 100) <= b_pct;
          @(negedge clk);
          if (bvalid && bready) responses++;
          step_in();
        end
        bready = 0;
      end
    join
  endtask

  task automatic stream_reads(input int count, input int ar_pct, input int r_pct);
    for (int i = 0; i < count; i++) begin
      while ($urandom_range(1, 100) > ar_pct) step_in();
      case ($urandom_range(
          0, 3
      ))
        0: araddr = A_STATUS;
        1: araddr = A_ID;
        default: araddr = BUS_REGS[$urandom_range(0, 11)];
      endcase
      arvalid = 1;
      do @(negedge clk); while (!arready);
      step_in();
      arvalid = 0;
      while (1) begin
        rready = $urandom_range(1, 100) <= r_pct;
        @(negedge clk);
        if (rvalid && rready) break;
        step_in();
      end
      step_in();
      rready = 0;
    end
  endtask

  task automatic command(input int op, input int table_id, input int index);
    wr(A_CMD, (op << 24) | (table_id << 16) | (index & 16'hffff));
    wait_status_clear(32'h2, 3000);
  endtask

  // Local and gPTP time model
  logic [47:0] now_model;
  logic [7:0] epoch_model;
  logic [87:0] ptp_model;
  logic [31:0] incr_model;
  logic [31:0] pincr_model;
  logic [79:0] step_reg_model;
  int unsigned step_apply_cycle;
  bit time_started;
  logic [47:0] now_hist[int];
  logic [79:0] ptp_hist[int];

  always @(negedge clk) begin
    #0.05;
    if (!rst_n_sync) begin
      now_model = 0;
      epoch_model = 0;
      ptp_model = 0;
      incr_model = 32'h0320_0000;
      pincr_model = 32'h0320_0000;
      step_reg_model = 0;
      step_apply_cycle = '1;
      time_started = 0;
    end else begin
      logic [48:0] sum;
      if (!time_started) begin
        check(cyc == 0, "time started off cycle 0");
        time_started = 1;
      end
      now_hist[cyc] = {epoch_model, now_model[47:8]};
      ptp_hist[cyc] = ptp_model[87:8];
      check(tb_now == now_model[47:8], $sformatf("tb_now %h, expected %h", tb_now, now_model[47:8]
            ));
      check(tb_epoch == epoch_model, "tb_epoch");
      check(tb_ptp_now == ptp_model[87:8], $sformatf(
            "tb_ptp_now %h, expected %h", tb_ptp_now, ptp_model[87:8]));
      sum = {1'b0, now_model} + 49'(incr_model);
      now_model = sum[47:0];
      epoch_model = epoch_model + 8'(sum[48]);
      ptp_model = ptp_model + 88'(pincr_model) +
          ((cyc == step_apply_cycle) ? {step_reg_model, 8'h00} : 88'h0);
      if (model_wr_done) begin
        case (model_wr_addr)
          A_TINC:  incr_model = model_wr_data;
          A_PINC:  pincr_model = model_wr_data;
          A_STEP0: step_reg_model[31:0] = model_wr_data;
          A_STEP1: step_reg_model[63:32] = model_wr_data;
          A_STEP2: begin
            step_reg_model[79:64] = model_wr_data[15:0];
            step_apply_cycle = cyc + 1;
          end
          default: ;
        endcase
      end
    end
  end

  // Table owners and the command model
  logic [255:0] table_model[int];
  int unsigned cmd_write_cycle;
  bit cmd_refused;
  bit cmd_offered;
  bit cmd_issued;
  int unsigned cmd_refused_count;
  int rsp_due = -1;
  logic [255:0] rsp_data;
  bit psfp_stall;
  int late_answer = 0;
  bit stray_answer;
  int unsigned stray_answers;

  function automatic int key(int table_id, int index);
    return table_id * 65536 + index;
  endfunction

  function automatic logic [255:0] entry_of(int table_id, int index);
    if (table_model.exists(key(table_id, index))) return table_model[key(table_id, index)];
    return {8{32'(key(table_id, index)) ^ 32'hdead_0000}};
  endfunction

  // Table sizes and entry fields of the specification
  function automatic int table_size(int table_id);
    case (table_id)
      0: return 1024;
      1: return 32;
      2: return 8192;
      3: return 4096;
      4, 16, 19, 21, 22, 24: return NUM_PORTS;
      5, 8, 9, 12: return NUM_INST;
      6: return 32;
      7: return 512;
      10, 13, 14: return NUM_INST / 2;
      11, 17, 18, 23: return NUM_PORTS * 8;
      20: return NUM_PORTS * 64;
      default: return 0;
    endcase
  endfunction

  function automatic bit entry_fits(int table_id, logic [255:0] entry);
    case (table_id)
      0, 1: return !entry[63] || entry[74:64] < NUM_INST;
      2: return !entry[60] || entry[61] || entry[83:80] < NUM_PORTS;
      5: return (!entry[22] || entry[33:23] < NUM_INST) && (!entry[34] || entry[45:35] < NUM_INST);
      9: return entry[73:64] < NUM_INST / 2;
      11: return !entry[16] || entry[9:0] < NUM_INST / 2;
      12: return (!entry[15] || entry[9:0] < NUM_INST / 2) && (!entry[31] || entry[25:16] < NUM_INST / 2);
      14: return entry[13:8] >= 2 && entry[13:8] <= 32;
      default: return 1;
    endcase
  endfunction

  function automatic logic [255:0] staged();
    logic [255:0] entry;
    for (int k = 0; k < 8; k++) entry[32*k+:32] = model_regs[A_STAGE+4*k];
    return entry;
  endfunction

  function automatic void command_done(bit error);
    model_busy = 0;
    cmd_error_model = error;
  endfunction

  always @(negedge clk) begin
    #0.05;
    if (!rst_n_sync) begin
      cmd_error_model = 0;
      cmd_word = 0;
      cmd_issued = 0;
      rsp_due = -1;
    end else begin
      int table_id;
      table_id = cmd_word[20:16];
      if (cmd_refused && model_busy && cyc == cmd_write_cycle + 1) begin
        command_done(1);
        cmd_refused_count++;
      end
      if (psfp_valid && !cmd_offered) begin
        check(cyc == cmd_write_cycle + 1, "ordered command not offered in H + 1");
        check(!cmd_refused, $sformatf("refused command %08x offered to the merge", cmd_word));
        cmd_offered = 1;
      end
      if (psfp_valid || dcmd_valid)
        check(
            {psfp_valid ? psfp_cmd.op : dcmd.op, 3'b000, psfp_valid ? psfp_cmd.table_id : dcmd.table_id,
               psfp_valid ? psfp_cmd.index : dcmd.index} == cmd_word[24:0] &&
              (psfp_valid ? psfp_cmd.data : dcmd.data) == staged(),
            "issued command differs from the CMD write and staging");
      if (dcmd_valid) begin
        check(cyc == cmd_write_cycle + 1, "direct command not issued in H + 1");
        check(!cmd_refused, $sformatf("refused command %08x issued", cmd_word));
        check(!gg_table_ordered(dcmd.table_id), "direct command for an ordered table");
        if (dcmd.op == CMD_WRITE) begin
          table_model[key(dcmd.table_id, dcmd.index)] = dcmd.data;
          command_done(0);
        end else begin
          rsp_due = cyc + ((late_answer > 0) ? late_answer : $urandom_range(1, 8));
          rsp_data = entry_of(dcmd.table_id, dcmd.index);
          cmd_issued = 1;
        end
      end
      if (psfp_valid && psfp_ready) begin
        check(gg_table_ordered(psfp_cmd.table_id), "ordered command for a direct table");
        if (psfp_cmd.op == CMD_WRITE) begin
          table_model[key(psfp_cmd.table_id, psfp_cmd.index)] = psfp_cmd.data;
          command_done(0);
        end else begin
          rsp_due = cyc + ((late_answer > 0) ? late_answer : $urandom_range(3, 40));
          rsp_data = entry_of(psfp_cmd.table_id, psfp_cmd.index);
          cmd_issued = 1;
        end
      end
      if (rsp.valid) begin
        if (cmd_issued) begin
          for (int k = 0; k < 8; k++) model_regs[A_STAGE+4*k] = rsp.data[32*k+:32];
          cmd_issued = 0;
          command_done(0);
        end else begin
          stray_answers++;
        end
      end
      if (model_wr_done && model_wr_addr == A_CMD) begin
        cmd_write_cycle = cyc;
        cmd_word = model_wr_data;
        cmd_offered = 0;
        cmd_refused = model_wr_data[15:0] >= table_size(model_wr_data[20:16]) ||
            (!model_wr_data[24] && !entry_fits(model_wr_data[20:16], staged()));
        model_busy = 1;
      end
    end
  end

  always @(posedge clk) begin
    #0.1;
    psfp_ready = psfp_stall ? 1'b0 : ($urandom_range(0, 3) == 0);
    if (rsp_due >= 0 && cyc == rsp_due) begin
      rsp = '{valid: 1'b1, data: rsp_data};
      rsp_due = -1;
    end else if (stray_answer) begin
      rsp = '{valid: 1'b1, data: {8{32'hbad0_0bad}}};
      stray_answer = 0;
    end else begin
      rsp = '0;
    end
  end

  // Counter events and their model
  longint unsigned port_frames[NUM_PORTS][KINDS];
  longint unsigned port_octets[NUM_PORTS][KINDS];
  longint unsigned stream_cnt[NUM_INST][8];
  longint unsigned snap_port_frames[NUM_PORTS][KINDS];
  longint unsigned snap_port_octets[NUM_PORTS][KINDS];
  longint unsigned snap_stream_cnt[NUM_INST][8];
  longint unsigned frer_cnt[NUM_FUNCS][8];
  longint unsigned preempt_frames[NUM_PORTS][PREEMPT_KINDS];
  longint unsigned preempt_octets[NUM_PORTS][PREEMPT_KINDS];
  longint unsigned snap_preempt_frames[NUM_PORTS][PREEMPT_KINDS];
  longint unsigned snap_preempt_octets[NUM_PORTS][PREEMPT_KINDS];
  int unsigned hold_total;
  int unsigned limit_total;
  longint unsigned snap_frer_cnt[NUM_FUNCS][8];
  longint unsigned cut_frames[NUM_PORTS][8];
  longint unsigned cut_octets[NUM_PORTS][8];
  longint unsigned snap_cut_frames[NUM_PORTS][8];
  longint unsigned snap_cut_octets[NUM_PORTS][8];
  int traffic_mode;  // 0 off, 1 random, 2 worst case, 3 every source every cycle
  int frer_mode;  // 0 off, 1 random, 2 every cycle, 3 three cycles in four
  int unsigned frer_events;
  int snap_extra;

  // Ingress drop codes of recovery all count in port kind 15, and the
  // reception limit drop in no port kind
  function automatic int port_kind(gg_drop_e drop);
    if (drop == DROP_RX_PMAC_LIMIT) return -1;
    return (drop >= DROP_FRER_DUP) ? 15 : int'(drop);
  endfunction
  int refused_total;
  int gate_drops_total;

  always @(posedge clk) begin
    #0.1;
    if (traffic_mode == 0 || !rst_n_sync || !csr_init_done) begin
      in_evt_valid = 0;
      drop_valid = '0;
      tx_valid = '0;
      gate_valid = '0;
      hold_evt = '0;
    end else begin
      in_evt_valid = !in_evt_valid && (traffic_mode >= 2 || $urandom_range(0, 1));
      in_evt.in_port = PORT_W'($urandom_range(0, NUM_PORTS - 1));
      in_evt.len = LEN_W'($urandom_range(0, 1) ? $urandom_range(60, 70) : $urandom_range(1, 16383));
      in_evt.drop = gg_drop_e'($urandom_range(0, 14));
      in_evt.stream_hit = $urandom_range(0, 3) != 0;
      in_evt.stream = INST_W
          '($urandom_range(0, 3) == 0 ? $urandom_range(0, NUM_INST - 1) : $urandom_range(0, 7));
      in_evt.color = gg_color_e'($urandom_range(0, 2));
      in_evt.pmac = PMAC_PORTS[in_evt.in_port] && $urandom_range(0, 1);
      if (traffic_mode == 3 && NUM_PMAC > 0) begin
        in_evt.in_port = PORT_W'(gg_pmac_port(PMAC_PORTS, $urandom_range(0, NUM_PMAC - 1)));
        in_evt.pmac = 1;
        in_evt.drop = $urandom_range(0, 1) ? DROP_NONE : DROP_RX_PMAC_LIMIT;
      end
      if (in_evt.pmac && $urandom_range(0, 3) == 0) in_evt.drop = DROP_RX_PMAC_LIMIT;
      for (int p = 0; p < NUM_PORTS; p++) begin
        drop_valid[p] = traffic_mode == 2 ? ($urandom_range(0, 7) != 0) : $urandom_range(0, 1);
        hold_evt[p] = PMAC_PORTS[p] && !hold_evt[p] &&
            (traffic_mode >= 2 || $urandom_range(0, 3) == 0);
      end
      for (int s = 0; s < NUM_SRC; s++) begin
        case (traffic_mode)
          3: tx_valid[s] = 1;
          2: tx_valid[s] = $urandom_range(0, 3) != 0;
          default: tx_valid[s] = $urandom_range(0, 7) == 0;
        endcase
        tx_len[s] = LEN_W'($urandom_range(1, 16383));
        gate_valid[s] = traffic_mode >= 2 || $urandom_range(0, 5) == 0;
        gate_len[s] = LEN_W'($urandom_range(1, 16383));
      end
      drop_len = LEN_W'($urandom_range(1, 16383));
    end
  end

  // Recovery events
  always @(posedge clk) begin
    #0.1;
    if (frer_mode == 0 || !rst_n_sync || !csr_init_done) begin
      frer_evt_valid = 0;
    end else begin
      case (frer_mode)
        1: frer_evt_valid = $urandom_range(0, 1);
        2: frer_evt_valid = 1;
        default: frer_evt_valid = (cyc % 4) != 0;
      endcase
      frer_evt.func = FRER_FUNC_W
          '($urandom_range(0, 3) == 0 ? $urandom_range(0, NUM_FUNCS - 1) : $urandom_range(0, 7));
      {frer_evt.passed, frer_evt.discarded, frer_evt.out_of_order, frer_evt.rogue,
       frer_evt.tagless, frer_evt.reset, frer_evt.latent_reset} = 7'($urandom);
      frer_evt.lost = FRER_LOST_W'($urandom);
    end
  end

  int unsigned snap_write_cycle;
  int unsigned snap_longest;
  bit snap_open;
  always @(negedge clk) begin
    #0.05;
    if (model_wr_done && model_wr_addr == A_CNTC && model_wr_data[0]) begin
      snap_write_cycle = cyc;
      snap_open = 1;
    end else if (snap_open && !u_csr.snap_busy && !u_csr.snap_start_q) begin
      snap_open = 0;
      if (cyc - snap_write_cycle > snap_longest) snap_longest = cyc - snap_write_cycle;
      check(
          cyc - snap_write_cycle <= ((2 * NUM_INST > 64 * NUM_PORTS) ? 2 * NUM_INST :
                                       64 * NUM_PORTS) + 8 + snap_extra,
          "snapshot took too long");
    end
  end
  always @(negedge clk) begin
    #0.05;
    if (!rst_n_sync) begin
      foreach (port_frames[p, k]) begin
        port_frames[p][k] = 0;
        port_octets[p][k] = 0;
        snap_port_frames[p][k] = 0;
        snap_port_octets[p][k] = 0;
      end
      foreach (stream_cnt[s, c]) begin
        stream_cnt[s][c] = 0;
        snap_stream_cnt[s][c] = 0;
      end
      foreach (frer_cnt[f, c]) begin
        frer_cnt[f][c] = 0;
        snap_frer_cnt[f][c] = 0;
      end
      foreach (preempt_frames[p, k]) begin
        preempt_frames[p][k] = 0;
        preempt_octets[p][k] = 0;
        snap_preempt_frames[p][k] = 0;
        snap_preempt_octets[p][k] = 0;
      end
    end else begin
      check(!frer_evt_valid || csr_init_done, "recovery event before init");
      if (frer_evt_valid) begin
        frer_events++;
        frer_cnt[frer_evt.func][0] += frer_evt.passed;
        frer_cnt[frer_evt.func][1] += frer_evt.discarded;
        frer_cnt[frer_evt.func][2] += frer_evt.out_of_order;
        frer_cnt[frer_evt.func][3] += frer_evt.rogue;
        frer_cnt[frer_evt.func][4] += frer_evt.lost;
        frer_cnt[frer_evt.func][5] += frer_evt.tagless;
        frer_cnt[frer_evt.func][6] += frer_evt.reset;
        frer_cnt[frer_evt.func][7] += frer_evt.latent_reset;
      end
      check(!(in_evt_valid || drop_valid != 0 || tx_valid != 0 || gate_valid != 0 || hold_evt != 0) ||
            csr_init_done, "event before init");
      if (in_evt_valid) begin
        if (port_kind(in_evt.drop) >= 0) begin
          port_frames[in_evt.in_port][port_kind(in_evt.drop)]++;
          port_octets[in_evt.in_port][port_kind(in_evt.drop)] += in_evt.len;
        end
        if (in_evt.drop == DROP_RX_PMAC_LIMIT) begin
          preempt_frames[in_evt.in_port][2]++;
          preempt_octets[in_evt.in_port][2] += in_evt.len;
          limit_total++;
        end else if (in_evt.pmac && in_evt.drop == DROP_NONE) begin
          preempt_frames[in_evt.in_port][0]++;
          preempt_octets[in_evt.in_port][0] += in_evt.len;
        end
        if (in_evt.stream_hit) begin
          stream_cnt[in_evt.stream][0]++;
          case (in_evt.drop)
            DROP_NONE: stream_cnt[in_evt.stream][1]++;
            DROP_SDU: stream_cnt[in_evt.stream][2]++;
            DROP_BLOCKED: stream_cnt[in_evt.stream][3]++;
            DROP_GATE: stream_cnt[in_evt.stream][4]++;
            DROP_RED: stream_cnt[in_evt.stream][5]++;
            DROP_RESIDENCE: stream_cnt[in_evt.stream][6]++;
            default: ;
          endcase
          if (in_evt.color == COLOR_YELLOW) stream_cnt[in_evt.stream][7]++;
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (drop_valid[p]) begin
          port_frames[p][13]++;
          port_octets[p][13] += drop_len;
          refused_total++;
        end
        if (hold_evt[p]) begin
          preempt_frames[p][3]++;
          hold_total++;
        end
      end
      // Transmit sources: eMAC of every port, then the pMAC of each preemption
      // port in ascending order
      for (int s = 0; s < NUM_SRC; s++) begin
        // p is assigned apart from its declaration, because in a static block
        // an initializer runs once only, and Verilator then counts every
        // source on port 0.
        int p;
        p = (s < NUM_PORTS) ? s : gg_pmac_port(PMAC_PORTS, s - NUM_PORTS);
        if (tx_valid[s]) begin
          port_frames[p][12]++;
          port_octets[p][12] += tx_len[s];
          if (s >= NUM_PORTS) begin
            preempt_frames[p][1]++;
            preempt_octets[p][1] += tx_len[s];
          end
        end
        if (gate_valid[s]) begin
          port_frames[p][14]++;
          port_octets[p][14] += gate_len[s];
          gate_drops_total++;
        end
      end
      if (model_wr_done && model_wr_addr == A_CNTC && model_wr_data[0]) begin
        snap_port_frames = port_frames;
        snap_port_octets = port_octets;
        snap_stream_cnt  = stream_cnt;
        snap_frer_cnt    = frer_cnt;
        snap_preempt_frames = preempt_frames;
        snap_preempt_octets = preempt_octets;
        snap_cut_frames = cut_frames;
        snap_cut_octets = cut_octets;
      end
    end
  end

  // Cut-through configuration model. It follows the mask rule of the
  // specification from the register writes and the accepted direct WRITE
  // commands. A change written in cycle H shows in the masks and rate bits
  // from cycle H + 4, and a CUT_CTRL write in the enables from H + 1.
  int unsigned cut_rate[NUM_PORTS];
  logic [2:0] cut_class_map[NUM_PORTS][8];
  bit cut_shaped[NUM_PORTS][8];
  int unsigned cut_max_sdu[NUM_PORTS][8];
  int unsigned cut_max_frame_len;
  logic [MAX_PORTS-1:0] cut_ctrl_model;
  gg_cut_cfg_t cut_cfg_hist[int unsigned];
  int unsigned cut_cfg_checks;
  int unsigned cut_cfg_changes;

  function automatic gg_cut_cfg_t cut_expected();
    gg_cut_cfg_t cfg;
    cfg = '0;
    cfg.enable = cut_ctrl_model;
    for (int e = 0; e < NUM_PORTS; e++) begin
      for (int p = 0; p < 8; p++) begin
        int c;
        bit shaper_on, sdu_short;
        c = cut_class_map[e][p];
        shaper_on = EN_CBS && cut_shaped[e][c];
        sdu_short = EN_TAS && cut_max_sdu[e][c] != 0 && cut_max_sdu[e][c] < cut_max_frame_len;
        cfg.prio_mask[e][p] = EN_CUT && c != 5 && c != 6 && !shaper_on && !sdu_short;
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        cfg.rate_ok[e][i] = EN_CUT && cut_rate[e] <= cut_rate[i];
        cfg.rate_quarter[e][i] = EN_CUT && 4 * cut_rate[e] <= cut_rate[i];
      end
    end
    return cfg;
  endfunction

  always @(negedge clk) begin
    #0.07;
    if (!rst_n_sync) begin
      foreach (cut_rate[e]) begin
        cut_rate[e] = 10000;
        for (int p = 0; p < 8; p++) begin
          cut_class_map[e][p] = 3'(p);
          cut_shaped[e][p] = 0;
          cut_max_sdu[e][p] = 0;
        end
      end
      cut_max_frame_len = 1518;
      cut_ctrl_model = '0;
      cut_cfg_hist.delete();
    end else begin
      gg_cut_cfg_t expected;
      if (cut_cfg_hist.exists(cyc - 4)) begin
        expected = cut_cfg_hist[cyc-4];
        expected.enable = cut_ctrl_model;
        check(cut_cfg == expected, $sformatf("csr_cut_cfg %h, expected %h", cut_cfg, expected));
        cut_cfg_checks++;
        if (cut_cfg_hist.exists(cyc - 5) && cut_cfg_hist[cyc-5] != cut_cfg_hist[cyc-4])
          cut_cfg_changes++;
      end
      if (cut_cfg_hist.exists(cyc - 8)) cut_cfg_hist.delete(cyc - 8);
      if (model_wr_done) begin
        logic [255:0] entry;
        int table_id, index;
        entry = staged();
        table_id = model_wr_data[20:16];
        index = model_wr_data[15:0];
        if (model_wr_addr == A_MFL) cut_max_frame_len = model_wr_data[13:0];
        if (model_wr_addr == A_CUT_CTRL && EN_CUT) cut_ctrl_model = model_wr_data[MAX_PORTS-1:0] & NETWORK_MASK;
        if (model_wr_addr == A_CMD && !model_wr_data[24] && index < table_size(table_id)) begin
          case (table_id)
            16: begin
              cut_rate[index] = entry[15:0];
              for (int p = 0; p < 8; p++) cut_class_map[index][p] = entry[16+3*p+:3];
            end
            18: cut_shaped[index/8][index%8] = entry[128];
            23: cut_max_sdu[index/8][index%8] = entry[13:0];
            default: ;
          endcase
        end
      end
      cut_cfg_hist[cyc] = cut_expected();
    end
  end

  // Cut-through events: every transmit source of a network port and the
  // reception bound of every network port. A sent copy is also a transmitted
  // one, so SENT raises the source's tx_valid.
  int cut_mode;  // 0 off, 1 random, 2 every source every cycle
  int unsigned cut_events;

  function automatic int source_port(int s);
    return (s < NUM_PORTS) ? s : gg_pmac_port(PMAC_PORTS, s - NUM_PORTS);
  endfunction

  always @(posedge clk) begin
    #0.2;
    cut_valid = '0;
    bound_evt = '0;
    if (cut_mode != 0 && rst_n_sync && csr_init_done) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if (source_port(s) != HOST_PORT) begin
          cut_valid[s] = (cut_mode == 2) || $urandom_range(0, 3) == 0;
          cut_evt[s] = gg_cut_evt_e'($urandom_range(0, 3));
          if (cut_valid[s] && cut_evt[s] == CUT_EVT_SENT) begin
            tx_valid[s] = 1;
            tx_len[s] = LEN_W'($urandom_range(0, 1) ? $urandom_range(129, 1518) : $urandom_range(1, 16383));
          end
        end
      end
      for (int p = 0; p < HOST_PORT; p++) bound_evt[p] = (cut_mode == 2) || $urandom_range(0, 7) == 0;
    end
  end

  // Counted ahead of the snapshot copy of the same cycle
  always @(negedge clk) begin
    #0.04;
    if (!rst_n_sync) begin
      foreach (cut_frames[p, k]) begin
        cut_frames[p][k] = 0;
        cut_octets[p][k] = 0;
        snap_cut_frames[p][k] = 0;
        snap_cut_octets[p][k] = 0;
      end
    end else begin
      check(!(cut_valid != 0 || bound_evt != 0) || csr_init_done, "cut-through event before init");
      for (int s = 0; s < NUM_SRC; s++) begin
        int p;
        p = source_port(s);
        if (cut_valid[s]) begin
          cut_events++;
          case (cut_evt[s])
            CUT_EVT_SENT: begin
              cut_frames[p][0]++;
              cut_octets[p][0] += tx_len[s];
            end
            CUT_EVT_ERROR: cut_frames[p][1]++;
            CUT_EVT_UNDERRUN: begin
              cut_frames[p][1]++;
              cut_frames[p][2]++;
            end
            default: cut_frames[p][3]++;
          endcase
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) if (bound_evt[p]) cut_frames[p][4]++;
    end
  end

  task automatic wait_status_clear(input logic [31:0] mask, input int limit);
    logic [31:0] value;
    int n = 0;
    do begin
      rd(A_STATUS, value);
      n++;
      if (n > limit) begin
        check(0, $sformatf("status 0x%08x stuck", value));
        return;
      end
    end while (value & mask);
  endtask

  task automatic check_frer_snapshot(input int funcs_to_read);
    logic [31:0] lo, hi;
    for (int i = 0; i < funcs_to_read; i++) begin
      int f = (i < 8) ? i : $urandom_range(0, NUM_FUNCS - 1);
      wr(A_CNTS, 32'h4000_0000 | f);
      for (int c = 0; c < 8; c++) begin
        rd(A_CNTD + 8 * c, lo);
        rd(A_CNTD + 8 * c + 4, hi);
        check({hi, lo} == snap_frer_cnt[f][c], $sformatf(
              "function %0d counter %0d is %0d, expected %0d", f, c, {hi, lo}, snap_frer_cnt[f][c]
              ));
      end
    end
    // past the set, and bits 31:30 as one set field
    wr(A_CNTS, 32'h4000_0000 | NUM_FUNCS);
    rd(A_CNTD, lo);
    rd(A_CNTD + 4, hi);
    check(lo == 0 && hi == 0, "FRER entry past the set not zero");
    wr(A_CNTS, 32'h8000_0001);
    rd(A_CNTS, lo);
    check(lo == 32'h8000_0001, "CNT_SEL read back");
    for (int c = 0; c < 8; c++) begin
      rd(A_CNTD + 8 * c, lo);
      check(lo == snap_stream_cnt[1][c][31:0], "CNT_SEL 2 does not select the stream set");
    end
  endtask

  task automatic check_preempt_snapshot();
    logic [31:0] lo, hi;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < PREEMPT_KINDS; k++) begin
        wr(A_CNTS, 32'hc000_0000 | (p * PREEMPT_KINDS + k));
        rd(A_CNTD + 0, lo);
        rd(A_CNTD + 4, hi);
        check({hi, lo} == snap_preempt_frames[p][k], $sformatf(
              "preemption port %0d kind %0d frames %0d, expected %0d", p, k, {hi, lo},
              snap_preempt_frames[p][k]));
        rd(A_CNTD + 8, lo);
        rd(A_CNTD + 12, hi);
        check({hi, lo} == snap_preempt_octets[p][k], $sformatf(
              "preemption port %0d kind %0d octets %0d, expected %0d", p, k, {hi, lo},
              snap_preempt_octets[p][k]));
        if (p == NUM_PORTS - 1 && k == PREEMPT_KINDS - 1) begin
          rd(A_CNTD + 16, lo);
          check(lo == 0, "preemption window word 4 not zero");
          rd(A_CNTS, lo);
          check(lo == (32'hc000_0000 | (p * PREEMPT_KINDS + k)), "CNT_SEL read back of set 3");
        end
      end
    end
    wr(A_CNTS, 32'hc000_0000 | (NUM_PORTS * PREEMPT_KINDS));
    rd(A_CNTD, lo);
    rd(A_CNTD + 8, hi);
    check(lo == 0 && hi == 0, "preemption entry past the set not zero");
  endtask

  // Preload one live FRER counter through the register file model, with no
  // counter traffic, so the counts past 2^32 are reached in a short run.
  task automatic preload_frer(input int func, input int counter, input longint unsigned count);
    case (counter)
      0: u_csr.u_cnt.u_frer.u_live.g_macros.g_row[0].g_col[0].u_macro.mem[func] = count;
      1: u_csr.u_cnt.u_frer.u_live.g_macros.g_row[0].g_col[1].u_macro.mem[func] = count;
      2: u_csr.u_cnt.u_frer.u_live.g_macros.g_row[0].g_col[2].u_macro.mem[func] = count;
      3: u_csr.u_cnt.u_frer.u_live.g_macros.g_row[0].g_col[3].u_macro.mem[func] = count;
      4: u_csr.u_cnt.u_frer.u_live.g_macros.g_row[0].g_col[4].u_macro.mem[func] = count;
      5: u_csr.u_cnt.u_frer.u_live.g_macros.g_row[0].g_col[5].u_macro.mem[func] = count;
      6: u_csr.u_cnt.u_frer.u_live.g_macros.g_row[0].g_col[6].u_macro.mem[func] = count;
      default: u_csr.u_cnt.u_frer.u_live.g_macros.g_row[0].g_col[7].u_macro.mem[func] = count;
    endcase
    frer_cnt[func][counter] = count;
  endtask

  task automatic check_snapshot(input int streams_to_read);
    logic [31:0] lo, hi;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < KINDS; k++) begin
        wr(A_CNTS, p * KINDS + k);
        rd(A_CNTD + 0, lo);
        rd(A_CNTD + 4, hi);
        check({hi, lo} == snap_port_frames[p][k], $sformatf(
              "port %0d kind %0d frames %0d, expected %0d", p, k, {hi, lo}, snap_port_frames[p][k]
              ));
        rd(A_CNTD + 8, lo);
        rd(A_CNTD + 12, hi);
        check({hi, lo} == snap_port_octets[p][k], $sformatf(
              "port %0d kind %0d octets %0d, expected %0d", p, k, {hi, lo}, snap_port_octets[p][k]
              ));
      end
    end
    for (int i = 0; i < streams_to_read; i++) begin
      int s = (i < 8) ? i : $urandom_range(0, NUM_INST - 1);
      wr(A_CNTS, 32'h8000_0000 | s);
      for (int c = 0; c < 8; c++) begin
        rd(A_CNTD + 8 * c, lo);
        rd(A_CNTD + 8 * c + 4, hi);
        check({hi, lo} == snap_stream_cnt[s][c], $sformatf(
              "stream %0d counter %0d is %0d, expected %0d", s, c, {hi, lo}, snap_stream_cnt[s][c]
              ));
      end
    end
    check_preempt_snapshot();
  endtask

  task automatic check_cut_snapshot();
    logic [31:0] lo, hi;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < 8; k++) begin
        longint unsigned frames, octets;
        frames = EN_CUT ? snap_cut_frames[p][k] : 0;
        octets = EN_CUT ? snap_cut_octets[p][k] : 0;
        wr(A_CNTS, 32'h2000_0000 | (p * 8 + k));
        rd(A_CNTD + 0, lo);
        rd(A_CNTD + 4, hi);
        check({hi, lo} == frames, $sformatf(
              "cut-through port %0d kind %0d frames %0d, expected %0d", p, k, {hi, lo}, frames));
        rd(A_CNTD + 8, lo);
        rd(A_CNTD + 12, hi);
        check({hi, lo} == octets, $sformatf(
              "cut-through port %0d kind %0d octets %0d, expected %0d", p, k, {hi, lo}, octets));
      end
    end
    rd(A_CNTD + 16, lo);
    check(lo == 0, "cut-through window word 4 not zero");
    rd(A_CNTS, lo);
    check(lo == (32'h2000_0000 | (NUM_PORTS * 8 - 1)), "CNT_SEL read back of set 4");
    wr(A_CNTS, 32'h2000_0000 | (NUM_PORTS * 8));
    rd(A_CNTD, lo);
    rd(A_CNTD + 8, hi);
    check(lo == 0 && hi == 0, "cut-through entry past the set not zero");
    // Sets 5 to 7 do not exist
    for (int set = 5; set < 8; set++) begin
      wr(A_CNTS, ((set % 4) << 30) | 32'h2000_0000 | 1);
      rd(A_CNTD, lo);
      check(lo == 0, $sformatf("set %0d window not zero", set));
    end
    // Bit 29 clear keeps the port set
    wr(A_CNTS, 32'h0000_0000 | (1 * KINDS + 12));
    rd(A_CNTD, lo);
    check(lo == snap_port_frames[1][12][31:0], "set 0 not selected with bit 29 clear");
  endtask

  task automatic check_cut_masks(input string where);
    gg_cut_cfg_t expected;
    logic [31:0] value;
    expected = cut_expected();
    for (int k = 0; k < 4; k++) begin
      rd(A_CUT_MASK + 4 * k, value);
      check(value == expected.prio_mask[4*k+:4], $sformatf(
            "%s: CUT_MASK%0d %h, expected %h", where, k, value, expected.prio_mask[4*k+:4]));
    end
    rd(A_CUT_CTRL, value);
    check(value == 32'(expected.enable), $sformatf("%s: CUT_CTRL %h", where, value));
  endtask

  task automatic stage_entry(input logic [255:0] entry);
    for (int k = 0; k < 8; k++) wr(A_STAGE + 4 * k, entry[32*k+:32]);
  endtask

  function automatic logic [255:0] random_entry();
    return {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  // Rates around the quarter and equal thresholds
  function automatic int unsigned random_rate();
    int unsigned rates[8] = '{10, 100, 1000, 2500, 2501, 10000, 9999, 40000};
    return ($urandom_range(0, 3) == 0) ? $urandom_range(0, 65535) : rates[$urandom_range(0, 7)];
  endfunction

  function automatic int unsigned random_sdu();
    case ($urandom_range(0, 5))
      0: return 0;
      1: return cut_max_frame_len;
      2: return cut_max_frame_len - 1;
      3: return cut_max_frame_len + 1;
      4: return $urandom_range(64, 2000);
      default: return $urandom_range(0, 16383);
    endcase
  endfunction

  task automatic take_snapshot();
    wait_status_clear(32'h4, 100);
    wr(A_CNTC, 1);
    wait_status_clear(32'h4, 2000);
  endtask

  // Timestamp FIFO model
  typedef struct packed {
    gg_port_t   port;
    gg_ts_evt_t evt;
  } ts_entry_t;
  ts_entry_t ts_queue[$];
  ts_entry_t ts_popped[$];
  logic [NUM_PORTS-1:0] rx_ts_valid_q;
  gg_ts_evt_t [NUM_PORTS-1:0] rx_ts_q;
  int ts_drops;
  bit ts_traffic;

  always @(posedge clk) begin
    #0.1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rx_ts_valid[p] = ts_traffic && ($urandom_range(0, 15) == 0);
      rx_ts[p] = '{
          msg_type: 4'($urandom),
          seq_id: 16'($urandom),
          ts: {$urandom, $urandom, $urandom}
      };
    end
  end

  always @(negedge clk) begin
    if (!rst_n_sync) begin
      ts_queue.delete();
      rx_ts_valid_q = '0;
    end else begin
      int free;
      free = 16 - ts_queue.size();
      check(ts_valid_in == (ts_queue.size() != 0), "timestamp valid");
      if (ts_queue.size() != 0)
        check(ts_port_in == ts_queue[0].port && ts_in == ts_queue[0].evt, "timestamp head");
      if (pop_in) begin
        check(ts_queue.size() > 0, "pop of an empty timestamp FIFO");
        check(ts_valid_in && ts_port_in == ts_queue[0].port && ts_in == ts_queue[0].evt,
              "timestamp head differs");
        ts_popped.push_back(ts_queue.pop_front());
      end
      // a pop in this cycle does not make room
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rx_ts_valid_q[p]) begin
          if (free > 0) begin
            ts_queue.push_back('{port: PORT_W'(p), evt: rx_ts_q[p]});
            free--;
          end else ts_drops++;
        end
      end
      rx_ts_valid_q = rx_ts_valid;
      rx_ts_q = rx_ts;
    end
  end

  // Watchdog
  initial begin
    #5ms;
    $fatal(1, "watchdog expired at cycle %0d", cyc);
  end

  // Tests
  initial begin
    logic [31:0] value, value2;
    logic [1:0] resp;
    int unsigned hs, hs2;
    traffic_mode = 0;
    ts_traffic   = 0;
    psfp_stall   = 0;
    repeat (5) @(posedge clk);

    // Access offered in the first cycle after reset
    #0.3 rst_n = 1;
    @(posedge rst_n_sync);
    #0.1;
    check(edge_count == 2 && cyc == 0, $sformatf("cycle 0 starts at edge %0d", edge_count));
    fork
      begin
        awaddr  = A_IRQE;
        wdata   = 32'h7f;
        awvalid = 1;
        wvalid  = 1;
        while (1) begin
          @(negedge clk);
          if (awready) break;
          check(cyc < INIT_CYCLES, "no write handshake after init");
        end
        check(cyc == INIT_CYCLES && edge_count == INIT_CYCLES + 2, $sformatf(
              "first write accepted in cycle %0d, after edge %0d", cyc, edge_count));
        step_in();
        awvalid = 0;
        wvalid  = 0;
        bready  = 1;
        @(negedge clk);
        check(bvalid && bresp == 0, "first write response");
        step_in();
        bready = 0;
      end
      begin
        araddr  = A_IRQE;
        arvalid = 1;
        while (1) begin
          @(negedge clk);
          if (arready) break;
        end
        check(cyc == INIT_CYCLES, $sformatf("first read accepted in cycle %0d", cyc));
        step_in();
        arvalid = 0;
        rready  = 1;
        @(negedge clk);
        check(!rvalid, "read data early");
        @(negedge clk);
        check(!rvalid, "read data early");
        @(negedge clk);
        check(rvalid && rdata == 32'h7f, $sformatf("read with write in one cycle got %h", rdata));
        step_in();
        rready = 0;
      end
    join
    check(csr_init_done, "init done");

    $display("cycle %0d: %s", cyc, "Identification");
    // Identification, reset values, unmapped addresses
    rd(A_ID, value);
    check(value == 32'h4747_0103, "ID");
    rd(A_BUILD, value);
    check(value == {16'(NUM_INST), 1'b1, EN_CUT, 3'd0, 3'(NUM_PMAC), 8'(NUM_PORTS)}, "BUILD");
    rd(A_MFL, value);
    check(value == 1518, "MAX_FRAME_LEN reset");
    rd(A_TINC, value);
    check(value == 32'h0320_0000, "TIME_INCR reset");
    axi_read(16'h003c, value, resp, hs);
    check(resp == 2'b10 && value == 0, "unmapped read");
    axi_write(16'h0200, 32'h1234, resp, hs);
    check(resp == 2'b10, "unmapped write");
    axi_write(A_ID, 32'h1234, resp, hs);
    check(resp == 2'b00, "read-only write");
    rd(A_ID, value);
    check(value == 32'h4747_0103, "ID after write");
    check(csr_cfg.max_frame_len == 1518, "cfg max_frame_len");
    check_cut_masks("reset");
    // Priorities 5 and 6 map to the ATS classes after reset
    for (int k = 0; k < 4; k++) begin
      logic [31:0] expected_mask;
      for (int j = 0; j < 4; j++) expected_mask[8*j+:8] = (EN_CUT && 4 * k + j < NUM_PORTS) ? 8'h9f : 8'h00;
      rd(A_CUT_MASK + 4 * k, value);
      check(value == expected_mask, $sformatf("CUT_MASK%0d after reset %h", k, value));
    end

    $display("cycle %0d: %s", cyc, "Read and write together");
    // Read and write together, random timing
    begin
      logic [31:0] old_value;
      int same_cycle;
      rd(A_MFL, old_value);
      for (int i = 0; i < 200; i++) begin
        logic [31:0] data;
        logic [ 1:0] resp2;
        data = $urandom;
        ready_bias = $urandom_range(20, 100);
        fork
          axi_write(A_MFL, data, resp, hs);
          axi_read(A_MFL, value, resp2, hs2);
        join
        if (hs == hs2) same_cycle++;
        check(value == ((hs2 >= hs) ? {18'h0, data[13:0]} : old_value), $sformatf(
              "read at %0d with write at %0d returned %h", hs2, hs, value));
        old_value = {18'h0, data[13:0]};
      end
      check(same_cycle > 10, $sformatf("only %0d reads met a write", same_cycle));
    end
    ready_bias = 60;

    $display("cycle %0d: %s", cyc, "Back-to-back writes");
    // One write per cycle with AW and W together or one write apart
    for (int lead = -1; lead <= 1; lead++) begin
      model_wr_cycles.delete();
      stream_writes(64, (lead > 0) ? 0 : 1, (lead < 0) ? 0 : 1, 100, 100, 100);
      check(model_wr_cycles.size() == 64, "back-to-back writes lost");
      check(model_wr_cycles[63] - model_wr_cycles[0] == 63, $sformatf(
            "64 writes with the data %0d writes ahead took %0d cycles",
            -lead,
            model_wr_cycles[63] - model_wr_cycles[0] + 1
            ));
    end
    // Address two writes ahead: the address buffer fills and AWREADY falls
    model_wr_cycles.delete();
    stream_writes(32, 0, 3, 100, 100, 100);
    check(model_wr_cycles.size() == 32, "writes lost with the address ahead");

    $display("cycle %0d: %s", cyc, "Random timing on all channels");
    for (int round = 0; round < 6; round++) begin
      automatic int aw_pct = $urandom_range(10, 100);
      automatic int w_pct = $urandom_range(10, 100);
      automatic int b_pct = (round == 0) ? 100 : $urandom_range(10, 100);
      fork
        stream_writes(150, $urandom_range(0, 4), $urandom_range(0, 4), aw_pct, w_pct, b_pct);
        stream_reads(60, $urandom_range(10, 100), $urandom_range(10, 100));
      join
    end
    check(model_reads > 300, $sformatf("only %0d reads performed", model_reads));

    $display("cycle %0d: %s", cyc, "Local time increment");
    // Local time increment and atomic reads
    wr(A_TINC, 32'h0320_1234);
    wr(A_TINC, 32'hff00_0000);
    for (int i = 0; i < 4; i++) begin
      axi_read(A_NOW0, value, resp, hs);
      repeat ($urandom_range(0, 20)) @(posedge clk);
      rd(A_NOW1, value2);
      check({value2[15:0], value} == now_hist[hs+1], $sformatf(
            "local time read %h, expected %h", {value2[15:0], value}, now_hist[hs+1]));
    end
    wr(A_PINC, 32'h0400_0001);
    wr(A_STEP0, 32'h0001_0000);
    wr(A_STEP1, 32'h0000_0002);
    wr(A_STEP2, 32'h0000_0000);
    wr(A_STEP0, 32'hffff_0000);
    wr(A_STEP1, 32'hffff_ffff);
    wr(A_STEP2, 32'h0000_ffff);
    for (int i = 0; i < 4; i++) begin
      logic [31:0] value3;
      axi_read(A_PNOW0, value, resp, hs);
      rd(A_PNOW1, value2);
      rd(A_PNOW2, value3);
      check({value3[15:0], value2, value} == ptp_hist[hs+1], "gPTP time read");
    end

    $display("cycle %0d: %s", cyc, "Table commands");
    // Table commands
    wr(A_IRQS, 32'hff);
    for (int i = 0; i < 60; i++) begin
      int table_id;
      int index;
      logic [255:0] entry;
      logic [31:0] got;
      table_id = ($urandom_range(0, 1)) ? $urandom_range(0, 14) : $urandom_range(16, 24);
      index = $urandom_range(0, (table_size(table_id) < 16) ? table_size(table_id) - 1 : 15);
      do
      entry = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      while (!entry_fits(
          table_id, entry
      ));
      for (int k = 0; k < 8; k++) wr(A_STAGE + 4 * k, entry[32*k+:32]);
      psfp_stall = $urandom_range(0, 3) == 0;
      wr(A_CMD, (table_id << 16) | index);
      if (psfp_stall) begin
        // staging writes wait for the command
        fork
          begin
            axi_write(A_STAGE, 32'h5555_aaaa, resp, hs);
          end
          begin
            repeat (30) @(posedge clk);
            psfp_stall = 0;
          end
        join
        check(!gg_table_ordered(gg_table_e'(table_id)) || model_wr_cycle > cmd_write_cycle + 30,
              "staging write not held during a busy command");
        wr(A_STAGE, entry[31:0]);
      end
      wait_status_clear(32'h2, 200);
      check(entry_of(table_id, index) == entry, "table write did not arrive");
      for (int k = 0; k < 8; k++) wr(A_STAGE + 4 * k, 32'h0);
      wr(A_CMD, 32'h0100_0000 | (table_id << 16) | index);
      wait_status_clear(32'h2, 200);
      for (int k = 0; k < 8; k++) begin
        rd(A_STAGE + 4 * k, got);
        check(got == entry[32*k+:32], $sformatf(
              "read back table %0d index %0d word %0d", table_id, index, k));
      end
      rd(A_CMD, value);
      check(value[30] == 0 && value[31] == 0, "CMD error or busy");
    end
    rd(A_IRQS, value);
    check(value[0], "CMD_DONE not set");
    wr(A_CMD, (15 << 16) | 1);
    wait_status_clear(32'h2, 20);
    rd(A_STATUS, value);
    check(value[3], "unknown table did not set the error");

    $display("cycle %0d: %s", cyc, "Range checks");
    // Index at the end of each table, one past it, and the top of the field
    for (int table_id = 0; table_id < 32; table_id++) begin
      automatic int size = table_size(table_id);
      automatic int indices[3] = '{(size > 0) ? size - 1 : 0, size, 16'hffff};
      for (int i = 0; i < 3; i++) begin
        for (int op = 0; op < 2; op++) begin
          logic [255:0] entry;
          automatic int refused_before = cmd_refused_count;
          automatic bit expect_refused = indices[i] >= size;
          // a READ is never refused for its staged bits
          do
          entry = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
          while (op == 0 && !entry_fits(
              table_id, entry
          ));
          for (int k = 0; k < 8; k++) wr(A_STAGE + 4 * k, entry[32*k+:32]);
          command(op, table_id, indices[i]);
          rd(A_STATUS, value);
          check(value[3] == expect_refused, $sformatf(
                "table %0d index %0d op %0d: error %0d", table_id, indices[i], op, value[3]));
          check((cmd_refused_count - refused_before == 1) == expect_refused, "refusal count");
          for (int k = 0; k < 8; k++) rd(A_STAGE + 4 * k, value);
        end
      end
    end
    // Entry fields at the first value the build does not have
    begin
      logic [255:0] entry;
      automatic int cases = 0;
      automatic int refused_before = cmd_refused_count;
      for (int c = 0; c < 14; c++) begin
        int table_id;
        entry = '0;
        case (c)
          0, 1: begin
            table_id = c % 2;
            entry[63] = 1;
            entry[74:64] = 11'(NUM_INST);
          end
          2: begin
            table_id = 0;
            entry[74:64] = 11'(NUM_INST);
          end
          3: begin
            table_id = 1;
            entry[63] = 1;
            entry[74:64] = 11'(NUM_INST - 1);
          end
          4: begin
            table_id = 2;
            entry[60] = 1;
            entry[83:80] = 4'(NUM_PORTS);
          end
          5: begin
            table_id = 2;
            entry[61:60] = 2'b11;
            entry[83:80] = 4'(NUM_PORTS);
          end
          6: begin
            table_id = 5;
            entry[22] = 1;
            entry[33:23] = 11'(NUM_INST);
          end
          7: begin
            table_id = 5;
            entry[34] = 1;
            entry[45:35] = 11'(NUM_INST);
          end
          8: begin
            table_id = 5;
            entry[33:23] = 11'(NUM_INST);
            entry[45:35] = 11'(NUM_INST);
          end
          9: begin
            table_id = 9;
            entry[73:64] = 10'(NUM_INST / 2);
          end
          10: begin
            table_id = 9;
            entry[73:64] = 10'(NUM_INST / 2 - 1);
          end
          11: begin
            table_id   = 11;
            entry[16]  = 1;
            entry[9:0] = 10'(NUM_INST / 2);
          end
          12: begin
            table_id   = 11;
            entry[9:0] = 10'(NUM_INST / 2);
          end
          default: begin
            table_id   = 11;
            entry[16]  = 1;
            entry[9:0] = 10'(NUM_INST / 2 - 1);
          end
        endcase
        for (int k = 0; k < 8; k++) wr(A_STAGE + 4 * k, entry[32*k+:32]);
        command(0, table_id, 3);
        rd(A_STATUS, value);
        check(value[3] == !entry_fits(table_id, entry), $sformatf("field case %0d", c));
        if (!entry_fits(table_id, entry)) cases++;
        for (int k = 0; k < 8; k++) rd(A_STAGE + 4 * k, value);
        command(1, table_id, 3);
      end
      check(cmd_refused_count - refused_before == cases, "field refusals");
      $display("field cases refused: %0d of 14", cases);
    end

    $display("cycle %0d: %s", cyc, "FRER range checks");
    // History lengths around 2 to 32 and function indices at NUM_INST / 2.
    // The expected refusals are written out here, not taken from entry_fits.
    begin
      typedef struct {
        int table_id;
        int op;
        int history;
        bit recov_en;
        int recov_func;
        bit gen_en;
        int gen_func;
        bit refused;
      } frer_case_t;
      // A 10-bit function field cannot reach NUM_INST / 2 in the largest build
      automatic int past = (NUM_FUNCS > 1023) ? 1023 : NUM_FUNCS;
      automatic bit past_refused = past >= NUM_FUNCS;
      automatic frer_case_t cases[$] = '{
          '{14, 0, 0, 0, 0, 0, 0, 1},
          '{14, 0, 1, 0, 0, 0, 0, 1},
          '{14, 0, 33, 0, 0, 0, 0, 1},
          '{14, 0, 63, 0, 0, 0, 0, 1},
          '{14, 0, 2, 0, 0, 0, 0, 0},
          '{14, 0, 32, 0, 0, 0, 0, 0},
          '{14, 0, 17, 0, 0, 0, 0, 0},
          '{14, 1, 0, 0, 0, 0, 0, 0},
          '{14, 1, 33, 0, 0, 0, 0, 0},
          '{12, 0, 0, 1, past, 0, 0, past_refused},
          '{12, 0, 0, 0, past, 0, 0, 0},
          '{12, 0, 0, 1, NUM_FUNCS - 1, 0, 0, 0},
          '{12, 0, 0, 0, 0, 1, past, past_refused},
          '{12, 0, 0, 0, 0, 1, 1023, NUM_FUNCS <= 1023},
          '{12, 0, 0, 0, 0, 0, 1023, 0},
          '{12, 0, 0, 1, NUM_FUNCS - 1, 1, NUM_FUNCS - 1, 0},
          '{12, 0, 0, 1, 1023, 1, 0, NUM_FUNCS <= 1023},
          '{12, 1, 0, 1, 1023, 1, 1023, 0},
          '{13, 0, 0, 0, 0, 0, 0, 0}
      };
      automatic int refused_before = cmd_refused_count;
      automatic int expected_refusals = 0;
      foreach (cases[i]) begin
        logic [255:0] entry;
        entry = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        if (cases[i].table_id == 14) begin
          entry[13:8] = 6'(cases[i].history);
        end else if (cases[i].table_id == 12) begin
          entry[9:0] = 10'(cases[i].recov_func);
          entry[15] = cases[i].recov_en;
          entry[25:16] = 10'(cases[i].gen_func);
          entry[31] = cases[i].gen_en;
        end
        for (int k = 0; k < 8; k++) wr(A_STAGE + 4 * k, entry[32*k+:32]);
        command(cases[i].op, cases[i].table_id, NUM_FUNCS - 1);
        rd(A_STATUS, value);
        check(value[3] == cases[i].refused, $sformatf(
              "FRER case %0d (table %0d): error %0d, expected %0d", i, cases[i].table_id,
              value[3], cases[i].refused));
        if (cases[i].op == 0 && !cases[i].refused)
          check(entry_of(cases[i].table_id, NUM_FUNCS - 1) == entry, $sformatf(
                "FRER case %0d: accepted entry did not arrive", i));
        if (cases[i].refused) expected_refusals++;
      end
      check(cmd_refused_count - refused_before == expected_refusals, "FRER field refusals");
      $display("FRER cases refused: %0d of %0d", expected_refusals, cases.size());
    end

    $display("cycle %0d: %s", cyc, "Late READ answers");
    // An answer 3,000 cycles late still completes its own READ, and the next
    // READ gets its own answer.
    for (int i = 0; i < 2; i++) begin
      automatic int table_id = (i == 0) ? 16 : 9;
      int unsigned  start;
      late_answer = 3000;
      start = cyc;
      wr(A_CMD, (1 << 24) | (table_id << 16) | 2);
      repeat (2000) @(posedge clk);
      rd(A_STATUS, value);
      check(value[1] && !value[3], "late READ not busy");
      wait_status_clear(32'h2, 3000);
      check(cyc - start > 3000, "late answer came early");
      late_answer = 0;
      for (int k = 0; k < 8; k++) begin
        rd(A_STAGE + 4 * k, value);
        check(value == entry_of(table_id, 2) [32*k+:32], "late answer not in staging");
      end
      command(1, table_id, 1);
      for (int k = 0; k < 8; k++) begin
        rd(A_STAGE + 4 * k, value);
        check(value == entry_of(table_id, 1) [32*k+:32], "next READ took a wrong answer");
      end
    end
    // An answer with no READ waiting is ignored
    stray_answer = 1;
    repeat (5) @(posedge clk);
    check(stray_answers == 1, "stray answer not driven");
    for (int k = 0; k < 8; k++) rd(A_STAGE + 4 * k, value);
    rd(A_STATUS, value);

    $display("cycle %0d: %s", cyc, "Interrupt");
    // Interrupt
    wr(A_IRQS, 32'hff);
    wr(A_IRQE, 32'h01);
    rd(A_IRQS, value);
    check(value[0] == 0, "CMD_DONE cleared");
    check(!irq, "irq with no cause");
    wr(A_CMD, (16 << 16) | 2);
    wait_status_clear(32'h2, 20);
    repeat (2) @(posedge clk);
    check(irq, "irq for CMD_DONE");
    wr(A_IRQS, 32'h01);
    repeat (2) @(posedge clk);
    check(!irq, "irq after clear");
    // FRER_LATENT from a one-cycle pulse, sticky until cleared
    wr(A_IRQE, 32'h80);
    rd(A_IRQS, value);
    check(value[7] == 0, "FRER_LATENT set with no pulse");
    step_in();
    frer_latent = 1;
    step_in();
    frer_latent = 0;
    repeat (2) @(posedge clk);
    check(irq, "irq for FRER_LATENT");
    repeat (20) @(posedge clk);
    rd(A_IRQS, value);
    check(value[7], "FRER_LATENT not sticky");
    wr(A_IRQS, 32'h80);
    rd(A_IRQS, value);
    check(value[7] == 0, "FRER_LATENT not cleared");
    repeat (2) @(posedge clk);
    check(!irq, "irq after FRER_LATENT clear");
    wr(A_IRQE, 32'h00);

    $display("cycle %0d: %s", cyc, "Timestamp FIFO with");
    // Timestamp FIFO with random reports and software pops
    ts_traffic = 1;
    for (int i = 0; i < 150; i++) begin
      rd(A_TSIN, value);
      if (value[31]) begin
        ts_entry_t e;
        logic [31:0] t0, t1, t2;
        check(ts_popped.size() > 0, "pop not seen");
        e = ts_popped.pop_front();
        check(value == {1'b1, 3'b0, e.port, 4'b0, e.evt.msg_type, e.evt.seq_id}, "TS_IN_INFO");
        rd(A_TSIN + 4, t0);
        rd(A_TSIN + 8, t1);
        rd(A_TSIN + 12, t2);
        check({t2[15:0], t1, t0} == e.evt.ts, "TS_IN time");
      end
    end
    ts_traffic = 0;
    rd(A_IRQS, value);
    check(ts_drops > 0 && value[4], "timestamp overflow not flagged");

    $display("cycle %0d: %s", cyc, "Counters: snapshots");
    // Counters: snapshots under random and worst-case traffic
    traffic_mode = 1;
    repeat (300) @(posedge clk);
    take_snapshot();
    check_snapshot(12);
    traffic_mode = 2;
    repeat (500) @(posedge clk);
    take_snapshot();
    check_snapshot(12);
    traffic_mode = 0;
    repeat (50) @(posedge clk);
    take_snapshot();
    check_snapshot(20);
    rd(A_IRQS, value);
    check(value[1], "SNAP_DONE not set");

    $display("cycle %0d: %s", cyc, "Preemption counters");
    // Every transmit source and every hold request at its highest rate, with
    // the ingress events all on the pMAC interfaces, and a snapshot taken
    // while they run
    traffic_mode = 3;
    repeat (400) @(posedge clk);
    take_snapshot();
    repeat (100) @(posedge clk);
    traffic_mode = 0;
    check_snapshot(2);
    repeat (50) @(posedge clk);
    take_snapshot();
    check_snapshot(2);
    check(NUM_PMAC == 0 || (hold_total > 200 && limit_total > 50),
          $sformatf("only %0d hold requests and %0d limit drops", hold_total, limit_total));

    $display("cycle %0d: %s", cyc, "FRER counters");
    // Recovery events at random, one per cycle and three in four, with the
    // ingress events at their worst case
    frer_mode = 1;
    traffic_mode = 1;
    repeat (400) @(posedge clk);
    take_snapshot();
    check_frer_snapshot(12);
    check_snapshot(4);
    frer_mode = 3;
    traffic_mode = 2;
    repeat (300) @(posedge clk);
    take_snapshot();
    check_frer_snapshot(12);
    frer_mode = 2;
    traffic_mode = 0;
    repeat (600) @(posedge clk);
    frer_mode = 0;
    repeat (20) @(posedge clk);
    take_snapshot();
    check_frer_snapshot(16);
    // A snapshot taken during a burst of one event per cycle finishes after it
    begin
      int unsigned start;
      frer_mode = 2;
      snap_extra = 300;
      repeat (50) @(posedge clk);
      start = cyc;
      fork
        begin
          wr(A_CNTC, 1);
        end
        begin
          repeat (300) @(posedge clk);
          frer_mode = 3;
        end
      join
      wait_status_clear(32'h4, 2000);
      frer_mode = 0;
      snap_extra = 0;
      check(cyc - start > 300, "snapshot finished inside the burst");
      check_frer_snapshot(16);
    end
    check(frer_events > 2000, $sformatf("only %0d recovery events", frer_events));
    // Counts across 2^32 and the wrap at 2^64
    repeat (20) @(posedge clk);
    preload_frer(3, 0, 64'h0000_0000_ffff_fffe);
    preload_frer(3, 4, 64'h0000_0000_ffff_ff00);
    preload_frer(2, 7, 64'hffff_ffff_ffff_fffe);
    preload_frer(5, 2, 64'h0000_0001_ffff_fffe);
    frer_mode = 2;
    repeat (400) @(posedge clk);
    frer_mode = 0;
    repeat (20) @(posedge clk);
    take_snapshot();
    check_frer_snapshot(8);
    check(frer_cnt[3][0] > 64'hffff_ffff && frer_cnt[3][4] > 64'hffff_ffff,
          "counts did not pass 2^32");
    check(frer_cnt[2][7] < 64'h100, "count did not wrap at 2^64");

    $display("cycle %0d: %s", cyc, "Cut-through enables and masks");
    begin
      int unsigned before_changes;
      before_changes = cut_cfg_changes;
      check_cut_masks("after the table commands");
      wr(A_CUT_CTRL, 32'hffff_ffff);
      rd(A_CUT_CTRL, value);
      check(value == (EN_CUT ? NETWORK_MASK : 32'h0), $sformatf("CUT_CTRL all ones read %h", value));
      wr(A_CUT_CTRL, 32'(1 << HOST_PORT) | 32'h1);
      rd(A_CUT_CTRL, value);
      check(value == (EN_CUT ? 32'h1 : 32'h0), "CUT_CTRL host bit not ignored");
      // One class of one port at a time, then random commits
      if (EN_CUT) begin
        logic [255:0] entry;
        entry = '0;
        stage_entry(entry);
        for (int c = 0; c < 8; c++) begin
          command(0, 18, 8 + c);
          command(0, 18, 16 + c);
          command(0, 23, 8 + c);
          command(0, 23, 16 + c);
        end
        entry[15:0] = 16'd10000;
        for (int p = 0; p < 8; p++) entry[16+3*p+:3] = 3'(p);
        stage_entry(entry);
        command(0, 16, 0);
        command(0, 16, 1);
        entry[15:0] = 16'd1000;
        for (int p = 0; p < 8; p++) entry[16+3*p+:3] = 3'(7 - p);
        stage_entry(entry);
        command(0, 16, 2);
        check_cut_masks("reversed map of port 2");
        rd(A_CUT_MASK, value);
        check(value[23:16] == 8'hf9, $sformatf("port 2 reversed map mask %h", value[23:16]));
        check(cut_cfg.rate_ok[2][0] && !cut_cfg.rate_ok[0][2] && cut_cfg.rate_quarter[2][0] &&
              !cut_cfg.rate_quarter[0][2] && cut_cfg.rate_ok[0][1] && !cut_cfg.rate_quarter[0][1],
              "rate bits of a 1,000 Mb/s port against 10,000 Mb/s");
        entry = '0;
        entry[128] = 1;
        stage_entry(entry);
        command(0, 18, 1 * 8 + 3);
        entry = '0;
        entry[13:0] = 14'd1000;
        stage_entry(entry);
        command(0, 23, 1 * 8 + 4);
        check_cut_masks("shaper on class 3 and SDU 1000 on class 4 of port 1");
        rd(A_CUT_MASK, value);
        check(value[15:8] == (EN_CBS ? 8'h80 : 8'h88) | (EN_TAS ? 8'h07 : 8'h17),
              $sformatf("port 1 mask %h", value[15:8]));
        wr(A_MFL, 1000);
        check_cut_masks("MAX_FRAME_LEN at the SDU");
        wr(A_MFL, 1001);
        check_cut_masks("MAX_FRAME_LEN one past the SDU");
        wr(A_MFL, 1518);
      end
      for (int i = 0; i < 150; i++) begin
        logic [255:0] entry;
        int choice;
        entry = random_entry();
        choice = $urandom_range(0, 9);
        case (choice)
          0, 1: begin
            entry[15:0] = 16'(random_rate());
            if ($urandom_range(0, 1)) for (int p = 0; p < 8; p++) entry[16+3*p+:3] = 3'(p);
            stage_entry(entry);
            command(0, 16, $urandom_range(0, NUM_PORTS - 1));
          end
          2, 3: begin
            stage_entry(entry);
            command(0, 18, $urandom_range(0, NUM_PORTS * 8 - 1));
          end
          4, 5: begin
            entry[13:0] = 14'(random_sdu());
            stage_entry(entry);
            command(0, 23, $urandom_range(0, NUM_PORTS * 8 - 1));
          end
          6: wr(A_MFL, $urandom_range(0, 1) ? $urandom_range(900, 2100) : $urandom);
          7: wr(A_CUT_CTRL, $urandom);
          8: begin
            // refused and READ commands change nothing
            stage_entry(entry);
            command(0, 16 + 2 * $urandom_range(0, 1), NUM_PORTS * 8 + $urandom_range(0, 3));
            command(1, 16 + 2 * $urandom_range(0, 1) + 5 * $urandom_range(0, 1), 0);
          end
          default: begin
            // two commits back to back, masks read at once
            entry[15:0] = 16'(random_rate());
            stage_entry(entry);
            wr(A_CMD, (16 << 16) | $urandom_range(0, NUM_PORTS - 1));
            entry[13:0] = 14'(random_sdu());
            stage_entry(entry);
            wr(A_CMD, (23 << 16) | $urandom_range(0, NUM_PORTS * 8 - 1));
            wait_status_clear(32'h2, 200);
          end
        endcase
        check_cut_masks($sformatf("random step %0d (%0d)", i, choice));
      end
      check(!EN_CUT || cut_cfg_changes - before_changes > 60, $sformatf(
            "only %0d configuration changes", cut_cfg_changes - before_changes));
      wr(A_MFL, 1518);
    end

    $display("cycle %0d: %s", cyc, "Cut-through counters");
    if (EN_CUT) begin
      cut_mode = 1;
      traffic_mode = 1;
      repeat (300) @(posedge clk);
      take_snapshot();
      check_cut_snapshot();
      cut_mode = 2;
      traffic_mode = 3;
      repeat (400) @(posedge clk);
      take_snapshot();
      repeat (100) @(posedge clk);
      cut_mode = 0;
      traffic_mode = 0;
      check_cut_snapshot();
      check_snapshot(2);
      repeat (50) @(posedge clk);
      take_snapshot();
      check_cut_snapshot();
      check(cut_events > 300 * HOST_PORT, $sformatf("only %0d cut-through events", cut_events));
    end else begin
      take_snapshot();
      check_cut_snapshot();
    end

    // Epoch wrap with the fast increment
    begin
      logic [7:0] epoch_before;
      epoch_before = epoch_model;
      while (epoch_model == epoch_before) @(negedge clk);
      @(negedge clk);
      check(tb_epoch == epoch_before + 8'd1, "epoch after a wrap");
    end

    // Reset in mid-traffic, access in the first cycle after it
    $display("cycle %0d: reset in mid-traffic", cyc);
    traffic_mode = 2;
    frer_mode    = 3;
    ts_traffic   = 1;
    cut_mode     = EN_CUT ? 2 : 0;
    repeat (100) @(posedge clk);
    #0.7 rst_n = 0;
    repeat (3) @(posedge clk);
    #0.3 rst_n = 1;
    @(posedge rst_n_sync);
    #0.1;
    araddr  = A_TINC;
    arvalid = 1;
    while (1) begin
      @(negedge clk);
      if (arready) break;
      check(!irq, "irq during initialization");
    end
    check(cyc == INIT_CYCLES, $sformatf("read after reset accepted in cycle %0d", cyc));
    step_in();
    arvalid = 0;
    rready  = 1;
    repeat (3) @(negedge clk);
    check(rvalid && rdata == 32'h0320_0000, "TIME_INCR after reset");
    step_in();
    rready = 0;
    ts_traffic = 0;
    repeat (100) @(posedge clk);
    traffic_mode = 0;
    frer_mode = 0;
    cut_mode = 0;
    repeat (50) @(posedge clk);
    take_snapshot();
    check_snapshot(8);
    check_frer_snapshot(8);
    check_cut_snapshot();
    check_cut_masks("after reset");

    $display("refused copies %0d, timestamp drops %0d, longest snapshot %0d, checks %0d",
             refused_total, ts_drops, snap_longest, checks);
    $display("cut-through events %0d, configuration checks %0d, changes %0d", cut_events,
             cut_cfg_checks, cut_cfg_changes);
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

endmodule
