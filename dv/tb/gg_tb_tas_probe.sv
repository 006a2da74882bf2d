// Selector probe for the gate tests, bound into every gg_txsel
module gg_tb_tas_probe
  import gg_pkg::*;
#(
    parameter int PORT_ID = 0
) (
    input logic                   csr_dcmd_valid,
    input gg_cmd_t                csr_dcmd,
    input logic [NUM_CLASSES-1:0] gates_q,
    input logic [NUM_CLASSES-1:0] never_q,
    input logic                   entry_bounded_q
);

  // The probes write the testbench package by port. Reaching the selectors
  // by hierarchical name from the testbench instead made the coverage build
  // six times slower to convert.
  assign gg_tb_pkg::tas_judged[PORT_ID] = '{gates: gates_q, never: never_q, bounded: entry_bounded_q};
  assign gg_tb_pkg::tas_write_seen[PORT_ID] = csr_dcmd_valid && csr_dcmd.table_id == TBL_TAS &&
      csr_dcmd.op == CMD_WRITE && csr_dcmd.index == CMD_INDEX_W'(PORT_ID);

endmodule

// The gate-level stand-in has no selector, so nothing drives the probes there
// and a test that waits on them ends at the watchdog.
`ifndef GG_GATE_LEVEL
bind gg_txsel gg_tb_tas_probe #(
    .PORT_ID(PORT_ID)
) u_tb_tas_probe (
    .csr_dcmd_valid (csr_dcmd_valid),
    .csr_dcmd       (csr_dcmd),
    .gates_q        (gates_q),
    .never_q        (never_q),
    .entry_bounded_q(entry_bounded_q)
);
`endif
