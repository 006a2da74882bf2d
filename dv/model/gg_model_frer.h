// Frame replication and elimination in the reference model
#ifndef GG_MODEL_FRER_H
#define GG_MODEL_FRER_H

#include <stdint.h>

#define GG_DROP_FRER_DUP 12
#define GG_DROP_FRER_ROGUE 13
#define GG_DROP_FRER_NOSEQ 14

#define GG_TBL_FRER_STREAM 12
#define GG_TBL_FRER_GEN 13
#define GG_TBL_FRER_RECOV 14

#define GG_RTAG_ETYPE 0xf1c1
#define GG_RTAG_BYTES 6

// FRER fields of one frame, as gg_frer leaves them in fwd
typedef struct {
  int frer_en;
  int seq_valid;
  int seq;
  uint32_t encode_mask;
  int sq_en;
  int sq;
} gg_frer_fwd_t;

void frer_init(int num_inst);
void frer_set_enable(int enable);
void frer_commit(uint64_t now, int table, int index, const uint32_t *data);
void frer_frame(uint64_t serial, int stream_hit, int stream, int rtag, int rtag_seq, uint64_t t_eof, int *drop,
                gg_frer_fwd_t *fwd);
uint64_t frer_ms_of(uint64_t time);
void frer_set_time_step(uint64_t units_per_cycle);
int frer_settle_time(uint64_t now);
int frer_stream_enabled(int stream);

#endif
