// Transaction-level reference model of the Gongga-ATS switch
#include "gg_model.h"
#include "gg_model_frer.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define TIME_FRAC 16
#define TIME_WRAP_BITS 40
#define HOST_DIRECT_BIT 4
#define SWEEP_HORIZON (1ll << 38)

#define FDB_SETS 2048
#define FDB_WAYS 4
#define STREAM_SETS 256
#define STREAM_WAYS 4
#define STREAM_TCAM 32
#define NUM_VLANS 4096
#define MAX_INST 2048
#define MAX_GROUPS 1024
#define DECISION_RING 65536
#define NOT_SEEN (1ll << 60)
#define TOLERATE_REFUSED 1
#define TOLERATE_GATE 2

typedef struct {
  int valid;
  int is_static;
  int hit;
  uint64_t mac;
  int vid;
  uint32_t mask;
  int port;
} fdb_entry_t;

typedef struct {
  int valid;
  uint64_t da;
  int vid;
  int pcp;
  int handle;
  uint64_t da_mask;
  int vid_mask;
  int pcp_mask;
  int no_learn;
} stream_entry_t;

typedef struct {
  uint32_t member;
  uint32_t untag;
} vlan_entry_t;

typedef struct {
  int pvid;
  int default_prio;
  int ingress_filter;
  int learn_en;
} port_in_t;

typedef unsigned __int128 u128_t;

// Meter buckets in 2^-44 bytes
typedef struct {
  uint64_t cir;
  uint64_t eir;
  u128_t cbs;
  u128_t ebs;
  int coupling;
  int color_aware;
  int drop_yellow;
  int mark_red_en;
  int all_red;
  u128_t committed;
  u128_t excess;
  int64_t last;
} meter_t;

// Stream gates are modeled only while their list is not running
typedef struct {
  int enable;
  int init_state;
} sgate_t;

typedef struct {
  int sdu_en;
  int max_sdu;
  int block_en;
  int blocked;
  int gate_en;
  int gate;
  int meter_en;
  int meter;
  int ats_en;
  int ats_inst;
} filter_t;

// Shaper state in unwrapped local time units, signed because it starts
// at -H after reset
typedef struct {
  int64_t tpb;
  int64_t burst;
  int group;
  int64_t bucket_empty;
} ats_inst_t;

typedef struct {
  int64_t max_residence;
  int64_t elig;
} ats_group_t;

typedef struct {
  int enable;
  int group;
} ats_port_group_t;

typedef struct {
  int rate_mbps;
  int prio_to_class[8];
  int pcp_remap[8];
  int tx_enable;
} port_out_t;

typedef struct {
  gg_expect_t *head;
  gg_expect_t *tail;
  int count;
} expect_queue_t;

#define GCL_ENTRIES 64

// Gate list of one port, in gPTP picoseconds
typedef struct {
  int running;
  int disabled_gates;
  int64_t start;
  int64_t cycle_time;
  int len;
  uint8_t gates[GCL_ENTRIES];
  int64_t interval[GCL_ENTRIES];
  uint8_t hold[GCL_ENTRIES];
  uint8_t ops[GCL_ENTRIES];
} gate_phase_t;

typedef struct {
  int64_t base;
  int64_t cycle_time;
  int len;
  int disabled_gates;
  uint8_t gates[GCL_ENTRIES];
  int64_t interval[GCL_ENTRIES];
  uint8_t ops[GCL_ENTRIES];
  // the phase before a change, the phase after it and the time it starts
  gate_phase_t old_phase;
  gate_phase_t phase;
  int64_t phase_from;
  int64_t change_cycle;
  int shown_disabled;
  int max_sdu[GG_NUM_CLASSES];
  // gates unsure while the engine holds an entry or catches up after a step
  int64_t settle_from;
  int64_t settle_to;
} tas_port_t;

// gPTP time from a cycle on, in 2^-24 ns
#define PTP_SEGMENTS 256
typedef struct {
  int64_t start;
  int64_t incr;
  int64_t base;
} ptp_segment_t;

// Credit-based shaper of one class, in bits with 16 fraction bits. The
// credit is known only within bounds, because the dequeue cycle and the
// cycle a head becomes visible are known only within bounds.
typedef struct {
  int enable;
  int64_t enable_cycle;
  int64_t idle_slope;
  int64_t send_slope;
  int64_t hi_credit;
  int64_t lo_credit;
  int64_t credit_low;
  int64_t credit_high;
  int64_t sending_from;
  int64_t sending_to;
  int64_t cycle;
} cbs_class_t;

// What the selector of one port has done so far
typedef struct {
  cbs_class_t cbs[GG_NUM_CLASSES];
  int64_t hide_from;
  int64_t hide_to;
  int hide_class;
  int64_t last_start;
  int64_t last_end;
  int64_t last_est_end;
  int64_t wire_end;
  // a frame cut at a hold runs on after the release, past our wire end
  int64_t unsure_until;
  // the last frame was a cut-through copy that ended early, and its port
  // stayed busy until the frame's last cell was read
  int early_end;
} select_port_t;

// Preemption settings and counters of one port
#define PMAC_LIMIT_RESET_NS 524288ll
#define WIRE_EVENTS 256

typedef struct {
  int preemptable;
  int add_frag_size;
  int64_t rx_limit;
  uint64_t rx_frames;
  uint64_t rx_octets;
  uint64_t limit_frames;
  uint64_t limit_octets;
  // channel each class is bound to, or CHANNEL_MOVING while a status change
  // waits for the class's frames on its old channel
  int bound[GG_NUM_CLASSES];

  // Wire model with express cuts, replayed in first-beat order. Express
  // frames that cut a pMAC frame reach the check before it, so they wait
  // here until the pMAC frame they may have cut has been checked.
  int64_t wire_x;
  int64_t wire_p;
  int cuttable;
  int waiting;
  struct {
    int64_t start;
    int64_t length;
    int split;
    int channel;
  } event[WIRE_EVENTS];
} preempt_port_t;

#define CHANNEL_MOVING (-1)

// Stream counter set, and the stream events of recent frames so that a frame
// the buffer refuses later can be taken back
enum {
  STREAM_MATCHED = 0,
  STREAM_PASSED = 1,
  STREAM_YELLOW = 7,
  STREAM_COUNTERS = 8,
  STREAM_EVENT_RING = 8192
};

typedef struct {
  uint64_t serial;
  int counted;
  int handle;
  int color;
} stream_event_t;

// Cut-through state of one eMAC receive interface, from its header item to its
// EOF record, with the decision and forwarding fields that the EOF applies
#define CUT_CTRL_HISTORY 16
#define UNDERRUN_LOG 256
#define CUT_TX_LOG 1024

typedef struct {
  int active;
  int64_t first_cycle;
  int64_t header_cycle;
  int cut_but_enables;
  gg_decision_t decision;
} cut_rx_t;

typedef struct {
  int64_t from;
  uint32_t mask;
} cut_ctrl_t;

typedef struct {
  uint64_t serial;
  int port;
  int valid;
} underrun_t;

typedef struct {
  int num_ports;
  int num_inst;
  int num_cells;
  int host_port;

  // local time
  uint64_t incr;
  int incr_frac;
  int64_t base_cycle;
  uint64_t base_acc;

  int max_frame_len;

  fdb_entry_t fdb[FDB_SETS][FDB_WAYS];
  stream_entry_t stream_hash[STREAM_SETS * STREAM_WAYS];
  stream_entry_t stream_tcam[STREAM_TCAM];
  vlan_entry_t vlan[NUM_VLANS];
  port_in_t port_in[GG_MAX_PORTS];
  filter_t filter[MAX_INST];
  meter_t meter[MAX_INST];
  sgate_t sgate[32];
  int en_sgate;
  int en_cbs;
  int en_tas;
  uint64_t gate_running_frames;
  ats_inst_t inst[MAX_INST];
  ats_group_t group[MAX_GROUPS];
  ats_port_group_t port_group[GG_MAX_PORTS * 8];
  port_out_t port_out[GG_MAX_PORTS];
  int sq_map[GG_MAX_PORTS * 8];
  tas_port_t tas[GG_MAX_PORTS];
  select_port_t select[GG_MAX_PORTS];
  int64_t zero_cycle;
  char message[512];
  uint64_t starts[GG_START_KINDS];
  uint64_t credit_wait_cycles;
  ptp_segment_t ptp_seg[PTP_SEGMENTS];
  int ptp_segs;
  int64_t last_step;
  int64_t rate_dev_ppb;

  // receive assembly
  uint8_t rx_buf[GG_MAX_PORTS][GG_MAX_FRAME + 8];
  int rx_len[GG_MAX_PORTS];

  // transmit collection
  uint8_t tx_buf[GG_MAX_PORTS][GG_MAX_FRAME + 8];
  int tx_len[GG_MAX_PORTS];
  int tx_early[GG_MAX_PORTS];

  expect_queue_t expect[GG_MAX_PORTS][GG_QUEUES_PER_PORT];
  gg_decision_t ring[DECISION_RING];
  uint64_t ring_head;
  uint64_t ring_tail;

  uint64_t serial;
  int tolerant[GG_MAX_PORTS];
  uint64_t refused[GG_MAX_PORTS];
  uint64_t nobuf[GG_MAX_PORTS];
  uint64_t drops[GG_MAX_PORTS][GG_DROP_CODES];
  uint64_t drop_octets[GG_MAX_PORTS][GG_DROP_CODES];
  uint64_t refused_octets[GG_MAX_PORTS];
  uint64_t gate_drops[GG_MAX_PORTS];
  uint64_t gate_drop_octets[GG_MAX_PORTS];
  uint64_t learn_fails;
  uint64_t elig_disorder;
  uint64_t last_elig[GG_MAX_PORTS][GG_QUEUES_PER_PORT];
  int last_elig_valid[GG_MAX_PORTS][GG_QUEUES_PER_PORT];
  uint64_t stream_counts[MAX_INST][STREAM_COUNTERS];
  uint64_t stream_cancelled[MAX_INST];
  stream_event_t stream_events[STREAM_EVENT_RING];
  uint64_t pmac_queued[STREAM_EVENT_RING];
  uint64_t frames_in;
  uint64_t copies_out;

  // frame preemption
  int en_preempt;
  uint32_t pmac_mask;
  preempt_port_t preempt[GG_MAX_PORTS];
  select_port_t pmac_select[GG_MAX_PORTS];
  uint8_t pmac_rx_buf[GG_MAX_PORTS][GG_MAX_FRAME + 8];
  int pmac_rx_len[GG_MAX_PORTS];
  int tx_channel[GG_MAX_PORTS];
  int tx_mode[GG_MAX_PORTS];

  // cut-through
  int en_cut;
  cut_ctrl_t cut_ctrl[CUT_CTRL_HISTORY];
  int cut_ctrl_count;
  cut_rx_t cut_rx[GG_MAX_PORTS];
  uint64_t cut_count[GG_MAX_PORTS][GG_CUT_KINDS];
  uint64_t cut_octets[GG_MAX_PORTS][GG_CUT_KINDS];
  uint64_t cut_admitted[GG_MAX_PORTS];
  uint64_t cut_missing[GG_MAX_PORTS];
  // copies of cut-through frames taken as refused, kept in case the frame fell back
  gg_expect_t *fallback[GG_MAX_PORTS];
  struct {
    uint64_t serial;
    int port;
    int octets;
  } cut_tx_log[CUT_TX_LOG];
  int cut_tx_next;
  uint64_t cut_tx_unsure[GG_MAX_PORTS];
  uint64_t cut_frames;
  int underrun_allowed[GG_MAX_PORTS];
  uint64_t underrun_unexplained[GG_MAX_PORTS];
  uint64_t underrun_maybe[GG_MAX_PORTS];
  underrun_t underrun_log[UNDERRUN_LOG];
  int underrun_next;
  gg_decision_t header_ring[DECISION_RING];
  uint64_t header_head;
  uint64_t header_tail;
} gg_model_t;

static gg_model_t model;

// Entry bit fields
static uint64_t field(const uint32_t *data, int lo, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; bit++) {
    int pos = lo + bit;
    if ((data[pos / 32] >> (pos % 32)) & 1u) value |= 1ull << bit;
  }
  return value;
}

// Local time
static uint64_t acc_at(int64_t cycle) {
  if (cycle < model.base_cycle) return 0;
  return model.base_acc + (uint64_t)(cycle - model.base_cycle) * model.incr;
}

static uint64_t time_at(int64_t cycle) {
  return acc_at(cycle) >> (model.incr_frac - TIME_FRAC);
}

long long gg_model_time_at(long long cycle) { return (long long)time_at(cycle); }

long long gg_model_cycle_of_time(long long time) {
  int64_t low = model.base_cycle;
  int64_t high = model.base_cycle + 1;
  while ((long long)time_at(high) < time) high = low + 2 * (high - low);
  while (low < high) {
    int64_t mid = low + (high - low) / 2;
    if ((long long)time_at(mid) >= time) high = mid;
    else low = mid + 1;
  }
  return low;
}

static void update_rate_dev(void);

void gg_model_set_incr(long long cycle, int incr, int incr_frac) {
  uint64_t acc = acc_at(cycle);
  model.base_cycle = cycle;
  model.base_acc = acc;
  model.incr = (uint32_t)incr;
  model.incr_frac = incr_frac;
  update_rate_dev();
  frer_set_time_step((uint64_t)model.incr >> (model.incr_frac - TIME_FRAC));
}

// Hashes
static int fdb_hash(uint64_t mac, int vid) {
  uint64_t key = ((uint64_t)vid << 48) | mac;
  uint32_t hash = 0;
  for (int piece = 0; piece < 6; piece++) hash ^= (uint32_t)((key >> (11 * piece)) & 0x7ff);
  return (int)hash;
}

static int stream_hash_set(uint64_t da, int vid, int pcp) {
  uint64_t key = ((uint64_t)pcp << 60) | ((uint64_t)vid << 48) | da;
  uint32_t hash = 0;
  for (int piece = 0; piece < 8; piece++) hash ^= (uint32_t)((key >> (8 * piece)) & 0xff);
  return (int)hash;
}

int gg_model_fdb_set(long long mac, int vid) { return fdb_hash((uint64_t)mac, vid); }
int gg_model_stream_set(long long da, int vid, int pcp) { return stream_hash_set((uint64_t)da, vid, pcp); }

// Reset and parameters
static void select_init(select_port_t *select) {
  select->last_start = -(1ll << 40);
  select->last_end = -(1ll << 40);
  select->last_est_end = -(1ll << 60);
  select->wire_end = -(1ll << 60);
  select->hide_from = -(1ll << 40);
  select->hide_to = -(1ll << 40);
  select->hide_class = -1;
  select->unsure_until = -(1ll << 40);
  select->early_end = 0;
  for (int tclass = 0; tclass < GG_NUM_CLASSES; tclass++) {
    select->cbs[tclass].sending_from = -(1ll << 40);
    select->cbs[tclass].sending_to = -(1ll << 40);
  }
}

void gg_model_init(int num_ports, int num_inst, int num_cells) {
  for (int port = 0; port < GG_MAX_PORTS; port++)
    for (int queue = 0; queue < GG_QUEUES_PER_PORT; queue++) {
      gg_expect_t *entry = model.expect[port][queue].head;
      while (entry) {
        gg_expect_t *next = entry->next;
        free(entry->data);
        free(entry);
        entry = next;
      }
    }
  for (int port = 0; port < GG_MAX_PORTS; port++) {
    gg_expect_t *entry = model.fallback[port];
    while (entry) {
      gg_expect_t *next = entry->next;
      free(entry->data);
      free(entry);
      entry = next;
    }
  }
  memset(&model, 0, sizeof(model));
  for (int index = 0; index < CUT_TX_LOG; index++) model.cut_tx_log[index].port = -1;
  model.num_ports = num_ports;
  model.num_inst = num_inst;
  model.num_cells = num_cells;
  model.host_port = num_ports - 1;
  model.incr_frac = 24;
  model.max_frame_len = 1518;
  frer_init(num_inst);
  for (int inst = 0; inst < MAX_INST; inst++) model.inst[inst].bucket_empty = -SWEEP_HORIZON;
  for (int group = 0; group < MAX_GROUPS; group++) model.group[group].elig = -SWEEP_HORIZON;
  for (int port = 0; port < GG_MAX_PORTS; port++) {
    model.port_in[port].pvid = 1;
    model.port_in[port].default_prio = 0;
    model.port_in[port].ingress_filter = 0;
    model.port_in[port].learn_en = 1;
    model.port_out[port].tx_enable = 1;
    model.port_out[port].rate_mbps = 10000;
    model.tas[port].disabled_gates = 0xff;
    model.tas[port].phase.disabled_gates = 0xff;
    model.tas[port].old_phase.disabled_gates = 0xff;
    model.tas[port].shown_disabled = 0xff;
    model.tas[port].change_cycle = -(1ll << 40);
    model.tas[port].settle_from = -(1ll << 40);
    model.tas[port].settle_to = -(1ll << 40);
    select_init(&model.select[port]);
    select_init(&model.pmac_select[port]);
    model.preempt[port].rx_limit = PMAC_LIMIT_RESET_NS << TIME_FRAC;
    model.preempt[port].wire_x = -(1ll << 60);
    model.preempt[port].wire_p = -(1ll << 60);
    for (int prio = 0; prio < 8; prio++) {
      model.port_out[port].prio_to_class[prio] = prio;
      model.port_out[port].pcp_remap[prio] = prio;
    }
  }
}

