// Replication and elimination model of the interface specification
package frer_model_pkg;
  import gg_pkg::*;
  import gg_psfp_pkg::*;

  localparam longint MS_UNITS = longint'(MS_TIME);

  typedef struct {
    bit [SEQ_W-1:0] recov_seq;
    bit [31:0] history;
    bit take_any;
    bit latent_error;
    bit [31:0] last_pass_ms;
    bit [31:0] latent_diff;
    bit [31:0] test_deadline;
    bit [31:0] reset_deadline;
  } func_state_t;

  // What one item should do at the output
  typedef struct {
    psfp_stage_t stage;
    bit evt_valid;
    gg_frer_evt_t evt;
    bit latent;
    gg_rsp_t rsp;
  } expect_t;

  class frer_model;
    int num_inst;
    int num_funcs;
    bit enabled;
    bit [47:0] stream[];
    bit [127:0] cfg[];
    func_state_t state[];
    bit [15:0] gen_next[];

    // Scenario counts
    int passed;
    int discarded;
    int rogue;
    int out_of_order;
    int lost_events;
    int tagless_passed;
    int tagless_dropped;
    int frame_resets;
    int sweep_resets;
    int latent_errors;
    int latent_resets;
    int latent_found[];
    int numbered;
    int number_wraps;
    int upstream_drops;

    function new(int num_inst, bit enabled);
      this.num_inst = num_inst;
      this.num_funcs = num_inst / 2;
      this.enabled = enabled;
      stream = new[num_inst];
      cfg = new[num_funcs];
      state = new[num_funcs];
      gen_next = new[num_funcs];
      latent_found = new[num_funcs];
      reset();
    endfunction

    function void reset();
      foreach (stream[i]) stream[i] = '0;
      foreach (cfg[i]) cfg[i] = '0;
      foreach (gen_next[i]) gen_next[i] = '0;
      foreach (state[i]) begin
        state[i] = '{default: '0};
        state[i].take_any = 1'b1;
      end
    endfunction

    // Count at or past a deadline, modulo 2^32
    static function bit reached(bit [31:0] count, bit [31:0] deadline);
      bit [31:0] diff;
      diff = count - deadline;
      return !diff[31];
    endfunction

    static function bit [31:0] ms_of(longint unsigned time_units);
      return 32'(time_units / MS_UNITS);
    endfunction

    static function longint magnitude(bit [31:0] diff);
      longint value;
      value = longint'($signed(diff));
      return value < 0 ? -value : value;
    endfunction

    // Items of every kind, in order. ref_time is t_eof of a frame and now of
    // any other item, without the 40-bit wrap.
    function expect_t step(psfp_stage_t stage, longint unsigned ref_time);
      expect_t  e;
      gg_item_t item;
      item = stage.item;
      e = '{stage: stage, evt_valid: 0, evt: '0, latent: 0, rsp: '0};
      if (!enabled) begin
        if (item.kind == ITEM_CMD && item.cmd.op == CMD_READ &&
            item.cmd.table_id inside {TBL_FRER_STREAM, TBL_FRER_GEN, TBL_FRER_RECOV}) begin
          e.rsp.valid = 1'b1;
        end
        return e;
      end
      // Header items and cut EOF records pass untouched
      if (item.kind == ITEM_FRAME && (item.eof.header || item.fwd.cut)) begin
        return e;
      end
      e.stage.item.fwd.frer_en = 1'b0;
      e.stage.item.fwd.seq_valid = 1'b0;
      e.stage.item.fwd.seq = '0;
      e.stage.item.fwd.encode_mask = '0;
      e.stage.item.fwd.sq_en = 1'b0;
      e.stage.item.fwd.sq = '0;
      case (item.kind)
        ITEM_FRAME: frame(e, ref_time);
        ITEM_CMD: command(e, ref_time);
        ITEM_SWEEP: sweep(e, ref_time);
        default: ;
      endcase
      return e;
    endfunction

    // The stream's frames use a recovery or generation function
    function bit stream_en(gg_item_t item);
      gg_frer_stream_t entry;
      if (!enabled || item.kind != ITEM_FRAME || !item.fwd.stream_hit ||
          int'(item.fwd.stream) >= num_inst) begin
        return 1'b0;
      end
      entry = gg_frer_stream_t'(stream[item.fwd.stream]);
      return entry.recov_en || entry.gen_en;
    endfunction

    function void frame(ref expect_t e, input longint unsigned ref_time);
      gg_item_t item;
      gg_frer_stream_t entry;
      gg_frer_recov_cfg_t c;
      bit pass;
      bit drop;
      int r;
      int g;
      int hl;
      int delta;
      bit [31:0] ms;
      item  = e.stage.item;
      entry = item.fwd.stream_hit ? gg_frer_stream_t'(stream[item.fwd.stream]) : '0;
      if (!entry.recov_en && !entry.gen_en) return;
      e.stage.item.fwd.frer_en = 1'b1;
      e.stage.item.fwd.encode_mask = entry.encode_mask;
      if (item.eof.hdr.rtag) begin
        e.stage.item.fwd.seq_valid = 1'b1;
        e.stage.item.fwd.seq = item.eof.hdr.rtag_seq;
      end
      if (item.eof.drop != DROP_NONE) begin
        upstream_drops++;
        return;
      end
      ms   = ms_of(ref_time);
      drop = 0;
      if (entry.recov_en) begin
        r = int'(entry.recov_func);
        c = gg_frer_recov_cfg_t'(cfg[r]);
        hl = int'(c.history_len);
        e.evt_valid = 1'b1;
        e.evt.func = FRER_FUNC_W'(r);

        // Timer
        if (!state[r].take_any && c.reset_timeout != 0 && reached(
                ms, state[r].last_pass_ms + 32'(c.reset_timeout)
            )) begin
          state[r].take_any = 1'b1;
          state[r].history = '0;
          e.evt.reset = 1'b1;
          frame_resets++;
        end

        // Judgement
        pass = 0;
        if (!item.eof.hdr.rtag) begin
          e.evt.tagless = 1'b1;
          pass = c.take_no_seq;
          if (pass) tagless_passed++;
          else tagless_dropped++;
        end else begin
          delta = int'(shortint'(item.eof.hdr.rtag_seq - state[r].recov_seq));
          if (state[r].take_any) begin
            pass = 1;
            state[r].take_any = 1'b0;
            state[r].recov_seq = item.eof.hdr.rtag_seq;
            if (!c.match_alg) state[r].history = 32'd1;
          end else if (c.match_alg) begin
            if (delta == 0) begin
              e.evt.discarded = 1'b1;
            end else begin
              pass = 1;
              e.evt.out_of_order = delta != 1;
              state[r].recov_seq = item.eof.hdr.rtag_seq;
            end
          end else if (delta >= hl || delta <= -hl) begin
            e.evt.rogue = 1'b1;
          end else if (delta <= 0) begin
            if (state[r].history[-delta]) begin
              e.evt.discarded = 1'b1;
            end else begin
              pass = 1;
              e.evt.out_of_order = 1'b1;
              state[r].history[-delta] = 1'b1;
            end
          end else begin
            int lost;
            lost = 0;
            for (int k = hl - delta; k < hl; k++) begin
              if (!state[r].history[k]) lost++;
            end
            e.evt.lost = FRER_LOST_W'(lost);
            if (lost != 0) lost_events++;
            state[r].history = (state[r].history << delta) | 32'd1;
            if (hl < 32) state[r].history &= (32'd1 << hl) - 1;
            state[r].recov_seq = item.eof.hdr.rtag_seq;
            pass = 1;
            e.evt.out_of_order = delta != 1;
          end
          if (pass) begin
            state[r].last_pass_ms = ms;
            state[r].latent_diff += 32'(c.latent_paths) - 1;
          end
          if (e.evt.discarded) state[r].latent_diff -= 1;
        end
        e.evt.passed = pass;
        if (pass) passed++;
        if (e.evt.discarded) discarded++;
        if (e.evt.rogue) rogue++;
        if (pass && e.evt.out_of_order) out_of_order++;
        if (!pass) begin
          drop = 1;
          if (e.evt.discarded) e.stage.item.eof.drop = DROP_FRER_DUP;
          else if (e.evt.rogue) e.stage.item.eof.drop = DROP_FRER_ROGUE;
          else e.stage.item.eof.drop = DROP_FRER_NOSEQ;
        end else if (c.sq_en) begin
          e.stage.item.fwd.sq_en = 1'b1;
          e.stage.item.fwd.sq = c.sq;
        end
      end

      // Generation
      if (!drop && entry.gen_en) begin
        g = int'(entry.gen_func);
        e.stage.item.fwd.seq_valid = 1'b1;
        e.stage.item.fwd.seq = gen_next[g];
        if (gen_next[g] == 16'hffff) number_wraps++;
        gen_next[g] = gen_next[g] + 1'b1;
        numbered++;
      end
    endfunction

    function void command(ref expect_t e, input longint unsigned ref_time);
      gg_cmd_t cmd;
      gg_frer_recov_cfg_t c;
      gg_frer_recov_state_t rb;
      int index;
      cmd   = e.stage.item.cmd;
      index = int'(cmd.index);
      if (!(cmd.table_id inside {TBL_FRER_STREAM, TBL_FRER_GEN, TBL_FRER_RECOV})) return;
      if (cmd.op == CMD_READ) begin
        e.rsp.valid = 1'b1;
        case (cmd.table_id)
          TBL_FRER_STREAM: if (index < num_inst) e.rsp.data = CMD_DATA_W'(stream[index]);
          TBL_FRER_GEN: if (index < num_funcs) e.rsp.data = CMD_DATA_W'(gen_next[index]);
          default: begin
            if (index < num_funcs) begin
              rb = '0;
              rb.recov_seq = state[index].recov_seq;
              rb.take_any = state[index].take_any;
              rb.latent_error = state[index].latent_error;
              rb.history = state[index].history;
              rb.last_pass_ms = state[index].last_pass_ms;
              rb.latent_diff = state[index].latent_diff;
              e.rsp.data = {rb, cfg[index]};
            end
          end
        endcase
        return;
      end
      case (cmd.table_id)
        TBL_FRER_STREAM: if (index < num_inst) stream[index] = cmd.data[47:0];
        TBL_FRER_GEN: if (index < num_funcs) gen_next[index] = cmd.data[15:0];
        default: begin
          if (index < num_funcs) begin
            cfg[index] = cmd.data[127:0];
            c = gg_frer_recov_cfg_t'(cfg[index]);
            state[index] = '{default: '0};
            state[index].take_any = 1'b1;
            state[index].test_deadline = ms_of(ref_time) + 32'(c.latent_test_period);
            state[index].reset_deadline = ms_of(ref_time) + 32'(c.latent_reset_period);
          end
        end
      endcase
    endfunction

    function void sweep(ref expect_t e, input longint unsigned ref_time);
      gg_frer_recov_cfg_t c;
      bit [31:0] n;
      int r;
      r = int'(e.stage.item.sweep_index);
      if (r >= num_funcs) return;
      c = gg_frer_recov_cfg_t'(cfg[r]);
      n = ms_of(ref_time);
      e.evt.func = FRER_FUNC_W'(r);
      if (!state[r].take_any && c.reset_timeout != 0 && reached(
              n, state[r].last_pass_ms + 32'(c.reset_timeout) + 2
          )) begin
        state[r].take_any = 1'b1;
        state[r].history = '0;
        e.evt.reset = 1'b1;
        sweep_resets++;
      end
      if (c.latent_en) begin
        bit test_due;
        bit reset_due;
        test_due  = reached(n, state[r].test_deadline);
        reset_due = reached(n, state[r].reset_deadline);
        if (test_due) begin
          state[r].latent_error = magnitude(state[r].latent_diff) >
              longint'($signed(c.latent_threshold));
          e.latent = state[r].latent_error;
          if (e.latent) begin
            latent_errors++;
            latent_found[r]++;
          end
          state[r].test_deadline = n + 32'(c.latent_test_period);
        end
        if (reset_due) begin
          state[r].latent_diff = '0;
          state[r].reset_deadline = n + 32'(c.latent_reset_period);
          e.evt.latent_reset = 1'b1;
          latent_resets++;
        end
      end
      e.evt_valid = e.evt.reset || e.evt.latent_reset;
      if (!e.evt_valid) e.evt = '0;
    endfunction

  endclass

endpackage
