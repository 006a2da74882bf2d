// MAC merge sublayer model and wire checker of the preemption ports
package gg_tb_merge_pkg;
  import gg_tb_pkg::*;

  // Wire overheads in bytes. A preemption costs the mCRC, a gap and the
  // preamble, SMD-C and fragment count of the continuation.
  localparam int PREAMBLE_BYTES = 8;
  localparam int CRC_BYTES = 4;
  localparam int GAP_BYTES = 12;
  localparam int MIN_DATA_BYTES = 60;
  localparam int MIN_FRAGMENT_BYTES = 64;

  // Client FIFOs. The pMAC one holds enough look-ahead to know that at
  // least 60 bytes follow a cut point.
  localparam int EXPRESS_FIFO_BYTES = 32;
  localparam int PMAC_FIFO_BYTES = 96;

  localparam int OP_SET_GATES = 0;
  localparam int OP_HOLD = 1;
  localparam int OP_RELEASE = 2;
  localparam real WIRE_TOL_NS = 1.0;

  // A frame whose first beat comes this soon after a change of the active
  // input may have been committed under either mode. A commit can wait for
  // its first beat behind a maximum-length frame on the wire (about 400
  // cycles at 10 Gb/s), so we allow 600.
  localparam int MODE_SETTLE_CYCLES = 600;

  // Gate list as the test programs it, in gPTP ns
  class gg_merge_list;
    bit running;
    longint base_ns;
    longint cycle_ns;
    int length;
    bit [7:0] disabled_gates = 8'hff;
    bit [7:0] gates[64];
    int op[64];
    longint interval_ns[64];

    // Hold at the start of every list cycle after the first
    function automatic bit hold_carried();
      bit hold = 1'b0;
      longint start = 0;
      for (int n = 0; n < length && start < cycle_ns; n++) begin
        if (op[n] == OP_HOLD) hold = 1'b1;
        else if (op[n] == OP_RELEASE) hold = 1'b0;
        start += interval_ns[n];
      end
      return hold;
    endfunction

    // Gates, hold and entry bounds at a gPTP time. The hold rose at
    // hold_from, and the entry runs to entry_end.
    function automatic void at(real time_ns, output bit [7:0] state, output bit hold, output real hold_from,
                               output real entry_end);
      longint index, start;
      real cycle_start;
      bit carried;
      state = disabled_gates;
      hold = 1'b0;
      hold_from = 0;
      entry_end = 1.0e18;
      if (!running) return;
      if (time_ns < real'(base_ns)) begin
        entry_end = real'(base_ns);
        return;
      end
      index = longint'($floor((time_ns - real'(base_ns)) / real'(cycle_ns)));
      cycle_start = real'(base_ns) + real'(index) * real'(cycle_ns);
      carried = index > 0 && hold_carried();
      hold = carried;
      hold_from = cycle_start;
      start = 0;
      for (int n = 0; n < length; n++) begin
        longint stop = start + interval_ns[n];
        if (n == length - 1 || stop > cycle_ns) stop = cycle_ns;
        if (op[n] == OP_HOLD && !hold) begin
          hold = 1'b1;
          hold_from = cycle_start + real'(start);
        end else if (op[n] == OP_RELEASE) begin
          hold = 1'b0;
        end
        if (time_ns < cycle_start + real'(stop)) begin
          state = gates[n];
          entry_end = cycle_start + real'(stop);
          return;
        end
        start = stop;
        if (start >= cycle_ns) break;
      end
      state = gates[length-1];
      entry_end = cycle_start + real'(cycle_ns);
    endfunction
  endclass

  // A frame taken from one client interface
  class gg_merge_frame;
    byte unsigned data[$];
    int channel;
    bit complete;
    longint offer_cycle;
    longint first_cycle;
    longint last_cycle;
    int sent;
    int fragments;
    int mode;
    // a cut-through copy ended early, and the bytes of its last beat
    bit tuser;
    int last_count;
    real segment_start[$];
    real segment_end[$];
  endclass

  typedef enum {
    WIRE_IDLE,
    WIRE_PREAMBLE,
    WIRE_DATA,
    WIRE_CRC,
    WIRE_GAP
  } wire_state_e;

  class gg_mac_merge;
    virtual gg_axis_if express_vif;
    virtual gg_axis_if pmac_vif;
    int port;
    gg_scoreboard scoreboard;
    gg_merge_list list;

    // settings
    int mbps;
    int add_frag_size;
    real hold_advance_ns;
    bit enabled;
    bit active;
    // the MAC takes no beat on either interface, as if its FIFOs were full
    bit stall;
    // A deeper pMAC FIFO, filled no faster than one beat in pmac_beat_mcycles
    // thousandths of a cycle, lets the pMAC interface run on behind an
    // express frame.
    int pmac_fifo_limit = PMAC_FIFO_BYTES;
    int pmac_beat_mcycles;
    longint pmac_next_mcycle;
    // Line pace of a cut-through port on both interfaces, as in the transmit
    // monitor. The wire alone would let the FIFOs take a few beats ahead of it.
    int line_mcycles;
    longint next_line_mcycle[2];
    // cycles in which tvalid fell inside a frame, counted instead of failed
    // while a test allows it
    bit gaps_allowed;
    int gap_cycles;
    bit hold_in;
    longint zero_cycle;

    // client side
    gg_merge_frame queue[2][$];
    gg_merge_frame open_frame[2];
    int fifo_bytes[2];
    bit offered[2];
    longint offer_cycle[2];

    // wire
    wire_state_e state;
    int remaining;
    gg_merge_frame on_wire;
    real wire_ns;
    bit cut_pending;
    longint previous_end[2];

    // results
    int frames_sent[2];
    longint octets_sent[2];
    int cuts;
    int underruns;
    int gate_checked;
    real first_start_ns = -1.0;
    real last_end_ns;
    real wire_starts_ns[$];
    int windows_missed;
    longint offer_of_tag[int];
    longint mode_change_cycle = -1000;

    // Latest frame of each class on each interface, for the binding check
    longint class_first[8][2];
    longint class_last[8][2];
    real class_first_ns[8][2];
    real class_est_end_ns[8][2];
    int class_frames[8][2];
    int binding_errors;

    // Frames as sent, kept when a test asks for them
    bit keep_frames;
    gg_merge_frame sent_frames[$];
    int frame_class[$];

    function new(virtual gg_axis_if express_vif, virtual gg_axis_if pmac_vif, int port, gg_scoreboard scoreboard);
      this.express_vif = express_vif;
      this.pmac_vif = pmac_vif;
      this.port = port;
      this.scoreboard = scoreboard;
      list = new();
      mbps = 10000;
      hold_advance_ns = 200.0;
      previous_end = '{-1, -1};
    endfunction

    function automatic real ns_of(longint at_cycle);
      return real'(at_cycle - zero_cycle) * 3.125;
    endfunction

    function automatic real byte_ns();
      return 8000.0 / real'(mbps);
    endfunction

    function automatic int min_fragment();
      return MIN_FRAGMENT_BYTES * (1 + add_frag_size);
    endfunction

    // Everything held is lost at a reset of the switch
    function automatic void clear(longint zero);
      zero_cycle = zero;
      for (int side = 0; side < 2; side++) begin
        queue[side].delete();
        open_frame[side] = null;
        fifo_bytes[side] = 0;
        offered[side] = 1'b0;
        previous_end[side] = -1;
      end
      on_wire = null;
      state = WIRE_IDLE;
      wire_ns = 0;
      cut_pending = 1'b0;
      foreach (class_frames[c, side]) class_frames[c][side] = 0;
      frames_sent = '{0, 0};
      octets_sent = '{0, 0};
    endfunction

    function automatic void set_active(bit on, longint at_cycle);
      if (on != active) mode_change_cycle = at_cycle;
      active = on;
    endfunction

    // Beats offered and taken on one client interface
    function automatic void take_beat(int side, virtual gg_axis_if vif, longint now);
      int count = 0;
      gg_merge_frame frame;
      if (vif.tvalid === 1'b1 && !offered[side]) begin
        offered[side] = 1'b1;
        offer_cycle[side] = now;
      end
      if (!(vif.tvalid === 1'b1 && vif.tready === 1'b1)) begin
        if (open_frame[side] != null && vif.tvalid !== 1'b1) begin
          if (gaps_allowed) gap_cycles++;
          else fail($sformatf("port %0d: tvalid dropped inside a frame on the %0s interface", port,
                              side ? "pMAC" : "eMAC"));
        end
        return;
      end
      if (open_frame[side] == null) begin
        frame = new();
        frame.channel = side;
        frame.offer_cycle = offer_cycle[side];
        frame.first_cycle = now;
        frame.mode = active ? MODE_ACTIVE : MODE_INACTIVE;
        if (now - mode_change_cycle < MODE_SETTLE_CYCLES) frame.mode = MODE_UNSURE;
        open_frame[side] = frame;
        queue[side].push_back(frame);
      end
      frame = open_frame[side];
      for (int i = 0; i < 8; i++) if (vif.tkeep[i]) count = i + 1;
      checks += 2;
      if (!bit'(vif.tlast ? (count > 0 && vif.tkeep == 8'((1 << count) - 1)) : vif.tkeep == 8'hff))
        fail($sformatf("port %0d: tkeep %0h with tlast %0d on the %0s interface", port, vif.tkeep, vif.tlast,
                       side ? "pMAC" : "eMAC"));
      if (!bit'(!vif.tuser) && !(vif.tlast === 1'b1 && vif.tuser === 1'b1))
        fail($sformatf("port %0d: tuser raised on the %0s interface", port, side ? "pMAC" : "eMAC"));
      for (int i = 0; i < count; i++) frame.data.push_back(vif.tdata[8*i+:8]);
      fifo_bytes[side] += count;
      if (side == 1 && pmac_beat_mcycles > 0) begin
        if (pmac_next_mcycle < now * 1000) pmac_next_mcycle = now * 1000;
        pmac_next_mcycle += pmac_beat_mcycles;
      end
      if (line_mcycles > 0) begin
        if (next_line_mcycle[side] < now * 1000) next_line_mcycle[side] = now * 1000;
        next_line_mcycle[side] += line_mcycles;
      end
      last_tx_cycle = now;
      if (vif.tlast) begin
        frame.tuser = vif.tuser === 1'b1;
        frame.last_count = count;
        frame.complete = 1'b1;
        frame.last_cycle = now;
        open_frame[side] = null;
        offered[side] = 1'b0;
      end
    endfunction

    // A cut is legal once the fragment holds the minimum fragment with its
    // mCRC and at least 60 bytes of the frame are known to follow.
    function automatic bit cut_legal(gg_merge_frame frame, int fragment_sent);
      int left = frame.data.size() - frame.sent;
      if (fragment_sent + CRC_BYTES < min_fragment()) return 1'b0;
      return left >= MIN_DATA_BYTES;
    endfunction

    function automatic bit express_waiting();
      return queue[0].size() > 0 && queue[0][0].data.size() > 0;
    endfunction

    function automatic bit pmac_ready();
      return queue[1].size() > 0 && queue[1][0].data.size() > queue[1][0].sent;
    endfunction

    int fragment_sent;
    bit pad_frame;

    // One byte time of the wire, starting at wire_ns
    function automatic void wire_byte(longint now);
      case (state)
        WIRE_IDLE: begin
          gg_merge_frame next = null;
          if (express_waiting()) next = queue[0][0];
          else if (pmac_ready() && !(active && hold_in)) next = queue[1][0];
          if (next == null) return;
          on_wire = next;
          if (first_start_ns < 0) first_start_ns = wire_ns;
          if (next.sent > 0) next.fragments++;
          else wire_starts_ns.push_back(wire_ns);
          next.segment_start.push_back(wire_ns);
          fragment_sent = 0;
          state = WIRE_PREAMBLE;
          remaining = PREAMBLE_BYTES - 1;
        end
        WIRE_PREAMBLE: begin
          remaining--;
          if (remaining == 0) state = WIRE_DATA;
        end
        WIRE_DATA: begin
          gg_merge_frame frame = on_wire;
          if (frame.channel == 1 && active && (express_waiting() || hold_in) && cut_legal(frame, fragment_sent)) begin
            cuts++;
            state = WIRE_CRC;
            remaining = CRC_BYTES - 1;
            cut_pending = 1'b1;
            return;
          end
          if (frame.sent < frame.data.size()) begin
            frame.sent++;
            fragment_sent++;
            fifo_bytes[frame.channel]--;
          end else if (frame.complete && frame.sent < MIN_DATA_BYTES) begin
            frame.sent++;
            fragment_sent++;
          end else if (!frame.complete) begin
            underruns++;
            return;
          end
          if (frame.complete && frame.sent >= frame.data.size() && frame.sent >= MIN_DATA_BYTES) begin
            state = WIRE_CRC;
            remaining = CRC_BYTES - 1;
            cut_pending = 1'b0;
          end
        end
        WIRE_CRC: begin
          if (remaining > 0) begin
            remaining--;
            return;
          end
          on_wire.segment_end.push_back(wire_ns + byte_ns());
          state = WIRE_GAP;
          remaining = GAP_BYTES - 1;
          last_end_ns = wire_ns + real'(1 + GAP_BYTES) * byte_ns();
          if (!cut_pending) frame_left(on_wire, now);
        end
        WIRE_GAP: begin
          if (remaining > 0) remaining--;
          else state = WIRE_IDLE;
        end
      endcase
    endfunction

    // The frame's last byte is on the wire: the scoreboard sees it now, so
    // the order of every stream is checked across both interfaces.
    function automatic void frame_left(gg_merge_frame frame, longint now);
      int side = frame.channel;
      int at = 14, tag = 0;
      void'(queue[side].pop_front());
      if (frame.data.size() >= 22) begin
        if (frame.data[12] == 8'h81 && frame.data[13] == 8'h00) at = 18;
        for (int i = 0; i < 4; i++) tag = (tag << 8) | int'(frame.data[at+i]);
        offer_of_tag[tag] = frame.offer_cycle;
      end
      foreach (frame.data[i]) gg_model_tx_byte(port, int'(frame.data[i]));
      check_binding(frame);
      check_windows(frame);
      gg_model_tx_channel(port, side, frame.mode);
      if (frame.tuser) scoreboard.frame_cut_error(port, frame.first_cycle, frame.last_count);
      else scoreboard.frame_done(port, frame.first_cycle, 0, previous_end[side]);
      previous_end[side] = frame.last_cycle;
      frames_sent[side]++;
      octets_sent[side] += frame.data.size();
      on_wire = null;
    endfunction

    // A class is bound to one channel while it has a frame in progress.
    // Its frames on the two interfaces never overlap at the client side,
    // and a frame that follows a pMAC frame of its class on the eMAC starts
    // no earlier than that frame's estimated end. Each frame is compared
    // with the latest frame of its class on the other interface, so both
    // orders of wire end are caught.
    function automatic void check_binding(gg_merge_frame frame);
      int match = gg_model_tx_match(port), tclass, other = 1 - frame.channel;
      real first_ns = ns_of(frame.first_cycle);
      real est_end_ns = first_ns + real'((frame.data.size() < 60 ? 60 : frame.data.size()) + 24) * byte_ns();
      if (match < 0) return;
      tclass = match / 16;
      if (class_frames[tclass][other] > 0) begin
        bit overlap = class_first[tclass][other] <= frame.last_cycle && frame.first_cycle <= class_last[tclass][other];
        bit early = 1'b0;
        if (frame.channel == 0 && class_first[tclass][1] < frame.first_cycle)
          early = first_ns < class_est_end_ns[tclass][1] - 3.125;
        if (frame.channel == 1 && class_first[tclass][0] > frame.first_cycle)
          early = class_first_ns[tclass][0] < est_end_ns - 3.125;
        if (overlap || early) begin
          binding_errors++;
          fail($sformatf(
               "port %0d: class %0d on both interfaces at once, %0s frame in cycles %0d to %0d (estimated end %0.1f ns), %0s frame in cycles %0d to %0d (estimated end %0.1f ns)",
               port, tclass, frame.channel ? "pMAC" : "eMAC", frame.first_cycle, frame.last_cycle, est_end_ns,
               other ? "pMAC" : "eMAC", class_first[tclass][other], class_last[tclass][other],
               class_est_end_ns[tclass][other]));
        end
      end
      class_first[tclass][frame.channel] = frame.first_cycle;
      class_last[tclass][frame.channel] = frame.last_cycle;
      class_first_ns[tclass][frame.channel] = first_ns;
      class_est_end_ns[tclass][frame.channel] = est_end_ns;
      class_frames[tclass][frame.channel]++;
      if (keep_frames) begin
        sent_frames.push_back(frame);
        frame_class.push_back(tclass);
      end
    endfunction

    // Every segment of the frame lies inside an open window of its class. A
    // preemptable frame may run on past a hold rise by the piece that cannot
    // be cut, which the hold advance covers.
    function automatic void check_windows(gg_merge_frame frame);
      int tclass = -1, match;
      longint serial, elig;
      int in_port;
      if (!list.running) return;
      match = gg_model_tx_match(port);
      if (match < 0) return;
      tclass = match / 16;
      foreach (frame.segment_start[k]) begin
        real at = frame.segment_start[k], stop = frame.segment_end[k];
        gate_checked++;
        while (at < stop - WIRE_TOL_NS) begin
          bit [7:0] state_now;
          bit hold;
          real hold_from, entry_end;
          list.at(at + 0.01, state_now, hold, hold_from, entry_end);
          if (!state_now[tclass]) begin
            real piece_end = stop < entry_end ? stop : entry_end;
            bit excused = frame.channel == 1 && hold && piece_end <= hold_from + hold_advance_ns + WIRE_TOL_NS;
            if (!excused) begin
              windows_missed++;
              fail($sformatf(
                   "port %0d: class %0d %0s segment %0d of %0d bytes on the wire from %0.1f to %0.1f ns, gate closed from %0.1f ns",
                   port, tclass, frame.channel ? "pMAC" : "express", k, frame.data.size(),
                   frame.segment_start[k], stop, at));
              break;
            end
          end
          at = entry_end;
        end
      end
    endfunction

    // Client tready follows the room in each FIFO. While an express frame
    // owns the wire the pMAC FIFO does not drain, so its tready falls.
    task automatic run();
      forever begin
        @(posedge express_vif.clk);
        // without the merge the pMAC interface only has to stay quiet
        if (!enabled) begin
          pmac_vif.tready <= 1'b1;
          if (!in_reset && pmac_vif.tvalid === 1'b1)
            fail($sformatf("port %0d: beat offered on the pMAC interface with no preemptable class", port));
          continue;
        end
        if (in_reset) begin
          for (int side = 0; side < 2; side++) begin
            queue[side].delete();
            open_frame[side] = null;
            fifo_bytes[side] = 0;
            offered[side] = 1'b0;
          end
          on_wire = null;
          state = WIRE_IDLE;
          express_vif.tready <= 1'b1;
          pmac_vif.tready <= 1'b1;
          continue;
        end
        take_beat(0, express_vif, cycle);
        take_beat(1, pmac_vif, cycle);
        // every byte time that starts in this cycle
        if (wire_ns < ns_of(cycle)) wire_ns = ns_of(cycle);
        while (wire_ns < ns_of(cycle + 1)) begin
          wire_state_e previous = state;
          wire_byte(cycle);
          if (previous == WIRE_IDLE && state == WIRE_IDLE) begin
            wire_ns = ns_of(cycle + 1);
            break;
          end
          wire_ns += byte_ns();
        end
        express_vif.tready <= !stall && fifo_bytes[0] + 16 <= EXPRESS_FIFO_BYTES &&
            (line_mcycles == 0 || (cycle + 1) * 1000 >= next_line_mcycle[0]);
        pmac_vif.tready <= !stall && fifo_bytes[1] + 16 <= pmac_fifo_limit &&
            (pmac_beat_mcycles == 0 || (cycle + 1) * 1000 + 999 >= pmac_next_mcycle) &&
            (line_mcycles == 0 || (cycle + 1) * 1000 >= next_line_mcycle[1]);
      end
    endtask

    function automatic void report();
      $display("MAC merge port %0d: %0d express and %0d pMAC frames on the wire, %0d cuts, %0d segments checked against the gates, %0d underrun bytes",
               port, frames_sent[0], frames_sent[1], cuts, gate_checked, underruns);
      check(underruns == 0, $sformatf("port %0d: the wire ran out of bytes %0d times inside a frame", port, underruns));
    endfunction
  endclass

endpackage
