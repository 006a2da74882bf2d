// Time-aware gate of one port: table access around the shared gate list engine.
// We publish the current entry's gate bits and its end moved to local time, so
// the selector can judge a window against the lead without gPTP arithmetic.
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
    output gg_etime_t                   tas_cur_end
);

  localparam int ENTRY_W = $clog2(TAS_LIST);
  localparam int LENGTH_W = ENTRY_W + 1;
  localparam int INTERVAL_W = 32;
  localparam int NS_W = 64;

  typedef struct packed {
    logic [INTERVAL_W-1:0]  interval;
    logic [NUM_CLASSES-1:0] gates;
  } gcl_entry_t;

  typedef struct packed {
    logic change;
    logic enable;
    logic [NUM_CLASSES-1:0] disabled_gates;
    logic [LENGTH_W-1:0] list_len;
    logic [INTERVAL_W-1:0] cycle_time;
    logic [NS_W-1:0] base_time;
  } tas_entry_t;

  tas_entry_t admin_q;
  tas_entry_t admin_wr;
  gcl_entry_t gcl_wr;
  logic tas_hit;
  logic gcl_hit;
  logic tas_write;
  logic gcl_write;
  logic gcl_read;
  logic tas_read_q;
  logic gcl_read_q;

  assign admin_wr = tas_entry_t'(csr_dcmd.data[$bits(tas_entry_t)-1:0]);
  assign gcl_wr = gcl_entry_t'(csr_dcmd.data[$bits(gcl_entry_t)-1:0]);
  assign tas_hit = csr_dcmd_valid && csr_dcmd.table_id == TBL_TAS &&
      csr_dcmd.index == CMD_INDEX_W'(PORT_ID);
  assign gcl_hit = csr_dcmd_valid && csr_dcmd.table_id == TBL_TAS_GCL &&
      csr_dcmd.index[CMD_INDEX_W-1:ENTRY_W] == (CMD_INDEX_W - ENTRY_W)'(PORT_ID);
  assign tas_write = tas_hit && csr_dcmd.op == CMD_WRITE;
  assign gcl_write = gcl_hit && csr_dcmd.op == CMD_WRITE;
  assign gcl_read = gcl_hit && csr_dcmd.op == CMD_READ;

  // Admin parameters. Gates stay open until software sets them otherwise.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admin_q <= '{disabled_gates: '1, default: '0};
    end else if (tas_write) begin
      admin_q <= admin_wr;
    end
  end

  // Gate list engine
  logic config_pending;
  logic oper_enable;
  logic [ENTRY_W-1:0] oper_index;
  logic [NUM_CLASSES-1:0] gate_state;
  logic [NS_W-1:0] gate_end_time;
  logic gate_change;
  logic [NUM_CLASSES-1:0] list_rd_state;
  logic [INTERVAL_W-1:0] list_rd_interval;

  gg_gcl #(
      .DEPTH  (TAS_LIST),
      .STATE_W(NUM_CLASSES)
  ) u_gcl (
      .clk             (clk),
      .rst_n           (rst_n),
      .ptp_now         (tb_ptp_now),
      .list_wr_en      (gcl_write),
      .list_wr_index   (csr_dcmd.index[ENTRY_W-1:0]),
      .list_wr_state   (gcl_wr.gates),
      .list_wr_interval(gcl_wr.interval),
      .list_rd_en      (gcl_read),
      .list_rd_index   (csr_dcmd.index[ENTRY_W-1:0]),
      .list_rd_state   (list_rd_state),
      .list_rd_interval(list_rd_interval),
      .config_change   (tas_write && admin_wr.change),
      .admin_enable    (admin_wr.enable),
      .admin_init_state(admin_wr.disabled_gates),
      .admin_base_time (admin_wr.base_time),
      .admin_cycle_time(admin_wr.cycle_time),
      .admin_length    (admin_wr.list_len),
      .config_pending  (config_pending),
      .oper_enable     (oper_enable),
      .oper_index      (oper_index),
      .gate_state      (gate_state),
      .gate_end_time   (gate_end_time),
      .gate_change     (gate_change)
  );

  // Read-back, one cycle after the command for the list RAM
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tas_read_q <= 1'b0;
      gcl_read_q <= 1'b0;
    end else begin
      tas_read_q <= tas_hit && csr_dcmd.op == CMD_READ;
      gcl_read_q <= gcl_read;
    end
  end

  always_comb begin
    tas_csr_rsp = '0;
    if (tas_read_q) begin
      tas_csr_rsp.valid = 1'b1;
      tas_csr_rsp.data = CMD_DATA_W'({
        config_pending,
        admin_q.enable,
        admin_q.disabled_gates,
        admin_q.list_len,
        admin_q.cycle_time,
        admin_q.base_time
      });
    end else if (gcl_read_q) begin
      tas_csr_rsp.valid = 1'b1;
      tas_csr_rsp.data  = CMD_DATA_W'({list_rd_interval, list_rd_state});
    end
  end

  // Window in local time
  gg_etime_t now_ext;
  logic [NS_W-1:0] end_left;
  logic unused_engine;

  assign now_ext = {tb_epoch, tb_now};
  assign end_left = gate_end_time - tb_ptp_now[PTP_TIME_W-1-:NS_W];

  // Entries end far less than 2^32 ns ahead, so the upper bits of the
  // difference carry nothing while the list runs
  assign unused_engine = ^{oper_index, gate_change, admin_q.change,
                           end_left[NS_W-1:ETIME_W-TIME_FRAC_W]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tas_running   <= 1'b0;
      tas_gates_cur <= '1;
      tas_cur_end   <= '0;
    end else begin
      tas_running   <= oper_enable;
      tas_gates_cur <= oper_enable ? gate_state : admin_q.disabled_gates;
      tas_cur_end   <= now_ext + {end_left[ETIME_W-TIME_FRAC_W-1:0], TIME_FRAC_W'(0)};
    end
  end

endmodule
