// Shaper output against the model, bound into gg_top on ats_qm_item
module gg_ats_mon
  import gg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input gg_item_t ats_qm_item
);

  longint frames;
  longint shaped;
  longint residence_drops;
  longint headers;
  longint cut_frames;
  longint cut_followed;

  // Header items against the model's, in merge order among themselves. A
  // cut-through copy is placed in its queue at its header item. Where the
  // buffer may refuse cells, a frame may make no header item at all.
  always @(posedge clk) begin
    if (rst_n && ats_qm_item.kind == ITEM_FRAME && ats_qm_item.eof.header) begin
      longint serial, arrival;
      int found, cut, dst_mask, stream_hit, stream, vid, rx_prio, prio, untag_mask;
      headers++;
      found = gg_tb_pkg::gg_model_next_header(int'(ats_qm_item.eof.port), int'(gg_tb_pkg::tolerate_nobuf), serial,
                                              arrival, cut, dst_mask, stream_hit, stream, vid, rx_prio, prio,
                                              untag_mask);
      if (found <= 0) begin
        gg_tb_pkg::fail($sformatf("shaper: header item from port %0d not expected by the model%0s",
                                  ats_qm_item.eof.port,
                                  found < 0 ? $sformatf(", serial %0d of another port comes first", serial) : ""));
      end else begin

        // a change of a destination's enable while the item was on its way
        if (ats_qm_item.eof.arrival == gg_time_t'(arrival) && int'(ats_qm_item.fwd.cut) != cut &&
            gg_tb_pkg::gg_model_cut_follow(serial, int'(ats_qm_item.eof.port), int'(ats_qm_item.fwd.cut),
                                           gg_tb_pkg::cycle) != 0) begin
          cut = int'(ats_qm_item.fwd.cut);
          cut_followed++;
        end
        gg_tb_pkg::check(ats_qm_item.eof.arrival == gg_time_t'(arrival) && int'(ats_qm_item.fwd.cut) == cut,
                         $sformatf("shaper: header item of serial %0d, arrival %010h, cut %0d; seen %010h, %0d",
                                   serial, gg_time_t'(arrival), cut, ats_qm_item.eof.arrival, ats_qm_item.fwd.cut));
        if (cut != 0) begin
          check_forwarding(serial, dst_mask, stream_hit, stream, vid, rx_prio, prio, untag_mask);
          cut_frames++;
          gg_tb_pkg::gg_model_qm_item(serial, gg_tb_pkg::cycle);
        end
      end
    end else if (rst_n && ats_qm_item.kind == ITEM_FRAME) begin
      longint serial, arrival, elig;
      int port, len, drop, dst_mask, ats_en, ats_inst, color;
      int stream_hit, stream, vid, rx_prio, prio, untag_mask;
      int frer_en, seq_valid, seq, encode_mask, sq_en, sq;
      gg_time_t elig_low;
      frames++;
      if (gg_tb_pkg::gg_model_next_decision(serial, port, len, arrival, drop, elig, dst_mask, ats_en,
                                            ats_inst, color, stream_hit, stream, vid, rx_prio, prio,
                                            untag_mask) == 0) begin
        gg_tb_pkg::fail($sformatf("shaper: frame from port %0d, %0d bytes, not expected by the model",
                                  ats_qm_item.eof.port, ats_qm_item.eof.len));
      end else if (gg_tb_pkg::gg_model_last_cut() != 0) begin

        // EOF record of a cut-through frame, which applies the kept decision.
        // A frame whose first cell was refused made no header item.
        if (gg_tb_pkg::tolerate_nobuf && drop == int'(DROP_NONE) && ats_qm_item.eof.drop == DROP_RX_NOBUF) begin
          if (ats_qm_item.eof.announced) begin
            void'(gg_tb_pkg::gg_model_cut_refused(serial, port, len));
          end else begin
            gg_tb_pkg::gg_model_cut_header_missing(serial);
            gg_tb_pkg::gg_model_cancel(serial, port, len);
          end
          drop = int'(DROP_RX_NOBUF);
        end
        gg_tb_pkg::check(int'(ats_qm_item.eof.port) == port && int'(ats_qm_item.eof.len) == len &&
                         int'(ats_qm_item.eof.drop) == drop,
                         $sformatf("shaper: cut-through serial %0d is port %0d, %0d bytes, drop %0d; seen port %0d, %0d bytes, drop %0d",
                                   serial, port, len, drop, ats_qm_item.eof.port, ats_qm_item.eof.len,
                                   ats_qm_item.eof.drop));
        if (ats_qm_item.eof.drop != DROP_RX_NOBUF)
          gg_tb_pkg::check(ats_qm_item.eof.announced && ats_qm_item.fwd.cut,
                           $sformatf("shaper: cut-through serial %0d seen with announced %0d, cut %0d", serial,
                                     ats_qm_item.eof.announced, ats_qm_item.fwd.cut));
        if (drop == int'(DROP_NONE)) begin
          check_forwarding(serial, dst_mask, stream_hit, stream, vid, rx_prio, prio, untag_mask);
          gg_tb_pkg::gg_model_qm_item_unseen(serial, gg_tb_pkg::cycle);
        end
      end else begin
        elig_low = gg_time_t'(elig);

        // buffer refusals are not modeled; the frame's copies are withdrawn
        if (gg_tb_pkg::tolerate_nobuf && drop == int'(DROP_NONE) && ats_qm_item.eof.drop == DROP_RX_NOBUF) begin
          gg_tb_pkg::gg_model_cancel(serial, port, len);
          drop = int'(DROP_RX_NOBUF);
        end
        gg_tb_pkg::check(int'(ats_qm_item.eof.port) == port && int'(ats_qm_item.eof.len) == len,
                         $sformatf("shaper: serial %0d is port %0d, %0d bytes; seen port %0d, %0d bytes",
                                   serial, port, len, ats_qm_item.eof.port, ats_qm_item.eof.len));
        gg_tb_pkg::check(ats_qm_item.eof.arrival == gg_time_t'(arrival),
                         $sformatf("shaper: serial %0d arrival %010h, seen %010h", serial,
                                   gg_time_t'(arrival), ats_qm_item.eof.arrival));
        gg_tb_pkg::check(int'(ats_qm_item.eof.drop) == drop,
                         $sformatf("shaper: serial %0d drop %0d, seen %0d", serial, drop,
                                   ats_qm_item.eof.drop));
        if (drop == int'(DROP_NONE)) begin
          gg_tb_pkg::check(int'(ats_qm_item.fwd.dst_mask) == dst_mask,
                           $sformatf("shaper: serial %0d destinations %04h, seen %04h", serial, dst_mask,
                                     ats_qm_item.fwd.dst_mask));
          gg_tb_pkg::check(int'(ats_qm_item.fwd.ats_en) == ats_en &&
                           (ats_en == 0 || int'(ats_qm_item.fwd.ats_inst) == ats_inst),
                           $sformatf("shaper: serial %0d instance %0d/%0d, seen %0d/%0d", serial, ats_en,
                                     ats_inst, ats_qm_item.fwd.ats_en, ats_qm_item.fwd.ats_inst));
          gg_tb_pkg::check(int'(ats_qm_item.fwd.stream_hit) == stream_hit &&
                           int'(ats_qm_item.fwd.stream) == stream,
                           $sformatf("shaper: serial %0d stream %0d/%0d, seen %0d/%0d", serial, stream_hit, stream,
                                     ats_qm_item.fwd.stream_hit, ats_qm_item.fwd.stream));
          gg_tb_pkg::check(int'(ats_qm_item.fwd.vid) == vid && int'(ats_qm_item.fwd.rx_prio) == rx_prio &&
                           int'(ats_qm_item.fwd.prio) == prio && int'(ats_qm_item.fwd.untag_mask) == untag_mask,
                           $sformatf("shaper: serial %0d VID %0d, priorities %0d/%0d, untagged %04h, seen %0d, %0d/%0d, %04h",
                                     serial, vid, rx_prio, prio, untag_mask, ats_qm_item.fwd.vid,
                                     ats_qm_item.fwd.rx_prio, ats_qm_item.fwd.prio, ats_qm_item.fwd.untag_mask));
          gg_tb_pkg::check(int'(ats_qm_item.fwd.color) == color,
                           $sformatf("shaper: serial %0d color %0d, seen %0d", serial, color,
                                     ats_qm_item.fwd.color));
          if (gg_tb_pkg::gg_model_frer_fwd(serial, frer_en, seq_valid, seq, encode_mask, sq_en, sq) != 0)
            gg_tb_pkg::check(int'(ats_qm_item.fwd.frer_en) == frer_en &&
                             int'(ats_qm_item.fwd.seq_valid) == seq_valid &&
                             (seq_valid == 0 || int'(ats_qm_item.fwd.seq) == seq) &&
                             int'(ats_qm_item.fwd.encode_mask) == encode_mask &&
                             int'(ats_qm_item.fwd.sq_en) == sq_en && (sq_en == 0 || int'(ats_qm_item.fwd.sq) == sq),
                             $sformatf({"shaper: serial %0d FRER %0d, number %0d/%0d, encode %04h, queue %0d/%0d; ",
                                        "seen %0d, %0d/%0d, %04h, %0d/%0d"}, serial, frer_en, seq_valid, seq,
                                       encode_mask, sq_en, sq, ats_qm_item.fwd.frer_en, ats_qm_item.fwd.seq_valid,
                                       ats_qm_item.fwd.seq, ats_qm_item.fwd.encode_mask, ats_qm_item.fwd.sq_en,
                                       ats_qm_item.fwd.sq));
          if (ats_en != 0) shaped++;
          gg_tb_pkg::gg_model_qm_item(serial, gg_tb_pkg::cycle);
        end
        if (drop == int'(DROP_NONE) || drop == int'(DROP_RESIDENCE))
          gg_tb_pkg::check(ats_qm_item.fwd.elig == elig_low,
                           $sformatf("shaper: serial %0d E %010h, seen %010h", serial, elig_low,
                                     ats_qm_item.fwd.elig));
        if (drop == int'(DROP_RESIDENCE)) residence_drops++;
      end
    end
  end

  function automatic void check_forwarding(longint serial, int dst_mask, int stream_hit, int stream, int vid,
                                           int rx_prio, int prio, int untag_mask);
    gg_tb_pkg::check(int'(ats_qm_item.fwd.dst_mask) == dst_mask && int'(ats_qm_item.fwd.stream_hit) == stream_hit &&
                     (stream_hit == 0 || int'(ats_qm_item.fwd.stream) == stream) &&
                     int'(ats_qm_item.fwd.vid) == vid && int'(ats_qm_item.fwd.rx_prio) == rx_prio &&
                     int'(ats_qm_item.fwd.prio) == prio && int'(ats_qm_item.fwd.untag_mask) == untag_mask,
                     $sformatf({"shaper: cut-through serial %0d destinations %04h, stream %0d/%0d, VID %0d, ",
                                "priorities %0d/%0d, untagged %04h; seen %04h, %0d/%0d, %0d, %0d/%0d, %04h"},
                               serial, dst_mask, stream_hit, stream, vid, rx_prio, prio, untag_mask,
                               ats_qm_item.fwd.dst_mask, ats_qm_item.fwd.stream_hit, ats_qm_item.fwd.stream,
                               ats_qm_item.fwd.vid, ats_qm_item.fwd.rx_prio, ats_qm_item.fwd.prio,
                               ats_qm_item.fwd.untag_mask));
  endfunction

endmodule
