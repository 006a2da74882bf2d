// Frame replication and elimination in the reference model
#include "gg_model_frer.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_FUNCS 1024
#define MAX_STREAMS 2048
#define FWD_RING 65536
#define AMBIGUOUS_MAX 4096
#define MS_UNITS (1000000ull << 16)
#define UNKNOWN 2

enum { PASSED, DISCARDED, OUT_OF_ORDER, ROGUE, LOST, TAGLESS, RESETS, LATENT_RESETS, COUNTERS };

typedef struct {
  int recov_en;
  int recov_func;
  int gen_en;
  int gen_func;
  uint32_t encode_mask;
  uint32_t raw[2];
} frer_stream_t;

typedef struct {
  uint32_t raw[4];
  int match_alg;
  int take_no_seq;
  int latent_en;
  int sq_en;
  int sq;
  int history_len;
  uint32_t reset_timeout;
  int paths;
  int32_t threshold;
  uint32_t test_period;
  uint32_t reset_period;

  // state
  int recov_seq;
  int take_any;
  uint32_t history;
  uint32_t last_pass_ms;
  int latent_error;

  // latent difference, as a range while a test or reset may have fallen
  // on either side of a frame
  int64_t diff_low;
  int64_t diff_high;
  int32_t ambiguous[AMBIGUOUS_MAX];
  int ambiguous_count;
  int ambiguous_overflow;
  uint32_t test_deadline;
  uint32_t reset_deadline;
  int latent_pending;
  int resets_unsure;

  uint64_t counter[COUNTERS];
} frer_recov_t;

static struct {
  int enable;
  int num_inst;
  frer_stream_t stream[MAX_STREAMS];
  int gen_seq[MAX_FUNCS];
  frer_recov_t recov[MAX_FUNCS];
  gg_frer_fwd_t fwd[FWD_RING];
  uint64_t fwd_serial[FWD_RING];
  uint64_t latent_irqs;
  int latent_irq_maybe;
} frer;

static uint64_t bits(const uint32_t *data, int lo, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; bit++) {
    int pos = lo + bit;
    if ((data[pos / 32] >> (pos % 32)) & 1u) value |= 1ull << bit;
  }
  return value;
}

// Millisecond count of an unwrapped local time
uint64_t frer_ms_of(uint64_t time) { return time / MS_UNITS; }

static int at_or_past(uint32_t count, uint32_t deadline) { return (uint32_t)(count - deadline) < 0x80000000u; }

void frer_init(int num_inst) {
  int enable = frer.enable;
  memset(&frer, 0, sizeof(frer));
  frer.enable = enable;
  frer.num_inst = num_inst;
  for (int func = 0; func < MAX_FUNCS; func++) frer.recov[func].take_any = 1;
}

void frer_set_enable(int enable) { frer.enable = enable; }

// Latent test and reset
static void latent_run(frer_recov_t *recov, uint32_t deadline) {
  int64_t prefix = 0, prefix_low = 0, prefix_high = 0, total, suffix_low, suffix_high;
  int test = recov->test_deadline == deadline, reset = recov->reset_deadline == deadline;
  for (int index = 0; index < recov->ambiguous_count; index++) {
    prefix += recov->ambiguous[index];
    if (prefix < prefix_low) prefix_low = prefix;
    if (prefix > prefix_high) prefix_high = prefix;
  }
  total = prefix;
  if (test) {
    int64_t low = recov->diff_low + prefix_low, high = recov->diff_high + prefix_high;

    // smallest and largest magnitude over the range
    int64_t least = low > 0 ? low : high < 0 ? -high : 0;
    int64_t most = -low > high ? -low : high;
    if (recov->ambiguous_overflow) recov->latent_error = UNKNOWN;
    else if (least > recov->threshold) recov->latent_error = 1;
    else if (most <= recov->threshold) recov->latent_error = 0;
    else recov->latent_error = UNKNOWN;
    if (recov->latent_error == 1) frer.latent_irqs++;
    else if (recov->latent_error == UNKNOWN) frer.latent_irq_maybe = 1;

    // a period of zero runs the test at every visit, which is not modeled
    // closer than once a millisecond
    recov->test_deadline = deadline + (recov->test_period ? recov->test_period : 1);
  }
  if (reset) {
    suffix_low = total - prefix_high;
    suffix_high = total - prefix_low;
    recov->diff_low = suffix_low;
    recov->diff_high = suffix_high;
    recov->counter[LATENT_RESETS]++;
    recov->reset_deadline = deadline + (recov->reset_period ? recov->reset_period : 1);
  } else {
    recov->diff_low += total;
    recov->diff_high += total;
  }
  if (recov->ambiguous_overflow) {
    recov->diff_low = -(1ll << 40);
    recov->diff_high = 1ll << 40;
  }
  recov->ambiguous_count = 0;
  recov->ambiguous_overflow = 0;
}