// Reset of the switch at a cycle: every frame held is lost and time restarts
void gg_model_reset(long long zero_cycle, int incr) {
  int ports = model.num_ports, inst = model.num_inst, cells = model.num_cells, en_sgate = model.en_sgate;
  int en_cbs = model.en_cbs, en_tas = model.en_tas, en_preempt = model.en_preempt, en_cut = model.en_cut;
  uint32_t pmac_mask = model.pmac_mask;
  gg_model_init(ports, inst, cells);
  model.en_cut = en_cut;
  model.en_preempt = en_preempt;
  model.pmac_mask = pmac_mask;
  model.en_sgate = en_sgate;
  model.en_cbs = en_cbs;
  model.en_tas = en_tas;
  model.zero_cycle = zero_cycle;
  for (int port = 0; port < GG_MAX_PORTS; port++) {
    model.select[port].last_start = zero_cycle;
    model.select[port].last_end = zero_cycle;
    for (int tclass = 0; tclass < GG_NUM_CLASSES; tclass++) model.select[port].cbs[tclass].cycle = zero_cycle;
    model.pmac_select[port].last_start = zero_cycle;
    model.pmac_select[port].last_end = zero_cycle;
  }
  model.base_cycle = zero_cycle;
  model.base_acc = 0;
  model.incr = (uint32_t)incr;
  model.last_step = -(1ll << 40);
  frer_set_time_step((uint64_t)model.incr >> (model.incr_frac - TIME_FRAC));
}

void gg_model_set_max_frame_len(int len) { model.max_frame_len = len; }

void gg_model_set_features(int en_sgate, int en_cbs, int en_tas) {
  model.en_sgate = en_sgate;
  model.en_cbs = en_cbs;
  model.en_tas = en_tas;
}

void gg_model_set_frer(int en_frer) { frer_set_enable(en_frer); }

// Sweep resets and latent tests that have surely run by a cycle. Returns the
// number of recovery functions whose timer reset may still be pending.
int gg_model_frer_settle(long long cycle) { return frer_settle_time(time_at(cycle)); }

// Shaped queues in which a later copy had an earlier E than the one before
long long gg_model_elig_disorder(void) { return (long long)model.elig_disorder; }

// gPTP time in picoseconds, through every PTP_INCR write and step
#define PTP_INCR_RESET 0x03200000ll

static int64_t ptp_acc(int64_t cycle) {
  int64_t start = model.zero_cycle, incr = PTP_INCR_RESET, base = 0;
  if (cycle < model.zero_cycle) return 0;
  for (int index = 0; index < model.ptp_segs; index++)
    if (model.ptp_seg[index].start <= cycle) {
      start = model.ptp_seg[index].start;
      incr = model.ptp_seg[index].incr;
      base = model.ptp_seg[index].base;
    }
  return base + (cycle - start) * incr;
}

static int64_t ptp_incr_at(int64_t cycle) {
  int64_t incr = PTP_INCR_RESET;
  for (int index = 0; index < model.ptp_segs; index++)
    if (model.ptp_seg[index].start <= cycle) incr = model.ptp_seg[index].incr;
  return incr;
}

static int64_t ptp_at(int64_t cycle) { return ptp_acc(cycle) * 1000 >> 24; }

// The selector places a time ahead in the gate list by the offset between
// local and gPTP time (whole ns) in the cycle of the judgement
static int64_t ptp_judged(int64_t now_cycle, int64_t at_time) {
  int64_t whole = (ptp_acc(now_cycle) >> 24) * 1000;
  return whole + ((at_time - (int64_t)time_at(now_cycle)) * 1000 >> TIME_FRAC);
}

// Largest relative rate between the two times so far, in parts per 10^9
static void update_rate_dev(void) {
  int64_t local = (int64_t)model.incr << (24 - model.incr_frac), worst = 0;
  for (int index = -1; index < model.ptp_segs; index++) {
    int64_t incr = index < 0 ? PTP_INCR_RESET : model.ptp_seg[index].incr;
    int64_t dev = llabs(incr - local) * 1000000000ll / (local ? local : 1);
    if (dev > worst) worst = dev;
  }
  if (worst > model.rate_dev_ppb) model.rate_dev_ppb = worst;
}

static void ptp_push(int64_t start, int64_t incr, int64_t base) {
  if (model.ptp_segs == PTP_SEGMENTS) {
    memmove(&model.ptp_seg[0], &model.ptp_seg[1], sizeof(ptp_segment_t) * (PTP_SEGMENTS - 1));
    model.ptp_segs--;
  }
  model.ptp_seg[model.ptp_segs].start = start;
  model.ptp_seg[model.ptp_segs].incr = incr;
  model.ptp_seg[model.ptp_segs].base = base;
  model.ptp_segs++;
}

static void tas_step_settle(int port, int64_t start, int64_t step_ps);

// A PTP_INCR write in cycle H counts from the sum that ends cycle H + 1
void gg_model_ptp_incr(long long write_cycle, int incr) {
  ptp_push(write_cycle + 1, (int64_t)(uint32_t)incr, ptp_acc(write_cycle + 1));
  update_rate_dev();
}

// A step written in cycle H is first seen in cycle H + 2, in 2^-16 ns
void gg_model_ptp_step(long long write_cycle, long long step) {
  int64_t start = write_cycle + 2;
  int64_t step_ps = (int64_t)step * 1000 / 65536;
  ptp_push(start, ptp_incr_at(start), ptp_acc(start) + (int64_t)step * 256);
  model.last_step = start;
  for (int port = 0; port < model.num_ports; port++) tas_step_settle(port, start, step_ps);
}

// List hold in each entry of a cycle. Every cycle but the first starts with
// the hold that the one before left, and we take the first cycle the same.
enum { GCL_OP_SET_GATES = 0, GCL_OP_HOLD = 1, GCL_OP_RELEASE = 2 };

static void list_hold(gate_phase_t *phase, const uint8_t *ops) {
  int held = 0;
  memcpy(phase->ops, ops, sizeof(phase->ops));
  for (int pass = 0; pass < 2; pass++)
    for (int entry = 0; entry < phase->len; entry++) {
      if (ops[entry] == GCL_OP_HOLD) held = 1;
      else if (ops[entry] == GCL_OP_RELEASE) held = 0;
      phase->hold[entry] = (uint8_t)held;
    }
}

// A change makes the admin list oper at the base time, or at the first cycle
// boundary at least 512 ns ahead when the base time is not
static void tas_commit(tas_port_t *tas, int64_t cycle, const uint32_t *data) {
  int64_t now = ptp_at(cycle);
  gate_phase_t next;
  tas->base = (int64_t)field(data, 0, 64) * 1000;
  tas->cycle_time = (int64_t)field(data, 64, 32) * 1000;
  tas->len = (int)field(data, 96, 7);
  tas->disabled_gates = (int)field(data, 103, 8);
  if (!field(data, 112, 1)) return;
  memset(&next, 0, sizeof(next));
  next.disabled_gates = tas->disabled_gates;
  tas->old_phase = now >= tas->phase_from ? tas->phase : tas->old_phase;
  tas->shown_disabled = tas->old_phase.disabled_gates;

  // while no list runs, the gates show the disabled state just written
  if (!tas->old_phase.running) tas->old_phase.disabled_gates = tas->disabled_gates;
  tas->change_cycle = cycle;
  tas->phase_from = now;
  if (field(data, 111, 1) && tas->cycle_time > 0 && tas->len > 0) {
    next.running = 1;
    next.cycle_time = tas->cycle_time;
    next.len = tas->len > GCL_ENTRIES ? GCL_ENTRIES : tas->len;
    memcpy(next.gates, tas->gates, sizeof(next.gates));
    memcpy(next.interval, tas->interval, sizeof(next.interval));
    list_hold(&next, tas->ops);
    next.start = tas->base;
    if (next.start < now + 512000) {
      int64_t cycles = (now + 512000 - tas->base + tas->cycle_time - 1) / tas->cycle_time;
      next.start = tas->base + cycles * tas->cycle_time;
    }
    tas->phase_from = next.start;
  }
  tas->phase = next;
}

// Table commits, in merge order
static int is_pmac_port(int port) {
  return model.en_preempt && port >= 0 && port < model.num_ports - 1 && ((model.pmac_mask >> port) & 1);
}

static int pmac_count(void) {
  int count = 0;
  for (int port = 0; port < model.num_ports; port++) count += is_pmac_port(port);
  return count;
}

// A class whose status changes moves at once when it has no frame queued or
// on the wire, because the model pops a frame only when its last byte has
// left. Otherwise the move waits for the first frame seen on the new channel.
static void preempt_status(int port, int status) {
  preempt_port_t *entry = &model.preempt[port];
  for (int tclass = 0; tclass < GG_NUM_CLASSES; tclass++) {
    int channel = (status >> tclass) & 1, pending = 0;
    if (entry->bound[tclass] == channel) continue;
    for (int shaped = 0; shaped < GG_SHAPED_QUEUES; shaped++)
      if (model.expect[port][tclass * GG_SHAPED_QUEUES + shaped].head) pending = 1;
    entry->bound[tclass] = pending ? CHANNEL_MOVING : channel;
  }
}

void gg_model_set_preempt(int en_preempt, int pmac_mask) {
  model.en_preempt = en_preempt;
  model.pmac_mask = (uint32_t)pmac_mask;
}

void gg_model_commit(long long cycle, int table, int index, const uint32_t *data) {
  int64_t now = (int64_t)time_at(cycle);
  switch (table) {
    case GG_TBL_FDB: {
      fdb_entry_t *entry;
      uint32_t port_mask = (1u << model.num_ports) - 1;
      if (index >= FDB_SETS * FDB_WAYS) break;
      entry = &model.fdb[index / FDB_WAYS][index % FDB_WAYS];
      entry->mac = field(data, 0, 48);
      entry->vid = (int)field(data, 48, 12);
      entry->valid = (int)field(data, 60, 1);
      entry->is_static = (int)field(data, 61, 1);
      entry->hit = (int)field(data, 62, 1);
      entry->mask = (uint32_t)field(data, 64, 16) & port_mask;
      entry->port = (int)field(data, 80, 4);
      if (!entry->is_static) entry->mask = 1u << entry->port;
      break;
    }
    case GG_TBL_VLAN: {
      uint32_t port_mask = (1u << model.num_ports) - 1;
      if (index >= NUM_VLANS) break;
      model.vlan[index].member = (uint32_t)field(data, 0, 16) & port_mask;
      model.vlan[index].untag = (uint32_t)field(data, 16, 16) & port_mask;
      break;
    }
    case GG_TBL_PORT_IN: {
      port_in_t *entry;
      if (index >= model.num_ports) break;
      entry = &model.port_in[index];
      entry->pvid = (int)field(data, 0, 12);
      entry->default_prio = (int)field(data, 12, 3);
      entry->ingress_filter = (int)field(data, 15, 1);
      entry->learn_en = (int)field(data, 16, 1);
      break;
    }
    case GG_TBL_STREAM_HASH:
    case GG_TBL_STREAM_TCAM: {
      stream_entry_t *entry;
      if (table == GG_TBL_STREAM_HASH && index >= STREAM_SETS * STREAM_WAYS) break;
      if (table == GG_TBL_STREAM_TCAM && index >= STREAM_TCAM) break;
      entry = table == GG_TBL_STREAM_HASH ? &model.stream_hash[index] : &model.stream_tcam[index];
      entry->da = field(data, 0, 48);
      entry->vid = (int)field(data, 48, 12);
      entry->pcp = (int)field(data, 60, 3);
      entry->valid = (int)field(data, 63, 1);
      entry->handle = (int)field(data, 64, 11);
      entry->no_learn = (int)field(data, 75, 1);
      entry->da_mask = field(data, 128, 48);
      entry->vid_mask = (int)field(data, 176, 12);
      entry->pcp_mask = (int)field(data, 188, 3);
      break;
    }
    case GG_TBL_FILTER: {
      filter_t *entry;
      if (index >= model.num_inst) break;
      entry = &model.filter[index];
      entry->max_sdu = (int)field(data, 0, 14);
      entry->sdu_en = (int)field(data, 14, 1);
      entry->block_en = (int)field(data, 15, 1);
      entry->gate_en = (int)field(data, 16, 1);
      entry->gate = (int)field(data, 17, 5);
      entry->meter_en = (int)field(data, 22, 1);
      entry->meter = (int)field(data, 23, 11);
      entry->ats_en = (int)field(data, 34, 1);
      entry->ats_inst = (int)field(data, 35, 11);
      entry->blocked = 0;
      break;
    }
    case GG_TBL_METER: {
      meter_t *entry;
      if (index >= model.num_inst) break;
      entry = &model.meter[index];
      entry->cir = field(data, 0, 30);
      entry->cbs = (u128_t)field(data, 32, 24) << 44;
      entry->eir = field(data, 64, 30);
      entry->ebs = (u128_t)field(data, 96, 24) << 44;
      entry->coupling = (int)field(data, 128, 1);
      entry->color_aware = (int)field(data, 129, 1);
      entry->drop_yellow = (int)field(data, 130, 1);
      entry->mark_red_en = (int)field(data, 131, 1);
      entry->all_red = 0;
      entry->committed = entry->cbs;
      entry->excess = entry->ebs;
      entry->last = now;
      break;
    }
    case GG_TBL_SGATE: {
      if (index >= 32) break;
      model.sgate[index].enable = (int)field(data, 1, 1);
      model.sgate[index].init_state = (int)field(data, 2, 5);
      break;
    }
    case GG_TBL_ATS_INST: {
      ats_inst_t *entry;
      if (index >= model.num_inst) break;
      entry = &model.inst[index];
      entry->tpb = (int64_t)field(data, 0, 28);
      entry->group = (int)field(data, 64, 10) & (model.num_inst / 2 - 1);
      entry->burst = (int64_t)((field(data, 32, 24) * (uint64_t)entry->tpb) & ((1ull << 40) - 1));
      if (field(data, 80, 1)) entry->bucket_empty = now - SWEEP_HORIZON;
      break;
    }
    case GG_TBL_ATS_GROUP: {
      ats_group_t *entry;
      if (index >= model.num_inst / 2) break;
      entry = &model.group[index];
      entry->max_residence = (int64_t)field(data, 0, 40);
      if (field(data, 64, 1)) entry->elig = now - SWEEP_HORIZON;
      break;
    }
    case GG_TBL_ATS_PORT_GROUP: {
      if (index >= model.num_ports * 8) break;
      model.port_group[index].group = (int)field(data, 0, 10) & (model.num_inst / 2 - 1);
      model.port_group[index].enable = (int)field(data, 16, 1);
      break;
    }
    case GG_TBL_PORT_OUT: {
      port_out_t *entry = &model.port_out[index % GG_MAX_PORTS];
      entry->rate_mbps = (int)field(data, 0, 16);
      for (int prio = 0; prio < 8; prio++) {
        entry->prio_to_class[prio] = (int)field(data, 16 + 3 * prio, 3);
        entry->pcp_remap[prio] = (int)field(data, 40 + 3 * prio, 3);
      }
      entry->tx_enable = (int)field(data, 64, 1);
      break;
    }
    case GG_TBL_SQ_MAP:
      model.sq_map[index % (GG_MAX_PORTS * 8)] = (int)field(data, 0, 4);
      break;
    case GG_TBL_CBS: {
      cbs_class_t *cbs = &model.select[(index / 8) % GG_MAX_PORTS].cbs[index % 8];
      if (index >= model.num_ports * 8 || !model.en_cbs) break;
      cbs->idle_slope = (int64_t)field(data, 0, 32);
      cbs->send_slope = (int64_t)(int32_t)field(data, 32, 32);
      cbs->hi_credit = (int64_t)(int32_t)field(data, 64, 32) * 65536;
      cbs->lo_credit = (int64_t)(int32_t)field(data, 96, 32) * 65536;
      if (field(data, 128, 1) && !cbs->enable) {
        cbs->credit_low = 0;
        cbs->credit_high = 0;
        cbs->enable_cycle = cycle;
      }
      cbs->enable = (int)field(data, 128, 1);
      break;
    }
    case GG_TBL_TAS_GCL: {
      tas_port_t *tas = &model.tas[(index / GCL_ENTRIES) % GG_MAX_PORTS];
      if (index >= model.num_ports * GCL_ENTRIES || !model.en_tas) break;
      tas->gates[index % GCL_ENTRIES] = (uint8_t)field(data, 0, 8);
      tas->interval[index % GCL_ENTRIES] = (int64_t)field(data, 8, 32) * 1000;
      tas->ops[index % GCL_ENTRIES] = is_pmac_port(index / GCL_ENTRIES) ? (uint8_t)field(data, 40, 2) : 0;
      break;
    }
    case GG_TBL_PREEMPT:
      if (!is_pmac_port(index)) break;
      preempt_status(index, (int)field(data, 0, 8));
      model.preempt[index].preemptable = (int)field(data, 0, 8);
      model.preempt[index].add_frag_size = (int)field(data, 8, 2);
      model.preempt[index].rx_limit = (int64_t)field(data, 16, 22) << TIME_FRAC;
      break;
    case GG_TBL_TAS_MAXSDU:
      if (index >= model.num_ports * 8 || !model.en_tas) break;
      model.tas[index / 8].max_sdu[index % 8] = (int)field(data, 0, 14);
      break;
    case GG_TBL_TAS:
      if (index >= model.num_ports || !model.en_tas) break;
      tas_commit(&model.tas[index], cycle, data);
      break;
    case GG_TBL_FRER_STREAM:
    case GG_TBL_FRER_GEN:
    case GG_TBL_FRER_RECOV:
      frer_commit((uint64_t)now, table, index, data);
      break;
    default:
      break;
  }
}

