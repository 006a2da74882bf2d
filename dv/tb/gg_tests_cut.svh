// Directed top-level tests of cut-through forwarding

// Frames seen at the ports. cell1_end and cell2_end are the cycles of the
// last beats of the first and second cells, or of the frame if it ends sooner.
typedef struct {
  int tag;
  int len;
  longint first;
  longint last;
  longint cell1_end;
  longint cell2_end;
  bit tuser;
} cut_seen_t;

localparam int SEEN_RX = 0;
localparam int SEEN_TX = 1;
localparam int SEEN_PMAC_TX = 2;
localparam int SEEN_SIDES = 3;
localparam int SEEN_HEAD_BYTES = 24;
localparam int CELL_BEAT_COUNT = 16;

// Idle latency target of the cut-through section
localparam int CUT_LATENCY_MAX = 48;

bit cut_capture_on;
cut_seen_t cut_seen[SEEN_SIDES][16][$];
cut_seen_t cut_open[SEEN_SIDES][16];
int cut_open_beats[SEEN_SIDES][16];
byte unsigned cut_head[SEEN_SIDES][16][SEEN_HEAD_BYTES];

// Ingress record of every frame by its tag
cut_seen_t cut_rx_index[int];

function automatic void cut_beat(int side, int port, logic [63:0] data, logic [7:0] keep, logic last,
                                 logic user);
  int count = 8, beat = cut_open_beats[side][port], at;
  if (beat == 0) begin
    cut_open[side][port].first = cycle;
    cut_open[side][port].len = 0;
    cut_open[side][port].cell1_end = -1;
    cut_open[side][port].cell2_end = -1;
  end
  if (last) begin
    count = 0;
    for (int i = 0; i < 8; i++) if (keep[i]) count = i + 1;
  end
  for (int i = 0; i < count; i++)
    if (cut_open[side][port].len + i < SEEN_HEAD_BYTES) cut_head[side][port][cut_open[side][port].len+i] = data[8*i+:8];
  cut_open[side][port].len += count;
  beat++;
  if (cut_open[side][port].cell1_end < 0 && (beat == CELL_BEAT_COUNT || last)) cut_open[side][port].cell1_end = cycle;
  if (cut_open[side][port].cell2_end < 0 && (beat == 2 * CELL_BEAT_COUNT || last))
    cut_open[side][port].cell2_end = cycle;
  cut_open_beats[side][port] = beat;
  if (!last) return;

  at = (cut_head[side][port][12] == 8'h81 && cut_head[side][port][13] == 8'h00) ? 18 : 14;
  cut_open[side][port].tag = 0;
  for (int i = 0; i < 4; i++) cut_open[side][port].tag = (cut_open[side][port].tag << 8) | cut_head[side][port][at+i];
  cut_open[side][port].last = cycle;
  cut_open[side][port].tuser = user === 1'b1;
  cut_seen[side][port].push_back(cut_open[side][port]);
  if (side == SEEN_RX && !cut_rx_index.exists(cut_open[side][port].tag))
    cut_rx_index[cut_open[side][port].tag] = cut_open[side][port];
  cut_open_beats[side][port] = 0;
endfunction

