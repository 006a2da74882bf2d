// Replication and elimination unit testbench against its own model
module tb_frer;
  import gg_pkg::*;
  import gg_psfp_pkg::*;
  import frer_model_pkg::*;

  parameter int NUM_INST = 512;
  parameter bit EN_FRER = 1'b1;

  localparam int NUM_FUNCS = NUM_INST / 2;
  localparam int COMPOUNDS = 4;
  localparam int STREAMS = 11;
  localparam int GENS = 3;
  localparam int SWEEP_GAP = 7;
  localparam longint MS_UNITS = longint'(MS_TIME);

  logic clk;
  logic rst_n;
  logic frer_init_done;
  logic [MS_W-1:0] tb_ms_count;
  gg_time_t tb_ms_time;
  gg_item_t lkp_item;
  psfp_stage_t stage_drive;
  psfp_stage_t stage_s1;
  psfp_stage_t stage_s2;
  psfp_stage_t out_stage;
  logic stream_en;
  logic stream_en_s2;
  logic evt_valid;
  gg_frer_evt_t evt;
  logic latent;
  gg_rsp_t rsp;

  gg_frer #(
      .NUM_INST(NUM_INST),
      .EN_FRER (EN_FRER)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .frer_init_done     (frer_init_done),
      .tb_ms_count        (tb_ms_count),
      .tb_ms_time         (tb_ms_time),
      .lkp_psfp_item      (lkp_item),
      .psfp_frer_stage    (stage_s2),
      .frer_psfp_stage    (out_stage),
      .frer_psfp_stream_en(stream_en),
      .frer_csr_evt_valid (evt_valid),
      .frer_csr_evt       (evt),
      .frer_csr_latent    (latent),
      .frer_csr_rsp       (rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  frer_model model;

  // Local time without the wrap, and the millisecond count gg_tb would keep
  longint unsigned now_u;
  longint unsigned ms_count_u;
  longint unsigned step_max;
  longint unsigned ref_drive;
  longint unsigned ref_s1;
  longint unsigned ref_s2;

  // Results worked out by hand for the directed items, carried beside them
  typedef struct packed {
    logic valid;
    gg_drop_e drop;
    logic evt_valid;
    logic passed;
    logic discarded;
    logic out_of_order;
    logic rogue;
    logic tagless;
    logic reset;
    logic latent_reset;
    logic [FRER_LOST_W-1:0] lost;
    logic latent;
    logic seq_check;
    logic [SEQ_W-1:0] seq;
  } hand_t;

  hand_t hand_next;
  hand_t hand_drive;
  hand_t hand_s1;
  hand_t hand_s2;
  bit exact_frames;
  int hand_checked;

  always @(posedge clk) begin
    stage_s1 <= stage_drive;
    stage_s2 <= stage_s1;
    ref_s1 <= ref_drive;
    ref_s2 <= ref_s1;
    hand_s1 <= hand_drive;
    hand_s2 <= hand_s1;
    now_u <= now_u + longint'($urandom_range(int'(step_max)));
    while ((ms_count_u + 1) * MS_UNITS <= now_u) begin
      ms_count_u = ms_count_u + 1;
    end
    tb_ms_count <= MS_W'(ms_count_u);
    tb_ms_time  <= TIME_W'(ms_count_u * MS_UNITS);
  end

  // Compound streams: two member streams each, one recovery function
  int recov_func[COMPOUNDS];
  int gen_func[GENS];
  int stream_id[STREAMS];
  bit [15:0] next_seq[COMPOUNDS];
  int pending_stream[COMPOUNDS][$];
  int pending_seq[COMPOUNDS][$];
  bit pending_tag[COMPOUNDS][$];
  int paused_until[COMPOUNDS];
  bit path_cut[COMPOUNDS];
  int cycle;
  int since_sweep;
  int sweep_next;
  int last_frame_func;
  int errors;
  int checked;

  // Scenario counts of the testbench itself
  int adjacent_same_func;
  int commit_next_to_frame;
  int reads[3];

  function automatic bit [127:0] random_cfg();
    gg_frer_recov_cfg_t c;
    int lens[8] = '{2, 3, 4, 5, 8, 16, 31, 32};
    c = gg_frer_recov_cfg_t'({$urandom, $urandom, $urandom, $urandom});
    c.match_alg = $urandom_range(4) == 0;
    c.take_no_seq = $urandom_range(1);
    c.latent_en = $urandom_range(4) != 0;
    c.sq_en = $urandom_range(1);
    c.history_len = $urandom_range(1) ? 6'(lens[$urandom_range(7)]) : 6'($urandom_range(32, 2));
    c.reset_timeout = $urandom_range(4) == 0 ? 16'd0 : 16'($urandom_range(8, 1));
    c.latent_paths = $urandom_range(3) == 0 ? 8'($urandom_range(3, 1)) : 8'd2;
    c.latent_threshold = 32'($signed($urandom_range(13)) - 3);
    c.latent_test_period = 16'($urandom_range(8, 1));
    c.latent_reset_period = 16'($urandom_range(40, 4));
    return 128'(c);
  endfunction

  function automatic gg_item_t blank_item(gg_item_e kind);
    gg_item_t item;
    item = '0;
    for (int w = 0; w < $bits(gg_item_t); w += 32) begin
      item[w+:32] = $urandom;
    end
    item.kind = kind;
    item.now = TIME_W'(now_u);
    item.eof.header = 1'b0;
    item.fwd.cut = 1'b0;
    return item;
  endfunction

  // One item in the entry cycle, with the drop code it has two cycles later
  task automatic drive(gg_item_t item, gg_drop_e late_drop, longint unsigned ref_time);
    lkp_item = item;
    stage_drive = '{item: item, metered: $urandom_range(1), meter_id: INST_W'($urandom)};
    if (item.kind == ITEM_FRAME && late_drop != DROP_NONE) begin
      stage_drive.item.eof.drop = late_drop;
    end
    ref_drive  = ref_time;
    hand_drive = hand_next;
    hand_next  = '0;
  endtask

  task automatic command(gg_cmd_op_e op, gg_table_e table_id, int index, logic [255:0] data);
    gg_item_t item;
    item = blank_item(ITEM_CMD);
    item.cmd = '{op: op, table_id: table_id, index: CMD_INDEX_W'(index), data: data};
    if (op == CMD_READ) begin
      reads[table_id-TBL_FRER_STREAM]++;
    end
    drive(item, DROP_NONE, now_u);
  endtask

  task automatic frame(int stream_index, bit hit, bit has_tag, bit [15:0] seq);
    gg_item_t item;
    longint unsigned lag;
    gg_drop_e late_drop;
    item = blank_item(ITEM_FRAME);
    lag  = exact_frames ? 0 : longint'($urandom_range(int'(MS_UNITS / 4)));
    if (lag > now_u) lag = now_u;
    item.eof.t_eof = TIME_W'(now_u - lag);
    item.eof.drop = DROP_NONE;
    late_drop = DROP_NONE;
    case (exact_frames ? 99 : $urandom_range(
        24
    ))
      0: item.eof.drop = DROP_RX_ERROR;
      1: late_drop = DROP_GATE;
      2: late_drop = DROP_SDU;
      3: item.eof.header = 1'b1;
      4: item.fwd.cut = 1'b1;
      default: ;
    endcase
    item.fwd.stream_hit = hit;
    item.fwd.stream = INST_W'(stream_index);
    // Header items and cut EOF records come with the FRER fields clear
    if (item.eof.header || item.fwd.cut) begin
      item.fwd.frer_en = 1'b0;
      item.fwd.seq_valid = 1'b0;
      item.fwd.seq = '0;
      item.fwd.encode_mask = '0;
      item.fwd.sq_en = 1'b0;
      item.fwd.sq = '0;
    end
    item.eof.hdr.rtag = has_tag;
    item.eof.hdr.rtag_seq = seq;
    drive(item, late_drop, now_u - lag);
  endtask

  task automatic sweep_op(int index);
    gg_item_t item;
    item = blank_item(ITEM_SWEEP);
    item.sweep_index = CMD_INDEX_W'(index);
    drive(item, DROP_NONE, now_u);
    since_sweep = 0;
  endtask

  task automatic nop();
    drive(blank_item(ITEM_NOP), DROP_NONE, now_u);
  endtask

  function automatic bit [47:0] stream_entry(int s);
    gg_frer_stream_t entry;
    entry = gg_frer_stream_t'(48'({$urandom, $urandom}));
    entry.recov_en = 1'b0;
    entry.gen_en = 1'b0;
    if (s < 2 * COMPOUNDS) begin
      entry.recov_en   = 1'b1;
      entry.recov_func = FRER_FUNC_W'(recov_func[s/2]);
      if (s / 2 == 1) begin
        entry.gen_en   = 1'b1;
        entry.gen_func = FRER_FUNC_W'(gen_func[0]);
      end
    end else if (s < 2 * COMPOUNDS + 2) begin
      entry.gen_en   = 1'b1;
      entry.gen_func = FRER_FUNC_W'(gen_func[s-2*COMPOUNDS+1]);
    end
    return 48'(entry);
  endfunction

  task automatic configure();
    for (int s = 0; s < STREAMS; s++) begin
      @(negedge clk);
      command(CMD_WRITE, TBL_FRER_STREAM, stream_id[s], 256'(stream_entry(s)));
    end
    for (int c = 0; c < COMPOUNDS; c++) begin
      @(negedge clk);
      command(CMD_WRITE, TBL_FRER_RECOV, recov_func[c], {128'($urandom), random_cfg()});
    end
    for (int g = 0; g < GENS; g++) begin
      @(negedge clk);
      command(CMD_WRITE, TBL_FRER_GEN, gen_func[g], {240'($urandom), 16'(65530 + g)});
    end
  endtask

  // Copies of the next number of a compound stream, on the paths that are up
  function automatic void emit(int c);
    int roll;
    roll = $urandom_range(99);
    if (roll < 2) begin
      next_seq[c] += 16'($urandom_range(60000, 40));
    end
    if (roll >= 2 && roll < 5) begin
      pending_stream[c].push_back(2 * c + $urandom_range(1));
      pending_seq[c].push_back(0);
      pending_tag[c].push_back(1'b0);
      return;
    end
    if (roll >= 5 && roll < 9) begin
      next_seq[c] += 16'($urandom_range(6, 1));
    end
    for (int p = 0; p < 2; p++) begin
      if (p == 1 && path_cut[c]) continue;
      if ($urandom_range(19) == 0) continue;
      pending_stream[c].push_back(2 * c + p);
      pending_seq[c].push_back(next_seq[c]);
      pending_tag[c].push_back(1'b1);
    end
    next_seq[c] += 1'b1;
  endfunction

  task automatic compound_frame(int c);
    int pick;
    int s;
    while (pending_stream[c].size() == 0) begin
      emit(c);
    end
    pick = $urandom_range(3) == 0 ? $urandom_range(pending_stream[c].size() - 1) : 0;
    s = pending_stream[c][pick];
    frame(stream_id[s], 1'b1, pending_tag[c][pick], 16'(pending_seq[c][pick]));
    pending_stream[c].delete(pick);
    pending_seq[c].delete(pick);
    pending_tag[c].delete(pick);
    if (last_frame_func == recov_func[c]) adjacent_same_func++;
    last_frame_func = recov_func[c];
  endtask

  task automatic random_command();
    int roll;
    int c;
    roll = $urandom_range(99);
    c = $urandom_range(COMPOUNDS - 1);
    if (last_frame_func >= 0 && roll < 15) begin
      // A commit right behind a frame of the same function
      command(CMD_WRITE, TBL_FRER_RECOV, last_frame_func, {128'($urandom), random_cfg()});
      commit_next_to_frame++;
    end else if (roll < 30) begin
      command(CMD_WRITE, TBL_FRER_RECOV, recov_func[c], {128'($urandom), random_cfg()});
    end else if (roll < 40) begin
      command(CMD_WRITE, TBL_FRER_GEN, gen_func[$urandom_range(GENS-1)], {
              240'($urandom), $urandom_range(3) == 0 ? 16'hfffe : 16'($urandom)});
    end else if (roll < 48) begin
      int s;
      s = $urandom_range(STREAMS - 1);
      command(CMD_WRITE, TBL_FRER_STREAM, stream_id[s], 256'(stream_entry(s)));
    end else if (roll < 52) begin
      // Past the end of each table
      case ($urandom_range(
          2
      ))
        0: command(CMD_WRITE, TBL_FRER_STREAM, NUM_INST + $urandom_range(7), 256'($urandom));
        1: command(CMD_WRITE, TBL_FRER_GEN, NUM_FUNCS + $urandom_range(7), 256'($urandom));
        default: command(CMD_WRITE, TBL_FRER_RECOV, NUM_FUNCS + $urandom_range(7), 256'($urandom));
      endcase
    end else if (roll < 60) begin
      case ($urandom_range(
          2
      ))
        0: command(CMD_READ, TBL_FRER_STREAM, $urandom_range(NUM_INST + 3), '0);
        1: command(CMD_READ, TBL_FRER_GEN, $urandom_range(NUM_FUNCS + 3), '0);
        default: command(CMD_READ, TBL_FRER_RECOV, $urandom_range(NUM_FUNCS + 3), '0);
      endcase
    end else begin
      case ($urandom_range(
          2
      ))
        0: command(CMD_READ, TBL_FRER_STREAM, stream_id[$urandom_range(STREAMS-1)], '0);
        1: command(CMD_READ, TBL_FRER_GEN, gen_func[$urandom_range(GENS-1)], '0);
        default: command(CMD_READ, TBL_FRER_RECOV, recov_func[c], '0);
      endcase
    end
  endtask

  task automatic random_item();
    int roll;
    int c;
    since_sweep++;
    roll = $urandom_range(99);
    if (since_sweep >= SWEEP_GAP || roll < 8) begin
      if ($urandom_range(1)) begin
        sweep_op(recov_func[$urandom_range(COMPOUNDS-1)]);
      end else begin
        sweep_op(sweep_next);
        sweep_next = (sweep_next + 1) % NUM_INST;
      end
      last_frame_func = -1;
      return;
    end
    if (roll < 14) begin
      random_command();
      return;
    end
    if (roll < 68) begin
      c = $urandom_range(COMPOUNDS - 1);
      if (cycle >= paused_until[c]) begin
        compound_frame(c);
        return;
      end
    end else if (roll < 76) begin
      int s;
      s = 2 * COMPOUNDS + $urandom_range(STREAMS - 2 * COMPOUNDS - 1);
      frame(stream_id[s], 1'b1, $urandom_range(1), 16'($urandom));
      last_frame_func = -1;
      return;
    end else if (roll < 78) begin
      frame($urandom_range(NUM_INST - 1), 1'b0, $urandom_range(1), 16'($urandom));
      last_frame_func = -1;
      return;
    end
    nop();
    last_frame_func = -1;
  endtask

  // Phases: a compound stream pauses past its timeout, or loses a path
  task automatic phases();
    int c;
    if ($urandom_range(299) == 0) begin
      c = $urandom_range(COMPOUNDS - 1);
      paused_until[c] = cycle + $urandom_range(600, 100);
    end
    if ($urandom_range(999) == 0) begin
      c = $urandom_range(COMPOUNDS - 1);
      path_cut[c] = !path_cut[c];
    end
  endtask

  // Output check, three cycles after the model took the item
  expect_t expected[$];
  hand_t hand_expected[$];

  task automatic check_hand(hand_t h);
    bit ok;
    if (!h.valid) return;
    hand_checked++;
    ok = evt_valid == h.evt_valid && latent == h.latent;
    if (out_stage.item.kind == ITEM_FRAME) begin
      ok &= out_stage.item.eof.drop == h.drop;
    end
    if (h.evt_valid) begin
      ok &= evt.passed == h.passed && evt.discarded == h.discarded &&
          evt.out_of_order == h.out_of_order && evt.rogue == h.rogue &&
          evt.tagless == h.tagless && evt.reset == h.reset &&
          evt.latent_reset == h.latent_reset && evt.lost == h.lost;
    end
    if (h.seq_check) begin
      ok &= out_stage.item.fwd.seq_valid && out_stage.item.fwd.seq == h.seq;
    end
    if (!ok) begin
      errors++;
      $error(
          "cycle %0d: directed item differs from the worked result: drop %0d/%0d event %0d %h latent %0d/%0d seq %0d/%0d",
          cycle, out_stage.item.eof.drop, h.drop, evt_valid, evt, latent, h.latent,
          out_stage.item.fwd.seq, h.seq);
    end
  endtask

  task automatic check_output();
    expect_t e;
    // Nothing can be answered or reported before the first item comes out
    if (expected.size() < FRER_LAT) begin
      if (rsp.valid !== 1'b0 || evt_valid !== 1'b0 || latent !== 1'b0) begin
        errors++;
        $error("cycle %0d: output valid before any item came out", cycle);
      end
      return;
    end
    e = expected.pop_front();
    check_hand(hand_expected.pop_front());
    checked++;
    if (out_stage.item.kind != e.stage.item.kind ||
        (e.stage.item.kind != ITEM_NOP && out_stage !== e.stage)) begin
      errors++;
      if (errors < 10) begin
        $error(
            "cycle %0d: item kind %0d differs: drop %0d/%0d seq_valid %0d/%0d seq %0d/%0d sq_en %0d/%0d frer_en %0d/%0d",
            cycle, e.stage.item.kind, out_stage.item.eof.drop, e.stage.item.eof.drop,
            out_stage.item.fwd.seq_valid, e.stage.item.fwd.seq_valid, out_stage.item.fwd.seq,
            e.stage.item.fwd.seq, out_stage.item.fwd.sq_en, e.stage.item.fwd.sq_en,
            out_stage.item.fwd.frer_en, e.stage.item.fwd.frer_en);
      end
    end
    if (evt_valid !== e.evt_valid || (e.evt_valid && evt !== e.evt)) begin
      errors++;
      if (errors < 10) begin
        $error("cycle %0d: event %0d %h, expected %0d %h", cycle, evt_valid, evt, e.evt_valid,
               e.evt);
      end
    end
    if (latent !== e.latent) begin
      errors++;
      if (errors < 10) $error("cycle %0d: latent pulse %0d, expected %0d", cycle, latent, e.latent);
    end
    if (rsp.valid !== e.rsp.valid || rsp.data !== e.rsp.data) begin
      errors++;
      if (errors < 10) begin
        $error("cycle %0d: read answer %0d %h, expected %0d %h", cycle, rsp.valid, rsp.data,
               e.rsp.valid, e.rsp.data);
      end
    end
  endtask

  // The model takes each item in the cycle it reaches the unit
  always @(posedge clk) stream_en_s2 <= stream_en;

  always @(negedge clk) begin
    if (rst_n) begin
      check_output();
      if (stream_en_s2 !== model.stream_en(stage_s2.item)) begin
        errors++;
        if (errors < 10) begin
          $error("cycle %0d: FRER use of the stream %0d, expected %0d", cycle, stream_en_s2,
                 model.stream_en(stage_s2.item));
        end
      end
      expected.push_back(model.step(stage_s2, ref_s2));
      hand_expected.push_back(hand_s2);
    end else begin
      expected.delete();
      hand_expected.delete();
    end
  end

  task automatic start();
    int init_cycles;
    nop();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    model.reset();
    rst_n = 1'b1;
    init_cycles = 0;
    while (!frer_init_done) begin
      @(posedge clk);
      init_cycles++;
      @(negedge clk);
      nop();
    end
    if (init_cycles != INIT_MIN_CYCLES) begin
      errors++;
      $error("init took %0d cycles", init_cycles);
    end
    for (int c = 0; c < COMPOUNDS; c++) begin
      pending_stream[c].delete();
      pending_seq[c].delete();
      pending_tag[c].delete();
      paused_until[c] = 0;
      path_cut[c] = 1'b0;
      next_seq[c] = (c == 0) ? 16'd65520 : 16'($urandom);
    end
    last_frame_func = -1;
    configure();
  endtask

  function automatic void pick_ids();
    int used[int];
    recov_func[0] = 0;
    recov_func[1] = NUM_FUNCS - 1;
    for (int c = 2; c < COMPOUNDS; c++) begin
      do
      recov_func[c] = $urandom_range(NUM_FUNCS - 1);
      while (recov_func[c] == 0 || recov_func[c] == NUM_FUNCS - 1 ||
             (c == 3 && recov_func[c] == recov_func[2]));
    end
    for (int g = 0; g < GENS; g++) begin
      gen_func[g] = (g == 0) ? NUM_FUNCS - 1 : g - 1;
    end
    stream_id[0] = 0;
    stream_id[1] = NUM_INST - 1;
    used[0] = 1;
    used[NUM_INST-1] = 1;
    for (int s = 2; s < STREAMS; s++) begin
      do stream_id[s] = $urandom_range(NUM_INST - 1); while (used.exists(stream_id[s]));
      used[stream_id[s]] = 1;
    end
  endfunction

  // Directed cases with results worked out by hand
  function automatic void expect_frame(gg_drop_e drop, bit passed = 0, bit discarded = 0,
                                       bit out_of_order = 0, bit rogue = 0, bit tagless = 0,
                                       bit reset = 0, int lost = 0);
    hand_next = '0;
    hand_next.valid = 1'b1;
    hand_next.drop = drop;
    hand_next.evt_valid = passed || discarded || rogue || tagless;
    hand_next.passed = passed;
    hand_next.discarded = discarded;
    hand_next.out_of_order = out_of_order;
    hand_next.rogue = rogue;
    hand_next.tagless = tagless;
    hand_next.reset = reset;
    hand_next.lost = FRER_LOST_W'(lost);
  endfunction

  function automatic void expect_sweep(bit reset, bit latent_reset, bit latent);
    hand_next = '0;
    hand_next.valid = 1'b1;
    hand_next.evt_valid = reset || latent_reset;
    hand_next.reset = reset;
    hand_next.latent_reset = latent_reset;
    hand_next.latent = latent;
  endfunction

  function automatic void expect_number(gg_drop_e drop, bit [15:0] seq);
    hand_next = '0;
    hand_next.valid = 1'b1;
    hand_next.drop = drop;
    hand_next.seq_check = 1'b1;
    hand_next.seq = seq;
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      nop();
    end
  endtask

  // Local time stands still at the start of millisecond ms
  task automatic set_ms(longint unsigned ms);
    idle(FRER_LAT + 3);
    now_u = ms * MS_UNITS;
    idle(2);
  endtask

  task automatic dframe(int s, bit has_tag, int seq, gg_drop_e early = DROP_NONE,
                        gg_drop_e late = DROP_NONE);
    gg_item_t item;
    @(negedge clk);
    item = blank_item(ITEM_FRAME);
    item.eof.t_eof = TIME_W'(now_u);
    item.eof.drop = early;
    item.fwd.stream_hit = 1'b1;
    item.fwd.stream = INST_W'(stream_id[s]);
    item.eof.hdr.rtag = has_tag;
    item.eof.hdr.rtag_seq = 16'(seq);
    drive(item, late, now_u);
  endtask

  task automatic dcommand(gg_cmd_op_e op, gg_table_e table_id, int index, logic [255:0] data);
    @(negedge clk);
    command(op, table_id, index, data);
  endtask

  task automatic dsweep(int index);
    @(negedge clk);
    sweep_op(index);
  endtask

  task automatic directed();
    gg_frer_recov_cfg_t c;
    longint unsigned m0;
    int f;
    int f2;
    f = recov_func[0];
    f2 = recov_func[2];
    step_max = 0;
    exact_frames = 1'b1;
    m0 = ms_count_u + 2;
    set_ms(m0);

    // Vector recovery, HL = 4, two paths, threshold 1, timeout 3 ms
    c = '0;
    c.history_len = 6'd4;
    c.reset_timeout = 16'd3;
    c.latent_en = 1'b1;
    c.latent_paths = 8'd2;
    c.latent_threshold = 32'd1;
    c.latent_test_period = 16'd2;
    c.latent_reset_period = 16'd5;
    c.sq_en = 1'b1;
    c.sq = 4'd5;
    dcommand(CMD_WRITE, TBL_FRER_RECOV, f, 256'(c));
    expect_frame(DROP_NONE, .passed(1));
    dframe(0, 1, 100);
    expect_frame(DROP_FRER_DUP, .discarded(1));
    dframe(1, 1, 100);
    expect_frame(DROP_NONE, .passed(1), .out_of_order(1), .lost(2));
    dframe(0, 1, 102);
    expect_frame(DROP_NONE, .passed(1), .out_of_order(1));
    dframe(1, 1, 101);
    expect_frame(DROP_FRER_DUP, .discarded(1));
    dframe(0, 1, 101);
    expect_frame(DROP_FRER_ROGUE, .rogue(1));
    dframe(0, 1, 106);
    expect_frame(DROP_NONE, .passed(1), .out_of_order(1), .lost(1));
    dframe(1, 1, 105);
    expect_frame(DROP_FRER_ROGUE, .rogue(1));
    dframe(0, 1, 98);
    expect_frame(DROP_FRER_NOSEQ, .tagless(1));
    dframe(0, 0, 0);
    expect_frame(DROP_RX_ERROR);
    dframe(0, 1, 106, DROP_RX_ERROR);
    expect_frame(DROP_GATE);
    dframe(1, 1, 106, DROP_NONE, DROP_GATE);
    expect_frame(DROP_NONE, .passed(1));
    dframe(1, 1, 106);
    dcommand(CMD_READ, TBL_FRER_RECOV, f, '0);

    // Latent difference 5 - 2 = 3 is above 1 at the test deadline m0 + 2
    set_ms(m0 + 2);
    expect_sweep(0, 0, 1);
    dsweep(f);

    // The timer runs out at m0 + 3 for the first copy, the second is a duplicate
    set_ms(m0 + 3);
    expect_frame(DROP_NONE, .passed(1), .reset(1));
    dframe(0, 1, 107);
    expect_frame(DROP_FRER_DUP, .discarded(1));
    dframe(1, 1, 107);

    // The sweep resets at last pass + timeout + 2, not a millisecond earlier;
    // at m0 + 7 both latent deadlines have passed and the test comes first
    set_ms(m0 + 7);
    expect_sweep(0, 1, 1);
    dsweep(f);
    set_ms(m0 + 8);
    expect_sweep(1, 0, 0);
    dsweep(f);
    expect_frame(DROP_NONE, .passed(1));
    dframe(0, 1, 50);

    // A commit right behind a frame, and a frame right behind the commit
    expect_frame(DROP_NONE, .passed(1), .out_of_order(1), .lost(2));
    dframe(1, 1, 52);
    dcommand(CMD_WRITE, TBL_FRER_RECOV, f, 256'(c));
    expect_frame(DROP_NONE, .passed(1));
    dframe(0, 1, 52);
    expect_frame(DROP_FRER_DUP, .discarded(1));
    dframe(1, 1, 52);

    // Match recovery with tagless frames passed
    c = '0;
    c.match_alg = 1'b1;
    c.take_no_seq = 1'b1;
    c.history_len = 6'd2;
    dcommand(CMD_WRITE, TBL_FRER_RECOV, f2, 256'(c));
    expect_frame(DROP_NONE, .passed(1));
    dframe(4, 1, 7);
    expect_frame(DROP_FRER_DUP, .discarded(1));
    dframe(5, 1, 7);
    expect_frame(DROP_NONE, .passed(1), .out_of_order(1));
    dframe(4, 1, 9);
    expect_frame(DROP_NONE, .passed(1), .out_of_order(1));
    dframe(5, 1, 8);
    expect_frame(DROP_FRER_DUP, .discarded(1));
    dframe(4, 1, 8);
    expect_frame(DROP_NONE, .passed(1), .tagless(1));
    dframe(5, 0, 0);
    expect_frame(DROP_NONE, .passed(1), .out_of_order(1));
    dframe(4, 1, 10);
    expect_frame(DROP_NONE, .passed(1));
    dframe(5, 1, 11);

    // Generation wraps, skips dropped frames and takes a new value at once
    dcommand(CMD_WRITE, TBL_FRER_GEN, gen_func[1], 256'(16'hffff));
    expect_number(DROP_NONE, 16'hffff);
    dframe(2 * COMPOUNDS, 0, 0);
    expect_frame(DROP_RX_ERROR);
    dframe(2 * COMPOUNDS, 0, 0, DROP_RX_ERROR);
    expect_number(DROP_NONE, 16'h0000);
    dframe(2 * COMPOUNDS, 0, 0);
    dcommand(CMD_WRITE, TBL_FRER_GEN, gen_func[1], 256'(16'd5));
    expect_number(DROP_NONE, 16'd5);
    dframe(2 * COMPOUNDS, 1, 900);
    dcommand(CMD_READ, TBL_FRER_GEN, gen_func[1], '0);

    idle(FRER_LAT + 3);
    exact_frames = 1'b0;
    step_max = MS_UNITS / 16;
  endtask

  // Latent error in both signs: a function that lost a path, one that sees a
  // third copy of every number on stream 10, and a balanced one. Threshold 3
  // holds at a difference of 3 and -3 and fires at 4 and -4.
  task automatic latent_signs();
    gg_frer_recov_cfg_t c;
    gg_frer_stream_t extra;
    longint unsigned m0;
    int funcs[3];
    int found_before[3];
    int seq;
    funcs = '{recov_func[0], recov_func[2], recov_func[3]};
    step_max = 0;
    exact_frames = 1'b1;
    m0 = ms_count_u + 2;
    set_ms(m0);
    foreach (funcs[i]) found_before[i] = model.latent_found[funcs[i]];

    c = '0;
    c.history_len = 6'd8;
    c.latent_en = 1'b1;
    c.latent_paths = 8'd2;
    c.latent_threshold = 32'd3;
    c.latent_test_period = 16'd2;
    c.latent_reset_period = 16'd6;
    foreach (funcs[i]) dcommand(CMD_WRITE, TBL_FRER_RECOV, funcs[i], 256'(c));
    extra = '0;
    extra.recov_en = 1'b1;
    extra.recov_func = FRER_FUNC_W'(recov_func[2]);
    dcommand(CMD_WRITE, TBL_FRER_STREAM, stream_id[10], 256'(extra));

    // Three numbers, then one more after the first test
    seq = 200;
    for (int round = 0; round < 2; round++) begin
      repeat (round == 0 ? 3 : 1) begin
        dframe(0, 1, seq);
        dframe(4, 1, seq);
        dframe(10, 1, seq);
        dframe(5, 1, seq);
        dframe(7, 1, seq);
        dframe(6, 1, seq);
        seq++;
      end
      set_ms(m0 + 2 + 2 * round);
      foreach (funcs[i]) dsweep(funcs[i]);
      foreach (funcs[i]) dcommand(CMD_READ, TBL_FRER_RECOV, funcs[i], '0);
    end

    // Test then latent reset at m0 + 6, and a clear test at m0 + 8
    set_ms(m0 + 6);
    foreach (funcs[i]) dsweep(funcs[i]);
    set_ms(m0 + 8);
    foreach (funcs[i]) dsweep(funcs[i]);
    foreach (funcs[i]) dcommand(CMD_READ, TBL_FRER_RECOV, funcs[i], '0);
    idle(FRER_LAT + 3);

    $display("latent tests that found an error: cut path %0d, third copy %0d, balanced %0d",
             model.latent_found[funcs[0]] - found_before[0],
             model.latent_found[funcs[1]] - found_before[1],
             model.latent_found[funcs[2]] - found_before[2]);
    if (model.latent_found[funcs[0]] - found_before[0] != 2 ||
        model.latent_found[funcs[1]] - found_before[1] != 2 ||
        model.latent_found[funcs[2]] != found_before[2]) begin
      errors++;
      $error(
          "latent tests found errors other than at m0 + 4 and m0 + 6 for the two unbalanced functions");
    end

    dcommand(CMD_WRITE, TBL_FRER_STREAM, stream_id[10], 256'(stream_entry(10)));
    exact_frames = 1'b0;
    step_max = MS_UNITS / 16;
    configure();
  endtask

  function automatic void require(string name, int count);
    if (count == 0) begin
      errors++;
      $error("scenario never reached: %s", name);
    end
  endfunction

  int items;
  int reset_at;

  initial begin
    if (!$value$plusargs("items=%d", items)) items = 40000;
    reset_at = $test$plusargs("midreset") ? items / 2 : -1;
    step_max = MS_UNITS / 16;
    now_u = 0;
    ms_count_u = 0;
    tb_ms_count = '0;
    tb_ms_time = '0;
    errors = 0;
    checked = 0;
    hand_checked = 0;
    hand_next = '0;
    hand_drive = '0;
    exact_frames = 1'b0;
    cycle = 0;
    since_sweep = 0;
    sweep_next = 0;
    model = new(NUM_INST, EN_FRER);
    pick_ids();
    lkp_item = '0;
    stage_drive = '0;
    ref_drive = 0;
    start();
    if ($test$plusargs("directed") && EN_FRER) begin
      directed();
      if (hand_checked != 33) begin
        errors++;
        $error("%0d directed results checked", hand_checked);
      end
    end
    if ($test$plusargs("latent") && EN_FRER) begin
      latent_signs();
    end
    while (cycle < items) begin
      @(negedge clk);
      cycle++;
      if (cycle == reset_at) begin
        start();
      end
      phases();
      random_item();
    end
    repeat (8) begin
      @(negedge clk);
      nop();
    end
    $display("checked %0d items: %0d passed, %0d duplicates, %0d rogue, %0d out of order", checked,
             model.passed, model.discarded, model.rogue, model.out_of_order);
    $display("lost events %0d, tagless %0d passed %0d dropped, resets %0d by frames %0d by sweep",
             model.lost_events, model.tagless_passed, model.tagless_dropped, model.frame_resets,
             model.sweep_resets);
    $display("latent errors %0d, latent resets %0d, numbered %0d, wraps %0d, upstream drops %0d",
             model.latent_errors, model.latent_resets, model.numbered, model.number_wraps,
             model.upstream_drops);
    $display("adjacent frames of one function %0d, commits next to a frame %0d, reads %0d %0d %0d",
             adjacent_same_func, commit_next_to_frame, reads[0], reads[1], reads[2]);
    $display("directed results checked by hand %0d", hand_checked);
    if (EN_FRER) begin
      require("passed", model.passed);
      require("duplicate", model.discarded);
      require("rogue", model.rogue);
      require("out of order", model.out_of_order);
      require("lost", model.lost_events);
      require("tagless passed", model.tagless_passed);
      require("tagless dropped", model.tagless_dropped);
      require("reset by a frame", model.frame_resets);
      require("reset by the sweep", model.sweep_resets);
      require("latent error", model.latent_errors);
      require("latent reset", model.latent_resets);
      require("numbered", model.numbered);
      require("number wrap", model.number_wraps);
      require("upstream drop", model.upstream_drops);
      require("adjacent frames", adjacent_same_func);
      require("commit next to a frame", commit_next_to_frame);
    end
    require("stream read", reads[0]);
    require("generation read", reads[1]);
    require("recovery read", reads[2]);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * (longint'(items) * 2 + 100000));
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