// Header parse
typedef struct {
  uint64_t da;
  uint64_t sa;
  int tagged;
  int vid;
  int pcp;
  int dei;
  int etype;
  int header_len;
  int rtag;
  int rtag_seq;
  int rtag_at;
  int min_len;
} header_t;

static uint64_t mac_at(const uint8_t *bytes) {
  uint64_t mac = 0;
  for (int i = 0; i < 6; i++) mac = (mac << 8) | bytes[i];
  return mac;
}

static void parse(const uint8_t *bytes, int len, header_t *header) {
  memset(header, 0, sizeof(*header));
  if (len < 14) return;
  header->da = mac_at(bytes);
  header->sa = mac_at(bytes + 6);
  header->etype = (bytes[12] << 8) | bytes[13];
  header->header_len = 14;
  if (header->etype == 0x8100 && len >= 18) {
    int tci = (bytes[14] << 8) | bytes[15];
    header->tagged = 1;
    header->pcp = tci >> 13;
    header->dei = (tci >> 12) & 1;
    header->vid = tci & 0xfff;
    header->etype = (bytes[16] << 8) | bytes[17];
    header->header_len = 18;
  }
  header->min_len = header->header_len;
  if (header->etype == 0x8100 && !header->tagged) header->min_len = 18;

  // one R-TAG, directly after the SA or the one VLAN tag
  if (header->etype == GG_RTAG_ETYPE) {
    int at = header->header_len - 2;
    header->min_len = header->header_len + GG_RTAG_BYTES;
    if (len >= at + GG_RTAG_BYTES + 2) {
      header->rtag = 1;
      header->rtag_at = at;
      header->rtag_seq = (bytes[at + 4] << 8) | bytes[at + 5];
      header->etype = (bytes[at + 6] << 8) | bytes[at + 7];
      header->header_len = at + GG_RTAG_BYTES + 2;
    }
  }
}

// Forwarding database. The lowest matching way wins.
static fdb_entry_t *fdb_find(uint64_t mac, int vid) {
  int set = fdb_hash(mac, vid);
  for (int way = 0; way < FDB_WAYS; way++) {
    fdb_entry_t *entry = &model.fdb[set][way];
    if (entry->valid && entry->mac == mac && entry->vid == vid) return entry;
  }
  return NULL;
}

static void fdb_learn(uint64_t mac, int vid, int port) {
  fdb_entry_t *entry = fdb_find(mac, vid);
  int set = fdb_hash(mac, vid);
  if (entry) {
    if (!entry->is_static) {
      entry->port = port;
      entry->mask = 1u << port;
      entry->hit = 1;
    }
    return;
  }
  for (int way = 0; way < FDB_WAYS; way++) {
    entry = &model.fdb[set][way];
    if (!entry->valid) {
      entry->valid = 1;
      entry->is_static = 0;
      entry->hit = 1;
      entry->mac = mac;
      entry->vid = vid;
      entry->port = port;
      entry->mask = 1u << port;
      return;
    }
  }
  model.learn_fails++;
}

// Stream identification
static int stream_lookup(uint64_t da, int vid, int pcp, int *handle, int *no_learn) {
  int set = stream_hash_set(da, vid, pcp);
  for (int way = 0; way < STREAM_WAYS; way++) {
    stream_entry_t *entry = &model.stream_hash[set * STREAM_WAYS + way];
    if (entry->valid && entry->da == da && entry->vid == vid && entry->pcp == pcp) {
      *handle = entry->handle;
      *no_learn = entry->no_learn;
      return 1;
    }
  }
  for (int index = 0; index < STREAM_TCAM; index++) {
    stream_entry_t *entry = &model.stream_tcam[index];
    if (entry->valid && ((entry->da ^ da) & entry->da_mask) == 0 &&
        ((entry->vid ^ vid) & entry->vid_mask) == 0 && ((entry->pcp ^ pcp) & entry->pcp_mask) == 0) {
      *handle = entry->handle;
      *no_learn = entry->no_learn;
      return 1;
    }
  }
  return 0;
}

// Eligibility time. L x tpb and the burst time are exact in local time units.
static void ats_shape(gg_decision_t *decision, int port) {
  int64_t arrival = (int64_t)decision->arrival;
  int64_t elig = arrival;
  ats_group_t *group;

  if (decision->ats_en) {
    ats_inst_t *inst = &model.inst[decision->ats_inst];
    int64_t length_time = (int64_t)(((uint64_t)decision->len * (uint64_t)inst->tpb) & ((1ull << 40) - 1));
    int64_t scheduler = inst->bucket_empty + length_time;
    int64_t full = inst->bucket_empty + inst->burst;
    group = &model.group[inst->group];
    if (group->elig > elig) elig = group->elig;
    if (scheduler > elig) elig = scheduler;
    decision->elig = (uint64_t)elig;

    // a residence discard changes no state
    if (elig > arrival + group->max_residence) {
      decision->drop = GG_DROP_RESIDENCE;
      return;
    }
    group->elig = elig;
    inst->bucket_empty = scheduler + (elig > full ? elig - full : 0);
    return;
  }

  // default group of the ingress port and priority
  ats_port_group_t *default_group = &model.port_group[port * 8 + decision->rx_prio];
  if (!default_group->enable) return;
  group = &model.group[default_group->group];
  if (group->elig > elig) elig = group->elig;
  decision->elig = (uint64_t)elig;
  if (elig > arrival + group->max_residence) {
    decision->drop = GG_DROP_RESIDENCE;
    return;
  }
  group->elig = elig;
}

// Egress edit
static uint8_t *edit_frame(const uint8_t *bytes, int len, const header_t *header, const gg_decision_t *decision,
                           const gg_frer_fwd_t *frer_fwd, int port, int *out_len) {
  int untag = (decision->untag_mask >> port) & 1;
  int body = len - header->header_len;
  uint8_t *out = malloc((size_t)len + 16);
  int pos = 12;
  memcpy(out, bytes, 12);
  if (!untag) {
    int pcp = model.port_out[port].pcp_remap[decision->prio];
    int dei = header->dei || decision->color == 1;
    int tci = (pcp << 13) | (dei << 12) | decision->vid;
    out[pos++] = 0x81;
    out[pos++] = 0x00;
    out[pos++] = (uint8_t)(tci >> 8);
    out[pos++] = (uint8_t)tci;
  }

  // R-TAG after the VLAN tag as edited: kept as stored without FRER, and
  // with FRER sent on the encode ports of a numbered frame only
  if (!frer_fwd->frer_en && header->rtag) {
    memcpy(out + pos, bytes + header->rtag_at, GG_RTAG_BYTES);
    pos += GG_RTAG_BYTES;
  } else if (frer_fwd->frer_en && frer_fwd->seq_valid && ((frer_fwd->encode_mask >> port) & 1)) {
    out[pos++] = (uint8_t)(GG_RTAG_ETYPE >> 8);
    out[pos++] = (uint8_t)GG_RTAG_ETYPE;
    out[pos++] = 0;
    out[pos++] = 0;
    out[pos++] = (uint8_t)(frer_fwd->seq >> 8);
    out[pos++] = (uint8_t)frer_fwd->seq;
  }
  out[pos++] = (uint8_t)(header->etype >> 8);
  out[pos++] = (uint8_t)header->etype;
  memcpy(out + pos, bytes + header->header_len, (size_t)body);
  *out_len = pos + body;
  return out;
}

static void expect_push(int port, int queue, gg_expect_t *entry) {
  expect_queue_t *fifo = &model.expect[port][queue];
  entry->next = NULL;
  if (fifo->tail) fifo->tail->next = entry;
  else fifo->head = entry;
  fifo->tail = entry;
  fifo->count++;
}

// Two-rate three-color meter, exact in 2^-44 bytes
static void meter_frame(meter_t *meter, gg_decision_t *decision, int dei) {
  u128_t length = (u128_t)decision->len << 44;
  u128_t dt = (u128_t)(uint64_t)((int64_t)decision->t_eof - meter->last);
  u128_t committed = meter->committed + dt * meter->cir;
  u128_t excess = meter->excess + dt * meter->eir;
  u128_t over = 0;
  int green_in = !(meter->color_aware && dei);

  if (committed > meter->cbs) {
    over = committed - meter->cbs;
    committed = meter->cbs;
  }
  if (meter->coupling) excess += over;
  if (excess > meter->ebs) excess = meter->ebs;

  if (meter->all_red) {
    decision->color = 2;
  } else if (green_in && committed >= length) {
    decision->color = 0;
    committed -= length;
  } else if (excess >= length) {
    decision->color = 1;
    excess -= length;
  } else {
    decision->color = 2;
    if (meter->mark_red_en) meter->all_red = 1;
  }
  meter->committed = committed;
  meter->excess = excess;
  meter->last = (int64_t)decision->t_eof;
  if (decision->color == 2 || (decision->color == 1 && meter->drop_yellow)) decision->drop = GG_DROP_RED;
}

// Stream counters of one frame. The model looks up no stream for a frame that
// the receive checks drop, and the tests that compare these counters send
// no such frame on a stream.
static void stream_count(const gg_decision_t *decision) {
  stream_event_t *event = &model.stream_events[decision->serial % STREAM_EVENT_RING];
  int handle = decision->stream;

  event->serial = decision->serial;
  event->counted = decision->stream_hit && handle < model.num_inst;
  event->handle = handle;
  event->color = decision->color;
  if (!event->counted) return;
  model.stream_counts[handle][STREAM_MATCHED]++;
  if (decision->drop == GG_DROP_NONE) model.stream_counts[handle][STREAM_PASSED]++;
  else if (decision->drop >= GG_DROP_SDU && decision->drop <= GG_DROP_RESIDENCE)
    model.stream_counts[handle][2 + decision->drop - GG_DROP_SDU]++;
  if (decision->color == 1) model.stream_counts[handle][STREAM_YELLOW]++;
}

// A frame refused for want of buffer reaches the lookup with its drop set,
// and then the specification gives its stream fields no meaning. It leaves
// PASSED and YELLOW, and MATCHED may or may not count it.
static void stream_uncount(uint64_t serial) {
  stream_event_t *event = &model.stream_events[serial % STREAM_EVENT_RING];
  if (event->serial != serial || !event->counted) return;
  model.stream_counts[event->handle][STREAM_MATCHED]--;
  model.stream_counts[event->handle][STREAM_PASSED]--;
  if (event->color == 1) model.stream_counts[event->handle][STREAM_YELLOW]--;
  model.stream_cancelled[event->handle]++;
  event->counted = 0;
}

long long gg_model_stream_count(int handle, int counter) {
  if (handle < 0 || handle >= MAX_INST || counter < 0 || counter >= STREAM_COUNTERS) return 0;
  return (long long)model.stream_counts[handle][counter];
}

long long gg_model_stream_cancelled(int handle) {
  if (handle < 0 || handle >= MAX_INST) return 0;
  return (long long)model.stream_cancelled[handle];
}

// Receive side
void gg_model_rx_byte(int port, int value) {
  if (model.rx_len[port] < GG_MAX_FRAME + 8) model.rx_buf[port][model.rx_len[port]] = (uint8_t)value;
  model.rx_len[port]++;
}

void gg_model_pmac_rx_byte(int port, int value) {
  if (model.pmac_rx_len[port] < GG_MAX_FRAME + 8) model.pmac_rx_buf[port][model.pmac_rx_len[port]] = (uint8_t)value;
  model.pmac_rx_len[port]++;
}

static long long rx_frame(int port, const uint8_t *bytes, int len, long long first_cycle, long long last_cycle,
                          int tuser, int tdest, int pmac);

// One frame, in merge order. Returns its serial number.
long long gg_model_rx_frame(int port, long long first_cycle, long long last_cycle, int tuser, int tdest) {
  int len = model.rx_len[port];
  model.rx_len[port] = 0;
  return rx_frame(port, model.rx_buf[port], len, first_cycle, last_cycle, tuser, tdest, 0);
}

long long gg_model_pmac_rx_frame(int port, long long first_cycle, long long last_cycle, int tuser) {
  int len = model.pmac_rx_len[port];
  model.pmac_rx_len[port] = 0;
  return rx_frame(port, model.pmac_rx_buf[port], len, first_cycle, last_cycle, tuser, 0, 1);
}

static long long cut_eof(int port, const uint8_t *bytes, int len, const header_t *header,
                         const gg_decision_t *received);