// The sweep visits a function within one sweep period of the tick that
// makes its test or reset due, and a frame reaches gg_frer a few cycles
// after its last beat, so a frame near that tick may fall on either side.
static uint64_t sweep_units;
static uint64_t pipeline_units;
static uint64_t compare_units;

void frer_set_time_step(uint64_t units_per_cycle) {
  sweep_units = units_per_cycle * 8 * (uint64_t)(frer.num_inst > 32 ? frer.num_inst : 32) + units_per_cycle * 64;
  pipeline_units = units_per_cycle * 64;
  compare_units = units_per_cycle * 4096;
}

// Brings the latent state up to local time t, and places a difference
// change at t when delta is not zero. Without a change, a test or reset
// that may run within the lead is marked pending.
static void latent_advance(frer_recov_t *recov, uint64_t time, int delta, uint64_t lead) {
  for (int guard = 0; guard < 100000; guard++) {
    uint32_t deadline = recov->test_deadline;
    uint64_t tick, now_ms = frer_ms_of(time);
    if (!recov->latent_en) break;
    if (at_or_past(deadline, recov->reset_deadline)) deadline = recov->reset_deadline;

    // the deadline as an unwrapped millisecond near now
    tick = (now_ms & ~0xffffffffull) | deadline;
    if (tick > now_ms + 0x80000000ull) tick -= 1ull << 32;
    else if (tick + 0x80000000ull < now_ms) tick += 1ull << 32;
    tick *= MS_UNITS;
    if (time + pipeline_units + lead < tick) break;
    if (delta == 0 && time + pipeline_units < tick) {
      recov->latent_pending = 1;
      return;
    }
    if (time <= tick + sweep_units) {
      if (delta == 0) {
        recov->latent_pending = 1;
        return;
      }
      if (recov->ambiguous_count < AMBIGUOUS_MAX) recov->ambiguous[recov->ambiguous_count++] = delta;
      else recov->ambiguous_overflow = 1;
      return;
    }
    latent_run(recov, deadline);
  }
  recov->diff_low += delta;
  recov->diff_high += delta;
}

static void recov_reset_timer(frer_recov_t *recov) {
  recov->take_any = 1;
  recov->history = 0;
  recov->counter[RESETS]++;
}

void frer_commit(uint64_t now, int table, int index, const uint32_t *data) {
  uint32_t half = (uint32_t)frer.num_inst / 2;
  if (!frer.enable) return;
  switch (table) {
    case GG_TBL_FRER_STREAM: {
      frer_stream_t entry;
      if (index >= frer.num_inst) return;
      memset(&entry, 0, sizeof(entry));
      entry.recov_func = (int)bits(data, 0, 10);
      entry.recov_en = (int)bits(data, 15, 1);
      entry.gen_func = (int)bits(data, 16, 10);
      entry.gen_en = (int)bits(data, 31, 1);
      entry.encode_mask = (uint32_t)bits(data, 32, 16);
      entry.raw[0] = data[0];
      entry.raw[1] = data[1] & 0xffff;
      if ((entry.recov_en && (uint32_t)entry.recov_func >= half) || (entry.gen_en && (uint32_t)entry.gen_func >= half))
        return;
      frer.stream[index] = entry;
      break;
    }
    case GG_TBL_FRER_GEN:
      if ((uint32_t)index >= half) return;
      frer.gen_seq[index] = (int)bits(data, 0, 16);
      break;
    case GG_TBL_FRER_RECOV: {
      frer_recov_t *recov;
      uint64_t counter[COUNTERS];
      int history_len = (int)bits(data, 8, 6);
      uint32_t commit_ms = (uint32_t)frer_ms_of(now);
      if ((uint32_t)index >= half || history_len < 2 || history_len > 32) return;
      recov = &frer.recov[index];
      memcpy(counter, recov->counter, sizeof(counter));
      memset(recov, 0, sizeof(*recov));
      memcpy(recov->counter, counter, sizeof(counter));
      memcpy(recov->raw, data, sizeof(recov->raw));
      recov->match_alg = (int)bits(data, 0, 1);
      recov->take_no_seq = (int)bits(data, 1, 1);
      recov->latent_en = (int)bits(data, 2, 1);
      recov->sq_en = (int)bits(data, 3, 1);
      recov->sq = (int)bits(data, 4, 4);
      recov->history_len = history_len;
      recov->reset_timeout = (uint32_t)bits(data, 16, 16);
      recov->paths = (int)bits(data, 32, 8);
      recov->threshold = (int32_t)bits(data, 64, 32);
      recov->test_period = (uint32_t)bits(data, 96, 16);
      recov->reset_period = (uint32_t)bits(data, 112, 16);
      recov->take_any = 1;
      recov->test_deadline = commit_ms + recov->test_period;
      recov->reset_deadline = commit_ms + recov->reset_period;
      break;
    }
    default:
      break;
  }
}

