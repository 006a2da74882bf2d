// Transaction-level reference model of the Gongga-ATS switch
#ifndef GG_MODEL_H
#define GG_MODEL_H

#include <stdint.h>

#define GG_MAX_PORTS 16
#define GG_MAX_FRAME 16383
#define GG_NUM_CLASSES 8
#define GG_SHAPED_QUEUES 16
#define GG_QUEUES_PER_PORT (GG_NUM_CLASSES * GG_SHAPED_QUEUES)
#define GG_ENTRY_WORDS 8
#define GG_CELL_BYTES 128

// Cut-through counter kinds of counter set 4
enum gg_cut_kind {
  GG_CUT_TX = 0,
  GG_CUT_ERROR = 1,
  GG_CUT_UNDERRUN = 2,
  GG_CUT_FLUSH = 3,
  GG_CUT_RX_BOUND = 4,
  GG_CUT_KINDS = 5
};

// Drop codes, as the pipeline records them
enum gg_drop {
  GG_DROP_NONE = 0,
  GG_DROP_RX_ERROR = 1,
  GG_DROP_RX_OVERSIZE = 2,
  GG_DROP_RX_RUNT = 3,
  GG_DROP_RX_NOBUF = 4,
  GG_DROP_VLAN_INGRESS = 5,
  GG_DROP_NO_DEST = 6,
  GG_DROP_SDU = 7,
  GG_DROP_BLOCKED = 8,
  GG_DROP_GATE = 9,
  GG_DROP_RED = 10,
  GG_DROP_RESIDENCE = 11,
  GG_DROP_RX_PMAC_LIMIT = 15,
  GG_DROP_CODES = 16
};

enum gg_table {
  GG_TBL_STREAM_HASH = 0,
  GG_TBL_STREAM_TCAM = 1,
  GG_TBL_FDB = 2,
  GG_TBL_VLAN = 3,
  GG_TBL_PORT_IN = 4,
  GG_TBL_FILTER = 5,
  GG_TBL_SGATE = 6,
  GG_TBL_SGATE_GCL = 7,
  GG_TBL_METER = 8,
  GG_TBL_ATS_INST = 9,
  GG_TBL_ATS_GROUP = 10,
  GG_TBL_ATS_PORT_GROUP = 11,
  GG_TBL_PORT_OUT = 16,
  GG_TBL_SQ_MAP = 17,
  GG_TBL_CBS = 18,
  GG_TBL_TAS = 19,
  GG_TBL_TAS_GCL = 20,
  GG_TBL_BM_ADMIT = 21,
  GG_TBL_QM_ADMIT = 22,
  GG_TBL_TAS_MAXSDU = 23,
  GG_TBL_PREEMPT = 24
};

// Channel and selection mode of the frame handed to the transmit check
enum gg_tx_mode {
  GG_MODE_INACTIVE = 0,
  GG_MODE_ACTIVE = 1,
  GG_MODE_UNSURE = 2
};

// Kinds of frame starts counted by the selection check
enum gg_start_kind {
  GG_START_ALL = 0,
  GG_START_CONTESTED = 1,
  GG_START_ATS_CONTESTED = 2,
  GG_START_GATE_HELD = 3,
  GG_START_KINDS = 4
};

// One decision as it leaves the ATS stage, in merge order
typedef struct gg_decision {
  uint64_t serial;
  int port;
  int len;
  uint64_t arrival;
  uint64_t t_eof;
  int drop;
  uint32_t dst_mask;
  uint32_t untag_mask;
  int vid;
  int rx_prio;
  int prio;
  int stream_hit;
  int stream;
  int color;
  int ats_en;
  int ats_inst;
  uint64_t elig;
  // header item, and the cut-through decision it and its EOF record carry
  int header;
  int cut;
} gg_decision_t;

// One expected copy on one egress port
typedef struct gg_expect {
  uint64_t serial;
  int in_port;
  int in_len;
  int queue;
  int len;
  uint64_t elig;
  uint8_t *data;
  // cycles from which the copy may, and by which it must, be seen by the selector
  int64_t seen_early;
  int64_t seen_late;
  int64_t passed_by;
  int64_t passed_at;
  int oversize;
  // cut-through copy: queued at the header item, its end not yet known, its frame errored
  int cut;
  int pending;
  int errored;
  struct gg_expect *next;
} gg_expect_t;

#endif