always @(posedge clk) begin
  if (!rst_n || in_reset || !cut_capture_on) begin
    for (int side = 0; side < SEEN_SIDES; side++)
      for (int p = 0; p < 16; p++) cut_open_beats[side][p] = 0;
  end else begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rx_tvalid[p] && rx_tready[p] === 1'b1)
        cut_beat(SEEN_RX, p, rx_tdata[p], rx_tkeep[p], rx_tlast[p], rx_tuser[p]);
      if (tx_tvalid[p] === 1'b1 && tx_tready[p])
        cut_beat(SEEN_TX, p, tx_tdata[p], tx_tkeep[p], tx_tlast[p], tx_tuser[p]);
      if (pmac_tx_tvalid[p] === 1'b1 && pmac_tx_tready[p])
        cut_beat(SEEN_PMAC_TX, p, pmac_tx_tdata[p], pmac_tx_tkeep[p], pmac_tx_tlast[p], pmac_tx_tuser[p]);
    end
  end
end

function automatic int cut_find(int side, int port, int tag);
  for (int i = 0; i < cut_seen[side][port].size(); i++) if (cut_seen[side][port][i].tag == tag) return i;
  return -1;
endfunction

// Receive record of a tag on any port
function automatic bit cut_rx_of(int tag, output cut_seen_t frame);
  if (!cut_rx_index.exists(tag)) return 1'b0;
  frame = cut_rx_index[tag];
  return 1'b1;
endfunction

// Transmit record of a tag on one port, from either interface
function automatic bit cut_tx_of(int port, int tag, output cut_seen_t frame);
  for (int side = SEEN_TX; side <= SEEN_PMAC_TX; side++) begin
    int i = cut_find(side, port, tag);
    if (i >= 0) begin
      frame = cut_seen[side][port][i];
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

task automatic cut_wait_tx(int port, int tag, int limit = 30000);
  /*verilator no_inline_task*/
  cut_seen_t frame;
  for (int waited = 0; !cut_tx_of(port, tag, frame); waited++) begin
    if (waited == limit) begin
      fail($sformatf("port %0d: frame %08h not sent within %0d cycles", port, tag, limit));
      return;
    end
    @(posedge clk);
  end
endtask

// Tags of the frames a test expects to be cut through. Their copies sent
// whole are what CUT_TX must count.
bit cut_tags[int];
longint cut_expect_underrun[16];
bit cut_expect_known = 1'b1;

function automatic void cut_mark(int tag);
  cut_tags[tag] = 1'b1;
endfunction

function automatic int network_mask();
  return (1 << (NUM_PORTS - 1)) - 1;
endfunction

// A path on which every frame of 129 bytes or more is cut through, with
// cut-through on at every network port and a priority in the port's mask
function automatic bit cut_path(int from, int to);
  return from != HOST && to != HOST && port_gbps(to) <= port_gbps(from);
endfunction

// Priorities whose classes are neither ATS classes nor shaped
int cut_prios[6] = '{0, 1, 2, 3, 4, 7};

function automatic int cut_prio();
  return cut_prios[$urandom_range(5)];
endfunction

// Cut-through on the given network ports. Every MAC takes beats no faster
// than its line, because a copy that is sent as it arrives runs out of beats
// when the MAC drains it faster than the ingress fills it.
task automatic cut_setup(int mask);
  /*verilator no_inline_task*/
  regs.set_cut_ctrl(mask);
  cut_used = 1'b1;
  for (int p = 0; p < NUM_PORTS; p++) tx_mon[p].beat_mcycles = port_gbps(p) == 10 ? 2048 : 20480;
  cut_capture_on = 1'b1;
endtask

function automatic void cut_clear();
  for (int side = 0; side < SEEN_SIDES; side++)
    for (int p = 0; p < 16; p++) cut_seen[side][p].delete();
  cut_rx_index.delete();
  cut_tags.delete();
  cut_expect_underrun = '{default: 0};
endfunction

// Tag edits. VLAN 1 is untagged on every port, so a frame tagged in it is
// stripped. VLANs 30 and 40 are tagged on every port, so a frame tagged in
// VLAN 30 keeps its tag with the PCP remapped, and an untagged frame, which
// every port places in VLAN 40, gains one.
localparam int EDIT_STRIP = 0;
localparam int EDIT_REWRITE = 1;
localparam int EDIT_INSERT = 2;
localparam int VID_KEEP = 30;
localparam int VID_INSERT = 40;
int cut_pcp_remap[8] = '{1, 2, 3, 4, 7, 5, 6, 0};

task automatic cut_vlans();
  /*verilator no_inline_task*/
  regs.table_write(TBL_VLAN, VID_KEEP, vlan_entry(all_ports_mask, 0));
  regs.table_write(TBL_VLAN, VID_INSERT, vlan_entry(all_ports_mask, 0));
  for (int p = 0; p < NUM_PORTS; p++) begin
    regs.table_write(TBL_PORT_IN, p, port_in_entry(VID_INSERT, 0, 1'b1, 1'b1));
    config_port_out(p, class_identity, cut_pcp_remap);
  end
  learn_stations(1);
  learn_stations(VID_KEEP);
  learn_stations(-1);
endtask

function automatic gg_frame edit_frame(int from, longint da, int len, int edit, int prio, output int tag);
  if (edit == EDIT_STRIP) return tagged_frame(from, da, len, 1, prio, tag);
  if (edit == EDIT_REWRITE) return tagged_frame(from, da, len, VID_KEEP, prio, tag);
  tag = next_tag;
  next_tag++;
  return make_frame(da, mac_of(from), -1, 0, len, tag);
endfunction

// Untagged frame in VLAN 1, sent as it came
function automatic gg_frame plain_frame(int from, longint da, int len, output int tag);
  tag = next_tag;
  next_tag++;
  return make_frame(da, mac_of(from), -1, 0, len, tag);
endfunction

// Counter set 4 against the copies seen at the ports. A copy of a marked
// frame sent whole counts in CUT_TX with its length as sent, and every copy
// that ended with tuser counts in CUT_ERROR. The end of the test checks the
// set against the model as well.
task automatic check_cut_seen();
  /*verilator no_inline_task*/
  longint frames, octets;
  longint sent[16], sent_octets[16], ended[16];
  for (int p = 0; p < 16; p++) begin
    sent[p] = 0;
    sent_octets[p] = 0;
    ended[p] = 0;
  end
  for (int side = SEEN_TX; side <= SEEN_PMAC_TX; side++)
    for (int p = 0; p < NUM_PORTS; p++)
      foreach (cut_seen[side][p][i]) begin
        if (cut_seen[side][p][i].tuser) ended[p]++;
        else if (cut_tags.exists(cut_seen[side][p][i].tag)) begin
          sent[p]++;
          sent_octets[p] += cut_seen[side][p][i].len;
        end
      end

  regs.snapshot();
  for (int p = 0; p < NUM_PORTS; p++) begin
    regs.cut_counter(p, CNT_CUT_TX, frames, octets);
    if (cut_expect_known)
      check(frames == sent[p] && octets == sent_octets[p],
            $sformatf("port %0d: CUT_TX reads %0d frames, %0d octets, %0d and %0d sent", p, frames, octets, sent[p],
                      sent_octets[p]));
    if (frames > 0) $display("port %0d: %0d copies cut through, %0d octets", p, frames, octets);

    regs.cut_counter(p, CNT_CUT_ERROR, frames, octets);
    check(frames == ended[p] && octets == 0,
          $sformatf("port %0d: CUT_ERROR reads %0d frames, %0d octets, %0d copies ended with tuser", p, frames,
                    octets, ended[p]));
    regs.cut_counter(p, CNT_UNDERRUN, frames, octets);
    check(frames == cut_expect_underrun[p] && octets == 0,
          $sformatf("port %0d: UNDERRUN reads %0d frames, %0d octets, expected %0d", p, frames, octets,
                    cut_expect_underrun[p]));
    for (int kind = CNT_CUT_FLUSH; kind <= CNT_RX_BOUND; kind++) begin
      regs.cut_counter(p, kind, frames, octets);
      check(frames == 0 && octets == 0,
            $sformatf("port %0d: cut-through kind %0d reads %0d frames, %0d octets", p, kind, frames, octets));
    end
  end
endtask

// Copies of one frame that must have waited for its end
function automatic void check_after_end(int port, int tag, string what);
  cut_seen_t rx, tx;
  if (!cut_rx_of(tag, rx) || !cut_tx_of(port, tag, tx)) begin
    fail($sformatf("%s: frame %08h not seen at both ends (port %0d)", what, tag, port));
    return;
  end
  check(tx.first > rx.last, $sformatf("%s: port %0d starts frame %08h in cycle %0d, before its last beat in %0d",
                                      what, port, tag, tx.first, rx.last));
endfunction

function automatic bit started_before_end(int port, int tag);
  cut_seen_t rx, tx;
  return cut_rx_of(tag, rx) && cut_tx_of(port, tag, tx) && tx.first < rx.last;
endfunction

// First beat out after the last beat of the second cell in (equal rates) or
// of the first cell (quarter rate)
function automatic longint cut_latency(int from, int to, int tag);
  cut_seen_t rx, tx;
  if (!cut_rx_of(tag, rx) || !cut_tx_of(to, tag, tx)) return 64'h7fff_ffff;
  return tx.first - (4 * port_gbps(to) <= port_gbps(from) ? rx.cell1_end : rx.cell2_end);
endfunction

// Idle latency for equal and quarter rates, three frames of each length
task automatic test_cut_latency();
  /*verilator no_inline_task*/
  int from[3] = '{NUM_PORTS - 5, 0, NUM_PORTS - 5};
  int to[3] = '{NUM_PORTS - 4, 1, 2};
  int lengths[3] = '{129, 256, 1518};
  bring_up();
  learn_stations();
  cut_setup(network_mask());

  for (int pair = 0; pair < 3; pair++)
    foreach (lengths[k]) begin
      longint most = 0, least = 64'h7fff_ffff;
      for (int n = 0; n < 3; n++) begin
        int tag;
        longint latency;
        gg_frame frame = plain_frame(from[pair], mac_of(to[pair]), lengths[k], tag);
        frame.gap = 7 * n;
        cut_mark(tag);
        send(from[pair], frame);
        cut_wait_tx(to[pair], tag);
        drain(20000);
        latency = cut_latency(from[pair], to[pair], tag);
        if (latency > most) most = latency;
        if (latency < least) least = latency;

        // a copy that leaves before the frame's end is really cut through
        if (lengths[k] == 1518)
          check(started_before_end(to[pair], tag),
                $sformatf("%0d Gb/s to %0d Gb/s: %0d-byte frame %08h did not leave before its end",
                          port_gbps(from[pair]), port_gbps(to[pair]), lengths[k], tag));
      end
      $display("cut-through latency %0d Gb/s to %0d Gb/s, %0d bytes: %0d to %0d cycles after the %0s cell (limit %0d)",
               port_gbps(from[pair]), port_gbps(to[pair]), lengths[k], least, most, pair == 2 ? "first" : "second",
               CUT_LATENCY_MAX);
      check(most <= CUT_LATENCY_MAX,
            $sformatf("%0d Gb/s to %0d Gb/s, %0d bytes: first beat %0d cycles after the reference beat",
                      port_gbps(from[pair]), port_gbps(to[pair]), lengths[k], most));
    end
  drain();
  check_cut_seen();
endtask

// Rate runs. A receive MAC sends every frame in its line time with 24 bytes
// of FCS, preamble and gap, as the frame time of the transmit section counts
// it, so the ingress offers exactly the line rate at any frame length.
task automatic cut_pace_wire(bit on);
  /*verilator no_inline_task*/
  for (int p = 0; p < NUM_PORTS; p++) begin
    rx_drv[p].byte_mcycles = port_gbps(p) == 10 ? 256 : 2560;
    rx_drv[p].overhead_bytes = on ? 24 : 20;
  end
endtask

function automatic real wire_bytes(int len);
  return (len < 60 ? 60 : len) + 24;
endfunction

// An egress fed at exactly its line rate never wins back a frame that is
// late once, so a late frame after frame n/10 (a hold in the merge, or a
// frame that ends before it can cut through) stays in the figure. We allow
// 20 cycles of such lag at one frame length and 60 in a mix of lengths, where
// cut-through and store-and-forward copies lag their frames by different
// times, and want that lag to cost at most half of the 0.1 % tolerance. Each
// phase offers enough cycles of traffic on every port to leave room for the
// first tenth and the longest frame.
localparam int RATE_SPAN_MIN = 40_000;
localparam int RATE_SPAN_MIN_MIXED = 120_000;
localparam int RATE_PHASE_CYCLES = 52_000;
localparam int RATE_PHASE_CYCLES_MIXED = 145_000;
localparam int RATE_LONG_FRAMES = 100;

// Egress rate of the copies sent since a mark, on a wire that sends each one
// in its line time after the one before, from frame n/10 to the last frame.
// The offered rate takes the frames of the ingress port since its own mark,
// in their order there, with their lengths as received over the span of
// their first beats. Each side keeps its own lengths and order, because the
// tag edits change lengths and the classes may reorder a backlog.
function automatic void check_cut_rate(int port, int first_index, int from, int rx_first_index, int span_min,
                                       string phase = "");
  cut_seen_t frames[$], offered_frames[$];
  real starts_ns[$], free_ns = 0.0, out_bytes = 0.0, in_bytes = 0.0, all_bytes = 0.0;
  real achieved, overall, offered, target, span_cycles, idle_ns = 0.0, gap_most_ns = 0.0;
  real lag_ns = 0.0, lag_skip_ns = 0.0, lag_most_ns = 0.0;
  int count, skip, in_count, in_skip, gaps = 0, gap_most_at = 0;
  for (int i = first_index; i < cut_seen[SEEN_TX][port].size(); i++) frames.push_back(cut_seen[SEEN_TX][port][i]);
  for (int i = rx_first_index; i < cut_seen[SEEN_RX][from].size(); i++)
    offered_frames.push_back(cut_seen[SEEN_RX][from][i]);
  count = frames.size();
  in_count = offered_frames.size();
  if (count < 20 || in_count < 20) begin
    fail($sformatf("port %0d: %0d frames in and %0d out, too few for the rate check", port, in_count, count));
    return;
  end
  skip = count / 10;
  in_skip = in_count / 10;

  // replay on the wire, the idle time the wire had after frame n/10 and the
  // lag of each frame's start on the wire behind its first beat in
  foreach (frames[i]) begin
    real at = frames[i].first * 3.125;
    if (at < free_ns) at = free_ns;
    if (cut_rx_index.exists(frames[i].tag)) begin
      lag_ns = at - cut_rx_index[frames[i].tag].first * 3.125;
      if (i == skip) lag_skip_ns = lag_ns;
      if (lag_ns > lag_most_ns) lag_most_ns = lag_ns;
    end
    if (i > skip && at >= free_ns + 3.125) begin
      gaps++;
      idle_ns += at - free_ns;
      if (at - free_ns > gap_most_ns) begin
        gap_most_ns = at - free_ns;
        gap_most_at = i;
      end
    end
    starts_ns.push_back(at);
    free_ns = at + wire_bytes(frames[i].len) * 8.0 / port_gbps(port);
  end
  for (int i = 0; i < count - 1; i++) begin
    all_bytes += wire_bytes(frames[i].len);
    if (i >= skip) out_bytes += wire_bytes(frames[i].len);
  end
  for (int i = in_skip; i < in_count - 1; i++) in_bytes += wire_bytes(offered_frames[i].len);

  span_cycles = (starts_ns[count-1] - starts_ns[skip]) / 3.125;
  achieved = out_bytes * 8.0 / (starts_ns[count-1] - starts_ns[skip]);
  overall = all_bytes * 8.0 / (starts_ns[count-1] - starts_ns[0]);
  offered = in_bytes * 8.0 / ((offered_frames[in_count-1].first - offered_frames[in_skip].first) * 3.125);
  target = offered < port_gbps(port) ? offered : port_gbps(port);
  $display("port %0d: %.4f Gb/s from frame %0d of %0d over %0.0f cycles, %.4f Gb/s over all, offered %.4f Gb/s",
           port, achieved, skip, count, span_cycles, overall, offered);
  $display("port %0d: lag on the wire %0.0f ns at frame %0d, %0.0f ns at the end, %0.0f ns at most", port,
           lag_skip_ns, skip, lag_ns, lag_most_ns);
  if (gaps > 0)
    $display("port %0d: wire idle %0.0f cycles in %0d gaps after frame %0d, %0.0f %0s %0d of %0d bytes after %0d",
             port, idle_ns / 3.125, gaps, skip, gap_most_ns / 3.125, "before frame", gap_most_at,
             frames[gap_most_at].len, frames[gap_most_at-1].len);
  check(span_cycles >= span_min, $sformatf("port %0d: rate measured over %0.0f cycles, %0d needed", port,
                                           span_cycles, span_min));
  if (phase == "")
    check(achieved >= LINE_SHARE_MIN * target,
          $sformatf("port %0d: %.4f Gb/s out, below %.3f of %.4f Gb/s", port, achieved, LINE_SHARE_MIN, target));
  else
    check_tagged(achieved >= LINE_SHARE_MIN * target, {"rate:", phase},
                 $sformatf("port %0d: %.4f Gb/s out, below %.3f of %.4f Gb/s", port, achieved, LINE_SHARE_MIN,
                           target));
endfunction

// Backlog of one egress port in bytes: the frames whose last byte came in on
// its ingress port and whose copy has not yet ended on the wire, counted at
// their ingress lengths. In a mix of lengths a steady lag holds anything from
// one long frame to a dozen short ones, so the frame count of the line rate
// test is no measure there. The largest backlog in the last quarter of the
// offered traffic may exceed that of the first quarter by one longest frame.
function automatic void check_cut_backlog(int port, int first_index, int from, int rx_first_index);
  cut_seen_t offered[$], sent[$];
  longint first, last, quarter, backlog = 0, first_most = 0, last_most = 0;
  int next_in = 0, next_out = 0, longest = 0;
  for (int i = rx_first_index; i < cut_seen[SEEN_RX][from].size(); i++) offered.push_back(cut_seen[SEEN_RX][from][i]);
  for (int i = first_index; i < cut_seen[SEEN_TX][port].size(); i++) sent.push_back(cut_seen[SEEN_TX][port][i]);
  if (offered.size() < 8) begin
    fail($sformatf("port %0d: only %0d frames offered, too few for the backlog check", port, offered.size()));
    return;
  end
  check(sent.size() == offered.size(),
        $sformatf("port %0d: %0d frames offered, %0d sent", port, offered.size(), sent.size()));
  foreach (offered[i]) if (offered[i].len > longest) longest = offered[i].len;
  first = offered[0].last;
  last = offered[offered.size()-1].last;
  quarter = (last - first) / 4;
  while (next_in < offered.size() || next_out < sent.size()) begin
    longint at = next_in < offered.size() ? offered[next_in].last : sent[next_out].last;
    if (next_out < sent.size() && sent[next_out].last < at) at = sent[next_out].last;
    while (next_in < offered.size() && offered[next_in].last == at) begin
      backlog += offered[next_in].len;
      next_in++;
    end
    while (next_out < sent.size() && sent[next_out].last == at) begin
      backlog -= cut_rx_index.exists(sent[next_out].tag) ? cut_rx_index[sent[next_out].tag].len : sent[next_out].len;
      next_out++;
    end
    if (at < first + quarter && backlog > first_most) first_most = backlog;
    if (at > last - quarter && at <= last && backlog > last_most) last_most = backlog;
  end
  $display("port %0d: backlog %0d bytes at most in the first quarter of %0d frames offered, %0d in the last", port,
           first_most, offered.size(), last_most);
  check(last_most <= first_most + longest,
        $sformatf("port %0d: backlog grows from %0d to %0d bytes over the run", port, first_most, last_most));
endfunction

// Ingress port of an egress port in the rate runs
function automatic int line_rate_from(int to);
  for (int p = 0; p < NUM_PORTS; p++) if (line_rate_to(p) == to) return p;
  return to;
endfunction

// Every port at line rate to its own egress port for the given cycles, with
// the edits in turn: a stripped, a rewritten and an inserted tag, so the
// egress wire carries as many bytes as the ingress wire. A length of zero
// draws lengths at random after one frame of 1,518 bytes. That frame gives
// the largest lag of a store-and-forward copy, which is its own frame time,
// before the measured span begins.
task automatic cut_rate_phase(int len, int phase_cycles);
  /*verilator no_inline_task*/
  int marks[NUM_PORTS], rx_marks[NUM_PORTS];
  longint stalls[NUM_PORTS];
  string phase = len > 0 ? $sformatf("%0d", len) : "random";
  rate_start();
  cut_pace_wire(1'b1);
  for (int p = 0; p < NUM_PORTS; p++) begin
    marks[p] = cut_seen[SEEN_TX][p].size();
    rx_marks[p] = cut_seen[SEEN_RX][p].size();
    stalls[p] = rx_drv[p].stalls;
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    int to = line_rate_to(p), n = 0;
    for (real offered = 0.0; offered < phase_cycles; n++) begin
      int tag, frame_len = len > 0 ? len : n == 0 ? 1518 : $urandom_range(1518, 64);
      send(p, edit_frame(p, mac_of(to), frame_len, n % 3, cut_prio(), tag));
      if (cut_path(p, to) && frame_len >= CUT_MIN_BYTES) cut_mark(tag);
      offered += wire_cycles(p, frame_len);
    end
  end
  drain(phase_cycles + 150000);
  cut_pace_wire(1'b0);
  $display("line rate with cut-through, %0s:", len > 0 ? $sformatf("%0d-byte frames", len) : "random lengths");
  scoreboard.keep_done = 1'b0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    check_cut_backlog(p, marks[p], line_rate_from(p), rx_marks[line_rate_from(p)]);
    check_cut_rate(p, marks[p], line_rate_from(p), rx_marks[line_rate_from(p)],
                   len > 0 ? RATE_SPAN_MIN : RATE_SPAN_MIN_MIXED, phase);
    check_tagged(rx_drv[p].stalls == stalls[p], {p == HOST ? "host_tready:" : "tready:", phase},
                 $sformatf("port %0d: receive held by tready for %0d cycles", p, rx_drv[p].stalls - stalls[p]));
  end
endtask

task automatic test_cut_line_rate();
  /*verilator no_inline_task*/
  bring_up();
  cut_vlans();
  cut_setup(network_mask());
  if ($test$plusargs("cut_long")) begin
    cut_rate_phase(1518, int'(RATE_LONG_FRAMES * wire_cycles(0, 1518)));
    cut_rate_phase(0, int'(RATE_LONG_FRAMES * wire_cycles(0, 791)));
  end else begin
    cut_rate_phase(64, RATE_PHASE_CYCLES);
    cut_rate_phase(129, RATE_PHASE_CYCLES);
    cut_rate_phase(256, RATE_PHASE_CYCLES);
    cut_rate_phase(0, RATE_PHASE_CYCLES_MIXED);
  end
  check_cut_seen();
endtask

// 129-byte frames on every port: a header item and an EOF record each
task automatic test_cut_lookup();
  /*verilator no_inline_task*/
  int marks[NUM_PORTS], rx_marks[NUM_PORTS];
  bring_up();
  learn_stations();
  cut_setup(network_mask());
  rate_start();
  cut_pace_wire(1'b1);
  for (int p = 0; p < NUM_PORTS; p++) begin
    marks[p] = cut_seen[SEEN_TX][p].size();
    rx_marks[p] = cut_seen[SEEN_RX][p].size();
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    int to = line_rate_to(p);
    for (int n = 0; n < int'($ceil(RATE_PHASE_CYCLES / wire_cycles(p, CUT_MIN_BYTES))); n++) begin
      int tag;
      send(p, plain_frame(p, mac_of(to), CUT_MIN_BYTES, tag));
      if (cut_path(p, to)) cut_mark(tag);
    end
  end
  drain(RATE_PHASE_CYCLES + 150000);
  cut_pace_wire(1'b0);
  scoreboard.keep_done = 1'b0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    check_cut_backlog(p, marks[p], line_rate_from(p), rx_marks[line_rate_from(p)]);
    check_cut_rate(p, marks[p], line_rate_from(p), rx_marks[line_rate_from(p)], RATE_SPAN_MIN);
    check(rx_drv[p].stalls == 0, $sformatf("port %0d: receive held by tready for %0d cycles", p, rx_drv[p].stalls));
  end
  check_cut_seen();
endtask

// Cell reuse with the free FIFO nearly empty (CT-1). The host port, held by
// its MAC, holds all but about 80 of the free cells, so cells
// freed by one frame are taken by the next at once. Each round sends a long
// cut-through frame F into a port still busy with a blocking frame, with the
// offset swept so that F's copy is dequeued before F ends, around its end and
// after its writer has started the next frame G. Long frames to an idle port
// and short frames on the 1 Gb/s ports keep cells turning over.
task automatic test_cut_reuse();
  /*verilator no_inline_task*/
  int congested = HOST, writer = NUM_PORTS - 5, target = NUM_PORTS - 4, blocker = NUM_PORTS - 3;
  int spare = NUM_PORTS - 2, rounds = 12, fill_frames, early = 0, late = 0;
  int fill_from[2] = '{NUM_PORTS - 3, NUM_PORTS - 2};
  int f_tags[$], g_tags[$];
  void'($value$plusargs("rounds=%d", rounds));
  bring_up();
  learn_stations();
  cut_setup(network_mask());
  for (int p = 0; p < NUM_PORTS; p++) begin
    regs.table_write(TBL_BM_ADMIT, p, bm_admit_entry(16383, 1));
    regs.table_write(TBL_QM_ADMIT, p, qm_admit_entry(16'hffff, 0, 16'hffff, 0));
  end

  // 12-cell frames into the held port until about 80 cells are left
  tx_mon[congested].backpressure = 100;
  fill_frames = (NUM_CELLS - 2 * (NUM_PORTS + pmac_count()) - 80) / 12;
  for (int n = 0; n < fill_frames; n++) send(fill_from[n % 2], frame_to(fill_from[n % 2], mac_of(congested), 1518));
  while (!drivers_idle()) @(posedge clk);
  repeat (200) @(posedge clk);
  $display("congested port %0d holds %0d frames of 12 cells", congested, fill_frames);

  for (int round = 0; round < rounds; round++) begin
    int tag;
    gg_frame frame;
    send(blocker, plain_frame(blocker, mac_of(target), 1518, tag));
    cut_mark(tag);
    frame = plain_frame(writer, mac_of(target), 1518, tag);
    frame.gap = 30 + 20 * round;
    send(writer, frame);
    cut_mark(tag);
    f_tags.push_back(tag);
    send(writer, plain_frame(writer, mac_of(spare), 1518, tag));
    cut_mark(tag);
    g_tags.push_back(tag);
    send(spare, plain_frame(spare, mac_of(blocker), 1518, tag));
    cut_mark(tag);
    for (int k = 0; k < 3; k++) begin
      int from = 2 + 2 * k, len = $urandom_range(400, 64);
      send(from, plain_frame(from, mac_of(from + 1), len, tag));
      if (len >= CUT_MIN_BYTES) cut_mark(tag);
    end
    while (!drivers_idle()) @(posedge clk);
    repeat (300) @(posedge clk);
  end

  // let the congested port go and account for every cell
  tx_mon[congested].backpressure = 0;
  drain();
  foreach (f_tags[i]) begin
    cut_seen_t next_in, copy, own_in;
    if (started_before_end(target, f_tags[i])) early++;
    if (cut_rx_of(g_tags[i], next_in) && cut_tx_of(target, f_tags[i], copy) && copy.first > next_in.first) late++;
    if (cut_rx_of(f_tags[i], own_in) && cut_tx_of(target, f_tags[i], copy))
      $display("round %0d: F in from cycle %0d to %0d, G in from %0d, F out from %0d", i, own_in.first, own_in.last,
               next_in.first, copy.first);
  end
  $display("cut-through frames into a busy port: %0d left before their end, %0d after their writer's next frame began",
           early, late);
  check(early > 0, "no copy into the busy port left before its frame ended");
  check(late > 0, "no copy was dequeued after its writer started the next frame");
  early = 0;
  foreach (cut_seen[SEEN_TX][blocker][i]) if (started_before_end(blocker, cut_seen[SEEN_TX][blocker][i].tag)) early++;
  check(early == rounds, $sformatf("%0d of %0d frames to idle port %0d left before their end", early, rounds, blocker));
  check_cut_seen();
  for (int p = 0; p < NUM_PORTS; p++) begin
    regs.table_write(TBL_BM_ADMIT, p, bm_admit_entry(16, 1));
    regs.table_write(TBL_QM_ADMIT, p, qm_admit_entry(16, 1, 32, 1));
  end
  check_cell_capacity("after cut-through reuse");
endtask

// Full-rate pairs 1G to 1G and 10G to 10G, every other port loaded, and
// receive gaps inside frames (CT-2)
int underrun_pairs_from[2];
int underrun_pairs_to[2];

task automatic underrun_load(int slow_frames, bit pairs_too);
  /*verilator no_inline_task*/
  for (int p = 0; p < NUM_PORTS; p++) begin
    int count = port_gbps(p) == 10 ? 10 * slow_frames : slow_frames, to = p + 1;
    bit pair = p == underrun_pairs_from[0] || p == underrun_pairs_from[1];
    if (pair && !pairs_too) continue;

    // the egress ports of the pairs take nothing else
    if (p == underrun_pairs_to[0] || p == underrun_pairs_to[1]) to = p - 1;
    else if (p == NUM_PORTS - 6) to = underrun_pairs_to[0] + 1;
    else if (p == HOST) to = underrun_pairs_to[1] + 1;
    for (int n = 0; n < count; n++) begin
      int tag, len = $urandom_range(1518, pair ? CUT_MIN_BYTES : 64);
      send(p, edit_frame(p, mac_of(to), len, n % 3, cut_prio(), tag));
      if (cut_path(p, to) && len >= CUT_MIN_BYTES) cut_mark(tag);
    end
  end
endtask

// A frame that pauses for the given cycles at a byte offset
task automatic paused_frame(int from, int len, int at, int cycles, bit underrun, string what);
  /*verilator no_inline_task*/
  int tag, to = from + 1;
  gg_frame frame = edit_frame(from, mac_of(to), len, EDIT_REWRITE, 0, tag);
  cut_seen_t copy;
  frame.pause_at = at;
  frame.pause_cycles = cycles;
  cut_mark(tag);
  if (underrun) cut_expect_underrun[to]++;
  send(from, frame);
  cut_wait_tx(to, tag, 20000);
  while (!drivers_idle()) @(posedge clk);
  repeat (200) @(posedge clk);
  if (!cut_tx_of(to, tag, copy)) return;
  check(copy.tuser == underrun,
        $sformatf("%s: port %0d sends the copy %0s tuser", what, to, copy.tuser ? "with" : "without"));
  if (underrun)
    check(copy.len < frame.len(),
          $sformatf("%s: the copy that underran holds %0d of %0d bytes", what, copy.len, frame.len()));
  $display("%s: copy of %0d bytes, %0s", what, copy.len, copy.tuser ? "ended early with tuser" : "sent whole");
endtask

task automatic test_cut_underrun();
  /*verilator no_inline_task*/
  int slow_from = 0, fast_from = NUM_PORTS - 5;
  underrun_pairs_from = '{slow_from, fast_from};
  underrun_pairs_to = '{slow_from + 1, fast_from + 1};
  bring_up();
  cut_vlans();
  cut_setup(network_mask());

  // no gap: every copy whole
  underrun_load(6, 1'b1);
  drain();

  // a gap within the limit of 252 cycles at 1 Gb/s, and gaps far beyond the
  // limits, with the other ports still loaded
  underrun_load(3, 1'b0);
  paused_frame(slow_from, 600, 304, 200, 1'b0, "1 Gb/s gap of 200 cycles");
  gg_model_set_underrun_allowed(slow_from + 1, 1);
  gg_model_set_underrun_allowed(fast_from + 1, 1);
  paused_frame(slow_from, 600, 304, 1500, 1'b1, "1 Gb/s gap of 1,500 cycles");
  paused_frame(fast_from, 1000, 704, 400, 1'b1, "10 Gb/s gap of 400 cycles");
  drain();
  check(scoreboard.cut_errors[slow_from + 1] == 1 && scoreboard.cut_errors[fast_from + 1] == 1,
        $sformatf("copies ended early: %0d on port %0d and %0d on port %0d, one each expected",
                  scoreboard.cut_errors[slow_from + 1], slow_from + 1, scoreboard.cut_errors[fast_from + 1],
                  fast_from + 1));
  check_cut_seen();
endtask

// Gate windows with cut-through (CT-3) on a 10 Gb/s port fed from another one
localparam longint GATE_CYCLE_NS = 3000;
localparam longint GATE_OPEN7_NS = 1500;
localparam longint GATE_OPEN3_NS = 600;

// All beats of a copy inside one window of its class
function automatic void check_in_window(int port, int tag, longint base_ns, longint offset_ns, longint open_ns,
                                        string what);
  cut_seen_t tx, rx;
  real first_ns, last_ns, open_at;
  if (!cut_tx_of(port, tag, tx)) begin
    fail($sformatf("%s: frame %08h never sent", what, tag));
    return;
  end
  first_ns = ptp_ns(tx.first);
  last_ns = ptp_ns(tx.last);
  open_at = base_ns + offset_ns + $floor((first_ns - base_ns - offset_ns) / GATE_CYCLE_NS) * GATE_CYCLE_NS;
  if (cut_rx_of(tag, rx))
    $display("%s: frame %08h in from %.1f to %.1f ns, out from %.1f to %.1f ns, window from %.1f ns", what, tag,
             ptp_ns(rx.first), ptp_ns(rx.last), first_ns, last_ns, open_at);
  check(last_ns <= open_at + open_ns,
        $sformatf("%s: frame %08h of %0d bytes sent from %.1f to %.1f ns, its window %.1f to %.1f ns", what, tag,
                  tx.len, first_ns, last_ns, open_at, open_at + open_ns));
endfunction

task automatic test_cut_gate();
  /*verilator no_inline_task*/
  int from = NUM_PORTS - 5, to = NUM_PORTS - 4;
  int gates[3] = '{8'h80, 8'h08, 8'h77};
  longint intervals[3] = '{GATE_OPEN7_NS, GATE_OPEN3_NS, GATE_CYCLE_NS - GATE_OPEN7_NS - GATE_OPEN3_NS};
  int sdu_tags[$], open_tags[$], long_tags[$], short_tags[$];
  logic [7:0] mask;
  longint base;
  bring_up();
  regs.table_write(TBL_VLAN, VID_INSERT, vlan_entry(all_ports_mask, 0));
  regs.table_write(TBL_PORT_IN, from, port_in_entry(VID_INSERT, 7, 1'b1, 1'b1));
  learn_stations(1);
  learn_stations(VID_INSERT);
  cut_setup(network_mask());

  // a class maximum SDU below MAX_FRAME_LEN takes class 2 out of the mask
  regs.table_write(TBL_TAS_MAXSDU, to * 8 + 2, tas_maxsdu_entry(1000));
  repeat (20) @(posedge clk);
  regs.cut_mask(to, mask);
  check(mask == 8'h9b, $sformatf("port %0d: CUT_MASK %02h with a maximum SDU on class 2, expected 9b", to, mask));
  check(mask == 8'(gg_model_cut_prio_mask(to)), $sformatf("port %0d: CUT_MASK %02h, model %02h", to, mask,
                                                          gg_model_cut_prio_mask(to)));
  regs.cut_mask(to + 1, mask);
  check(mask == 8'h9f, $sformatf("port %0d: CUT_MASK %02h, expected 9f", to + 1, mask));
  for (int n = 0; n < 6; n++)
    for (int tclass = 2; tclass <= 3; tclass++) begin
      int tag;
      gg_frame frame = tagged_frame(from, mac_of(to), 400 + 120 * n, 1, tclass, tag);
      frame.gap = 300;
      send(from, frame);
      if (tclass == 2) sdu_tags.push_back(tag);
      else begin
        cut_mark(tag);
        open_tags.push_back(tag);
      end
    end
  drain();
  foreach (sdu_tags[i]) check_after_end(to, sdu_tags[i], "class with a maximum SDU");
  foreach (open_tags[i])
    if (i >= 2) check(started_before_end(to, open_tags[i]), $sformatf("class 3 frame %08h was not cut through",
                                                                       open_tags[i]));

  // Class 7 is open for 1.5 us, which holds a pending copy judged at
  // MAX_FRAME_LEN + 4 bytes. Class 3 is open for 0.6 us, too short for that.
  // Each class 7 frame starts to arrive shortly before a window opens, so
  // its copy is judged while its end is not yet known.
  base = tas_base_after(20_000);
  tas_program(to, base, GATE_CYCLE_NS, gates, intervals);
  while (ptp_ns(cycle) < base) @(posedge clk);
  for (int n = 0; n < 6; n++) begin
    int tag;
    real open_ns = base + ($floor((ptp_ns(cycle) - base) / GATE_CYCLE_NS) + 2) * GATE_CYCLE_NS;
    while (ptp_ns(cycle) < open_ns - 500 - 40 * n) @(posedge clk);
    send(from, plain_frame(from, mac_of(to), 1518, tag));
    u_tas_mon.name_class(tag, 7);
    cut_mark(tag);
    long_tags.push_back(tag);
    while (!drivers_idle()) @(posedge clk);
  end
  drain(60000);
  for (int n = 0; n < 6; n++) begin
    int tag;
    gg_frame frame = tagged_frame(from, mac_of(to), 400, 1, 3, tag);
    frame.gap = 500 + $urandom_range(500);
    send(from, frame);
    u_tas_mon.name_class(tag, 3);
    cut_mark(tag);
    short_tags.push_back(tag);
  end
  drain(60000);
  foreach (long_tags[i]) check_in_window(to, long_tags[i], base, 0, GATE_OPEN7_NS, "1,518 bytes with a tag inserted");
  foreach (short_tags[i]) begin
    check_in_window(to, short_tags[i], base, GATE_OPEN7_NS, GATE_OPEN3_NS, "short frame in a short window");
    check_after_end(to, short_tags[i], "short frame in a short window");
  end
  begin
    int early = 0;
    foreach (long_tags[i]) if (started_before_end(to, long_tags[i])) early++;
    $display("class 7 frames of 1,518 bytes that left before their end: %0d of %0d", early, long_tags.size());
    check(early == long_tags.size(), $sformatf("only %0d of %0d class 7 frames left before their end", early,
                                               long_tags.size()));
  end
  check_cut_seen();
endtask

// Multicast to equal and lower speeds, and groups that fail the rule on one port
task automatic test_cut_multicast();
  /*verilator no_inline_task*/
  int fast = NUM_PORTS - 5, slow = 2;
  int groups[3] = '{(1 << (fast + 1)) | (1 << (fast + 2)) | 3, (1 << (fast + 1)) | 1 | (1 << HOST),
                    (1 << (slow + 1)) | (1 << (slow + 2)) | (1 << (fast + 1))};
  int sources[3] = '{fast, fast, slow};
  int lengths[2] = '{1518, 400};
  bring_up();
  learn_stations();
  cut_setup(network_mask());
  for (int g = 0; g < 3; g++) begin
    longint group_mac = 48'h01_00_5e_00_00_10 + g;
    regs.table_write(TBL_FDB, gg_model_fdb_set(group_mac, 1) * 4 + 1 + g, fdb_entry(group_mac, 1, groups[g], 1'b1));
  end

  for (int g = 0; g < 3; g++)
    foreach (lengths[k]) begin
      int tag, from = sources[g];
      longint most = 0;
      send(from, plain_frame(from, 48'h01_00_5e_00_00_10 + g, lengths[k], tag));
      if (g == 0) cut_mark(tag);
      drain(30000);
      for (int to = 0; to < NUM_PORTS; to++) begin
        if (!groups[g][to]) continue;
        if (g == 0 && lengths[k] == 1518) begin
          longint latency = cut_latency(from, to, tag);
          if (latency > most) most = latency;
          check(started_before_end(to, tag), $sformatf("multicast copy on port %0d did not leave before its end", to));
        end else if (g > 0) begin
          check_after_end(to, tag, $sformatf("group %0d, whose rule fails on one port", g));
        end
      end
      if (g == 0 && lengths[k] == 1518) begin
        $display("multicast of %0d bytes to ports %04h: first beat at most %0d cycles after the reference beat",
                 lengths[k], groups[g], most);
        check(most <= CUT_LATENCY_MAX, $sformatf("multicast copy %0d cycles after the reference beat", most));
      end
    end
  check_cut_seen();
endtask

// One stream of alternating 100- and 1,000-byte frames on each path
task automatic test_cut_order();
  /*verilator no_inline_task*/
  int from[3] = '{NUM_PORTS - 5, 0, NUM_PORTS - 3};
  int to[3] = '{NUM_PORTS - 4, 1, 3};
  int counts[3] = '{40, 12, 12};
  int sent[3][$];
  bring_up();
  learn_stations();
  cut_setup(network_mask());

  // a copy is counted at 12 cells until its frame ends, and the queue to the
  // 1 Gb/s port grows
  for (int s = 0; s < 3; s++) regs.table_write(TBL_QM_ADMIT, to[s], qm_admit_entry(16'hffff, 0, 16'hffff, 0));
  for (int s = 0; s < 3; s++)
    for (int n = 0; n < counts[s]; n++) begin
      int tag, len = n % 2 ? 1000 : 100;
      send(from[s], tagged_frame(from[s], mac_of(to[s]), len, 1, 4, tag));
      if (len >= CUT_MIN_BYTES) cut_mark(tag);
      sent[s].push_back(tag);
    end
  drain();
  for (int s = 0; s < 3; s++) begin
    int in_order = cut_seen[SEEN_TX][to[s]].size() == sent[s].size();
    foreach (cut_seen[SEEN_TX][to[s]][i]) if (i < sent[s].size() && cut_seen[SEEN_TX][to[s]][i].tag != sent[s][i]) in_order = 0;
    check(in_order, $sformatf("port %0d: %0d frames out of %0d, not in arrival order", to[s],
                              cut_seen[SEEN_TX][to[s]].size(), sent[s].size()));
  end
  check_cut_seen();
endtask

// CUT_CTRL toggled under traffic, then reset with copies under way
task automatic cut_toggle_traffic(int frames);
  /*verilator no_inline_task*/
  int from[5] = '{NUM_PORTS - 5, 0, NUM_PORTS - 3, 3, NUM_PORTS - 2};
  int to[5] = '{NUM_PORTS - 4, 1, 2, 4, NUM_PORTS - 3};
  for (int s = 0; s < 5; s++)
    for (int n = 0; n < (port_gbps(to[s]) == 10 ? frames : frames / 4); n++) begin
      int tag;
      gg_frame frame = plain_frame(from[s], mac_of(to[s]), $urandom_range(1518, 64), tag);
      frame.gap = $urandom_range(200);
      send(from[s], frame);
    end
endtask

task automatic test_cut_toggle();
  /*verilator no_inline_task*/
  logic [31:0] value;
  bring_up();
  learn_stations();
  cut_setup(network_mask());

  // every bit written, only the network ports kept
  regs.set_cut_ctrl(32'hffff_ffff);
  regs.read(REG_CUT_CTRL, value);
  check(value == 32'(network_mask()), $sformatf("CUT_CTRL reads %08h after all ones, expected %08h", value,
                                                network_mask()));

  // which frames are cut depends on the cycles of the writes, so the counters
  // are held against the model only
  cut_expect_known = 1'b0;
  cut_toggle_traffic(40);
  for (int n = 0; n < 12; n++) begin
    repeat ($urandom_range(900, 300)) @(posedge clk);
    regs.set_cut_ctrl(n % 3 == 2 ? network_mask() : $urandom_range(network_mask()));
  end
  regs.set_cut_ctrl(network_mask());
  drain();
  check_cut_seen();
  $display("header items decided across a change of CUT_CTRL: %0d", u_dut.u_ats_mon.cut_followed);

  // reset while copies of long frames are on the wire at both speeds
  send(0, frame_to(0, mac_of(1), 1518));
  for (int n = 0; n < 8; n++) send(NUM_PORTS - 5, frame_to(NUM_PORTS - 5, mac_of(NUM_PORTS - 4), 1518));
  begin
    int waited = 0;
    while (!(tx_tvalid[1] === 1'b1 && tx_tvalid[NUM_PORTS-4] === 1'b1 && cut_open_beats[SEEN_RX][NUM_PORTS-5] > 0 &&
             cut_open_beats[SEEN_RX][0] > 0) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 20000, "no cycle with copies on the wire at both speeds while their frames arrive");
  end
  apply_reset();
  wait_init();
  cut_clear();
  cut_expect_known = 1'b1;
  regs.read(REG_CUT_CTRL, value);
  check(value == 0, $sformatf("CUT_CTRL reads %08h after reset", value));

  default_config();
  learn_stations();
  cut_setup(network_mask());
  for (int n = 0; n < 6; n++) begin
    int tag;
    send(NUM_PORTS - 5, plain_frame(NUM_PORTS - 5, mac_of(NUM_PORTS - 4), 1518, tag));
    cut_mark(tag);
    send(0, plain_frame(0, mac_of(1), 700, tag));
    cut_mark(tag);
  end
  drain();
  check_cut_seen();
  check_cell_capacity("after a reset with cut-through copies under way");
endtask

// A cut-through copy of a preemptable class, preempted by express frames
task automatic test_cut_preempt();
  /*verilator no_inline_task*/
  int port = pmac_port(1), from = pmac_port(0), express_from = pmac_port(2);
  int long_tags[$];
  bring_up();
  learn_stations(1);
  set_preempt(port, 8'h0f);
  merge_on(port);
  cut_setup(network_mask());
  for (int n = 0; n < 8; n++) begin
    int tag, waited = 0;
    send(from, tagged_frame(from, mac_of(port), 1518, 1, n % 4, tag));
    cut_mark(tag);
    long_tags.push_back(tag);
    while (pmac_tx_tvalid[port] !== 1'b1 && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 5000, "no preemptable copy on the pMAC interface");
    repeat (20 + 15 * n) @(posedge clk);
    for (int k = 0; k < 3; k++) begin
      gg_frame express = class_frame(express_from, port, 7, 64);
      express.gap = 30 * k;
      send(express_from, express);
    end
    drain(20000);
  end
  drain();
  begin
    int early = 0;
    foreach (long_tags[i]) if (started_before_end(port, long_tags[i])) early++;
    $display("preemptable copies that left before their end: %0d of %0d, %0d cuts", early, long_tags.size(),
             merge[port].cuts);
    check(early == long_tags.size(), $sformatf("only %0d of %0d preemptable copies were cut through", early,
                                               long_tags.size()));
    check(merge[port].cuts >= long_tags.size(), $sformatf("%0d cuts for %0d long frames", merge[port].cuts,
                                                          long_tags.size()));
  end
  preempt_report();
  check_preempt_counters();
  check_cut_seen();
endtask

// Frames that stop at a cell boundary, and a class whose maximum SDU is
// exactly MAX_FRAME_LEN
localparam int BOUNDARY_MAX_LEN = 256;
localparam int BOUNDARY_OVERSIZE_LEN = 300;
localparam int BOUNDARY_AFTER_LEN = 200;
// long pause by ingress rate, 1 and 10 Gb/s
localparam int BOUNDARY_LONG_PAUSE[2] = '{150, 80};
localparam int FULL_MAX_LEN = 1518;
localparam int END_BEAT_BYTES = 8;
localparam int SDU_CLASS = 3;
localparam int COUNT_OVERSIZE = CUT_KINDS;
localparam int COUNT_GATE_DROP = CUT_KINDS + 1;
localparam int COUNT_KINDS = CUT_KINDS + 2;

// Counter set 4 of each listed port, its DROP_RX_OVERSIZE and TX_GATE_DROP
longint boundary_count[16][COUNT_KINDS];

task automatic boundary_read_counts(int ports[$]);
  /*verilator no_inline_task*/
  longint octets;
  regs.snapshot();
  foreach (ports[i]) begin
    int p = ports[i];
    for (int kind = 0; kind < CUT_KINDS; kind++) regs.cut_counter(p, kind, boundary_count[p][kind], octets);
    regs.port_counter(p, int'(DROP_RX_OVERSIZE), boundary_count[p][COUNT_OVERSIZE], octets);
    regs.port_counter(p, CNT_TX_GATE_DROP, boundary_count[p][COUNT_GATE_DROP], octets);
  end
endtask

function automatic void check_sent_whole(int port, int tag, int len, string what);
  cut_seen_t copy;
  if (!cut_tx_of(port, tag, copy)) begin
    fail($sformatf("%s: frame %08h of %0d bytes never sent on port %0d", what, tag, len, port));
    return;
  end
  check(!copy.tuser && copy.len == len,
        $sformatf("%s: port %0d sends frame %08h as %0d bytes%0s, expected %0d whole", what, port, tag, copy.len,
                  copy.tuser ? " with tuser" : "", len));
endfunction

task automatic boundary_mask_check(int ports[$], logic [7:0] expected, string what);
  /*verilator no_inline_task*/
  logic [7:0] mask;
  repeat (20) @(posedge clk);
  foreach (ports[i]) begin
    regs.cut_mask(ports[i], mask);
    check(mask == expected, $sformatf("%s: port %0d CUT_MASK %02h, expected %02h", what, ports[i], mask, expected));
    check(mask == 8'(gg_model_cut_prio_mask(ports[i])),
          $sformatf("%s: port %0d CUT_MASK %02h, model %02h", what, ports[i], mask,
                    gg_model_cut_prio_mask(ports[i])));
  end
endtask

// MAX_FRAME_LEN of two cells, and a 300-byte frame whose MAC stops after the
// last beat of the second cell, so both write ops are granted before the
// frame turns oversize at its next beat. A copy that started ends with tuser
// within the 256 stored bytes, one that did not is flushed. Short frames ahead
// move the frame's start against the port's earlier cells. At 10 Gb/s to
// 10 Gb/s the start rule holds the copy for 42 cycles after the second cell,
// so after a short pause it must be flushed. At quarter rate the copy needs
// only the first cell, and a long pause outlasts the idle latency target of
// 48 cycles, so it must have started and must end early. Its short frames go
// to another port, because at a quarter of the rate they would still hold
// its egress. At 1 Gb/s only the long pause exceeds the MAC's own beat
// spacing. A copy that ends within its first 18 bytes carries no tag, so the
// copy is found as the one frame of the round that ends with tuser.
task automatic cut_boundary_oversize(int from[3], int to[3], int short_to[3]);
  /*verilator no_inline_task*/
  int pauses[3] = '{4, 7, 10};
  int ports[$], errors_seen = 0, flushes = 0;
  foreach (from[s]) begin
    ports.push_back(from[s]);
    ports.push_back(to[s]);
  end
  regs.set_max_frame_len(BOUNDARY_MAX_LEN);
  for (int ahead = 0; ahead < 4; ahead++)
    for (int k = 0; k <= $size(pauses); k++) begin
      bit long_pause = k == $size(pauses);
      int after_tags[3][2], short_tags[3][$], pause[3];
      int marks[SEEN_SIDES][16];
      longint counts_before[16][COUNT_KINDS], cut_frames_before = gg_model_cut_frames();
      boundary_read_counts(ports);
      counts_before = boundary_count;
      for (int side = SEEN_TX; side <= SEEN_PMAC_TX; side++)
        foreach (to[s]) marks[side][to[s]] = cut_seen[side][to[s]].size();

      foreach (from[s]) begin
        int tag;
        gg_frame frame;
        for (int n = 0; n < ahead; n++) begin
          send(from[s], plain_frame(from[s], mac_of(short_to[s]), 64, tag));
          short_tags[s].push_back(tag);
        end
        pause[s] = long_pause ? BOUNDARY_LONG_PAUSE[port_gbps(from[s]) == 10] : pauses[(k + s) % 3];
        frame = plain_frame(from[s], mac_of(to[s]), BOUNDARY_OVERSIZE_LEN, tag);
        frame.pause_at = BOUNDARY_MAX_LEN;
        frame.pause_cycles = pause[s];
        send(from[s], frame);
        send(from[s], plain_frame(from[s], mac_of(to[s]), BOUNDARY_AFTER_LEN, tag));
        after_tags[s][0] = tag;
        send(from[s], plain_frame(from[s], mac_of(to[s]), 64, tag));
        after_tags[s][1] = tag;
      end
      drain();
      boundary_read_counts(ports);

      foreach (from[s]) begin
        bit quarter = 4 * port_gbps(to[s]) <= port_gbps(from[s]);
        string what = $sformatf("%0d to %0d Gb/s, %0d short frames ahead, pause of %0d cycles", port_gbps(from[s]),
                                port_gbps(to[s]), ahead, pause[s]);
        cut_seen_t copy;
        bit started = 1'b0;
        int errored_copies = 0;
        longint ended = boundary_count[to[s]][CNT_CUT_ERROR] - counts_before[to[s]][CNT_CUT_ERROR];
        longint flushed = boundary_count[to[s]][CNT_CUT_FLUSH] - counts_before[to[s]][CNT_CUT_FLUSH];
        for (int side = SEEN_TX; side <= SEEN_PMAC_TX; side++)
          for (int i = marks[side][to[s]]; i < cut_seen[side][to[s]].size(); i++)
            if (cut_seen[side][to[s]][i].tuser) begin
              copy = cut_seen[side][to[s]][i];
              errored_copies++;
            end
        started = errored_copies > 0;
        check(errored_copies <= 1, $sformatf("%s: %0d copies end with tuser, one frame was errored", what,
                                             errored_copies));
        if (started) begin
          errors_seen++;
          $display("%s: copy of the oversize frame ended after %0d bytes%0s", what, copy.len - END_BEAT_BYTES,
                   copy.tuser ? " with tuser" : "");
          check(copy.tuser && copy.len - END_BEAT_BYTES <= BOUNDARY_MAX_LEN,
                $sformatf("%s: oversize copy sent as %0d bytes %0s tuser, at most %0d bytes and an end beat expected",
                          what, copy.len, copy.tuser ? "with" : "without", BOUNDARY_MAX_LEN));
        end else begin
          flushes++;
        end
        if (long_pause && quarter)
          check(started, $sformatf("%s: the copy of the oversize frame never started", what));
        else if (!long_pause && !quarter && port_gbps(from[s]) == 10)
          check(!started, $sformatf("%s: the copy of the oversize frame started within the start rule's wait",
                                    what));
        check(ended == longint'(started) && flushed == longint'(!started),
              $sformatf("%s: CUT_ERROR counts %0d and CUT_FLUSH %0d, the copy %0s", what, ended, flushed,
                        started ? "ended early" : "was never sent"));
        check(boundary_count[to[s]][CNT_UNDERRUN] == counts_before[to[s]][CNT_UNDERRUN],
              $sformatf("%s: UNDERRUN counts %0d with every stored byte written", what,
                        boundary_count[to[s]][CNT_UNDERRUN] - counts_before[to[s]][CNT_UNDERRUN]));
        check(boundary_count[to[s]][CNT_CUT_TX] - counts_before[to[s]][CNT_CUT_TX] == 1,
              $sformatf("%s: CUT_TX counts %0d, one frame of %0d bytes expected", what,
                        boundary_count[to[s]][CNT_CUT_TX] - counts_before[to[s]][CNT_CUT_TX], BOUNDARY_AFTER_LEN));
        check(boundary_count[from[s]][COUNT_OVERSIZE] - counts_before[from[s]][COUNT_OVERSIZE] == 1,
              $sformatf("%s: port %0d counts %0d oversize frames, one expected", what, from[s],
                        boundary_count[from[s]][COUNT_OVERSIZE] - counts_before[from[s]][COUNT_OVERSIZE]));
        foreach (short_tags[s][i]) check_sent_whole(short_to[s], short_tags[s][i], 64, what);
        check_sent_whole(to[s], after_tags[s][0], BOUNDARY_AFTER_LEN, what);
        check_sent_whole(to[s], after_tags[s][1], 64, what);
      end
      check(gg_model_cut_frames() - cut_frames_before == 2 * $size(from),
            $sformatf("%0d short frames ahead: %0d frames cut through, %0d expected", ahead,
                      gg_model_cut_frames() - cut_frames_before, 2 * $size(from)));
    end
  $display("oversize frames stopped at 256 bytes: %0d copies ended early, %0d flushed", errors_seen, flushes);
  regs.set_max_frame_len(FULL_MAX_LEN);
  check_cell_capacity("after frames stopped at a cell boundary");
endtask

// Class 3 gets a maximum SDU of exactly MAX_FRAME_LEN and a gate that is open
// in every entry, class 2 one byte less. Class 3 stays in the mask, and its
// longest frames are cut through whole, with a tag inserted or rewritten.
task automatic cut_boundary_sdu(int from[2], int to[2]);
  /*verilator no_inline_task*/
  int gates[2] = '{8'hff, 8'h0c};
  longint intervals[2] = '{1000, 1000};
  int ports[$], to_ports[$], tags[2][$], lens[2][$], total = 0;
  longint counts_before[16][COUNT_KINDS], cut_frames_before;
  logic [7:0] with_sdu = EN_TAS ? 8'h9b : 8'h9f, longer_max = EN_TAS ? 8'h93 : 8'h9f;
  foreach (from[s]) begin
    ports.push_back(from[s]);
    ports.push_back(to[s]);
    to_ports.push_back(to[s]);
  end
  cut_vlans();
  foreach (from[s]) regs.table_write(TBL_PORT_IN, from[s], port_in_entry(VID_INSERT, SDU_CLASS, 1'b1, 1'b1));
  foreach (to[s]) begin
    regs.table_write(TBL_TAS_MAXSDU, to[s] * 8 + SDU_CLASS, tas_maxsdu_entry(FULL_MAX_LEN));
    regs.table_write(TBL_TAS_MAXSDU, to[s] * 8 + SDU_CLASS - 1, tas_maxsdu_entry(FULL_MAX_LEN - 1));
  end
  boundary_mask_check(to_ports, with_sdu, "maximum SDU of MAX_FRAME_LEN");

  // one byte more takes class 3 out, and the old length puts it back
  regs.set_max_frame_len(FULL_MAX_LEN + 1);
  boundary_mask_check(to_ports, longer_max, "MAX_FRAME_LEN above the maximum SDU");
  regs.set_max_frame_len(FULL_MAX_LEN);
  boundary_mask_check(to_ports, with_sdu, "MAX_FRAME_LEN restored");

  if (EN_TAS) begin
    longint base = tas_base_after(20_000);
    foreach (to[s]) tas_program(to[s], base, 2000, gates, intervals);
    while (ptp_ns(cycle) < base) @(posedge clk);
  end

  boundary_read_counts(ports);
  counts_before = boundary_count;
  cut_frames_before = gg_model_cut_frames();
  foreach (from[s])
    for (int n = 0; n < (port_gbps(from[s]) == 10 ? 8 : 4); n++) begin
      int tag, edit = n % 2 ? EDIT_REWRITE : EDIT_INSERT;
      gg_frame frame = edit_frame(from[s], mac_of(to[s]), FULL_MAX_LEN, edit, SDU_CLASS, tag);
      frame.gap = 100;
      send(from[s], frame);
      cut_mark(tag);
      u_tas_mon.name_class(tag, SDU_CLASS);
      tags[s].push_back(tag);
      lens[s].push_back(edit == EDIT_INSERT ? FULL_MAX_LEN + 4 : FULL_MAX_LEN);
      total++;
    end
  drain();
  boundary_read_counts(ports);

  foreach (to[s]) begin
    string what = $sformatf("class %0d at %0d Gb/s", SDU_CLASS, port_gbps(to[s]));
    longint sent = boundary_count[to[s]][CNT_CUT_TX] - counts_before[to[s]][CNT_CUT_TX];
    foreach (tags[s][i]) begin
      check_sent_whole(to[s], tags[s][i], lens[s][i], what);
      check(started_before_end(to[s], tags[s][i]),
            $sformatf("%s: frame %08h of %0d bytes did not leave before its end", what, tags[s][i], FULL_MAX_LEN));
    end
    check(sent == tags[s].size(), $sformatf("%s: CUT_TX counts %0d of %0d frames", what, sent, tags[s].size()));
    for (int kind = CNT_CUT_ERROR; kind < CUT_KINDS; kind++)
      check(boundary_count[to[s]][kind] == counts_before[to[s]][kind],
            $sformatf("%s: cut-through kind %0d counts %0d", what, kind,
                      boundary_count[to[s]][kind] - counts_before[to[s]][kind]));
    check(boundary_count[to[s]][COUNT_GATE_DROP] == counts_before[to[s]][COUNT_GATE_DROP],
          $sformatf("%s: TX_GATE_DROP counts %0d", what,
                    boundary_count[to[s]][COUNT_GATE_DROP] - counts_before[to[s]][COUNT_GATE_DROP]));
  end
  check(gg_model_cut_frames() - cut_frames_before == total,
        $sformatf("%0d of %0d frames of the class cut through", gg_model_cut_frames() - cut_frames_before, total));
endtask

task automatic test_cut_boundary();
  /*verilator no_inline_task*/
  int from[3] = '{NUM_PORTS - 5, 0, NUM_PORTS - 3};
  int to[3] = '{NUM_PORTS - 4, 1, 2};
  int short_to[3] = '{NUM_PORTS - 4, 1, 3};
  int sdu_from[2] = '{from[0], from[1]};
  int sdu_to[2] = '{to[0], to[1]};
  bring_up();
  learn_stations();
  cut_setup(network_mask());
  cut_boundary_oversize(from, to, short_to);
  cut_boundary_sdu(sdu_from, sdu_to);
endtask

// Copies whose frame stops being stored on a cell boundary. Port 0 sends a
// 1,262-byte frame to port 6 at one beat per cycle and pauses after a given
// number of bytes, long enough for the reception bound to end the frame, or
// the frame turns oversize right after 1,024 stored bytes at a MAX_FRAME_LEN
// of 1,027 or 1,024. Ports 0, 3 and 6 run at 10 Gb/s here, as TBL_PORT_OUT
// has them at reset. A copy that has sent every stored beat before its end is
// known must still be counted once, release its cells and let the next frames
// go. Each case closes with a 200-byte frame from port 0 and one of 100 to
// 500 bytes from port 3, but the last, whose copy must be counted with no
// frame behind it.
localparam int CELL_END_FROM = 0;
localparam int CELL_END_TO = 6;
localparam int CELL_END_OTHER = 3;
localparam int CELL_END_LEN = 1262;
localparam int CELL_END_AFTER_LEN = 200;
// past the reception bound of 1,044 cycles at 1,518 bytes
localparam int CELL_END_BOUND_PAUSE = 1300;
// within the bound of about 918 cycles at 1,024 and 1,027 bytes, and long
// enough for the copy to send every cell shown written
localparam int CELL_END_SHORT_PAUSE = 400;
localparam int CELL_END_WAIT = 20000;
localparam int CELL_END_BEAT_BYTES = 8;

typedef struct {
  longint cut[CUT_KINDS];
  longint tx;
  longint tx_octets;
  longint refused;
  longint gate_drop;
  longint bound;
  longint rx_error;
  longint rx_error_octets;
  longint oversize;
} cell_end_counts_t;

task automatic cell_end_read(output cell_end_counts_t counts);
  /*verilator no_inline_task*/
  longint octets;
  regs.snapshot();
  for (int kind = 0; kind < CUT_KINDS; kind++) regs.cut_counter(CELL_END_TO, kind, counts.cut[kind], octets);
  regs.port_counter(CELL_END_TO, CNT_TX, counts.tx, counts.tx_octets);
  regs.port_counter(CELL_END_TO, CNT_REFUSED, counts.refused, octets);
  regs.port_counter(CELL_END_TO, CNT_TX_GATE_DROP, counts.gate_drop, octets);
  regs.cut_counter(CELL_END_FROM, CNT_RX_BOUND, counts.bound, octets);
  regs.port_counter(CELL_END_FROM, int'(DROP_RX_ERROR), counts.rx_error, counts.rx_error_octets);
  regs.port_counter(CELL_END_FROM, int'(DROP_RX_OVERSIZE), counts.oversize, octets);
endtask

function automatic void cell_end_expect(longint first, longint last, longint expected, string name, string what);
  check(last - first == expected, $sformatf("%s: %s counts %0d, expected %0d", what, name, last - first, expected));
endfunction

// One case. The frame pauses for `pause` cycles after `stored` bytes, and
// either the bound ends it in the pause or its next beat is oversize at
// MAX_FRAME_LEN `max_len`. Returns whether both closing frames left port 6.
task automatic cell_end_case(bit by_bound, int max_len, int stored, int pause, output bit sent_on);
  /*verilator no_inline_task*/
  int tag, after_tag, other_tag, other_len = $urandom_range(500, 100), waited = 0, sent_before, body;
  int mark = cut_seen[SEEN_TX][CELL_END_TO].size(), errored_copies = 0;
  bit started = stored >= 2 * CELL_BYTES;
  bit underrun = started && pause > 0;

  // Before the end is known the frontier shows a full cell only once the next
  // cell was taken at its last beat, which a frame that reaches MAX_FRAME_LEN
  // there does not do.
  int shown = (stored < max_len ? stored : stored - 1) / CELL_BYTES * CELL_BYTES;
  longint cut_before = gg_model_cut_frames(), bound_cycle = -1;
  longint wanted_tx = 1 + longint'(other_len >= CUT_MIN_BYTES);
  string what = by_bound ? $sformatf("bound after %0d bytes", stored) :
                           $sformatf("MAX_FRAME_LEN %0d, pause of %0d cycles", max_len, pause);
  cell_end_counts_t at_start, at_end;
  cut_seen_t rx, copy;
  gg_frame frame;
  cell_end_read(at_start);

  frame = plain_frame(CELL_END_FROM, mac_of(CELL_END_TO), CELL_END_LEN, tag);
  frame.pause_at = stored;
  frame.pause_cycles = pause;
  sent_before = rx_drv[CELL_END_FROM].sent;
  send(CELL_END_FROM, frame);
  frame = plain_frame(CELL_END_FROM, mac_of(CELL_END_TO), CELL_END_AFTER_LEN, after_tag);
  frame.gap = 5;
  send(CELL_END_FROM, frame);

  // the other port's frame starts about five cycles after the long one ends
  while (rx_drv[CELL_END_FROM].sent == sent_before && waited < CELL_END_WAIT) begin
    @(posedge clk);
    waited++;
  end
  frame = plain_frame(CELL_END_OTHER, mac_of(CELL_END_TO), other_len, other_tag);
  frame.gap = 4;
  send(CELL_END_OTHER, frame);

  cut_wait_tx(CELL_END_TO, after_tag, CELL_END_WAIT);
  cut_wait_tx(CELL_END_TO, other_tag, CELL_END_WAIT);
  sent_on = cut_tx_of(CELL_END_TO, after_tag, copy) && cut_tx_of(CELL_END_TO, other_tag, copy);
  while (!drivers_idle()) @(posedge clk);
  repeat (500) @(posedge clk);
  cell_end_read(at_end);

  // the long frame was cut through, and so was every closing frame of 129 bytes or more
  check(gg_model_cut_frames() - cut_before == 1 + wanted_tx,
        $sformatf("%s: %0d frames cut through, %0d expected", what, gg_model_cut_frames() - cut_before,
                  1 + wanted_tx));

  // the copy as port 6 sent it, the one frame of the case that ends with tuser
  if (!cut_rx_of(tag, rx)) fail($sformatf("%s: frame %08h not seen at port %0d", what, tag, CELL_END_FROM));
  else if (by_bound) bound_cycle = gg_model_cut_bound_cycle(CELL_END_FROM, rx.first);
  for (int i = mark; i < cut_seen[SEEN_TX][CELL_END_TO].size(); i++)
    if (cut_seen[SEEN_TX][CELL_END_TO][i].tuser) errored_copies++;
  check(errored_copies == int'(started),
        $sformatf("%s: %0d copies end with tuser on port %0d, %0d expected", what, errored_copies, CELL_END_TO,
                  started));
  if (!started) begin
    check(!cut_tx_of(CELL_END_TO, tag, copy),
          $sformatf("%s: port %0d sends a copy before the second cell is written", what, CELL_END_TO));
  end else if (!cut_tx_of(CELL_END_TO, tag, copy)) begin
    fail($sformatf("%s: port %0d never starts the copy of frame %08h", what, CELL_END_TO, tag));
  end else begin
    body = (copy.len - 1) / CELL_END_BEAT_BYTES * CELL_END_BEAT_BYTES;
    $display("%s: copy from cycle %0d to %0d, %0d bytes before its end beat, %0s, frame in from %0d to %0d",
             what, copy.first, copy.last, body, copy.tuser ? "tuser" : "no tuser", rx.first, rx.last);
    check(copy.tuser, $sformatf("%s: the copy of %0d bytes ends without tuser", what, copy.len));
    if (underrun) begin
      // every cell shown written left before the end was known
      check(body == shown,
            $sformatf("%s: the copy sent %0d bytes before its end beat, the cells shown written hold %0d", what,
                      body, shown));
      if (by_bound)
        check(copy.last < bound_cycle,
              $sformatf("%s: the copy ends in cycle %0d, not before the bound in cycle %0d", what, copy.last,
                        bound_cycle));
      else
        check(copy.last < rx.first + stored / CELL_END_BEAT_BYTES + pause,
              $sformatf("%s: the copy ends in cycle %0d, not before the oversize beat in cycle %0d", what,
                        copy.last, rx.first + stored / CELL_END_BEAT_BYTES + pause));
    end else begin
      check(body < stored && copy.first < rx.last,
            $sformatf("%s: the copy sent %0d bytes from cycle %0d, its frame ended in cycle %0d", what, body,
                      copy.first, rx.last));
    end
  end

  // counters of the egress port
  $display("%s: port %0d counts CUT_ERROR %0d, UNDERRUN %0d, CUT_FLUSH %0d, CUT_TX %0d, TX %0d", what, CELL_END_TO,
           at_end.cut[CNT_CUT_ERROR] - at_start.cut[CNT_CUT_ERROR],
           at_end.cut[CNT_UNDERRUN] - at_start.cut[CNT_UNDERRUN],
           at_end.cut[CNT_CUT_FLUSH] - at_start.cut[CNT_CUT_FLUSH],
           at_end.cut[CNT_CUT_TX] - at_start.cut[CNT_CUT_TX], at_end.tx - at_start.tx);
  cell_end_expect(at_start.cut[CNT_CUT_ERROR], at_end.cut[CNT_CUT_ERROR], longint'(started), "CUT_ERROR", what);
  cell_end_expect(at_start.cut[CNT_UNDERRUN], at_end.cut[CNT_UNDERRUN], longint'(underrun), "UNDERRUN", what);
  cell_end_expect(at_start.cut[CNT_CUT_FLUSH], at_end.cut[CNT_CUT_FLUSH], longint'(!started), "CUT_FLUSH", what);
  cell_end_expect(at_start.cut[CNT_CUT_TX], at_end.cut[CNT_CUT_TX], wanted_tx, "CUT_TX", what);
  cell_end_expect(at_start.tx, at_end.tx, 2, "TX", what);
  cell_end_expect(at_start.tx_octets, at_end.tx_octets, CELL_END_AFTER_LEN + other_len, "TX octets", what);
  cell_end_expect(at_start.refused, at_end.refused, 0, "REFUSED", what);
  cell_end_expect(at_start.gate_drop, at_end.gate_drop, 0, "TX_GATE_DROP", what);
  check_sent_whole(CELL_END_TO, after_tag, CELL_END_AFTER_LEN, what);
  check_sent_whole(CELL_END_TO, other_tag, other_len, what);

  // counters of the ingress port
  cell_end_expect(at_start.bound, at_end.bound, longint'(by_bound), "RX_BOUND", what);
  cell_end_expect(at_start.rx_error, at_end.rx_error, longint'(by_bound), "RX_ERROR", what);
  cell_end_expect(at_start.rx_error_octets, at_end.rx_error_octets, by_bound ? stored : 0, "RX_ERROR octets", what);
  cell_end_expect(at_start.oversize, at_end.oversize, longint'(!by_bound), "RX_OVERSIZE", what);
endtask

// A copy ended on a cell boundary with no frame behind it. Its outcome must
// be counted once its frame's end is known, not when the port next gets
// traffic.
task automatic cell_end_quiet_case(int stored);
  /*verilator no_inline_task*/
  int tag, sent_before = rx_drv[CELL_END_FROM].sent, waited = 0;
  string what = $sformatf("bound after %0d bytes, nothing behind", stored);
  cell_end_counts_t at_start, at_end;
  gg_frame frame;
  cell_end_read(at_start);
  frame = plain_frame(CELL_END_FROM, mac_of(CELL_END_TO), CELL_END_LEN, tag);
  frame.pause_at = stored;
  frame.pause_cycles = CELL_END_BOUND_PAUSE;
  send(CELL_END_FROM, frame);
  while (rx_drv[CELL_END_FROM].sent == sent_before && waited < CELL_END_WAIT) begin
    @(posedge clk);
    waited++;
  end
  check(waited < CELL_END_WAIT, $sformatf("%s: port %0d never ends the frame", what, CELL_END_FROM));

  // the drain of the rest takes a few hundred cycles at most
  repeat (2000) @(posedge clk);
  cell_end_read(at_end);
  cell_end_expect(at_start.cut[CNT_CUT_ERROR], at_end.cut[CNT_CUT_ERROR], 1, "CUT_ERROR", what);
  cell_end_expect(at_start.cut[CNT_UNDERRUN], at_end.cut[CNT_UNDERRUN], 1, "UNDERRUN", what);
  cell_end_expect(at_start.bound, at_end.bound, 1, "RX_BOUND", what);
endtask

task automatic test_cut_bound_cell();
  /*verilator no_inline_task*/
  int bound_bytes[5] = '{520, 256, 512, 1024, 136};
  int oversize_max[3] = '{1027, 1027, 1024};
  int oversize_pause[3] = '{0, CELL_END_SHORT_PAUSE, CELL_END_SHORT_PAUSE};
  int ports[3] = '{CELL_END_FROM, CELL_END_OTHER, CELL_END_TO};
  bit sent_on = 1'b1;
  int tag;
  bring_up();
  learn_stations(1);
  cut_setup(network_mask());

  // 10 Gb/s MACs, the receive MAC of port 0 at one beat per cycle
  foreach (ports[i]) begin
    config_port_out(ports[i], class_identity, class_identity, 10_000);
    tx_mon[ports[i]].beat_mcycles = 2048;
    tx_mon[ports[i]].line_mcycles = 2048;
  end
  rx_drv[CELL_END_FROM].byte_mcycles = 0;
  rx_drv[CELL_END_OTHER].byte_mcycles = 256;

  // A port that hangs takes every later case with it, so we stop there.
  foreach (bound_bytes[i])
    if (sent_on) cell_end_case(1'b1, FULL_MAX_LEN, bound_bytes[i], CELL_END_BOUND_PAUSE, sent_on);
  foreach (oversize_max[i]) begin
    if (!sent_on) break;
    regs.set_max_frame_len(oversize_max[i]);
    repeat (20) @(posedge clk);
    cell_end_case(1'b0, oversize_max[i], oversize_max[i] / CELL_BYTES * CELL_BYTES, oversize_pause[i], sent_on);
  end
  regs.set_max_frame_len(FULL_MAX_LEN);
  if (sent_on) begin
    repeat (20) @(posedge clk);
    cell_end_quiet_case(512);
  end
  if (!sent_on) begin
    fail($sformatf("port %0d stopped sending, the later cases and the cell count were not run", CELL_END_TO));
    return;
  end

  // the port still forwards, and every cell is free again
  send(CELL_END_OTHER, plain_frame(CELL_END_OTHER, mac_of(CELL_END_TO), 1000, tag));
  cut_wait_tx(CELL_END_TO, tag, CELL_END_WAIT);
  check_sent_whole(CELL_END_TO, tag, 1000, "after the cases");
  check_cell_capacity("after copies ended on a cell boundary");
endtask

task automatic run_cut_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "cut_latency": test_cut_latency();
    "cut_line_rate": test_cut_line_rate();
    "cut_lookup": test_cut_lookup();
    "cut_reuse": test_cut_reuse();
    "cut_underrun": test_cut_underrun();
    "cut_gate": test_cut_gate();
    "cut_multicast": test_cut_multicast();
    "cut_order": test_cut_order();
    "cut_toggle": test_cut_toggle();
    "cut_preempt": test_cut_preempt();
    "cut_boundary": test_cut_boundary();
    "cut_bound_cell": test_cut_bound_cell();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask

function automatic bit is_cut_test(string name);
  return name inside {"cut_latency", "cut_line_rate", "cut_lookup", "cut_reuse", "cut_underrun", "cut_gate",
                      "cut_multicast", "cut_order", "cut_toggle", "cut_preempt", "cut_boundary",
                      "cut_bound_cell"};
endfunction