static long long rx_frame(int port, const uint8_t *bytes, int len, long long first_cycle, long long last_cycle,
                          int tuser, int tdest, int pmac) {
  header_t header;
  gg_decision_t decision;
  gg_frer_fwd_t frer_fwd;
  int handle = 0, no_learn = 0;
  uint32_t all_ports = (1u << model.num_ports) - 1;

  cut_rx_t *cut_rx = pmac ? NULL : &model.cut_rx[port];
  int announced = cut_rx != NULL && cut_rx->active;

  memset(&decision, 0, sizeof(decision));
  decision.serial = announced ? cut_rx->decision.serial : model.serial++;
  decision.port = port;
  decision.len = len & 0x3fff;
  decision.arrival = time_at(first_cycle);
  decision.t_eof = time_at(last_cycle);
  decision.elig = decision.arrival;
  model.frames_in++;
  parse(bytes, len, &header);

  // receive errors, and last a pMAC frame held by its link partner past the limit
  if (tuser) decision.drop = GG_DROP_RX_ERROR;
  else if (len > model.max_frame_len) decision.drop = GG_DROP_RX_OVERSIZE;
  else if (len < 14 || len < header.min_len)
    decision.drop = GG_DROP_RX_RUNT;
  else if (pmac && last_cycle > first_cycle &&
           (int64_t)(decision.t_eof - decision.arrival) > model.preempt[port].rx_limit)
    decision.drop = GG_DROP_RX_PMAC_LIMIT;

  // a cut-through frame applies the decision kept at its header item
  if (announced) {
    cut_rx->active = 0;
    if (cut_rx->decision.cut) return cut_eof(port, bytes, len, &header, &decision);
  }

  // classification
  decision.rx_prio = header.tagged ? header.pcp : model.port_in[port].default_prio;
  decision.prio = decision.rx_prio;
  decision.vid = (header.tagged && header.vid != 0) ? header.vid : model.port_in[port].pvid;
  decision.color = 0;

  if (decision.drop == GG_DROP_NONE) {
    int direct = port == model.host_port && ((tdest >> HOST_DIRECT_BIT) & 1);
    vlan_entry_t *vlan = &model.vlan[decision.vid];
    int filtered = 0;
    fdb_entry_t *da_entry;

    decision.untag_mask = vlan->untag;
    decision.stream_hit = stream_lookup(header.da, decision.vid, decision.rx_prio, &handle, &no_learn);
    decision.stream = decision.stream_hit ? handle : 0;

    if (direct) {
      decision.dst_mask = 1u << (tdest & 0xf);
    } else if ((header.da >> 4) == 0x0180C200000ull) {
      decision.dst_mask = 1u << model.host_port;
    } else if (model.port_in[port].ingress_filter && !((vlan->member >> port) & 1)) {
      decision.drop = GG_DROP_VLAN_INGRESS;
      filtered = 1;
    } else if ((da_entry = fdb_find(header.da, decision.vid)) != NULL) {
      decision.dst_mask = da_entry->mask & vlan->member;
    } else {
      decision.dst_mask = vlan->member;
    }
    decision.dst_mask &= all_ports & ~(1u << port);
    if (decision.drop == GG_DROP_NONE && decision.dst_mask == 0) decision.drop = GG_DROP_NO_DEST;

    // learning after the DA lookup; frames with no destination still learn
    if (model.port_in[port].learn_en && !direct && !filtered && !((header.sa >> 40) & 1) &&
        !(decision.stream_hit && no_learn))
      fdb_learn(header.sa, decision.vid, port);
  }

  // filtering, gates and metering
  if (decision.stream_hit) {
    filter_t *filter = &model.filter[decision.stream % MAX_INST];
    if (filter->ats_en) {
      decision.ats_en = 1;
      decision.ats_inst = filter->ats_inst;
    }
    if (decision.drop == GG_DROP_NONE) {
      if (filter->blocked) {
        decision.drop = GG_DROP_BLOCKED;
      } else if (filter->sdu_en && len > filter->max_sdu) {
        decision.drop = GG_DROP_SDU;
        if (filter->block_en) filter->blocked = 1;
      }
      if (decision.drop == GG_DROP_NONE && filter->gate_en && model.en_sgate) {
        sgate_t *gate = &model.sgate[filter->gate];
        int state = gate->init_state;
        if (gate->enable) model.gate_running_frames++;
        if (!(state & 1)) decision.drop = GG_DROP_GATE;
        else if (state & 2) decision.prio = (state >> 2) & 7;
      }
    }

    // recovery and generation between the gate and the meter
    frer_frame(decision.serial, decision.stream_hit, decision.stream, header.rtag, header.rtag_seq, decision.t_eof,
               &decision.drop, &frer_fwd);
    if (decision.drop == GG_DROP_NONE && filter->meter_en && filter->meter < model.num_inst)
      meter_frame(&model.meter[filter->meter], &decision, header.dei);
  } else {
    frer_frame(decision.serial, 0, 0, header.rtag, header.rtag_seq, decision.t_eof, &decision.drop, &frer_fwd);
  }
  if (decision.drop == GG_DROP_NONE) ats_shape(&decision, port);

  // queue every copy
  if (decision.drop == GG_DROP_NONE) {
    for (int out_port = 0; out_port < model.num_ports; out_port++) {
      if (!((decision.dst_mask >> out_port) & 1)) continue;
      gg_expect_t *entry = calloc(1, sizeof(*entry));
      int tclass = model.port_out[out_port].prio_to_class[decision.prio];
      int shaped = 0;
      if (tclass == 5 || tclass == 6) shaped = frer_fwd.sq_en ? frer_fwd.sq : model.sq_map[port * 8 + decision.rx_prio];
      entry->serial = decision.serial;
      entry->in_port = port;
      entry->in_len = len & 0x3fff;
      entry->queue = tclass * GG_SHAPED_QUEUES + shaped;
      entry->elig = decision.elig;
      entry->seen_early = NOT_SEEN;
      entry->seen_late = NOT_SEEN;
      entry->passed_by = -1;
      entry->oversize = model.tas[out_port].max_sdu[tclass] != 0 && entry->in_len > model.tas[out_port].max_sdu[tclass];
      entry->data = edit_frame(bytes, len, &header, &decision, &frer_fwd, out_port, &entry->len);
      if (tclass == 5 || tclass == 6) {
        if (model.last_elig_valid[out_port][entry->queue] && entry->elig < model.last_elig[out_port][entry->queue])
          model.elig_disorder++;
        model.last_elig[out_port][entry->queue] = entry->elig;
        model.last_elig_valid[out_port][entry->queue] = 1;
      }
      expect_push(out_port, entry->queue, entry);
      model.copies_out++;
    }
  }
  model.drops[port][decision.drop]++;
  model.drop_octets[port][decision.drop] += (uint64_t)(len & 0x3fff);
  // serial + 1 of a frame counted in PMAC_RX, for a later cancel
  model.pmac_queued[decision.serial % STREAM_EVENT_RING] = 0;
  if (pmac && decision.drop == GG_DROP_NONE) {
    model.preempt[port].rx_frames++;
    model.preempt[port].rx_octets += (uint64_t)(len & 0x3fff);
    model.pmac_queued[decision.serial % STREAM_EVENT_RING] = decision.serial + 1;
  } else if (decision.drop == GG_DROP_RX_PMAC_LIMIT) {
    model.preempt[port].limit_frames++;
    model.preempt[port].limit_octets += (uint64_t)(len & 0x3fff);
  }
  stream_count(&decision);

  model.ring[model.ring_tail % DECISION_RING] = decision;
  model.ring_tail++;
  return (long long)decision.serial;
}

// Decisions for the bound monitor, oldest first. Returns 0 when none is left.
int gg_model_next_decision(long long *serial, int *port, int *len, long long *arrival, int *drop,
                           long long *elig, int *dst_mask, int *ats_en, int *ats_inst, int *color,
                           int *stream_hit, int *stream, int *vid, int *rx_prio, int *prio, int *untag_mask) {
  gg_decision_t *decision;
  if (model.ring_head == model.ring_tail) return 0;
  decision = &model.ring[model.ring_head % DECISION_RING];
  model.ring_head++;
  *serial = (long long)decision->serial;
  *port = decision->port;
  *len = decision->len;
  *arrival = (long long)decision->arrival;
  *drop = decision->drop;
  *elig = (long long)decision->elig;
  *dst_mask = (int)decision->dst_mask;
  *ats_en = decision->ats_en;
  *ats_inst = decision->ats_inst;
  *color = decision->color;
  *stream_hit = decision->stream_hit;
  *stream = decision->stream;
  *vid = decision->vid;
  *rx_prio = decision->rx_prio;
  *prio = decision->prio;
  *untag_mask = (int)decision->untag_mask;
  return 1;
}

int gg_model_pending_decisions(void) { return (int)(model.ring_tail - model.ring_head); }

// Transmit side
void gg_model_tx_byte(int port, int value) {
  if (model.tx_len[port] < GG_MAX_FRAME + 8) model.tx_buf[port][model.tx_len[port]] = (uint8_t)value;
  model.tx_len[port]++;
}

static int same_bytes(const gg_expect_t *entry, int port) {
  return entry->data != NULL && entry->len == model.tx_len[port] && memcmp(entry->data, model.tx_buf[port], (size_t)entry->len) == 0;
}

void gg_model_tx_pop(int port, int queue);

// A copy that never came, on a port that may lose copies to egress
// admission or to the time-aware gate
static void skip_head(int port, int queue) {
  gg_expect_t *head = model.expect[port][queue].head;
  if (head->cut && !head->errored) model.cut_missing[port]++;
  if (head->cut && head->errored) {
    model.cut_count[port][GG_CUT_FLUSH]++;
  } else if (!head->oversize && (model.tolerant[port] & TOLERATE_REFUSED)) {
    model.refused_octets[port] += (uint64_t)head->in_len;
    model.refused[port]++;

    // A frame whose header item admitted no copy is queued at its EOF
    // record instead, behind frames that the model put after it
    if (head->cut) {
      expect_queue_t *fifo = &model.expect[port][queue];
      fifo->head = head->next;
      if (!fifo->head) fifo->tail = NULL;
      fifo->count--;
      head->next = model.fallback[port];
      model.fallback[port] = head;
      return;
    }
  } else {
    model.gate_drop_octets[port] += (uint64_t)head->in_len;
    model.gate_drops[port]++;
  }
  gg_model_tx_pop(port, queue);
}

// A copy taken as refused that comes after all: its frame fell back to
// store-and-forward, so none of its copies is cut through. The copy goes back
// to the head of its queue and the refusal is taken back.
static int cut_fallback(int port) {
  gg_expect_t **link = &model.fallback[port];
  for (gg_expect_t *entry = model.fallback[port]; entry; link = &entry->next, entry = entry->next) {
    expect_queue_t *fifo = &model.expect[port][entry->queue];
    uint64_t serial = entry->serial;
    int was_cut = entry->cut;
    if (!same_bytes(entry, port)) continue;
    *link = entry->next;
    entry->next = fifo->head;
    fifo->head = entry;
    if (!fifo->tail) fifo->tail = entry;
    fifo->count++;
    model.refused[port]--;
    model.refused_octets[port] -= (uint64_t)entry->in_len;
    if (was_cut) model.cut_missing[port]--;
    for (int other = 0; other < model.num_ports; other++) {
      for (int queue = 0; queue < GG_QUEUES_PER_PORT; queue++)
        for (gg_expect_t *copy = model.expect[other][queue].head; copy; copy = copy->next)
          if (copy->serial == serial && copy->cut) {
            copy->cut = 0;
            model.cut_admitted[other]--;
          }
      for (gg_expect_t *copy = model.fallback[other]; copy; copy = copy->next)
        if (copy->serial == serial && copy->cut) {
          copy->cut = 0;
          model.cut_admitted[other]--;
          model.cut_missing[other]--;
        }
    }
    for (int index = 0; index < CUT_TX_LOG; index++)
      if (model.cut_tx_log[index].serial == serial && model.cut_tx_log[index].port >= 0) {
        int other = model.cut_tx_log[index].port;
        model.cut_count[other][GG_CUT_TX]--;
        model.cut_octets[other][GG_CUT_TX] -= (uint64_t)model.cut_tx_log[index].octets;
        model.cut_admitted[other]--;
        model.cut_tx_log[index].port = -1;
      }
    return entry->queue;
  }
  return -2;
}

// Matches the collected frame against the head of every queue of the port.
// Returns the queue index, -1 when it matches a frame behind a queue head
// (order error), -2 when it matches nothing. On a port that tolerates
// admission refusals, the frames ahead of a match are taken as refused.
int gg_model_tx_match(int port) {
  for (int queue = 0; queue < GG_QUEUES_PER_PORT; queue++) {
    gg_expect_t *head = model.expect[port][queue].head;
    if (head && same_bytes(head, port)) return queue;
  }
  for (int queue = 0; queue < GG_QUEUES_PER_PORT; queue++)
    for (gg_expect_t *entry = model.expect[port][queue].head; entry; entry = entry->next)
      if (same_bytes(entry, port)) {
        int skippable = 1;
        for (gg_expect_t *ahead = model.expect[port][queue].head; ahead != entry; ahead = ahead->next)
          if (!ahead->oversize && !(ahead->cut && ahead->errored)) skippable = 0;
        if (!model.tolerant[port] && !skippable) return -1;
        while (model.expect[port][queue].head != entry) skip_head(port, queue);
        return queue;
      }
  return cut_fallback(port);
}

void gg_model_set_tolerant(int port, int on) { model.tolerant[port] = on; }

// Copies taken as refused, and the ones still queued at the end when asked
long long gg_model_refused(int port, int take_rest) {
  if (take_rest)
    for (int queue = 0; queue < GG_QUEUES_PER_PORT; queue++)
      while (model.expect[port][queue].head) skip_head(port, queue);
  return (long long)model.refused[port];
}

long long gg_model_gate_drops(int port) { return (long long)model.gate_drops[port]; }
long long gg_model_gate_drop_octets(int port) { return (long long)model.gate_drop_octets[port]; }

// A frame the switch dropped for want of buffer: its copies are removed
void gg_model_cancel(long long serial, int in_port, int len) {
  for (int port = 0; port < GG_MAX_PORTS; port++)
    for (int queue = 0; queue < GG_QUEUES_PER_PORT; queue++) {
      expect_queue_t *fifo = &model.expect[port][queue];
      gg_expect_t *prev = NULL;
      for (gg_expect_t *entry = fifo->head; entry; prev = entry, entry = entry->next) {
        if (entry->serial != (uint64_t)serial) continue;
        if (prev) prev->next = entry->next;
        else fifo->head = entry->next;
        if (fifo->tail == entry) fifo->tail = prev;
        fifo->count--;
        free(entry->data);
        free(entry);
        break;
      }
    }
  stream_uncount((uint64_t)serial);
  model.drops[in_port][GG_DROP_NONE]--;
  model.drops[in_port][GG_DROP_RX_NOBUF]++;
  model.drop_octets[in_port][GG_DROP_NONE] -= (uint64_t)len;
  model.drop_octets[in_port][GG_DROP_RX_NOBUF] += (uint64_t)len;

  // a pMAC frame dropped for any reason leaves PMAC_RX
  if (model.pmac_queued[serial % STREAM_EVENT_RING] == (uint64_t)serial + 1) {
    model.preempt[in_port].rx_frames--;
    model.preempt[in_port].rx_octets -= (uint64_t)len;
    model.pmac_queued[serial % STREAM_EVENT_RING] = 0;
  }
}

void gg_model_tx_head(int port, int queue, long long *serial, long long *elig, int *in_port) {
  gg_expect_t *head = model.expect[port][queue].head;
  *serial = head ? (long long)head->serial : -1;
  *elig = head ? (long long)head->elig : 0;
  *in_port = head ? head->in_port : -1;
}

void gg_model_tx_pop(int port, int queue) {
  expect_queue_t *fifo = &model.expect[port][queue];
  gg_expect_t *head = fifo->head;
  if (!head) return;
  fifo->head = head->next;
  if (!fifo->head) fifo->tail = NULL;
  fifo->count--;
  free(head->data);
  free(head);
}

void gg_model_tx_clear(int port) { model.tx_len[port] = 0; }

int gg_model_tx_len(int port) { return model.tx_len[port]; }

// Closest expected frame, for the mismatch report: same length and most equal bytes
void gg_model_tx_report(int port) {
  const gg_expect_t *best = NULL;
  int best_equal = -1;
  for (int queue = 0; queue < GG_QUEUES_PER_PORT; queue++)
    for (gg_expect_t *entry = model.expect[port][queue].head; entry; entry = entry->next) {
      int equal = 0, len = entry->len < model.tx_len[port] ? entry->len : model.tx_len[port];
      if (entry->data == NULL) continue;
      for (int i = 0; i < len; i++) equal += entry->data[i] == model.tx_buf[port][i];
      if (equal > best_equal) {
        best_equal = equal;
        best = entry;
      }
    }
  printf("port %d: seen %d bytes:", port, model.tx_len[port]);
  for (int i = 0; i < model.tx_len[port] && i < 48; i++) printf(" %02x", model.tx_buf[port][i]);
  printf("\n");
  if (!best) {
    printf("port %d: nothing expected\n", port);
    return;
  }
  printf("port %d: nearest expected serial %llu from port %d, %d bytes:", port, (unsigned long long)best->serial,
         best->in_port, best->len);
  for (int i = 0; i < best->len && i < 48 && best->data; i++) printf(" %02x", best->data[i]);
  printf("\n");
}

// Copies still to be sent. Copies above the maximum SDU of their class are
// left out, because the gate drops them.
int gg_model_outstanding(int port) {
  int count = 0;
  for (int queue = 0; queue < GG_QUEUES_PER_PORT; queue++)
    for (gg_expect_t *entry = model.expect[port][queue].head; entry; entry = entry->next)
      count += !entry->oversize && !(entry->cut && entry->errored);
  return count;
}

void gg_model_report_outstanding(int port) {
  for (int queue = 0; queue < GG_QUEUES_PER_PORT; queue++)
    for (gg_expect_t *entry = model.expect[port][queue].head; entry; entry = entry->next)
      printf("port %d: not sent: serial %llu from port %d, class %d queue %d, %d bytes%s\n", port,
             (unsigned long long)entry->serial, entry->in_port, queue / GG_SHAPED_QUEUES,
             queue % GG_SHAPED_QUEUES, entry->len,
             entry->cut ? (entry->pending ? ", cut through, end not seen" : entry->errored ? ", cut through, errored" : ", cut through") : "");
}

// Drops the model counted, per ingress port and code
long long gg_model_drops(int port, int code) { return (long long)model.drops[port][code]; }
long long gg_model_drop_octets(int port, int code) { return (long long)model.drop_octets[port][code]; }
long long gg_model_refused_octets(int port) { return (long long)model.refused_octets[port]; }

long long gg_model_frames_in(void) { return (long long)model.frames_in; }
long long gg_model_copies_out(void) { return (long long)model.copies_out; }

// Flush of everything held, as at a reset of the switch
void gg_model_flush(void) {
  for (int port = 0; port < GG_MAX_PORTS; port++) {
    for (int queue = 0; queue < GG_QUEUES_PER_PORT; queue++)
      while (model.expect[port][queue].head) gg_model_tx_pop(port, queue);
    model.rx_len[port] = 0;
    model.tx_len[port] = 0;
    model.cut_rx[port].active = 0;
  }
  model.ring_head = model.ring_tail;
  model.header_head = model.header_tail;
}

