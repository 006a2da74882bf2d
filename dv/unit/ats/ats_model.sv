// Eligibility-time reference model for the shaper unit testbench
package ats_model_pkg;
  import gg_pkg::*;

  localparam longint TIME_MASK = (64'd1 << TIME_W) - 1;
  localparam longint HORIZON = 64'd1 << SWEEP_HORIZON_LOG2;

  class ats_model;
    int num_ports;
    int num_inst;
    int num_groups;

    // Unwrapped state, in local time units. The sweep clamp is kept apart in
    // the read views so that E and discards come from the plain rule.
    longint bucket[];
    longint bucket_view[];
    longint group_time[];
    longint group_view[];
    bit [27:0] tpb[];
    bit [23:0] cbs[];
    int inst_group[];
    longint burst[];
    bit [39:0] residence[];
    bit port_enable[];
    bit [9:0] port_group[];

    // Statistics
    int passed;
    int discarded;
    int defaulted;
    int unshaped;
    int upstream;
    int reads;
    int writes;

    function new(int num_ports, int num_inst);
      this.num_ports = num_ports;
      this.num_inst = num_inst;
      num_groups = num_inst / 2;
      bucket = new[num_inst];
      bucket_view = new[num_inst];
      tpb = new[num_inst];
      cbs = new[num_inst];
      inst_group = new[num_inst];
      burst = new[num_inst];
      group_time = new[num_groups];
      group_view = new[num_groups];
      residence = new[num_groups];
      port_enable = new[num_ports * 8];
      port_group = new[num_ports * 8];
      reset();
    endfunction

    function void reset();
      foreach (bucket[i]) begin
        bucket[i] = -HORIZON;
        bucket_view[i] = -HORIZON;
        tpb[i] = 0;
        cbs[i] = 0;
        inst_group[i] = 0;
        burst[i] = 0;
      end
      foreach (group_time[g]) begin
        group_time[g] = -HORIZON;
        group_view[g] = -HORIZON;
        residence[g] = 0;
      end
      foreach (port_enable[k]) begin
        port_enable[k] = 0;
        port_group[k] = 0;
      end
    endfunction

    static function longint later(longint a, longint b);
      return a > b ? a : b;
    endfunction

    // Arrival in unwrapped time, from the item's own now and the bounded margin
    static function longint arrival_of(gg_item_t item, longint now);
      longint margin = longint'((item.now - item.eof.arrival) & TIME_MASK);
      return now - margin;
    endfunction

    function void frame(ref gg_item_t item, input longint now);
      longint arrival = arrival_of(item, now);
      longint elig;
      longint length_time;
      int g;
      int i;

      if (item.eof.drop != DROP_NONE) begin
        upstream++;
        return;
      end

      // Header items and cut EOF records pass untouched
      if (item.eof.header || item.fwd.cut) return;

      // Unshaped frame, default group or none
      if (!item.fwd.ats_en) begin
        int k = item.eof.port * 8 + item.fwd.rx_prio;
        if (k >= num_ports * 8 || !port_enable[k]) begin
          item.fwd.elig = gg_time_t'(arrival);
          unshaped++;
          return;
        end
        g = int'(port_group[k]) % num_groups;
        elig = later(arrival, group_time[g]);
        item.fwd.elig = gg_time_t'(elig);
        if (elig > arrival + longint'(residence[g])) begin
          item.eof.drop = DROP_RESIDENCE;
          discarded++;
          return;
        end
        group_time[g] = elig;
        group_view[g] = elig;
        defaulted++;
        return;
      end

      // Shaped frame
      i = item.fwd.ats_inst;
      g = inst_group[i];
      length_time = longint'((longint'(item.eof.len) * longint'(tpb[i])) & TIME_MASK);
      elig = later(later(arrival, group_time[g]), bucket[i] + length_time);
      item.fwd.elig = gg_time_t'(elig);
      if (elig > arrival + longint'(residence[g])) begin
        item.eof.drop = DROP_RESIDENCE;
        discarded++;
        return;
      end
      group_time[g] = elig;
      group_view[g] = elig;
      bucket[i] = bucket[i] + length_time + later(0, elig - (bucket[i] + burst[i]));
      bucket_view[i] = bucket[i];
      passed++;
    endfunction

    function gg_rsp_t command(gg_cmd_t cmd, longint now);
      gg_rsp_t rsp = '0;
      int index = cmd.index;
      bit write = cmd.op == CMD_WRITE;

      case (cmd.table_id)
        TBL_ATS_INST: begin
          rsp.valid = !write;
          if (index < num_inst) begin
            if (write) begin
              tpb[index] = cmd.data[27:0];
              cbs[index] = cmd.data[55:32];
              inst_group[index] = int'(cmd.data[73:64]) % num_groups;
              burst[index] = longint'((longint'(cbs[index]) * longint'(tpb[index])) & TIME_MASK);
              if (cmd.data[80]) begin
                bucket[index] = now - HORIZON;
                bucket_view[index] = now - HORIZON;
              end
            end else begin
              rsp.data[27:0] = tpb[index];
              rsp.data[55:32] = cbs[index];
              rsp.data[73:64] = 10'(inst_group[index]);
              rsp.data[167:128] = gg_time_t'(burst[index]);
              rsp.data[231:192] = gg_time_t'(bucket_view[index]);
            end
          end
        end
        TBL_ATS_GROUP: begin
          rsp.valid = !write;
          if (index < num_groups) begin
            if (write) begin
              residence[index] = cmd.data[39:0];
              if (cmd.data[64]) begin
                group_time[index] = now - HORIZON;
                group_view[index] = now - HORIZON;
              end
            end else begin
              rsp.data[39:0] = residence[index];
              rsp.data[231:192] = gg_time_t'(group_view[index]);
            end
          end
        end
        TBL_ATS_PORT_GROUP: begin
          rsp.valid = !write;
          if (index < num_ports * 8) begin
            if (write) begin
              port_group[index] = cmd.data[9:0];
              port_enable[index] = cmd.data[16];
            end else begin
              rsp.data[9:0] = port_group[index];
              rsp.data[16] = port_enable[index];
            end
          end
        end
        default: ;
      endcase
      if (rsp.valid) reads++;
      else if (write && cmd.table_id inside {TBL_ATS_INST, TBL_ATS_GROUP, TBL_ATS_PORT_GROUP})
        writes++;
      return rsp;
    endfunction

    // The clamp only shows in read-back, so it touches the read views alone
    function void sweep(int index, longint now);
      if (index < num_inst) bucket_view[index] = later(bucket_view[index], now - HORIZON);
      if (index < num_groups) group_view[index] = later(group_view[index], now - HORIZON);
    endfunction

    function void process(ref gg_item_t item, input longint now, output gg_rsp_t rsp);
      rsp = '0;
      case (item.kind)
        ITEM_FRAME: frame(item, now);
        ITEM_CMD: rsp = command(item.cmd, now);
        ITEM_SWEEP: sweep(int'(item.sweep_index), now);
        default: ;
      endcase
    endfunction
  endclass

endpackage