// Recovery, then generation, of one frame in merge order
// Whether a stream handle has recovery or generation on
int frer_stream_enabled(int stream) {
  if (!frer.enable || stream < 0 || stream >= MAX_STREAMS) return 0;
  return frer.stream[stream].recov_en || frer.stream[stream].gen_en;
}

void frer_frame(uint64_t serial, int stream_hit, int stream, int rtag, int rtag_seq, uint64_t t_eof, int *drop,
                gg_frer_fwd_t *fwd) {
  frer_stream_t *entry;
  memset(fwd, 0, sizeof(*fwd));
  if (frer.enable && stream_hit && stream < MAX_STREAMS) {
    entry = &frer.stream[stream];
    if (entry->recov_en || entry->gen_en) {
      fwd->frer_en = 1;
      fwd->encode_mask = entry->encode_mask;
      fwd->seq_valid = rtag;
      fwd->seq = rtag ? rtag_seq : 0;
    }
    if (*drop == 0 && entry->recov_en) {
      frer_recov_t *recov = &frer.recov[entry->recov_func];
      uint32_t ms = (uint32_t)frer_ms_of(t_eof);
      int passed = 0;
      int history_len = recov->history_len < 2 ? 2 : recov->history_len;
      uint32_t history_mask = history_len >= 32 ? 0xffffffffu : (1u << history_len) - 1;

      if (!recov->take_any && recov->reset_timeout != 0 && at_or_past(ms, recov->last_pass_ms + recov->reset_timeout))
        recov_reset_timer(recov);

      if (!rtag) {
        recov->counter[TAGLESS]++;
        if (recov->take_no_seq) passed = 1;
        else *drop = GG_DROP_FRER_NOSEQ;
        if (passed) recov->counter[PASSED]++;
      } else {
        int delta = (int16_t)(uint16_t)(rtag_seq - recov->recov_seq);
        if (recov->take_any) {
          passed = 1;
          recov->take_any = 0;
          recov->recov_seq = rtag_seq;
          if (!recov->match_alg) recov->history = 1;
        } else if (recov->match_alg) {
          if (delta == 0) {
            *drop = GG_DROP_FRER_DUP;
          } else {
            passed = 1;
            if (delta != 1) recov->counter[OUT_OF_ORDER]++;
            recov->recov_seq = rtag_seq;
          }
        } else if (delta >= history_len || delta <= -history_len) {
          *drop = GG_DROP_FRER_ROGUE;
          recov->counter[ROGUE]++;
        } else if (delta <= 0) {
          if ((recov->history >> -delta) & 1) {
            *drop = GG_DROP_FRER_DUP;
          } else {
            passed = 1;
            recov->history |= 1u << -delta;
            recov->counter[OUT_OF_ORDER]++;
          }
        } else {
          uint64_t shifted = (uint64_t)recov->history << delta;
          for (int bit = history_len; bit < history_len + delta; bit++)
            if (!((shifted >> bit) & 1)) recov->counter[LOST]++;
          recov->history = ((uint32_t)shifted & history_mask) | 1u;
          recov->recov_seq = rtag_seq;
          passed = 1;
          if (delta != 1) recov->counter[OUT_OF_ORDER]++;
        }
        if (*drop == GG_DROP_FRER_DUP) {
          recov->counter[DISCARDED]++;
          latent_advance(recov, t_eof, -1, 0);
        }
        if (passed) {
          recov->counter[PASSED]++;
          recov->last_pass_ms = ms;
          latent_advance(recov, t_eof, recov->paths - 1, 0);
        }
      }
      if (passed && recov->sq_en) {
        fwd->sq_en = 1;
        fwd->sq = recov->sq;
      }
    }
    if (*drop == 0 && entry->gen_en) {
      fwd->seq_valid = 1;
      fwd->seq = frer.gen_seq[entry->gen_func];
      frer.gen_seq[entry->gen_func] = (frer.gen_seq[entry->gen_func] + 1) & 0xffff;
    }
  }
  frer.fwd[serial % FWD_RING] = *fwd;
  frer.fwd_serial[serial % FWD_RING] = serial;
}