// Transmission selection. The selector judges every head at the judged
// start J of its dequeue cycle D, which the ports do not show. A frame seen
// starting in cycle S is accepted when some D between the previous start and
// S - MIN_DEQ_TO_START lets the selector pick it, with every head that only
// may have been visible then counted both ways.
#define LEAD_CYCLES 24
// A MAC may hold a first beat this long, and the guard band allows for it
#define FIRST_BEAT_HOLD_CYCLES 16
#define MIN_DEQ_TO_START 8
#define QM_HEAD_LAT 4
#define ITEM_TO_HEAD 5
#define HEAD_TO_DEQ 1
#define INPUT_WAIT_SLACK 16
#define GATE_TOL_PS 31250
#define ATS_CLASS_LOW 5
#define ATS_CLASS_HIGH 6

// The input queue of gg_qm waits behind the discard walker. Tests whose
// buffer runs full widen the slack by the walker bound of the specification,
// so only the order inside each queue stays exact.
static long long input_wait_slack = INPUT_WAIT_SLACK;

void gg_model_set_input_wait_slack(int cycles) { input_wait_slack = cycles; }

// First copy of a serial on a port, in its queues or among the copies taken
// as refused, or the next one after `from`
static gg_expect_t *copy_of(int port, uint64_t serial, gg_expect_t *from) {
  int started = from == NULL;
  for (int queue = 0; queue <= GG_QUEUES_PER_PORT; queue++) {
    gg_expect_t *entry = queue < GG_QUEUES_PER_PORT ? model.expect[port][queue].head : model.fallback[port];
    for (; entry; entry = entry->next) {
      if (started && entry->serial == serial) return entry;
      if (entry == from) started = 1;
    }
  }
  return NULL;
}

void gg_model_qm_item(long long serial, long long cycle) {
  for (int port = 0; port < model.num_ports; port++) {
    int copy = 1;
    if (!copy_of(port, (uint64_t)serial, NULL)) continue;
    for (int lower = 0; lower < port; lower++)
      for (gg_expect_t *entry = copy_of(lower, (uint64_t)serial, NULL); entry;
           entry = copy_of(lower, (uint64_t)serial, entry))
        copy++;
    for (gg_expect_t *entry = copy_of(port, (uint64_t)serial, NULL); entry; entry = copy_of(port, (uint64_t)serial, entry)) {
      entry->seen_early = cycle + ITEM_TO_HEAD + HEAD_TO_DEQ;
      entry->seen_late = cycle + ITEM_TO_HEAD + HEAD_TO_DEQ + (copy - 1) + input_wait_slack;
    }
  }
}

// Copies of a cut-through frame whose header item was not seen are seen from
// its EOF record on
void gg_model_qm_item_unseen(long long serial, long long cycle) {
  int seen = 0;
  for (int port = 0; port < model.num_ports; port++)
    for (gg_expect_t *entry = copy_of(port, (uint64_t)serial, NULL); entry; entry = copy_of(port, (uint64_t)serial, entry))
      if (entry->seen_early != NOT_SEEN) seen = 1;
  if (!seen) gg_model_qm_item(serial, cycle);
}

// Time per byte is 28 bits wide, so rates below 2 Mb/s saturate
#define TPB_MAX ((1ll << 28) - 1)

// Frame time in local time units: length plus FCS, preamble and gap
static int64_t frame_time(int port, int len) {
  int rate = model.port_out[port].rate_mbps;
  int64_t tpb = rate < 2 ? TPB_MAX : ((8000ll << 16) + rate - 1) / rate;
  return (int64_t)((len < 60 ? 60 : len) + 24) * tpb;
}

static int64_t frame_time_ps(int port, int len) { return frame_time(port, len) * 1000 >> TIME_FRAC; }

// The guard band rounds the time per byte up to 8 fraction bits
static int64_t guard_time_ps(int port, int len) {
  int rate = model.port_out[port].rate_mbps;
  int64_t tpb = rate < 2 ? TPB_MAX : ((8000ll << 16) + rate - 1) / rate;
  tpb = (tpb + 255) & ~255ll;
  if (tpb > TPB_MAX - 255) tpb = TPB_MAX - 255;
  return (int64_t)((len < 60 ? 60 : len) + 24) * tpb * 1000 >> TIME_FRAC;
}

typedef struct {
  int open;
  int sure;
} gate_view_t;

// Gate of a class judged at gPTP time now for a frame judged to start at
// judged. The entry current at now must be open and hold J, and the frame
// must end by the time the class's gate next closes, which may lie entries
// or cycles ahead.
static int64_t entry_length(const gate_phase_t *phase, int entry) {
  int64_t start = 0, end;
  for (int index = 0; index < entry; index++) start += phase->interval[index];
  if (start >= phase->cycle_time) return 0;
  end = start + phase->interval[entry];
  if (entry == phase->len - 1 || end > phase->cycle_time) end = phase->cycle_time;
  return end - start;
}

// Cut of the running list at a pending swap. Windows that reach the cut end
// there, or at the end of the new entry 0 for a class that entry opens.
typedef struct {
  int64_t at;
  int64_t entry0_end;
  int entry0_gates;
} gate_cut_t;

static int64_t cut_close(const gate_cut_t *cut, int tclass, int64_t close) {
  if (close < cut->at) return close;
  return (cut->entry0_gates >> tclass) & 1 ? cut->entry0_end : cut->at;
}

// Tolerance of a time span ahead of now, which the two rates may stretch
static int64_t gate_tol(int64_t span) { return GATE_TOL_PS + llabs(span) / 1000 * model.rate_dev_ppb / 1000000 + 1000; }

// With preemption active, a preemptable class takes the list hold as a
// closed gate, so the next hold rise counts as its close and nothing of it is
// committed while the hold is up. gate_view sets this for the class it judges.
static int view_hold_closes;

static int entry_open(const gate_phase_t *phase, int entry, int tclass) {
  return ((phase->gates[entry] >> tclass) & 1) && !(view_hold_closes && phase->hold[entry]);
}

static gate_view_t phase_view(const gate_phase_t *phase, int tclass, int64_t now, int64_t judged, int64_t guard,
                              const gate_cut_t *cut) {
  gate_view_t view = {1, 1};
  int64_t offset, entry_start = 0, entry_end = 0, base, close, walked, current_end;
  int entry = 0, next;
  if (!phase->running) {
    view.open = (phase->disabled_gates >> tclass) & 1;
    if (cut && view.open) {
      close = cut_close(cut, tclass, INT64_MAX / 2);
      view.open = judged < cut->at && judged + guard <= close;
      view.sure = llabs(judged - cut->at) >= gate_tol(cut->at - now) &&
                  llabs(judged + guard - close) >= gate_tol(close - now);
    }
    return view;
  }
  offset = (now - phase->start) % phase->cycle_time;
  base = now - offset;
  for (entry = 0; entry < phase->len; entry++) {
    entry_end = entry_start + phase->interval[entry];
    if (entry == phase->len - 1 || entry_end > phase->cycle_time) entry_end = phase->cycle_time;
    if (offset < entry_end) break;
    entry_start = entry_end;
  }
  if (entry == phase->len) entry = phase->len - 1;
  current_end = base + entry_end;
  if (cut && current_end > cut->at) current_end = cut->at;
  view.open = entry_open(phase, entry, tclass) && judged < current_end;

  // close time, walking on through the open entries of the class
  close = base + entry_end;
  walked = entry_end - entry_start;
  next = entry;
  while (view.open) {
    next = (next + 1) % phase->len;
    if (!entry_open(phase, next, tclass)) break;
    close += entry_length(phase, next);
    walked += entry_length(phase, next);
    if (walked > phase->cycle_time) {
      close = INT64_MAX / 2;
      break;
    }
  }
  if (cut) close = cut_close(cut, tclass, close);
  view.open = view.open && judged + guard <= close;
  view.sure = offset - entry_start >= GATE_TOL_PS && entry_end - offset >= GATE_TOL_PS &&
              llabs(judged - current_end) >= gate_tol(current_end - now) &&
              llabs(judged + guard - close) >= gate_tol(close - now) &&
              now - phase->start >= (phase->len + 10) * 3125ll + GATE_TOL_PS;
  return view;
}

// Either view may hold
static gate_view_t view_either(gate_view_t first, gate_view_t second) {
  gate_view_t view;
  view.open = first.open | second.open;
  view.sure = first.sure && second.sure && first.open == second.open;
  return view;
}

// Commits from D + 3 on cut the running list at the earliest possible swap
// (t + 512 ns) until the engine has placed the swap, and at the swap after.
// We allow CUT_TOL_CYCLES either side of each step, because D is seen here
// as the cycle the testbench commits the write.
#define CUT_FROM_CYCLES 3
#define CUT_TOL_CYCLES 10
#define SWAP_PLACED_LOW 50
#define SWAP_PLACED_HIGH 110
#define CUT_RANGE_PS ((1ll << 30) * 1000)

// The list before the change as a commit in now_cycle judged it. While no
// list runs, the change shows its own disabled gates only from D + 3, so a
// frame checked after the write still sees the gates from before it.
static const gate_phase_t *old_phase_at(const tas_port_t *tas, int64_t now_cycle, gate_phase_t *before) {
  if (tas->old_phase.running || now_cycle >= tas->change_cycle + CUT_FROM_CYCLES) return &tas->old_phase;
  *before = tas->old_phase;
  before->disabled_gates = tas->shown_disabled;
  return before;
}

static int cut_pending(const tas_port_t *tas, int64_t now) {
  return tas->phase.running && now < tas->phase_from;
}

static gate_cut_t cut_at(const tas_port_t *tas, int64_t at) {
  gate_cut_t cut;
  cut.at = at;
  cut.entry0_end = at + entry_length(&tas->phase, 0);
  cut.entry0_gates = tas->phase.gates[0];
  return cut;
}

static gate_cut_t earliest_cut(const tas_port_t *tas) {
  return cut_at(tas, ptp_at(tas->change_cycle - 1) / 1000 * 1000 + 512000);
}

// View of the running list while a change with enable set is pending
static gate_view_t pending_view(const tas_port_t *tas, int tclass, int64_t now_cycle, int64_t judged, int64_t guard) {
  int64_t now = ptp_at(now_cycle), since = now_cycle - tas->change_cycle;
  gate_cut_t earliest = earliest_cut(tas), placed = cut_at(tas, tas->phase_from);
  gate_phase_t scratch;
  const gate_phase_t *old_phase = old_phase_at(tas, now_cycle, &scratch);
  gate_view_t uncut = phase_view(old_phase, tclass, now, judged, guard, NULL);
  gate_view_t early = phase_view(old_phase, tclass, now, judged, guard, &earliest);
  gate_view_t late = phase_view(old_phase, tclass, now, judged, guard, &placed);
  if (tas->phase_from - now > CUT_RANGE_PS) late = uncut;
  if (since < CUT_FROM_CYCLES - CUT_TOL_CYCLES) return uncut;
  if (since <= CUT_FROM_CYCLES + CUT_TOL_CYCLES) return view_either(uncut, early);
  if (since < SWAP_PLACED_LOW) return early;
  if (since <= SWAP_PLACED_HIGH) return view_either(early, late);
  return late;
}

// Release rule. A preemptable frame that does not fit before the hold may
// still be committed when the hold entry is directly followed by a release
// entry that opens the class, before the hold rises while the class stays
// open up to the hold entry, or while the hold entry itself is current. We
// leave out the test of the class's time after the release, so the frame is
// allowed but never required to go.
static int release_rule(const gate_phase_t *phase, int tclass, int64_t now) {
  int64_t offset, entry_start = 0, entry_end = 0;
  int entry, hold_entry = -1;
  if (!phase->running || phase->len < 2) return 0;
  offset = (now - phase->start) % phase->cycle_time;
  for (entry = 0; entry < phase->len; entry++) {
    entry_end = entry_start + phase->interval[entry];
    if (entry == phase->len - 1 || entry_end > phase->cycle_time) entry_end = phase->cycle_time;
    if (offset < entry_end) break;
    entry_start = entry_end;
  }
  if (entry == phase->len) entry = phase->len - 1;
  if (phase->hold[entry]) {
    if (phase->ops[entry] == GCL_OP_HOLD) hold_entry = entry;
  } else {
    for (int step = 0, next = entry; step < phase->len; step++, next = (next + 1) % phase->len) {
      if (phase->ops[next] == GCL_OP_HOLD) {
        hold_entry = next;
        break;
      }
      if (!((phase->gates[next] >> tclass) & 1)) break;
    }
  }
  if (hold_entry < 0) return 0;
  return phase->ops[(hold_entry + 1) % phase->len] == GCL_OP_RELEASE &&
         ((phase->gates[(hold_entry + 1) % phase->len] >> tclass) & 1);
}

// Start of the next Set-And-Hold-MAC entry after now and the end of that
// entry, in gPTP ps, when the entry after it releases
static int next_hold(const gate_phase_t *phase, int64_t now, int64_t *hold_start, int64_t *release) {
  int64_t offset, base, entry_start = 0, entry_end = 0;
  if (!phase->running || phase->len < 2) return 0;
  offset = (now - phase->start) % phase->cycle_time;
  base = now - offset;
  for (int turn = 0; turn < 2; turn++, base += phase->cycle_time) {
    entry_start = 0;
    for (int entry = 0; entry < phase->len; entry++) {
      entry_end = entry_start + phase->interval[entry];
      if (entry == phase->len - 1 || entry_end > phase->cycle_time) entry_end = phase->cycle_time;
      if (phase->ops[entry] == GCL_OP_HOLD && base + entry_start > now) {
        *hold_start = base + entry_start;
        *release = base + entry_end;
        return phase->ops[(entry + 1) % phase->len] == GCL_OP_RELEASE;
      }
      entry_start = entry_end;
      if (entry_start >= phase->cycle_time) break;
    }
  }
  return 0;
}

static gate_view_t class_gate_view(int port, int tclass, int64_t now_cycle, int64_t judged_time, int64_t fit_time,
                                   int guard_len) {
  const tas_port_t *tas = &model.tas[port];
  gate_view_t view = {1, 1};
  gate_phase_t scratch;
  const gate_phase_t *old_phase;
  int64_t now = ptp_at(now_cycle), judged = ptp_judged(now_cycle, judged_time), guard = guard_time_ps(port, guard_len);
  // the frame must fit from its own start, the entry must hold J
  guard += ptp_judged(now_cycle, fit_time) - judged;
  if (!model.en_tas) return view;

  // the engine holds an entry or catches up after a step
  if (now_cycle >= tas->settle_from && now_cycle <= tas->settle_to && (tas->phase.running || tas->old_phase.running)) {
    view.sure = 0;
    return view;
  }
  old_phase = old_phase_at(tas, now_cycle, &scratch);
  if (cut_pending(tas, now))
    view = pending_view(tas, tclass, now_cycle, judged, guard);
  else
    view = phase_view(now >= tas->phase_from ? &tas->phase : old_phase, tclass, now, judged, guard, NULL);

  // the change reaches the selector a few cycles off the commit seen here
  if (llabs(now - tas->phase_from) < GATE_TOL_PS || llabs(now_cycle - tas->change_cycle) < GATE_TOL_PS / 3125) {
    gate_view_t other = phase_view(now >= tas->phase_from ? old_phase : &tas->phase, tclass, now, judged,
                                   guard, NULL);
    if (other.open != view.open) view.sure = 0;
    view.open |= other.open;
  }
  return view;
}

static int class_channel(int port, int tclass);

static gate_view_t gate_view(int port, int tclass, int64_t now_cycle, int64_t judged_time, int64_t fit_time,
                             int guard_len) {
  gate_view_t view;
  view_hold_closes = is_pmac_port(port) && model.tx_mode[port] == GG_MODE_ACTIVE && model.tx_channel[port] == 1;
  view = class_gate_view(port, tclass, now_cycle, judged_time, fit_time, guard_len);
  if (view_hold_closes && !view.open && !cut_pending(&model.tas[port], ptp_at(now_cycle))) {
    const tas_port_t *tas = &model.tas[port];
    int64_t now = ptp_at(now_cycle);
    if (release_rule(now >= tas->phase_from ? &tas->phase : &tas->old_phase, tclass, now)) {
      view.open = 1;
      view.sure = 0;
    }
  }
  view_hold_closes = 0;
  return view;
}

static int gate_running(int port) {
  return model.en_tas && (model.tas[port].phase.running || model.tas[port].old_phase.running);
}

typedef struct {
  gg_expect_t *entry;
  int tclass;
  int shaped;
} candidate_t;

// Shaper credit
#define CBS_TOL_CYCLES 4

static int64_t cbs_send(const cbs_class_t *cbs, int64_t credit) {
  credit += cbs->send_slope;
  return credit < cbs->lo_credit ? cbs->lo_credit : credit;
}

static int64_t cbs_wait(const cbs_class_t *cbs, int64_t credit) {
  credit += cbs->idle_slope;
  return credit > cbs->hi_credit ? cbs->hi_credit : credit;
}

static int64_t cbs_rest(const cbs_class_t *cbs, int64_t credit) {
  if (credit >= 0) return 0;
  credit += cbs->idle_slope;
  return credit > 0 ? 0 : credit;
}

