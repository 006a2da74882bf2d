// Shared entry fetch of the stream gates. After a gate shows a new entry, one
// pass reads that entry's interval, places its end on the schedule and reads
// the state of its successor, and a pending change gets a shorter pass that
// reads the first state of the new list. Passes start every other cycle and
// make their two list reads on cycles of opposite parity, so they never meet
// at the read port, and a pass that loses the port to a software read is
// dropped and started again.
module gg_psfp_gate_fetch
  import gg_pkg::*;
  import gg_psfp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Gates waiting for a pass, and their state
    input logic [NUM_SGATES-1:0]              service_request,
    input logic [NUM_SGATES-1:0]              prime_request,
    input logic [NUM_SGATES-1:0]              gate_bank,
    input logic [NUM_SGATES-1:0]              gate_fresh,
    input logic [NUM_SGATES-1:0][SG_NS_W-1:0] gate_start,

    // Passes of these gates are dropped in this cycle
    input logic [NUM_SGATES-1:0] service_flush,
    input logic [NUM_SGATES-1:0] prime_flush,

    // Schedule of a bank, written by a config change
    input logic                         sched_wr_en,
    input logic           [SGATE_W-1:0] sched_wr_gate,
    input logic                         sched_wr_bank,
    input psfp_sg_sched_t               sched_wr_data,

    // List read port, lost to software reads
    input  logic                                   list_port_busy,
    output logic                                   list_rd_en,
    output logic              [SG_LIST_ADDR_W-1:0] list_rd_addr,
    input  psfp_sgate_entry_t                      list_rd_data,

    output logic                         service_done,
    output logic           [SGATE_W-1:0] service_gate,
    output logic           [SG_NS_W-1:0] service_end,
    output psfp_sg_state_t               service_next_state,
    output logic                         prime_done,
    output logic           [SGATE_W-1:0] prime_gate,
    output psfp_sg_state_t               prime_state
);

  logic slot_q;
  logic [NUM_SGATES-1:0] in_flight;
  logic [NUM_SGATES-1:0] prime_ready;
  logic [NUM_SGATES-1:0] service_ready;
  logic issue;
  logic issue_prime;
  logic [SGATE_W-1:0] issue_gate;
  logic issue_bank;

  psfp_sg_sched_t sched_rd_data;
  psfp_sg_run_t run_rd_data;
  psfp_sg_run_t run_wr_data;

  // First stage: schedule and position read
  logic s1_valid_q;
  logic s1_prime_q;
  logic [SGATE_W-1:0] s1_gate_q;
  logic s1_bank_q;
  logic s1_fresh_q;
  logic [SG_NS_W-1:0] s1_start_q;
  logic s1_restart;
  logic [SG_INDEX_W-1:0] s1_entry;
  logic [SG_INTERVAL_W-1:0] s1_start_offset;
  logic [SG_INTERVAL_W-1:0] s1_remaining;
  logic s1_keep;

  // Second stage: entry interval, end and successor
  logic s2_valid_q;
  logic s2_prime_q;
  logic [SGATE_W-1:0] s2_gate_q;
  logic s2_bank_q;
  logic [SG_INDEX_W-1:0] s2_entry_q;
  logic s2_last_q;
  logic [SG_NS_W-1:0] s2_start_q;
  logic [SG_INTERVAL_W-1:0] s2_start_offset_q;
  logic [SG_INTERVAL_W-1:0] s2_remaining_q;
  logic s2_wrap;
  logic [SG_INTERVAL_W-1:0] s2_step;
  logic [SG_NS_W-1:0] s2_end;
  logic [SG_INDEX_W-1:0] s2_successor;
  logic s2_keep;

  // Third stage: successor state and write-back
  logic s3_valid_q;
  logic [SGATE_W-1:0] s3_gate_q;
  logic [SG_INDEX_W-1:0] s3_entry_q;
  logic [SG_NS_W-1:0] s3_end_q;
  logic [SG_INTERVAL_W-1:0] s3_end_offset_q;

  function automatic logic [SGATE_W-1:0] lowest(logic [NUM_SGATES-1:0] mask);
    lowest = '0;
    for (int g = NUM_SGATES - 1; g >= 0; g--) begin
      if (mask[g]) begin
        lowest = SGATE_W'(g);
      end
    end
  endfunction

  // Issue, every other cycle, first-entry reads first
  always_comb begin
    in_flight = '0;
    if (s1_valid_q) in_flight[s1_gate_q] = 1'b1;
    if (s2_valid_q) in_flight[s2_gate_q] = 1'b1;
    if (s3_valid_q) in_flight[s3_gate_q] = 1'b1;
  end

  assign prime_ready = prime_request & ~in_flight;
  assign service_ready = service_request & ~in_flight;
  assign issue_prime = prime_ready != '0;
  assign issue = !slot_q && (issue_prime || service_ready != '0);
  assign issue_gate = issue_prime ? lowest(prime_ready) : lowest(service_ready);
  assign issue_bank = issue_prime ? !gate_bank[issue_gate] : gate_bank[issue_gate];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= 1'b0;
    end else begin
      slot_q <= !slot_q;
    end
  end

  // Schedule per gate and bank, position per gate
  gg_ram_1r1w #(
      .DEPTH(2 * NUM_SGATES),
      .WIDTH($bits(psfp_sg_sched_t))
  ) u_sched (
      .clk    (clk),
      .rd_en  (issue),
      .rd_addr({issue_gate, issue_bank}),
      .rd_data(sched_rd_data),
      .wr_en  (sched_wr_en),
      .wr_addr({sched_wr_gate, sched_wr_bank}),
      .wr_data(sched_wr_data)
  );

  gg_ram_1r1w #(
      .DEPTH(NUM_SGATES),
      .WIDTH($bits(psfp_sg_run_t))
  ) u_run (
      .clk    (clk),
      .rd_en  (issue),
      .rd_addr(issue_gate),
      .rd_data(run_rd_data),
      .wr_en  (s3_valid_q),
      .wr_addr(s3_gate_q),
      .wr_data(run_wr_data)
  );

  assign run_wr_data = '{index: s3_entry_q, end_offset: s3_end_offset_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_prime_q <= 1'b0;
      s1_gate_q  <= '0;
      s1_bank_q  <= 1'b0;
      s1_fresh_q <= 1'b0;
      s1_start_q <= '0;
    end else begin
      s1_valid_q <= issue && !(issue_prime ? prime_flush[issue_gate] : service_flush[issue_gate]);
      if (issue) begin
        s1_prime_q <= issue_prime;
        s1_gate_q  <= issue_gate;
        s1_bank_q  <= issue_bank;
        s1_fresh_q <= gate_fresh[issue_gate];
        s1_start_q <= gate_start[issue_gate];
      end
    end
  end

  // Entry that starts now, and its offset in the cycle. A new list or a
  // finished cycle restarts at entry 0 and offset 0.
  assign s1_restart = s1_fresh_q || run_rd_data.end_offset == sched_rd_data.cycle_time;
  assign s1_entry = (s1_prime_q || s1_restart) ? '0 : run_rd_data.index + 1'b1;
  assign s1_start_offset = s1_restart ? '0 : run_rd_data.end_offset;
  assign s1_remaining = sched_rd_data.cycle_time - s1_start_offset;
  assign s1_keep = s1_valid_q && !list_port_busy &&
      !(s1_prime_q ? prime_flush[s1_gate_q] : service_flush[s1_gate_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_prime_q <= 1'b0;
      s2_gate_q <= '0;
      s2_bank_q <= 1'b0;
      s2_entry_q <= '0;
      s2_last_q <= 1'b0;
      s2_start_q <= '0;
      s2_start_offset_q <= '0;
      s2_remaining_q <= '0;
    end else begin
      s2_valid_q <= s1_keep;
      if (s1_valid_q) begin
        s2_prime_q <= s1_prime_q;
        s2_gate_q <= s1_gate_q;
        s2_bank_q <= s1_bank_q;
        s2_entry_q <= s1_entry;
        s2_last_q <= SG_LENGTH_W'(s1_entry) == sched_rd_data.length - 1'b1;
        s2_start_q <= s1_start_q;
        s2_start_offset_q <= s1_start_offset;
        s2_remaining_q <= s1_remaining;
      end
    end
  end

  // The last entry, and one that reaches the cycle end, end at the cycle end
  assign s2_wrap = s2_last_q || list_rd_data.interval >= s2_remaining_q;
  assign s2_step = s2_wrap ? s2_remaining_q : list_rd_data.interval;
  assign s2_end = s2_start_q + SG_NS_W'(s2_step);
  assign s2_successor = s2_wrap ? '0 : s2_entry_q + 1'b1;
  assign s2_keep = s2_valid_q && !s2_prime_q && !list_port_busy && !service_flush[s2_gate_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
      s3_gate_q <= '0;
      s3_entry_q <= '0;
      s3_end_q <= '0;
      s3_end_offset_q <= '0;
    end else begin
      s3_valid_q <= s2_keep;
      if (s2_valid_q) begin
        s3_gate_q <= s2_gate_q;
        s3_entry_q <= s2_entry_q;
        s3_end_q <= s2_end;
        s3_end_offset_q <= s2_start_offset_q + s2_step;
      end
    end
  end

  // List reads
  always_comb begin
    list_rd_en   = 1'b0;
    list_rd_addr = '0;
    if (s1_valid_q) begin
      list_rd_en   = !list_port_busy;
      list_rd_addr = {s1_gate_q, s1_bank_q, s1_entry};
    end else if (s2_valid_q && !s2_prime_q) begin
      list_rd_en   = !list_port_busy;
      list_rd_addr = {s2_gate_q, s2_bank_q, s2_successor};
    end
  end

  // Results
  assign prime_done = s2_valid_q && s2_prime_q && !prime_flush[s2_gate_q];
  assign prime_gate = s2_gate_q;
  assign prime_state = list_rd_data.state;

  assign service_done = s3_valid_q && !service_flush[s3_gate_q];
  assign service_gate = s3_gate_q;
  assign service_end = s3_end_q;
  assign service_next_state = list_rd_data.state;

endmodule
