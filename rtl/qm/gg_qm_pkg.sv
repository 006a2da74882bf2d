// Records shared by the queue manager blocks
package gg_qm_pkg;
  import gg_pkg::*;

  // Queue entries, sized for the largest build
  localparam int ENTRY_W = CELL_W + 1;
  localparam int CELL_CNT_FULL_W = CELL_W + 1;

  // Per-port queues: six FIFO classes, then 16 shaped queues for each ATS class
  localparam int FIFO_QUEUES = NUM_CLASSES - 2;
  localparam int PORT_QUEUES = FIFO_QUEUES + 2 * SHAPED_QUEUES;
  localparam int QID_W = $clog2(PORT_QUEUES);

  typedef logic [ENTRY_W-1:0] qm_entry_t;
  typedef logic [QID_W-1:0] qm_qid_t;

  // What a queue needs to know about one queued copy
  // A pending copy is queued with the bound length until its frame's end is known
  typedef struct packed {
    gg_cell_t  cell_index;
    gg_etime_t elig;
    gg_len_t   len;
    logic      pending;
  } qm_rec_t;

  // Link word, stored at the predecessor's entry
  typedef struct packed {
    qm_entry_t entry;
    qm_rec_t   rec;
  } qm_link_t;

  // TBL_QM_ADMIT entry, one per egress port
  typedef struct packed {
    logic [3:0]  entry_shift;
    logic [15:0] entry_reserve;
    logic [3:0]  cell_shift;
    logic [15:0] cell_reserve;
  } qm_admit_t;

  localparam int ADMIT_W = $bits(qm_admit_t);

  // Frame fields kept from the pipeline item
  typedef struct packed {
    gg_port_t in_port;
    gg_cell_t head_cell;
    gg_cell_t tail_cell;
    logic [CELL_CNT_W-1:0] cell_cnt;
    gg_len_t len;
    gg_drop_e drop;
    logic vlan_tagged;
    logic stream_hit;
    gg_inst_t stream;
    gg_pmask_t dst_mask;
    gg_pmask_t untag_mask;
    logic [VID_W-1:0] vid;
    logic [PCP_W-1:0] rx_prio;
    logic [PCP_W-1:0] prio;
    gg_color_e color;
    gg_time_t elig;
    logic frer_en;
    logic rtag_stored;
    logic seq_valid;
    logic [SEQ_W-1:0] seq;
    gg_pmask_t encode_mask;
    logic sq_en;
    logic [SQ_W-1:0] sq;
    logic pmac;
    logic header;
    logic cut;
    logic announced;
  } qm_frame_t;

  // What the end of a cut-through frame needs from its header item, kept per
  // receive interface
  typedef struct packed {
    gg_cell_t head_cell;
    logic [COPY_W-1:0] copies;
    gg_pmask_t admitted;
    gg_pmask_t refused;
    logic [MAX_PORTS-1:0][CLASS_W-1:0] tclass;
    logic [CELL_CNT_W-1:0] cells;
  } qm_cut_t;

  // Queue of a class and shaped queue within one port
  function automatic qm_qid_t qm_qid(gg_class_t tclass, logic [SQ_W-1:0] shaped_queue);
    if (tclass == gg_class_t'(ATS_CLASS_LO)) begin
      return qm_qid_t'(FIFO_QUEUES) + qm_qid_t'(shaped_queue);
    end else if (tclass == gg_class_t'(ATS_CLASS_HI)) begin
      return qm_qid_t'(FIFO_QUEUES + SHAPED_QUEUES) + qm_qid_t'(shaped_queue);
    end else if (tclass == gg_class_t'(NUM_CLASSES - 1)) begin
      return qm_qid_t'(FIFO_QUEUES - 1);
    end
    return qm_qid_t'(tclass);
  endfunction

  // Dequeue sources: the ports, then the preemptable channels in port order
  function automatic int qm_source_port(int num_ports, logic [MAX_PORTS-1:0] pmac_ports,
                                        int source);
    return (source < num_ports) ? source : gg_pmac_port(pmac_ports, source - num_ports);
  endfunction

  // Preemptable channel of a port, or -1
  function automatic int qm_pmac_source(int num_ports, int num_src,
                                        logic [MAX_PORTS-1:0] pmac_ports, int port);
    int index;
    index = gg_pmac_index(pmac_ports, port);
    return (index >= 0 && num_ports + index < num_src) ? num_ports + index : -1;
  endfunction

  // Source at each place of the dequeue round robin. A preemptable channel
  // follows its port's express channel, so that the express channel wins a tie
  // and no source waits for more than one grant to each other source.
  function automatic int qm_ring_source(int num_ports, int num_src,
                                        logic [MAX_PORTS-1:0] pmac_ports, int place);
    int seen;
    int found;
    int pmac;
    seen  = 0;
    found = 0;
    for (int p = 0; p < MAX_PORTS; p++) begin
      if (p < num_ports) begin
        if (seen == place) begin
          found = p;
        end
        seen++;
        pmac = qm_pmac_source(num_ports, num_src, pmac_ports, p);
        if (pmac >= 0) begin
          if (seen == place) begin
            found = pmac;
          end
          seen++;
        end
      end
    end
    return found;
  endfunction

  // Attach the epoch to a local time that lies within 2^39 of now
  function automatic gg_etime_t qm_extend(gg_time_t t, gg_time_t now, logic [EPOCH_W-1:0] epoch);
    gg_time_t diff;
    logic [EPOCH_W-1:0] t_epoch;
    diff = t - now;
    t_epoch = epoch;
    if (!diff[TIME_W-1] && t < now) begin
      t_epoch = epoch + 1'b1;
    end else if (diff[TIME_W-1] && t > now) begin
      t_epoch = epoch - 1'b1;
    end
    return {t_epoch, t};
  endfunction

endpackage