// A class whose head was surely visible before the gap it is in, dequeued or
// not, never rests in it
static int head_seen_before_gap(const select_port_t *express, const select_port_t *pmac, int64_t cycle,
                                int64_t seen_late) {
  int64_t gap_from = INT64_MAX;
  if (cycle >= express->hide_from && cycle <= express->hide_to) gap_from = express->hide_from;
  if (cycle >= pmac->hide_from && cycle <= pmac->hide_to && pmac->hide_from < gap_from) gap_from = pmac->hide_from;
  return gap_from != INT64_MAX && seen_late < gap_from;
}

static int cbs_sending(const cbs_class_t *cbs, int64_t cycle, int sure) {
  if (sure) return cycle >= cbs->sending_from + 2 && cycle <= cbs->sending_to - 1;
  return cycle >= cbs->sending_from + 1 && cycle <= cbs->sending_to + 1;
}

static int head_kept(const select_port_t *select, int tclass, int64_t cycle, int64_t seen_late) {
  if (cycle < select->hide_from || cycle > select->hide_to) return 1;
  return seen_late < select->hide_from && tclass != select->hide_class;
}

// Both bounds move through every state the class may be in at each cycle.
// The class state is one per port, whichever channel the class is bound to.
// Each class keeps its own cycle, because the two channels' frames reach the
// check in wire order, and a preemptable frame can end after an express
// frame that started later. A check moves only the classes of its channel.
static void cbs_advance(int port, int split, int channel, int64_t to_cycle, const int64_t *seen_early,
                        const int64_t *seen_late) {
  const select_port_t *express = &model.select[port], *pmac = &model.pmac_select[port];
  if (!model.en_cbs) return;
  for (int tclass = 0; tclass < GG_NUM_CLASSES; tclass++) {
    cbs_class_t *cbs = &model.select[port].cbs[tclass];
    if (split && class_channel(port, tclass) != channel && class_channel(port, tclass) != CHANNEL_MOVING) continue;
    for (int64_t cycle = cbs->cycle + 1; cycle <= to_cycle; cycle++) {
      int64_t low = cbs->credit_low, high = cbs->credit_high, next_low = INT64_MAX, next_high = INT64_MIN;
      int send_sure, wait_sure, hidden;
      if (!cbs->enable || cycle <= cbs->enable_cycle) continue;
      send_sure = cbs_sending(cbs, cycle, 1);
      hidden = (cycle >= express->hide_from && cycle <= express->hide_to) ||
               (cycle >= pmac->hide_from && cycle <= pmac->hide_to);
      // a head surely seen before the gap, of a class not dequeued then, still waits
      wait_sure = seen_late[tclass] <= cycle &&
                  (!hidden || (head_kept(express, tclass, cycle, seen_late[tclass]) &&
                               head_kept(pmac, tclass, cycle, seen_late[tclass])));
      if (cbs_sending(cbs, cycle, 0)) {
        next_low = cbs_send(cbs, low);
        next_high = cbs_send(cbs, high);
      }
      if (!send_sure && seen_early[tclass] <= cycle) {
        if (cbs_wait(cbs, low) < next_low) next_low = cbs_wait(cbs, low);
        if (cbs_wait(cbs, high) > next_high) next_high = cbs_wait(cbs, high);
      }
      if (!send_sure && !wait_sure && !head_seen_before_gap(express, pmac, cycle, seen_late[tclass])) {
        if (cbs_rest(cbs, low) < next_low) next_low = cbs_rest(cbs, low);
        if (cbs_rest(cbs, high) > next_high) next_high = cbs_rest(cbs, high);
      }

      // heads hidden after a dequeue: the credit of a class that does not
      // surely wait through the gap may also hold
      if (!send_sure && hidden && !wait_sure) {
        if (low < next_low) next_low = low;
        if (high > next_high) next_high = high;
      }
      cbs->credit_low = next_low;
      cbs->credit_high = next_high;
      if (wait_sure && !cbs_sending(cbs, cycle, 0) && next_high + LEAD_CYCLES * cbs->idle_slope < 0)
        model.credit_wait_cycles++;
    }
    if (to_cycle > cbs->cycle) cbs->cycle = to_cycle;
  }
}

// A class qualifies when its credit, projected over the lead by the slope
// that applies, is not negative
static int cbs_allows(int port, int tclass, int64_t cycle, int sure) {
  const cbs_class_t *cbs = &model.select[port].cbs[tclass];
  int64_t tolerance, slope_low, slope_high;
  if (!model.en_cbs || !cbs->enable) return 1;
  tolerance = CBS_TOL_CYCLES * (cbs->idle_slope + llabs(cbs->send_slope));
  slope_low = slope_high = cbs->idle_slope;
  if (cbs_sending(cbs, cycle, 0)) slope_low = cbs->send_slope;
  if (cbs_sending(cbs, cycle, 1)) slope_high = cbs->send_slope;
  if (sure) return cbs->credit_low + LEAD_CYCLES * slope_low >= tolerance;
  return cbs->credit_high + LEAD_CYCLES * slope_high >= -tolerance;
}

// Judged start of a dequeue in cycle D, in local time and as a cycle
static void judged_start(const select_port_t *select, int64_t est_cycle, int64_t cycle, int64_t *time, int64_t *at) {
  if (select->last_est_end > (int64_t)time_at(cycle)) {
    *time = select->last_est_end;
    *at = est_cycle;
  } else if (cycle <= select->last_end) {
    *time = (int64_t)time_at(cycle);
    *at = cycle;
  } else {
    *time = (int64_t)time_at(cycle + LEAD_CYCLES);
    *at = cycle + LEAD_CYCLES;
  }
}

static int is_ats(int tclass) { return tclass == ATS_CLASS_LOW || tclass == ATS_CLASS_HIGH; }

// A head that beats the frame in its ATS class whether or not it is eligible
static int earlier_in_class(const candidate_t *head, const candidate_t *frame) {
  return head->tclass == frame->tclass && is_ats(head->tclass) &&
         (head->entry->elig < frame->entry->elig ||
          (head->entry->elig == frame->entry->elig && head->shaped < frame->shaped));
}

// Gate of a class judged from the early and the late wire end. It may be
// open when it is under either, and is surely open only when under both.
static gate_view_t gate_view_ends(int port, int tclass, int64_t cycle, const int64_t *gate_time,
                                  const int64_t *fit_time, int guard_len) {
  gate_view_t early = gate_view(port, tclass, cycle, gate_time[0], fit_time[0], guard_len), late;
  if (gate_time[1] == gate_time[0] && fit_time[1] == fit_time[0]) return early;
  late = gate_view(port, tclass, cycle, gate_time[1], fit_time[1], guard_len);
  if (early.open != late.open) {
    early.open = 1;
    early.sure = 0;
  } else {
    early.sure = early.sure && late.sure;
  }
  return early;
}

static int must_qualify(int port, const candidate_t *head, int64_t cycle, int64_t judged_low, const int64_t *gate_time,
                        const int64_t *fit_time) {
  gate_view_t gate;
  if (head->entry->seen_late > cycle || (int64_t)head->entry->elig > judged_low) return 0;
  if (!cbs_allows(port, head->tclass, cycle, 1)) return 0;
  gate = gate_view_ends(port, head->tclass, cycle, gate_time, fit_time, head->entry->in_len + 4);
  return gate.open && gate.sure;
}

static void describe(char *text, size_t size, const candidate_t *head) {
  snprintf(text, size, "serial %llu (%d bytes, class %d queue %d, E %llx)", (unsigned long long)head->entry->serial,
           head->entry->in_len, head->tclass, head->shaped, (unsigned long long)head->entry->elig);
}

// Checks the frame that started in first_cycle, the head of queue, against
// the selection rules. Returns 0 when it may start then, 1 with a message.
// Channel of the next frame handed to the transmit check: 0 express (or the
// only one), 1 preemptable. With the preemption active input high the two
// channels select on their own, each among the classes bound to it.
void gg_model_tx_channel(int port, int channel, int mode) {
  model.tx_channel[port] = channel;
  model.tx_mode[port] = mode;
}

static int class_channel(int port, int tclass) { return model.preempt[port].bound[tclass]; }

long long gg_model_preempt_count(int port, int kind, int octets) {
  const preempt_port_t *entry = &model.preempt[port % GG_MAX_PORTS];
  switch (kind) {
    case 0:
      return (long long)(octets ? entry->rx_octets : entry->rx_frames);
    case 2:
      return (long long)(octets ? entry->limit_octets : entry->limit_frames);
    default:
      return 0;
  }
}

static int64_t byte_time(int port) {
  int rate = model.port_out[port].rate_mbps;
  return rate < 2 ? (1ll << 32) - 1 : ((8000ll << 16) + rate - 1) / rate;
}

// One event of the wire model on a preemption port
static void wire_apply(int port, int64_t start, int64_t length, int split, int channel) {
  preempt_port_t *entry = &model.preempt[port];
  int64_t tpb = byte_time(port), from = start > entry->wire_x ? start : entry->wire_x;
  if (!split || channel) {
    if (entry->wire_p > from) from = entry->wire_p;
    if (!split) {
      entry->wire_x = from + length;
      return;
    }
    entry->wire_p = from + length;
    entry->cuttable = length >= (80 + 64 * (1 + entry->add_frag_size)) * tpb;
    return;
  }

  // express frame: cut the pMAC frame, wait for its last piece, or go
  if (entry->wire_p > from + 76 * tpb && entry->cuttable) {
    entry->wire_x = from + length;
    entry->wire_p += length + 24 * tpb;
  } else if (entry->wire_p > from) {
    entry->wire_x = entry->wire_p + length;
  } else {
    entry->wire_x = from + length;
  }
}

// Events are queued in first-beat order. A pMAC frame or an inactive frame
// has been checked after every frame that started before it, so its check
// replays the queue.
static void wire_event(int port, int64_t start, int64_t length, int split, int channel) {
  preempt_port_t *entry = &model.preempt[port];
  int at;
  if (entry->waiting == WIRE_EVENTS) {
    wire_apply(port, entry->event[0].start, entry->event[0].length, entry->event[0].split, entry->event[0].channel);
    memmove(&entry->event[0], &entry->event[1], (WIRE_EVENTS - 1) * sizeof(entry->event[0]));
    entry->waiting--;
  }
  for (at = entry->waiting; at > 0 && entry->event[at - 1].start > start; at--) entry->event[at] = entry->event[at - 1];
  entry->event[at].start = start;
  entry->event[at].length = length;
  entry->event[at].split = split;
  entry->event[at].channel = channel;
  entry->waiting++;
  if (split && !channel) return;

  for (at = 0; at < entry->waiting; at++)
    wire_apply(port, entry->event[at].start, entry->event[at].length, entry->event[at].split, entry->event[at].channel);
  entry->waiting = 0;
}

// Port wire end with the express cuts of every event that started before time
static int64_t wire_end_before(int port, int64_t time) {
  preempt_port_t saved = model.preempt[port];
  int64_t end;
  for (int at = 0; at < saved.waiting && saved.event[at].start < time; at++)
    wire_apply(port, saved.event[at].start, saved.event[at].length, saved.event[at].split, saved.event[at].channel);
  end = model.preempt[port].wire_x > model.preempt[port].wire_p ? model.preempt[port].wire_x : model.preempt[port].wire_p;
  model.preempt[port] = saved;
  return end;
}

// Time from the first beat to the estimated end that gg_tx reports. A
// cut-through copy that ended early moves it to the end beat plus 24 bytes.
static int64_t sent_time(int port, int64_t first_cycle, int64_t last_cycle, int early) {
  int rate = model.port_out[port].rate_mbps;
  int64_t tpb = rate < 2 ? TPB_MAX : ((8000ll << 16) + rate - 1) / rate;
  if (!early) return frame_time(port, model.tx_len[port]);
  return (int64_t)time_at(last_cycle) + 24 * tpb - (int64_t)time_at(first_cycle);
}