// Results for the testbench

// FRER fields of a frame by serial. Returns 0 when the serial has left the ring.
int gg_model_frer_fwd(long long serial, int *frer_en, int *seq_valid, int *seq, int *encode_mask, int *sq_en,
                      int *sq) {
  const gg_frer_fwd_t *fwd = &frer.fwd[(uint64_t)serial % FWD_RING];
  if (frer.fwd_serial[(uint64_t)serial % FWD_RING] != (uint64_t)serial) return 0;
  *frer_en = fwd->frer_en;
  *seq_valid = fwd->seq_valid;
  *seq = fwd->seq;
  *encode_mask = (int)fwd->encode_mask;
  *sq_en = fwd->sq_en;
  *sq = fwd->sq;
  return 1;
}

// Sweep resets and latent tests that have surely run by local time now.
// Returns the number of functions whose timer reset may or may not have
// run by the time the testbench compares.
int frer_settle_time(uint64_t now) {
  uint32_t ms = (uint32_t)frer_ms_of(now);
  int unsure = 0;
  for (int func = 0; func < frer.num_inst / 2 && func < MAX_FUNCS; func++) {
    frer_recov_t *recov = &frer.recov[func];
    recov->resets_unsure = 0;
    recov->latent_pending = 0;
    latent_advance(recov, now, 0, compare_units);
    if (recov->take_any || recov->reset_timeout == 0) continue;
    if (at_or_past(ms, recov->last_pass_ms + recov->reset_timeout + 3)) {
      recov_reset_timer(recov);
    } else if (at_or_past(ms, recov->last_pass_ms + recov->reset_timeout + 1)) {
      // a compare a little later may already see the sweep's reset
      recov->resets_unsure = 1;
      unsure++;
    }
  }
  return unsure;
}

long long gg_model_frer_counter(int func, int counter) {
  if (func < 0 || func >= MAX_FUNCS || counter < 0 || counter >= COUNTERS) return 0;
  return (long long)frer.recov[func].counter[counter];
}

// A RESETS count the sweep may still change
int gg_model_frer_resets_unsure(int func) { return frer.recov[func % MAX_FUNCS].resets_unsure; }

// A latent test or reset that may run before the testbench compares
int gg_model_frer_latent_pending(int func) { return frer.recov[func % MAX_FUNCS].latent_pending; }

// Entry as READ returns it. Returns a mask of the state fields that are
// exact: bit 0 recov_seq, take_any and history, bit 1 last_pass_ms,
// bit 2 latent_diff, bit 3 latent_error. A difference kept with no paths
// set is left out, because (P - 1) is not specified for P = 0.
int gg_model_frer_read(int table, int index, uint32_t *data) {
  int exact = 0xf;
  memset(data, 0, 8 * sizeof(uint32_t));
  if (!frer.enable) return exact;
  if (table == GG_TBL_FRER_STREAM && index < frer.num_inst && index < MAX_STREAMS) {
    data[0] = frer.stream[index].raw[0];
    data[1] = frer.stream[index].raw[1];
  } else if (table == GG_TBL_FRER_GEN && index < frer.num_inst / 2) {
    data[0] = (uint32_t)frer.gen_seq[index];
  } else if (table == GG_TBL_FRER_RECOV && index < frer.num_inst / 2) {
    frer_recov_t *recov = &frer.recov[index];
    memcpy(data, recov->raw, sizeof(recov->raw));
    data[4] = (uint32_t)recov->recov_seq | ((uint32_t)recov->take_any << 16) |
              ((uint32_t)(recov->latent_error == 1) << 17);
    data[5] = recov->history;
    data[6] = recov->last_pass_ms;
    data[7] = (uint32_t)recov->diff_low;
    if (recov->resets_unsure) exact &= ~1;
    if (recov->paths == 0 || recov->diff_low != recov->diff_high || recov->ambiguous_count || recov->latent_pending)
      exact &= ~4;
    if (recov->latent_error == UNKNOWN || recov->latent_pending) exact &= ~8;
  }
  return exact;
}

// Latent tests that surely found an error, and whether any may have
long long gg_model_frer_latent_irqs(int *maybe) {
  *maybe = frer.latent_irq_maybe;
  return (long long)frer.latent_irqs;
}

int gg_model_frer_latent_error(int func) { return frer.recov[func % MAX_FUNCS].latent_error; }
