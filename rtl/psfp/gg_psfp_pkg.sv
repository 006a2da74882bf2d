// Table entries and stage records of the stream filter, gate and meter unit
package gg_psfp_pkg;
  import gg_pkg::*;

  // Stream gate list and schedule widths
  localparam int SG_LENGTH_W = $clog2(SGATE_LIST + 1);
  localparam int SG_INDEX_W = $clog2(SGATE_LIST);
  localparam int SG_LIST_ADDR_W = SGATE_W + 1 + SG_INDEX_W;
  localparam int SG_NS_W = 64;
  localparam int SG_INTERVAL_W = 32;
  localparam int SG_GEN_W = 2;

  // Meter fixed point: rates in bytes per ns, buckets in bytes
  localparam int RATE_W = 30;
  localparam int RATE_FRAC_W = 28;
  localparam int BURST_W = 24;
  localparam int BUCKET_FRAC_W = TIME_FRAC_W + RATE_FRAC_W;
  localparam int BUCKET_W = BURST_W + BUCKET_FRAC_W;
  localparam int REFILL_W = TIME_W + RATE_W;
  localparam int SUM_W = REFILL_W + 2;

  localparam gg_time_t SWEEP_HORIZON = gg_time_t'(1) << SWEEP_HORIZON_LOG2;

  typedef struct packed {
    logic [2:0] ipv;
    logic ipv_en;
    logic open;
  } psfp_sg_state_t;

  localparam psfp_sg_state_t SG_OPEN = '{ipv: '0, ipv_en: 1'b0, open: 1'b1};

  // TBL_FILTER, bits 45:0
  typedef struct packed {
    gg_inst_t ats_inst;
    logic ats_en;
    gg_inst_t meter_id;
    logic meter_en;
    logic [SGATE_W-1:0] gate_id;
    logic gate_en;
    logic block_en;
    logic sdu_en;
    gg_len_t max_sdu;
  } psfp_filter_t;

  // TBL_SGATE, bits 127:0
  typedef struct packed {
    logic [63:0] base_time;
    logic [31:0] cycle_time;
    logic [19:0] reserved;
    logic [SG_LENGTH_W-1:0] length;
    psfp_sg_state_t init_state;
    logic enable;
    logic config_change;
  } psfp_sgate_t;

  // TBL_SGATE_GCL, bits 36:0
  typedef struct packed {
    psfp_sg_state_t state;
    logic [31:0] interval;
  } psfp_sgate_entry_t;

  // TBL_METER, bits 131:0
  typedef struct packed {
    logic mark_red_en;
    logic drop_yellow;
    logic color_aware;
    logic coupling;
    logic [7:0] reserved_ebs;
    logic [BURST_W-1:0] ebs;
    logic [1:0] reserved_eir;
    logic [RATE_W-1:0] eir;
    logic [7:0] reserved_cbs;
    logic [BURST_W-1:0] cbs;
    logic [1:0] reserved_cir;
    logic [RATE_W-1:0] cir;
  } psfp_meter_cfg_t;

  typedef struct packed {
    logic mark_red;
    gg_time_t last_time;
    logic [BUCKET_W-1:0] excess;
    logic [BUCKET_W-1:0] commit;
  } psfp_meter_state_t;

  // A new gate list takes over at a boundary later than this lead after the
  // change, which covers its placement and the fetch of its first entry.
  localparam logic [SG_NS_W-1:0] SG_CHANGE_LEAD = SG_NS_W'(512);

  // A config change waiting for its boundary to be placed
  typedef struct packed {
    logic [SGATE_W-1:0] gate;
    logic [SG_GEN_W-1:0] generation;
    logic [SG_NS_W-1:0] now;
    logic [SG_NS_W-1:0] base_time;
    logic [SG_INTERVAL_W-1:0] cycle_time;
  } psfp_sg_place_t;

  // Schedule of one list bank, and the position of a running gate in it
  typedef struct packed {
    logic [SG_INTERVAL_W-1:0] cycle_time;
    logic [SG_LENGTH_W-1:0]   length;
  } psfp_sg_sched_t;

  typedef struct packed {
    logic [SG_INDEX_W-1:0] index;
    logic [SG_INTERVAL_W-1:0] end_offset;
  } psfp_sg_run_t;

  // Gate as a frame sees it
  typedef struct packed {
    psfp_sg_state_t state;
    psfp_sg_state_t prev_state;
    gg_time_t change_time;
    logic settled;
  } psfp_sg_view_t;

  // Frame record handed from the filter stage to the meter stage
  typedef struct packed {
    gg_item_t item;
    logic metered;
    gg_inst_t meter_id;
  } psfp_stage_t;

endpackage
