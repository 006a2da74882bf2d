// AXI4-Lite master with independent random timing on all five channels

typedef struct {
  logic [15:0] addr;
  logic [31:0] data;
  bit is_write;
  longint addr_cycle;
  longint data_cycle;
  longint valid_cycle;
  longint resp_cycle;
  logic [1:0] resp;
  logic [31:0] rdata;
} axil_access_t;

class gg_axil_rand;
  virtual gg_axil_if vif;

  // Valid waits 0 to the delay after the previous handshake of its channel,
  // and the response readies are high with the given percentage.
  int aw_delay = 3;
  int w_delay = 3;
  int ar_delay = 3;
  int bready_percent = 60;
  int rready_percent = 60;

  axil_access_t writes[$];
  axil_access_t reads[$];
  int aw_next, w_next, b_next, ar_next, r_next;
  bit active;
  bit aw_on, w_on, ar_on;
  int aw_wait, w_wait, ar_wait;

  function new(virtual gg_axil_if vif);
    this.vif = vif;
  endfunction

  function automatic void write(logic [15:0] addr, logic [31:0] data);
    axil_access_t access;
    access.addr = addr;
    access.data = data;
    access.is_write = 1'b1;
    access.addr_cycle = -1;
    access.data_cycle = -1;
    access.valid_cycle = -1;
    access.resp_cycle = -1;
    writes.push_back(access);
  endfunction

  function automatic void read(logic [15:0] addr);
    axil_access_t access;
    access.addr = addr;
    access.is_write = 1'b0;
    access.addr_cycle = -1;
    access.valid_cycle = -1;
    access.resp_cycle = -1;
    reads.push_back(access);
  endfunction

  function automatic bit done();
    return b_next == writes.size() && r_next == reads.size();
  endfunction

  function automatic void forget();
    writes.delete();
    reads.delete();
    aw_next = 0;
    w_next = 0;
    b_next = 0;
    ar_next = 0;
    r_next = 0;
    aw_on = 0;
    w_on = 0;
    ar_on = 0;
  endfunction

  // Offers the next queued accesses in the current cycle, without a wait
  function automatic void offer_now();
    if (aw_next < writes.size()) begin
      aw_on = 1'b1;
      vif.awvalid <= 1'b1;
      vif.awaddr <= writes[aw_next].addr;
    end
    if (w_next < writes.size()) begin
      w_on = 1'b1;
      vif.wvalid <= 1'b1;
      vif.wdata <= writes[w_next].data;
    end
    if (ar_next < reads.size()) begin
      ar_on = 1'b1;
      vif.arvalid <= 1'b1;
      vif.araddr <= reads[ar_next].addr;
    end
  endfunction

  function automatic void release_bus();
    active = 1'b0;
    aw_on = 0;
    w_on = 0;
    ar_on = 0;
    vif.awvalid <= 1'b0;
    vif.wvalid <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.bready <= 1'b0;
    vif.rready <= 1'b0;
  endfunction

  // One step per rising edge: first the handshakes of the cycle that just
  // ended, then what to drive in the next one.
  task automatic run();
    forever begin
      @(posedge vif.clk);
      if (!active) continue;

      // address and data of writes
      if (aw_on && vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
        writes[aw_next].addr_cycle = cycle;
        aw_next++;
        aw_on = 1'b0;
        aw_wait = $urandom_range(aw_delay);
      end
      if (w_on && vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
        writes[w_next].data_cycle = cycle;
        w_next++;
        w_on = 1'b0;
        w_wait = $urandom_range(w_delay);
      end
      if (!aw_on && aw_next < writes.size()) begin
        if (aw_wait == 0) begin
          aw_on = 1'b1;

          // address bits 1:0 are ignored
          vif.awaddr <= writes[aw_next].addr | 16'($urandom_range(3));
        end else aw_wait--;
      end
      if (!w_on && w_next < writes.size()) begin
        if (w_wait == 0) begin
          w_on = 1'b1;
          vif.wdata <= writes[w_next].data;
        end else w_wait--;
      end
      vif.awvalid <= aw_on;
      vif.wvalid <= w_on;

      // write responses
      if (vif.bvalid === 1'b1 && b_next < writes.size() && writes[b_next].valid_cycle < 0)
        writes[b_next].valid_cycle = cycle;
      if (vif.bvalid === 1'b1 && vif.bready) begin
        if (b_next < writes.size()) begin
          writes[b_next].resp_cycle = cycle;
          writes[b_next].resp = vif.bresp;
        end
        b_next++;
      end
      vif.bready <= ($urandom_range(99) < bready_percent);

      // reads
      if (ar_on && vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
        reads[ar_next].addr_cycle = cycle;
        ar_next++;
        ar_on = 1'b0;
        ar_wait = $urandom_range(ar_delay);
      end
      if (!ar_on && ar_next < reads.size()) begin
        if (ar_wait == 0) begin
          ar_on = 1'b1;
          vif.araddr <= reads[ar_next].addr | 16'($urandom_range(3));
        end else ar_wait--;
      end
      vif.arvalid <= ar_on;
      if (vif.rvalid === 1'b1 && r_next < reads.size() && reads[r_next].valid_cycle < 0)
        reads[r_next].valid_cycle = cycle;
      if (vif.rvalid === 1'b1 && vif.rready) begin
        if (r_next < reads.size()) begin
          reads[r_next].resp_cycle = cycle;
          reads[r_next].resp = vif.rresp;
          reads[r_next].rdata = vif.rdata;
        end
        r_next++;
      end
      vif.rready <= ($urandom_range(99) < rready_percent);
    end
  endtask
endclass
