// Time-aware gate list of one port.
// We step the oper list on gPTP time and publish the current entry and the
// one after it, with their end times moved to local time, so the selector
// can judge a gate window without looking further ahead. The admin list
// lives in the other bank and is swapped in at the next cycle boundary.
module gg_txsel_tas
  import gg_pkg::*;
#(
    parameter int PORT_ID = 0
) (
    input logic clk,
    input logic rst_n,

    input gg_time_t                   tb_now,
    input logic         [EPOCH_W-1:0] tb_epoch,
    input gg_ptp_time_t               tb_ptp_now,

    input  logic    csr_dcmd_valid,
    input  gg_cmd_t csr_dcmd,
    output gg_rsp_t tas_csr_rsp,

    output logic                        tas_running,
    output logic      [NUM_CLASSES-1:0] tas_gates_cur,
    output gg_etime_t                   tas_cur_end,
    output logic      [NUM_CLASSES-1:0] tas_gates_next,
    output gg_etime_t                   tas_next_end
);

  localparam int ENTRY_W = $clog2(TAS_LIST);
  localparam int LEN_CNT_W = ENTRY_W + 1;
  localparam int INTERVAL_W = 32;

  typedef struct packed {
    logic [INTERVAL_W-1:0]  interval;
    logic [NUM_CLASSES-1:0] gates;
  } gcl_entry_t;

  typedef struct packed {
    logic change;
    logic enable;
    logic [NUM_CLASSES-1:0] disabled_gates;
    logic [LEN_CNT_W-1:0] list_len;
    logic [INTERVAL_W-1:0] cycle_time;
    gg_ptp_time_t base_time;
  } tas_entry_t;

  gcl_entry_t gcl_q[2][TAS_LIST];
  tas_entry_t admin_q;
  logic oper_bank_q;
  logic pending_q;
  logic running_q;
  logic [LEN_CNT_W-1:0] oper_len_q;
  logic [INTERVAL_W-1:0] oper_cycle_q;
  logic [ENTRY_W-1:0] index_q;
  gg_ptp_time_t entry_end_q;
  gg_ptp_time_t cycle_end_q;

  tas_entry_t admin_wr;
  gcl_entry_t gcl_wr;
  logic tas_hit;
  logic gcl_hit;

  assign admin_wr = tas_entry_t'(csr_dcmd.data[$bits(tas_entry_t)-1:0]);
  assign gcl_wr = gcl_entry_t'(csr_dcmd.data[$bits(gcl_entry_t)-1:0]);
  assign tas_hit = csr_dcmd_valid && csr_dcmd.table_id == TBL_TAS &&
      csr_dcmd.index == CMD_INDEX_W'(PORT_ID);
  assign gcl_hit = csr_dcmd_valid && csr_dcmd.table_id == TBL_TAS_GCL &&
      csr_dcmd.index[CMD_INDEX_W-1:ENTRY_W] == (CMD_INDEX_W - ENTRY_W)'(PORT_ID);

  function automatic gg_ptp_time_t ns_to_ptp(logic [INTERVAL_W-1:0] ns);
    return PTP_TIME_W'(ns) << TIME_FRAC_W;
  endfunction

  function automatic gg_ptp_time_t ptp_min(gg_ptp_time_t a, gg_ptp_time_t b);
    return (a < b) ? a : b;
  endfunction

  // Admin list writes go to the bank that is not oper
  always_ff @(posedge clk) begin
    if (gcl_hit && csr_dcmd.op == CMD_WRITE) begin
      gcl_q[!oper_bank_q][csr_dcmd.index[ENTRY_W-1:0]] <= gcl_wr;
    end
  end

  // Read-back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tas_csr_rsp <= '0;
    end else begin
      tas_csr_rsp.valid <= (tas_hit || gcl_hit) && csr_dcmd.op == CMD_READ;
      if (tas_hit && csr_dcmd.op == CMD_READ) begin
        tas_csr_rsp.data <= CMD_DATA_W'({
          pending_q,
          admin_q.enable,
          admin_q.disabled_gates,
          admin_q.list_len,
          admin_q.cycle_time,
          admin_q.base_time
        });
      end else if (gcl_hit && csr_dcmd.op == CMD_READ) begin
        tas_csr_rsp.data <= CMD_DATA_W'(gcl_q[!oper_bank_q][csr_dcmd.index[ENTRY_W-1:0]]);
      end else begin
        tas_csr_rsp.data <= '0;
      end
    end
  end

  // List stepping
  logic at_end;
  logic last_entry;
  logic new_cycle;
  logic swap;
  logic start;
  logic bank_next;
  logic [ENTRY_W-1:0] index_next;
  logic [LEN_CNT_W-1:0] len_next;
  logic [INTERVAL_W-1:0] cycle_next;
  gg_ptp_time_t entry_start;
  gg_ptp_time_t cycle_end_next;
  gg_ptp_time_t entry_end_next;

  assign at_end = running_q && tb_ptp_now >= entry_end_q;
  assign last_entry = index_q == ENTRY_W'(oper_len_q - 1'b1);
  assign new_cycle = last_entry || entry_end_q >= cycle_end_q;
  assign swap = at_end && new_cycle && pending_q;
  assign start = !running_q && pending_q && admin_q.enable && tb_ptp_now >= admin_q.base_time;

  always_comb begin
    bank_next = oper_bank_q;
    len_next = oper_len_q;
    cycle_next = oper_cycle_q;
    entry_start = entry_end_q;
    cycle_end_next = cycle_end_q;
    index_next = index_q + 1'b1;
    if (start || swap) begin
      bank_next  = !oper_bank_q;
      len_next   = admin_q.list_len;
      cycle_next = admin_q.cycle_time;
    end
    if (start) begin
      entry_start = tb_ptp_now;
      cycle_end_next = tb_ptp_now + ns_to_ptp(cycle_next);
      index_next = '0;
    end else if (new_cycle) begin
      cycle_end_next = cycle_end_q + ns_to_ptp(cycle_next);
      index_next = '0;
    end
    if (index_next == ENTRY_W'(len_next - 1'b1)) begin
      entry_end_next = cycle_end_next;
    end else begin
      entry_end_next =
          ptp_min(entry_start + ns_to_ptp(gcl_q[bank_next][index_next].interval), cycle_end_next);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admin_q      <= '{disabled_gates: '1, list_len: LEN_CNT_W'(1), default: '0};
      pending_q    <= 1'b0;
      running_q    <= 1'b0;
      oper_bank_q  <= 1'b0;
      oper_len_q   <= LEN_CNT_W'(1);
      oper_cycle_q <= '0;
      index_q      <= '0;
      entry_end_q  <= '0;
      cycle_end_q  <= '0;
    end else begin
      if (tas_hit && csr_dcmd.op == CMD_WRITE) begin
        admin_q   <= admin_wr;
        pending_q <= admin_wr.change && admin_wr.enable;
        if (!admin_wr.enable) begin
          running_q <= 1'b0;
        end
      end else if (start || swap) begin
        pending_q <= 1'b0;
      end
      if (start || at_end) begin
        running_q    <= 1'b1;
        oper_bank_q  <= bank_next;
        oper_len_q   <= len_next;
        oper_cycle_q <= cycle_next;
        index_q      <= index_next;
        entry_end_q  <= entry_end_next;
        cycle_end_q  <= cycle_end_next;
      end
    end
  end

  // Published window in local time
  gg_etime_t now_ext;
  logic next_last;
  logic next_wraps;
  logic [ENTRY_W-1:0] next_index;
  logic next_bank;
  gg_ptp_time_t next_end_ptp;
  gg_ptp_time_t cur_left;
  gg_ptp_time_t next_left;
  logic unused_bits;

  assign now_ext = {tb_epoch, tb_now};
  assign next_wraps = last_entry || entry_end_q >= cycle_end_q;
  assign next_index = next_wraps ? '0 : index_q + 1'b1;
  assign next_bank = (next_wraps && pending_q) ? !oper_bank_q : oper_bank_q;
  assign next_last = next_index == ENTRY_W'(oper_len_q - 1'b1);

  always_comb begin
    if (next_wraps) begin
      next_end_ptp = entry_end_q + ns_to_ptp(gcl_q[next_bank][0].interval);
    end else if (next_last) begin
      next_end_ptp = cycle_end_q;
    end else begin
      next_end_ptp =
          ptp_min(entry_end_q + ns_to_ptp(gcl_q[next_bank][next_index].interval), cycle_end_q);
    end
  end

  assign cur_left = entry_end_q - tb_ptp_now;
  assign next_left = next_end_ptp - tb_ptp_now;

  // Windows are far shorter than 2^32 ns, so the upper bits of the
  // differences carry nothing
  assign unused_bits = ^{cur_left[PTP_TIME_W-1:ETIME_W], next_left[PTP_TIME_W-1:ETIME_W],
                         admin_q.change};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tas_running    <= 1'b0;
      tas_gates_cur  <= '1;
      tas_gates_next <= '1;
      tas_cur_end    <= '0;
      tas_next_end   <= '0;
    end else begin
      tas_running    <= running_q && admin_q.enable;
      tas_gates_cur  <= running_q ? gcl_q[oper_bank_q][index_q].gates : admin_q.disabled_gates;
      tas_gates_next <= running_q ? gcl_q[next_bank][next_index].gates : admin_q.disabled_gates;
      tas_cur_end    <= now_ext + ETIME_W'(cur_left);
      tas_next_end   <= now_ext + ETIME_W'(next_left);
    end
  end

endmodule