// Returns 0 when the start fits the rules, 2 when the frame started after
// one it had to precede, and 1 for any other fault, with the message kept.
int gg_model_tx_check(int port, int queue, long long first_cycle, long long last_cycle) {
  int early = model.tx_early[port];
  int mode = model.tx_mode[port], channel = model.tx_channel[port];
  int split = mode == GG_MODE_ACTIVE, out_of_order;
  select_port_t *own = channel && is_pmac_port(port) ? &model.pmac_select[port] : &model.select[port];
  select_port_t *other_channel = own == &model.select[port] ? &model.pmac_select[port] : &model.select[port];
  select_port_t chain = *own, *select = &chain;
  candidate_t heads[GG_QUEUES_PER_PORT], frame;
  int count = 0, allowed = 0, blocked = -1, contested = 0, same_class = 0, deferred, relaxed = 0;
  int held_by_gate = 0, sources;
  gate_view_t gate;
  int64_t est_cycle, hold_time, low, high, must_low, start, dequeue_cycle = 0, seen_early[GG_NUM_CLASSES], seen_late[GG_NUM_CLASSES];
  int64_t wire_late;
  char seen[160], other[160];

  frame.entry = model.expect[port][queue].head;
  frame.tclass = queue / GG_SHAPED_QUEUES;
  frame.shaped = queue % GG_SHAPED_QUEUES;
  model.message[0] = 0;
  describe(seen, sizeof(seen), &frame);
  if (frame.entry->seen_early == NOT_SEEN) {
    snprintf(model.message, sizeof(model.message), "port %d: %s starts in cycle %lld before its item reached the queues",
             port, seen, first_cycle);
    return 1;
  }
  if (frame.entry->passed_by >= 0) {
    snprintf(model.message, sizeof(model.message),
             "port %d: %s starts in cycle %lld after serial %lld, which it had to precede (passed it at gPTP %lld ns)",
             port, seen, first_cycle, (long long)frame.entry->passed_by, (long long)(frame.entry->passed_at / 1000));
    return 2;
  }
  for (int index = 0; index < GG_QUEUES_PER_PORT; index++) {
    gg_expect_t *head = model.expect[port][index].head;
    // a copy the gate drops, or a cut-through copy of an errored frame that
    // may be flushed, takes a window the ports do not show
    int dropped = head && (head->oversize || (head->cut && head->errored));
    if (dropped && head->seen_early <= first_cycle) relaxed = 1;
    if (!head || index == queue || head->seen_early == NOT_SEEN || dropped) continue;
    if (class_channel(port, index / GG_SHAPED_QUEUES) == CHANNEL_MOVING) continue;
    if (split && class_channel(port, index / GG_SHAPED_QUEUES) != channel) continue;
    heads[count].entry = head;
    heads[count].tclass = index / GG_SHAPED_QUEUES;
    heads[count].shaped = index % GG_SHAPED_QUEUES;
    count++;
  }

  // Each interface keeps its own chain of starts. While inactive the two act
  // as one, so the later of both counts, and a preemptable frame is always
  // judged from the port's wire end, express frames included.
  if (!split && is_pmac_port(port)) {
    if (other_channel->last_start > chain.last_start) chain.last_start = other_channel->last_start;
    if (other_channel->last_end > chain.last_end) chain.last_end = other_channel->last_end;
    if (other_channel->last_est_end > chain.last_est_end) chain.last_est_end = other_channel->last_est_end;
  }
  if ((!split || channel) && other_channel->wire_end > chain.wire_end) chain.wire_end = other_channel->wire_end;

  // Express frames that cut the pMAC frame ahead move its end, which the
  // chain of first beats leaves out. Both ends bound the one judged.
  wire_late = chain.wire_end;
  if (split && channel && is_pmac_port(port)) {
    int64_t cut_end = wire_end_before(port, (int64_t)time_at(first_cycle));
    if (cut_end > wire_late) wire_late = cut_end;
  }

  // A cut lets a later express frame reach the check first. A frame
  // checked behind one that started after it is taken as selected.
  out_of_order = first_cycle <= chain.last_start || first_cycle <= own->unsure_until;

  // dequeue window
  hold_time = ((int64_t)FIRST_BEAT_HOLD_CYCLES * 3125 << TIME_FRAC) / 1000;
  est_cycle = gg_model_cycle_of_time(select->last_est_end);
  low = select->last_start + 3;
  if (est_cycle - LEAD_CYCLES + 1 > low) low = est_cycle - LEAD_CYCLES + 1;
  high = first_cycle - MIN_DEQ_TO_START;
  must_low = select->last_start + model.num_ports + QM_HEAD_LAT + 2;
  if (must_low <= low) must_low = low + 1;
  deferred = model.tolerant[port] || gate_running(port);

  // after an early end the port stays busy until the frame's last cell has
  // been read, which the ports do not show, so no head must have gone first
  if (own->early_end || (!split && is_pmac_port(port) && other_channel->early_end)) relaxed = 1;

  // nothing can be picked before the first head is seen
  start = frame.entry->seen_early;
  for (int index = 0; index < count; index++)
    if (heads[index].entry->seen_early < start) start = heads[index].entry->seen_early;
  if (start < low) start = low;

  // when a class surely and may have a head waiting
  for (int tclass = 0; tclass < GG_NUM_CLASSES; tclass++) seen_early[tclass] = seen_late[tclass] = NOT_SEEN;
  for (int index = 0; index < GG_QUEUES_PER_PORT; index++)
    for (gg_expect_t *entry = model.expect[port][index].head; entry; entry = entry->next) {
      int tclass = index / GG_SHAPED_QUEUES;
      if (entry->seen_early < seen_early[tclass]) seen_early[tclass] = entry->seen_early;
      if (entry->seen_late < seen_late[tclass] && !model.tolerant[port]) seen_late[tclass] = entry->seen_late;
    }
  cbs_advance(port, split, channel, start - 1, seen_early, seen_late);

  // the mode changed near the commit, so either rule may have picked the frame
  if (mode == GG_MODE_UNSURE || out_of_order) {
    allowed = 1;
    dequeue_cycle = high;
  }

  for (int64_t cycle = start; cycle <= high && !allowed; cycle++) {
    int64_t judged_low = INT64_MAX, judged_high = INT64_MIN, gate_time[2], fit_time[2], time, at;
    int frame_may;

    // J of a commit in C is formed in C - 2. The entry is judged from the
    // later of J and the wire end, the fit from the later of J plus the
    // first-beat hold and the wire end.
    judged_start(select, est_cycle, cycle - 2, &time, &at);
    judged_low = judged_high = time;
    gate_time[0] = time > select->wire_end ? time : select->wire_end;
    fit_time[0] = time + hold_time > select->wire_end ? time + hold_time : select->wire_end;
    gate_time[1] = time > wire_late ? time : wire_late;
    fit_time[1] = time + hold_time > wire_late ? time + hold_time : wire_late;

    cbs_advance(port, split, channel, cycle, seen_early, seen_late);
    gate = gate_view_ends(port, frame.tclass, cycle, gate_time, fit_time, frame.entry->in_len + 4);
    frame_may = frame.entry->seen_early <= cycle && (int64_t)frame.entry->elig <= judged_high && gate.open &&
                cbs_allows(port, frame.tclass, cycle, 0);
    if (frame.entry->seen_late <= cycle && (int64_t)frame.entry->elig <= judged_low) {
      if (gate.sure && !gate.open) held_by_gate = 1;
    }
    blocked = -1;
    contested = 0;
    same_class = 0;
    for (int index = 0; index < count && blocked < 0; index++) {
      const candidate_t *head = &heads[index];
      if (head->entry->seen_late > cycle) continue;
      contested = 1;
      if (head->tclass == frame.tclass) same_class = 1;
      if (earlier_in_class(head, &frame) ||
          (head->tclass > frame.tclass && must_qualify(port, head, cycle, judged_low, gate_time, fit_time)))
        blocked = index;
    }
    if (frame_may && blocked < 0) {
      allowed = 1;
      dequeue_cycle = cycle;
      break;
    }

    // the winner among the heads that surely qualify is dequeued now at the
    // latest, unless a drop the ports do not show may have held the port
    if (cycle >= must_low && !relaxed) {
      int winner = -1;
      for (int index = 0; index < count; index++) {
        const candidate_t *head = &heads[index];
        if (!must_qualify(port, head, cycle, judged_low, gate_time, fit_time)) continue;
        if (winner < 0 || head->tclass > heads[winner].tclass || earlier_in_class(head, &heads[winner])) winner = index;
      }
      if (winner >= 0) {
        blocked = winner;
        break;
      }
    }
  }

  if (!allowed) {
    if (blocked >= 0) {
      describe(other, sizeof(other), &heads[blocked]);
      if (deferred) {
        // the other head may have been refused or dropped at the gate, which
        // only its absence to the end of the test shows
        heads[blocked].entry->passed_by = (int64_t)frame.entry->serial;
        heads[blocked].entry->passed_at = ptp_at(first_cycle);
      } else {
        snprintf(model.message, sizeof(model.message),
                 "port %d: %s starts in cycle %lld, but %s had to be dequeued first", port, seen, first_cycle, other);
      }
    } else {
      snprintf(model.message, sizeof(model.message),
               "port %d: %s starts in cycle %lld, but no dequeue cycle from %lld to %lld could select it", port, seen,
               first_cycle, (long long)low, (long long)high);
    }
  }

  // no frame overruns the close of its gate
  // a step between the commit and the frame end moves the frame against the list
  if (model.message[0] == 0 && gate_running(port) && !(split && channel) && mode != GG_MODE_UNSURE && !out_of_order &&
      !(model.last_step > (allowed ? dequeue_cycle : low) - 5 &&
        model.last_step <= first_cycle + frame_time_ps(port, model.tx_len[port]) / 3125 + 1) &&
      !(first_cycle >= model.tas[port].settle_from - 5 && first_cycle <= model.tas[port].settle_to)) {
    const tas_port_t *tas = &model.tas[port];
    int64_t now = ptp_at(first_cycle), guard = frame_time_ps(port, model.tx_len[port]);
    int64_t commit_low = allowed ? dequeue_cycle : low, commit_high = allowed ? dequeue_cycle : high;
    int judged = 0;
    gate_view_t view = {0, 1};
    if (now >= tas->phase_from) {
      judged = tas->phase.running;
      view = phase_view(&tas->phase, frame.tclass, now, now, guard, NULL);
    } else if (!cut_pending(tas, now)) {
      gate_phase_t scratch;
      const gate_phase_t *committed = old_phase_at(tas, commit_low, &scratch);
      judged = tas->old_phase.running;
      view = phase_view(committed, frame.tclass, now, now, guard, NULL);
      committed = old_phase_at(tas, commit_high, &scratch);
      view = view_either(view, phase_view(committed, frame.tclass, now, now, guard, NULL));
    } else {
      // a pending swap: the frame fits the window of whichever cut its commit may have had
      int64_t since_low = commit_low - tas->change_cycle, since_high = commit_high - tas->change_cycle;
      gate_cut_t earliest = earliest_cut(tas), placed = cut_at(tas, tas->phase_from);
      judged = 1;
      if (since_low <= CUT_FROM_CYCLES + CUT_TOL_CYCLES) {
        gate_phase_t scratch;
        const gate_phase_t *phase_low = old_phase_at(tas, commit_low, &scratch);
        if (!tas->old_phase.running) judged = 0;
        view = view_either(view, phase_view(phase_low, frame.tclass, now, now, guard, NULL));
      }
      if (since_high >= CUT_FROM_CYCLES - CUT_TOL_CYCLES && since_low <= SWAP_PLACED_HIGH)
        view = view_either(view, phase_view(&tas->old_phase, frame.tclass, now, now, guard, &earliest));
      if (since_high >= SWAP_PLACED_LOW)
        view = view_either(view, phase_view(&tas->old_phase, frame.tclass, now, now, guard, &placed));
    }
    if (judged && view.sure && !view.open && llabs(now - tas->phase_from) >= GATE_TOL_PS)
      snprintf(model.message, sizeof(model.message),
               "port %d: %s starts in cycle %lld at gPTP %lld ps and does not fit its open gate", port, seen,
               first_cycle, (long long)now);
  }

  // heads hidden, and the dequeued class's credit held, after the dequeue
  select = own;
  if (split && channel && gate_running(port)) {
    const tas_port_t *tas = &model.tas[port];
    int64_t now = ptp_at(first_cycle), hold_start, release, length = frame_time_ps(port, model.tx_len[port]);
    if (next_hold(now >= tas->phase_from ? &tas->phase : &tas->old_phase, now, &hold_start, &release) &&
        now + length > hold_start)
      own->unsure_until = first_cycle + (release - now + length) / 3125 + 400;
  }
  select->hide_from = (allowed ? dequeue_cycle : low) + 1;
  sources = model.num_ports + pmac_count();
  select->hide_to = high + (sources > 15 ? sources : 15) + QM_HEAD_LAT;
  select->hide_class = frame.tclass;
  cbs_advance(port, split, channel, first_cycle, seen_early, seen_late);
  model.select[port].cbs[frame.tclass].sending_from = first_cycle;
  model.select[port].cbs[frame.tclass].sending_to =
      gg_model_cycle_of_time((int64_t)time_at(first_cycle) + sent_time(port, first_cycle, last_cycle, early));
  model.starts[GG_START_ALL]++;
  if (allowed && contested) model.starts[GG_START_CONTESTED]++;
  if (allowed && same_class && is_ats(frame.tclass)) model.starts[GG_START_ATS_CONTESTED]++;
  if (allowed && held_by_gate) model.starts[GG_START_GATE_HELD]++;

  if (first_cycle > select->last_start) {
    select->last_start = first_cycle;
    select->last_end = last_cycle;
    select->last_est_end = (int64_t)time_at(first_cycle) + sent_time(port, first_cycle, last_cycle, early);
  }
  select->early_end = early;
  if (!split) other_channel->early_end = 0;

  // wire end, chained from the later of the first beat and the frame ahead
  if (chain.wire_end < (int64_t)time_at(first_cycle)) chain.wire_end = (int64_t)time_at(first_cycle);
  chain.wire_end += sent_time(port, first_cycle, last_cycle, early);
  if (!split) select = &model.select[port];
  if (chain.wire_end > select->wire_end) select->wire_end = chain.wire_end;
  if (is_pmac_port(port))
    wire_event(port, (int64_t)time_at(first_cycle), frame_time(port, model.tx_len[port]), mode != GG_MODE_INACTIVE,
               channel);
  if (class_channel(port, frame.tclass) == CHANNEL_MOVING &&
      channel == ((model.preempt[port].preemptable >> frame.tclass) & 1))
    model.preempt[port].bound[frame.tclass] = channel;
  model.tx_mode[port] = GG_MODE_INACTIVE;
  model.tx_channel[port] = 0;
  model.tx_early[port] = 0;
  return model.message[0] != 0;
}

const char *gg_model_message(void) { return model.message; }

// After a step the engine does not follow the list's grid at once. After a
// backward step it holds the entry current at the step until its end comes
// again, and after a forward step it catches up one entry every five cycles.
// We take the gates as unsure until it is back on the grid.
#define CATCH_UP_CYCLES 5

static void tas_step_settle(int port, int64_t start, int64_t step_ps) {
  tas_port_t *tas = &model.tas[port];
  const gate_phase_t *phase;
  int64_t before = ptp_at(start - 1), after = ptp_at(start), offset, entry_end = 0, entry_start = 0, end;
  int64_t ps_per_cycle = ptp_incr_at(start) * 1000 >> 24, settle;
  int entry, entries = 0;
  if (!model.en_tas) return;
  phase = before >= tas->phase_from ? &tas->phase : &tas->old_phase;
  if (!phase->running || before < phase->start) return;
  offset = (before - phase->start) % phase->cycle_time;
  for (entry = 0; entry < phase->len; entry++) {
    entry_end = entry_start + phase->interval[entry];
    if (entry == phase->len - 1 || entry_end > phase->cycle_time) entry_end = phase->cycle_time;
    if (offset < entry_end) break;
    entry_start = entry_end;
  }
  end = before - offset + entry_end;
  if (step_ps < 0) {
    settle = start + (end - after) / (ps_per_cycle ? ps_per_cycle : 1) + 2;
  } else {
    // entries to catch up, bounded so that a huge step stays cheap
    for (int64_t at = end; at <= after && entries < 100000; entries++) {
      entry = entry + 1 < phase->len && entry_length(phase, entry + 1) > 0 ? entry + 1 : 0;
      at += entry_length(phase, entry);
    }
    settle = start + (int64_t)(entries + 1) * CATCH_UP_CYCLES;
  }
  tas->settle_from = start - 2;
  if (settle + GATE_TOL_PS / 3125 > tas->settle_to) tas->settle_to = settle + GATE_TOL_PS / 3125;
}

// Frame starts checked, of one kind
long long gg_model_starts(int kind) { return (long long)model.starts[kind % GG_START_KINDS]; }

// Cycles in which a class surely had a head waiting and surely too little credit
long long gg_model_credit_wait_cycles(void) { return (long long)model.credit_wait_cycles; }

// Cut-through forwarding
#define PTP_ETYPE 0x88f7
#define CUT_RX_ALLOW_NS 2048ll

void gg_model_set_cut(int en_cut) { model.en_cut = en_cut; }

// CUT_CTRL as in force from a cycle on
void gg_model_cut_ctrl(long long cycle, int mask) {
  if (model.cut_ctrl_count == CUT_CTRL_HISTORY) {
    memmove(&model.cut_ctrl[0], &model.cut_ctrl[1], sizeof(cut_ctrl_t) * (CUT_CTRL_HISTORY - 1));
    model.cut_ctrl_count--;
  }
  model.cut_ctrl[model.cut_ctrl_count].from = cycle;
  model.cut_ctrl[model.cut_ctrl_count].mask = (uint32_t)mask;
  model.cut_ctrl_count++;
}

static int cut_enabled_at(int port, int64_t cycle) {
  uint32_t mask = 0;
  if (!model.en_cut || port >= model.host_port) return 0;
  for (int index = 0; index < model.cut_ctrl_count; index++)
    if (model.cut_ctrl[index].from <= cycle) mask = model.cut_ctrl[index].mask;
  return (mask >> port) & 1;
}

static int cut_enabled_all(uint32_t ports, int64_t cycle) {
  for (int port = 0; port < model.num_ports; port++)
    if (((ports >> port) & 1) && !cut_enabled_at(port, cycle)) return 0;
  return 1;
}

// Priorities that an egress port takes cut through: a class that is not an
// ATS class, has no credit-based shaper on and no maximum SDU below the
// maximum frame length
static int cut_prio_mask(int port) {
  int mask = 0;
  if (!model.en_cut || port >= model.num_ports) return 0;
  for (int prio = 0; prio < 8; prio++) {
    int tclass = model.port_out[port].prio_to_class[prio];
    int max_sdu = model.tas[port].max_sdu[tclass];
    if (tclass == 5 || tclass == 6) continue;
    if (model.en_cbs && model.select[port].cbs[tclass].enable) continue;
    if (model.en_tas && max_sdu != 0 && max_sdu < model.max_frame_len) continue;
    mask |= 1 << prio;
  }
  return mask;
}

int gg_model_cut_prio_mask(int port) { return cut_prio_mask(port); }

// Cycle in which the reception bound ends a frame whose first beat came in
// first_cycle: the first in which local time has passed arrival + max frame
// length x tpb + 2,048 ns, with the selector's time per byte of the port and
// the product capped at 2^38 units. Returns -1 when no bound applies.
long long gg_model_cut_bound_cycle(int port, long long first_cycle) {
  int rate = model.port_out[port].rate_mbps;
  int64_t tpb = rate < 2 ? TPB_MAX : ((8000ll << 16) + rate - 1) / rate;
  int64_t product = (int64_t)model.max_frame_len * tpb;
  if (!cut_enabled_at(port, first_cycle)) return -1;
  if (product > (1ll << 38)) product = 1ll << 38;
  return gg_model_cycle_of_time((long long)time_at(first_cycle) + product + (CUT_RX_ALLOW_NS << TIME_FRAC) + 1);
}

// Every copy of a cut-through frame is queued at its header item, its end
// still to come
static void cut_queue_copies(const gg_decision_t *decision) {
  model.cut_frames++;
  for (int out_port = 0; out_port < model.num_ports; out_port++) {
    gg_expect_t *entry;
    int tclass = model.port_out[out_port].prio_to_class[decision->prio];
    if (!((decision->dst_mask >> out_port) & 1)) continue;
    entry = calloc(1, sizeof(*entry));
    entry->serial = decision->serial;
    entry->in_port = decision->port;
    entry->in_len = model.max_frame_len;
    entry->queue = tclass * GG_SHAPED_QUEUES;
    entry->elig = decision->elig;
    entry->seen_early = NOT_SEEN;
    entry->seen_late = NOT_SEEN;
    entry->passed_by = -1;
    entry->cut = 1;
    entry->pending = 1;
    expect_push(out_port, entry->queue, entry);
    model.cut_admitted[out_port]++;
    model.copies_out++;
  }
}

static void cut_withdraw_copies(const gg_decision_t *decision) {
  model.cut_frames--;
  for (int out_port = 0; out_port < model.num_ports; out_port++) {
    int queue = model.port_out[out_port].prio_to_class[decision->prio] * GG_SHAPED_QUEUES;
    expect_queue_t *fifo = &model.expect[out_port][queue];
    gg_expect_t *prev = NULL;
    if (!((decision->dst_mask >> out_port) & 1)) continue;
    for (gg_expect_t *entry = fifo->head; entry; prev = entry, entry = entry->next) {
      if (entry->serial != decision->serial) continue;
      if (prev) prev->next = entry->next;
      else fifo->head = entry->next;
      if (fifo->tail == entry) fifo->tail = prev;
      fifo->count--;
      free(entry->data);
      free(entry);
      model.cut_admitted[out_port]--;
      model.copies_out--;
      break;
    }
  }
}

// Header item of the frame in progress on an eMAC interface, made in cycle
// `cycle` when its first cell is complete and the frame goes on. Returns the
// frame's serial number, or -1 when the receive unit makes no header item.
long long gg_model_rx_header(int port, long long first_cycle, long long cycle) {
  cut_rx_t *cut_rx = &model.cut_rx[port];
  gg_decision_t *decision = &cut_rx->decision;
  uint32_t all_ports = (1u << model.num_ports) - 1;
  header_t header;
  int handle = 0, no_learn = 0, cut;
  vlan_entry_t *vlan;
  fdb_entry_t *da_entry;

  if (!cut_enabled_at(port, first_cycle) || model.rx_len[port] < GG_CELL_BYTES ||
      model.max_frame_len <= GG_CELL_BYTES)
    return -1;
  memset(cut_rx, 0, sizeof(*cut_rx));
  cut_rx->active = 1;
  cut_rx->first_cycle = first_cycle;
  decision->serial = model.serial++;
  decision->port = port;
  decision->header = 1;
  decision->arrival = time_at(first_cycle);
  decision->t_eof = time_at(cycle);
  decision->elig = decision->arrival;
  parse(model.rx_buf[port], GG_CELL_BYTES, &header);

  // lookup without learning
  decision->rx_prio = header.tagged ? header.pcp : model.port_in[port].default_prio;
  decision->prio = decision->rx_prio;
  decision->vid = (header.tagged && header.vid != 0) ? header.vid : model.port_in[port].pvid;
  vlan = &model.vlan[decision->vid];
  decision->untag_mask = vlan->untag;
  decision->stream_hit = stream_lookup(header.da, decision->vid, decision->rx_prio, &handle, &no_learn);
  decision->stream = decision->stream_hit ? handle : 0;
  if ((header.da >> 4) == 0x0180C200000ull) {
    decision->dst_mask = 1u << model.host_port;
  } else if (model.port_in[port].ingress_filter && !((vlan->member >> port) & 1)) {
    decision->drop = GG_DROP_VLAN_INGRESS;
  } else if ((da_entry = fdb_find(header.da, decision->vid)) != NULL) {
    decision->dst_mask = da_entry->mask & vlan->member;
  } else {
    decision->dst_mask = vlan->member;
  }
  decision->dst_mask &= all_ports & ~(1u << port);
  if (decision->drop == GG_DROP_NONE && decision->dst_mask == 0) decision->drop = GG_DROP_NO_DEST;

  // decision
  cut = decision->drop == GG_DROP_NONE &&
        !(header.etype == PTP_ETYPE && (model.rx_buf[port][header.header_len] & 0xf) < 8);
  if (cut && decision->stream_hit) {
    const filter_t *filter = &model.filter[decision->stream % MAX_INST];
    if (filter->sdu_en || filter->gate_en || filter->meter_en || filter->ats_en ||
        frer_stream_enabled(decision->stream))
      cut = 0;
  }
  for (int out_port = 0; out_port < model.num_ports && cut; out_port++) {
    if (!((decision->dst_mask >> out_port) & 1)) continue;
    if (out_port == model.host_port || model.port_out[out_port].rate_mbps > model.port_out[port].rate_mbps ||
        !((cut_prio_mask(out_port) >> decision->prio) & 1))
      cut = 0;
  }
  cut_rx->header_cycle = cycle;
  cut_rx->cut_but_enables = cut;
  decision->cut = cut && cut_enabled_all(decision->dst_mask, cycle);
  if (decision->cut) cut_queue_copies(decision);
  model.header_ring[model.header_tail % DECISION_RING] = *decision;
  model.header_tail++;
  return (long long)decision->serial;
}

// A copy ended early on a frame that turned out errored: the transmit unit
// may have counted it as an underrun or not, depending on which it saw first
static void underrun_explained(underrun_t *log) {
  model.cut_count[log->port][GG_CUT_UNDERRUN]--;
  model.underrun_maybe[log->port]++;
  if (!model.underrun_allowed[log->port]) model.underrun_unexplained[log->port]--;
  log->valid = 0;
}

// EOF record of a cut-through frame: learning, receive counters and checks,
// and the end of every copy
static long long cut_eof(int port, const uint8_t *bytes, int len, const header_t *header,
                         const gg_decision_t *received) {
  cut_rx_t *cut_rx = &model.cut_rx[port];
  gg_decision_t decision = cut_rx->decision;
  gg_frer_fwd_t frer_fwd;
  int stored = len < GG_MAX_FRAME ? len : GG_MAX_FRAME;

  memset(&frer_fwd, 0, sizeof(frer_fwd));
  decision.header = 0;
  decision.len = len & 0x3fff;
  decision.t_eof = received->t_eof;
  decision.drop = received->drop;
  // the EOF record's own lookup learns, as for any frame
  if (decision.drop == GG_DROP_NONE) {
    int handle = 0, no_learn = 0, hit;
    int filtered = model.port_in[port].ingress_filter && !((model.vlan[decision.vid].member >> port) & 1) &&
                   (header->da >> 4) != 0x0180C200000ull;
    hit = stream_lookup(header->da, decision.vid, decision.rx_prio, &handle, &no_learn);
    if (model.port_in[port].learn_en && !filtered && !((header->sa >> 40) & 1) && !(hit && no_learn))
      fdb_learn(header->sa, decision.vid, port);
  }

  for (int out_port = 0; out_port < model.num_ports; out_port++) {
    for (int queue = 0; queue <= GG_QUEUES_PER_PORT; queue++) {
      gg_expect_t *entry = queue < GG_QUEUES_PER_PORT ? model.expect[out_port][queue].head : model.fallback[out_port];
      for (; entry; entry = entry->next) {
        if (entry->serial != decision.serial || !entry->pending) continue;
        if (queue == GG_QUEUES_PER_PORT) model.refused_octets[out_port] += (uint64_t)(len & 0x3fff) - entry->in_len;
        entry->pending = 0;
        entry->in_len = len & 0x3fff;
        entry->errored = decision.drop != GG_DROP_NONE;
        entry->data = edit_frame(bytes, stored, header, &decision, &frer_fwd, out_port, &entry->len);
      }
    }
  }
  if (decision.drop != GG_DROP_NONE) {
    for (int index = 0; index < UNDERRUN_LOG; index++) {
      underrun_t *log = &model.underrun_log[index];
      if (!log->valid || log->serial != decision.serial) continue;
      underrun_explained(log);
    }
  }
  model.drops[port][decision.drop]++;
  model.drop_octets[port][decision.drop] += (uint64_t)(len & 0x3fff);
  if (decision.drop == GG_DROP_NONE) stream_count(&decision);
  model.ring[model.ring_tail % DECISION_RING] = decision;
  model.ring_tail++;
  return (long long)decision.serial;
}

// A frame ended by the reception bound in cycle `cycle`, in merge order. Its
// length is the bytes stored so far, which for a frame past the maximum
// length ends with the last beat that stayed within it.
long long gg_model_rx_bound(int port, long long first_cycle, long long cycle) {
  model.cut_count[port][GG_CUT_RX_BOUND]++;
  if (model.rx_len[port] > model.max_frame_len) model.rx_len[port] = model.max_frame_len / 8 * 8;
  return gg_model_rx_frame(port, first_cycle, cycle, 1, 0);
}

// Expected bytes of a cut-through copy so far: the whole edited frame once
// its end is known, else the edit of what its receive port has taken
static const uint8_t *cut_expected(const gg_expect_t *entry, int port, int *len, uint8_t **scratch) {
  const cut_rx_t *cut_rx = &model.cut_rx[entry->in_port];
  int stored = model.rx_len[entry->in_port];
  header_t header;
  gg_frer_fwd_t frer_fwd;
  *scratch = NULL;
  if (!entry->pending) {
    *len = entry->len;
    return entry->data;
  }
  if (!cut_rx->active || cut_rx->decision.serial != entry->serial) {
    *len = 0;
    return NULL;
  }
  if (stored > GG_MAX_FRAME) stored = GG_MAX_FRAME;
  memset(&frer_fwd, 0, sizeof(frer_fwd));
  parse(model.rx_buf[entry->in_port], stored, &header);
  *scratch = edit_frame(model.rx_buf[entry->in_port], stored, &header, &cut_rx->decision, &frer_fwd, port, len);
  return *scratch;
}

// A copy seen ending with tuser, whose first compared bytes must be the start
// of a cut-through copy. Copies of errored frames queued ahead of it were
// flushed. Returns the queue, or -1 when no cut-through copy matches.
int gg_model_tx_cut_error(int port, int compared) {
  for (int queue = 0; queue < GG_QUEUES_PER_PORT; queue++)
    for (gg_expect_t *entry = model.expect[port][queue].head; entry; entry = entry->next) {
      uint8_t *scratch;
      int len, match;
      const uint8_t *expected;
      if (!entry->cut) {
        if (model.tolerant[port]) continue;
        break;
      }
      expected = cut_expected(entry, port, &len, &scratch);
      match = expected != NULL && compared <= len && memcmp(expected, model.tx_buf[port], (size_t)compared) == 0;
      free(scratch);
      if (!match) {
        if (entry->errored || model.tolerant[port]) continue;
        break;
      }
      while (model.expect[port][queue].head != entry) skip_head(port, queue);
      model.tx_early[port] = 1;
      model.cut_count[port][GG_CUT_ERROR]++;
      if (entry->errored) model.underrun_maybe[port]++;
      if (!entry->errored) {
        underrun_t *log = &model.underrun_log[model.underrun_next];
        model.underrun_next = (model.underrun_next + 1) % UNDERRUN_LOG;
        log->serial = entry->serial;
        log->port = port;
        log->valid = 1;
        model.cut_count[port][GG_CUT_UNDERRUN]++;
        if (!model.underrun_allowed[port]) model.underrun_unexplained[port]++;
      }
      return queue;
    }
  return -1;
}

// A whole copy seen on a port: counted as cut through when it was queued so
void gg_model_tx_done(int port, int queue, int octets) {
  gg_expect_t *head = model.expect[port][queue].head;
  if (head && head->cut) {
    model.cut_count[port][GG_CUT_TX]++;
    model.cut_octets[port][GG_CUT_TX] += (uint64_t)octets;
    model.cut_tx_log[model.cut_tx_next].serial = head->serial;
    model.cut_tx_log[model.cut_tx_next].port = port;
    model.cut_tx_log[model.cut_tx_next].octets = octets;
    model.cut_tx_next = (model.cut_tx_next + 1) % CUT_TX_LOG;
    if (model.tolerant[port] & TOLERATE_REFUSED) model.cut_tx_unsure[port]++;
  }
  gg_model_tx_pop(port, queue);
}

// A cut-through frame that the EOF record found refused a cell. Its copies
// end early or are flushed, and underruns seen on it are explained.
int gg_model_cut_refused(long long serial, int in_port, int len) {
  int found = 0;
  for (int port = 0; port < model.num_ports; port++)
    for (gg_expect_t *entry = copy_of(port, (uint64_t)serial, NULL); entry; entry = copy_of(port, (uint64_t)serial, entry))
      if (entry->cut) {
        entry->errored = 1;
        found = 1;
      }
  for (int index = 0; index < UNDERRUN_LOG; index++) {
    underrun_t *log = &model.underrun_log[index];
    if (!log->valid || log->serial != (uint64_t)serial) continue;
    underrun_explained(log);
    found = 1;
  }
  stream_uncount((uint64_t)serial);
  model.drops[in_port][GG_DROP_NONE]--;
  model.drops[in_port][GG_DROP_RX_NOBUF]++;
  model.drop_octets[in_port][GG_DROP_NONE] -= (uint64_t)len;
  model.drop_octets[in_port][GG_DROP_RX_NOBUF] += (uint64_t)len;
  return found;
}

void gg_model_set_underrun_allowed(int port, int on) { model.underrun_allowed[port] = on; }
long long gg_model_underruns_unexplained(int port) { return (long long)model.underrun_unexplained[port]; }
long long gg_model_cut_count(int port, int kind) { return (long long)model.cut_count[port][kind % GG_CUT_KINDS]; }
long long gg_model_cut_octets(int port, int kind) { return (long long)model.cut_octets[port][kind % GG_CUT_KINDS]; }
long long gg_model_underruns_maybe(int port) { return (long long)model.underrun_maybe[port]; }
long long gg_model_cut_admitted(int port) { return (long long)model.cut_admitted[port]; }
long long gg_model_cut_tx_unsure(int port) { return (long long)model.cut_tx_unsure[port]; }
long long gg_model_cut_missing(int port) { return (long long)model.cut_missing[port]; }
long long gg_model_cut_frames(void) { return (long long)model.cut_frames; }

// Cut flag of the frame decision popped last
int gg_model_last_cut(void) { return model.ring[(model.ring_head - 1) % DECISION_RING].cut; }

// Header items in merge order, for the shaper monitor. Returns 0 when none is
// left, -1 when one of another port comes first. Where a refused cell may
// keep a frame from making its header item, those of other ports that are not
// cut through are passed over.
int gg_model_next_header(int port, int lenient, long long *serial, long long *arrival, int *cut, int *dst_mask,
                         int *stream_hit, int *stream, int *vid, int *rx_prio, int *prio, int *untag_mask) {
  while (model.header_head != model.header_tail) {
    gg_decision_t *decision = &model.header_ring[model.header_head % DECISION_RING];
    if (decision->drop == GG_DROP_CODES || (lenient && decision->port != port && !decision->cut)) {
      model.header_head++;
      continue;
    }
    *serial = (long long)decision->serial;
    if (decision->port != port) return -1;
    model.header_head++;
    *arrival = (long long)decision->arrival;
    *cut = decision->cut;
    *dst_mask = (int)decision->dst_mask;
    *stream_hit = decision->stream_hit;
    *stream = decision->stream;
    *vid = decision->vid;
    *rx_prio = decision->rx_prio;
    *prio = decision->prio;
    *untag_mask = (int)decision->untag_mask;
    return 1;
  }
  return 0;
}

// The filter stage samples the destinations' cut-through enables in some cycle
// after the header item was made and before the shaper passes it on. A header
// item seen in `cycle` with the other decision than the model's is accepted
// when CUT_CTRL took that decision's value in between, and the frame is then
// followed as the design decided it. Returns 0 when no such change explains it.
int gg_model_cut_follow(long long serial, int port, int cut, long long cycle) {
  cut_rx_t *cut_rx = &model.cut_rx[port];
  gg_decision_t *decision = &cut_rx->decision;
  int explained = 0;

  if (!cut_rx->active || decision->serial != (uint64_t)serial || decision->cut == (cut != 0) ||
      !cut_rx->cut_but_enables)
    return 0;
  for (int index = 0; index < model.cut_ctrl_count; index++) {
    int64_t from = model.cut_ctrl[index].from;
    if (from > cut_rx->header_cycle && from <= cycle &&
        cut_enabled_all(decision->dst_mask, from) == (cut != 0))
      explained = 1;
  }
  if (!explained) return 0;

  decision->cut = cut != 0;
  if (decision->cut) cut_queue_copies(decision);
  else cut_withdraw_copies(decision);
  return 1;
}

// Header items the model made that were not seen yet, cut-through ones only
// where a refused cell may have kept the others from being made
int gg_model_pending_headers(int lenient) {
  int count = 0;
  for (uint64_t index = model.header_head; index != model.header_tail; index++) {
    const gg_decision_t *decision = &model.header_ring[index % DECISION_RING];
    count += (decision->cut || !lenient) && decision->drop != GG_DROP_CODES;
  }
  return count;
}

// A frame whose first cell was refused makes no header item, and so its
// frame is not cut through: its header item and copies are withdrawn
void gg_model_cut_header_missing(long long serial) {
  for (uint64_t index = model.header_head; index != model.header_tail; index++) {
    gg_decision_t *decision = &model.header_ring[index % DECISION_RING];
    if (decision->serial == (uint64_t)serial) decision->drop = GG_DROP_CODES;
  }
  for (int port = 0; port < model.num_ports; port++) {
    gg_expect_t **link = &model.fallback[port];
    for (gg_expect_t *entry = copy_of(port, (uint64_t)serial, NULL); entry; entry = copy_of(port, (uint64_t)serial, entry))
      if (entry->cut) model.cut_admitted[port]--;

    // copies taken as refused before the EOF record were never queued
    while (*link) {
      gg_expect_t *entry = *link;
      if (entry->serial != (uint64_t)serial) {
        link = &entry->next;
        continue;
      }
      *link = entry->next;
      model.refused[port]--;
      model.refused_octets[port] -= (uint64_t)entry->in_len;
      if (entry->cut) model.cut_missing[port]--;
      free(entry->data);
      free(entry);
    }
  }
  model.cut_frames--;
}
