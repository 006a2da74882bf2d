/* Gongga-ATS register map */
#ifndef GG_REGS_H
#define GG_REGS_H

#include <stdint.h>

/* Register offsets */
#define GG_ID               0x0000u
#define GG_BUILD            0x0004u
#define GG_BUILD_CELLS      0x0008u
#define GG_STATUS           0x000Cu
#define GG_IRQ_STATUS       0x0010u
#define GG_IRQ_ENABLE       0x0014u
#define GG_MAX_FRAME_LEN    0x0020u
#define GG_AGE_PERIOD       0x0024u
#define GG_TIME_INCR        0x0028u
#define GG_PTP_INCR         0x002Cu
#define GG_PTP_STEP0        0x0030u
#define GG_PTP_STEP1        0x0034u
#define GG_PTP_STEP2        0x0038u
#define GG_NOW0             0x0040u
#define GG_NOW1             0x0044u
#define GG_PTP_NOW0         0x0048u
#define GG_PTP_NOW1         0x004Cu
#define GG_PTP_NOW2         0x0050u
#define GG_STAGE(k)         (0x0060u + 4u * (k))
#define GG_STAGE_WORDS      8u
#define GG_CMD              0x0080u
#define GG_CNT_CTRL         0x0090u
#define GG_CNT_SEL          0x0094u
#define GG_CUT_CTRL         0x00A0u
#define GG_CUT_MASK(k)      (0x00B0u + 4u * (k))
#define GG_CUT_MASK_WORDS   4u
#define GG_CNT_DATA(k)      (0x0100u + 4u * (k))
#define GG_CNT_DATA_WORDS   16u
#define GG_TS_IN_INFO       0x0140u
#define GG_TS_IN_TIME0      0x0144u
#define GG_TS_IN_TIME1      0x0148u
#define GG_TS_IN_TIME2      0x014Cu
#define GG_TS_OUT_INFO      0x0150u
#define GG_TS_OUT_TIME0     0x0154u
#define GG_TS_OUT_TIME1     0x0158u
#define GG_TS_OUT_TIME2     0x015Cu

/* Reset values */
#define GG_ID_VALUE             0x47470103u
#define GG_MAX_FRAME_LEN_RESET  1518u
#define GG_TIME_INCR_RESET      0x03200000u
#define GG_PTP_INCR_RESET       0x03200000u

/* BUILD */
#define GG_BUILD_PORTS_SHIFT    0
#define GG_BUILD_PORTS_MASK     0x000000FFu
#define GG_BUILD_PMAC_SHIFT     8
#define GG_BUILD_PMAC_MASK      0x00000700u
#define GG_BUILD_EN_CUT         (1u << 14)
#define GG_BUILD_EN_PREEMPT     (1u << 15)
#define GG_BUILD_INST_SHIFT     16
#define GG_BUILD_INST_MASK      0xFFFF0000u

/* STATUS */
#define GG_STATUS_INIT_DONE     (1u << 0)
#define GG_STATUS_CMD_BUSY      (1u << 1)
#define GG_STATUS_SNAP_BUSY     (1u << 2)
#define GG_STATUS_CMD_ERROR     (1u << 3)

/* IRQ_STATUS and IRQ_ENABLE */
#define GG_IRQ_CMD_DONE         (1u << 0)
#define GG_IRQ_SNAP_DONE        (1u << 1)
#define GG_IRQ_TS_IN_AVAIL      (1u << 2)
#define GG_IRQ_TS_OUT_AVAIL     (1u << 3)
#define GG_IRQ_TS_IN_OVF        (1u << 4)
#define GG_IRQ_TS_OUT_OVF       (1u << 5)
#define GG_IRQ_LEARN_FAIL       (1u << 6)
#define GG_IRQ_FRER_LATENT      (1u << 7)
#define GG_IRQ_ALL              0x000000FFu

/* MAX_FRAME_LEN */
#define GG_MAX_FRAME_LEN_MASK   0x00003FFFu

/* NOW1 */
#define GG_NOW1_TIME_HI_MASK    0x000000FFu
#define GG_NOW1_EPOCH_SHIFT     8
#define GG_NOW1_EPOCH_MASK      0x0000FF00u

/* PTP_STEP2 and PTP_NOW2 */
#define GG_PTP_WORD2_MASK       0x0000FFFFu

/* CMD */
#define GG_CMD_INDEX_SHIFT      0
#define GG_CMD_INDEX_MASK       0x0000FFFFu
#define GG_CMD_TABLE_SHIFT      16
#define GG_CMD_TABLE_MASK       0x001F0000u
#define GG_CMD_OP_READ          (1u << 24)
#define GG_CMD_OP_WRITE         0u
#define GG_CMD_ERROR            (1u << 30)
#define GG_CMD_BUSY             (1u << 31)
#define GG_CMD_WORD(op, table, index) \
  ((op) | (((uint32_t)(table) << GG_CMD_TABLE_SHIFT) & GG_CMD_TABLE_MASK) | \
   ((uint32_t)(index) & GG_CMD_INDEX_MASK))

/* Table ids */
#define GG_TBL_STREAM_HASH      0u
#define GG_TBL_STREAM_TCAM      1u
#define GG_TBL_FDB              2u
#define GG_TBL_VLAN             3u
#define GG_TBL_PORT_IN          4u
#define GG_TBL_FILTER           5u
#define GG_TBL_SGATE            6u
#define GG_TBL_SGATE_GCL        7u
#define GG_TBL_METER            8u
#define GG_TBL_ATS_INST         9u
#define GG_TBL_ATS_GROUP        10u
#define GG_TBL_ATS_PORT_GROUP   11u
#define GG_TBL_FRER_STREAM      12u
#define GG_TBL_FRER_GEN         13u
#define GG_TBL_FRER_RECOV       14u
#define GG_TBL_PORT_OUT         16u
#define GG_TBL_SQ_MAP           17u
#define GG_TBL_CBS              18u
#define GG_TBL_TAS              19u
#define GG_TBL_TAS_GCL          20u
#define GG_TBL_BM_ADMIT         21u
#define GG_TBL_QM_ADMIT         22u
#define GG_TBL_TAS_MAXSDU       23u
#define GG_TBL_PREEMPT          24u
#define GG_TBL_ORDERED(id)      ((id) < GG_TBL_PORT_OUT)

/* TBL_PORT_OUT entry, index = port, bits of STAGE1:STAGE0, and tx_enable in
   STAGE2 */
#define GG_PORT_OUT_RATE_MBPS_MASK       0x0000FFFFu
#define GG_PORT_OUT_RATE_MBPS_RESET      10000u
#define GG_PORT_OUT_PRIO_TO_CLASS_SHIFT(p) (16u + 3u * (uint32_t)(p))
#define GG_PORT_OUT_PRIO_TO_CLASS_MASK(p) (0x7ull << GG_PORT_OUT_PRIO_TO_CLASS_SHIFT(p))
#define GG_PORT_OUT_PCP_REMAP_SHIFT(p)   (40u + 3u * (uint32_t)(p))
#define GG_PORT_OUT_PCP_REMAP_MASK(p)    (0x7ull << GG_PORT_OUT_PCP_REMAP_SHIFT(p))
#define GG_PORT_OUT_TX_ENABLE_WORD       2u
#define GG_PORT_OUT_TX_ENABLE            (1u << 0)

/* TBL_PREEMPT entry, index = port, bits of STAGE1:STAGE0 */
#define GG_PREEMPT_STATUS_MASK       0x000000FFu
#define GG_PREEMPT_ADD_FRAG_SHIFT    8u
#define GG_PREEMPT_ADD_FRAG_MASK     (0x3u << GG_PREEMPT_ADD_FRAG_SHIFT)
#define GG_PREEMPT_RX_LIMIT_SHIFT    16u
#define GG_PREEMPT_RX_LIMIT_MASK     (0x3FFFFFull << GG_PREEMPT_RX_LIMIT_SHIFT)
#define GG_PREEMPT_RX_LIMIT_RESET    0x080000u
#define GG_PREEMPT_RX_LIMIT_MAX      0x380000u

/* CUT_CTRL, bit p enables port p (network ports only) */
#define GG_CUT_CTRL_PORT(p)     (1u << (p))

/* CUT_MASK(k), the priority mask of port 4k + j in byte j */
#define GG_CUT_MASK_WORD(port)  ((uint32_t)(port) / 4u)
#define GG_CUT_MASK_SHIFT(port) (8u * ((uint32_t)(port) % 4u))
#define GG_CUT_MASK_PRIO(p)     (1u << (p))

/* CNT_CTRL */
#define GG_CNT_CTRL_SNAP        (1u << 0)

/* CNT_SEL */
#define GG_CNT_SEL_INDEX_MASK   0x0000FFFFu
#define GG_CNT_SEL_SET_SHIFT    30
#define GG_CNT_SEL_PORT         (0u << 30)
#define GG_CNT_SEL_FRER         (1u << 30)
#define GG_CNT_SEL_STREAM       (2u << 30)
#define GG_CNT_SEL_PREEMPT      (3u << 30)
#define GG_CNT_SEL_SET_HIGH     (1u << 29)
#define GG_CNT_SEL_CUT          GG_CNT_SEL_SET_HIGH
#define GG_CNT_PORT_INDEX(port, kind) ((uint32_t)(port) * 16u + (uint32_t)(kind))

/* Port counter kinds (RX_DROP kinds equal the drop reason, and the three
   recovery drop reasons share RX_FRER_DROP) */
#define GG_CNT_RX_GOOD          0u
#define GG_CNT_DROP_RX_ERROR    1u
#define GG_CNT_DROP_RX_OVERSIZE 2u
#define GG_CNT_DROP_RX_RUNT     3u
#define GG_CNT_DROP_RX_NOBUF    4u
#define GG_CNT_DROP_VLAN_INGRESS 5u
#define GG_CNT_DROP_NO_DEST     6u
#define GG_CNT_DROP_SDU         7u
#define GG_CNT_DROP_BLOCKED     8u
#define GG_CNT_DROP_GATE        9u
#define GG_CNT_DROP_RED         10u
#define GG_CNT_DROP_RESIDENCE   11u
#define GG_CNT_TX               12u
#define GG_CNT_REFUSED          13u
#define GG_CNT_TX_GATE_DROP     14u
#define GG_CNT_RX_FRER_DROP     15u
#define GG_CNT_PORT_KINDS       16u

/* Port entry words in the window */
#define GG_CNT_PORT_FRAMES_LO   0u
#define GG_CNT_PORT_FRAMES_HI   1u
#define GG_CNT_PORT_OCTETS_LO   2u
#define GG_CNT_PORT_OCTETS_HI   3u

/* Stream counters, counter c at words 2c and 2c + 1 */
#define GG_CNT_STR_MATCHED      0u
#define GG_CNT_STR_PASSED       1u
#define GG_CNT_STR_DROP_SDU     2u
#define GG_CNT_STR_DROP_BLOCKED 3u
#define GG_CNT_STR_DROP_GATE    4u
#define GG_CNT_STR_DROP_RED     5u
#define GG_CNT_STR_DROP_RESIDENCE 6u
#define GG_CNT_STR_YELLOW       7u

/* Preemption counters, frames and octets at the port counter words */
#define GG_CNT_PREEMPT_INDEX(port, kind) ((uint32_t)(port) * 4u + (uint32_t)(kind))
#define GG_CNT_PMAC_RX          0u
#define GG_CNT_PMAC_TX          1u
#define GG_CNT_PMAC_LIMIT       2u
#define GG_CNT_HOLD             3u
#define GG_CNT_PREEMPT_KINDS    4u

/* Cut-through counters, frames and octets at the port counter words. Only
   CUT_TX counts octets. */
#define GG_CNT_CUT_INDEX(port, kind) ((uint32_t)(port) * 8u + (uint32_t)(kind))
#define GG_CNT_CUT_TX           0u
#define GG_CNT_CUT_ERROR        1u
#define GG_CNT_CUT_UNDERRUN     2u
#define GG_CNT_CUT_FLUSH        3u
#define GG_CNT_CUT_RX_BOUND     4u
#define GG_CNT_CUT_KINDS        5u

/* FRER counters, one entry per recovery function, counter c at words 2c
   and 2c + 1 */
#define GG_CNT_FRER_PASSED        0u
#define GG_CNT_FRER_DISCARDED     1u
#define GG_CNT_FRER_OUT_OF_ORDER  2u
#define GG_CNT_FRER_ROGUE         3u
#define GG_CNT_FRER_LOST          4u
#define GG_CNT_FRER_TAGLESS       5u
#define GG_CNT_FRER_RESETS        6u
#define GG_CNT_FRER_LATENT_RESETS 7u

/* TBL_FRER_STREAM, STAGE0 and STAGE1 */
#define GG_FRER_STREAM_RECOV_FUNC_SHIFT  0
#define GG_FRER_STREAM_RECOV_FUNC_MASK   0x000003FFu
#define GG_FRER_STREAM_RECOV_EN          (1u << 15)
#define GG_FRER_STREAM_GEN_FUNC_SHIFT    16
#define GG_FRER_STREAM_GEN_FUNC_MASK     0x03FF0000u
#define GG_FRER_STREAM_GEN_EN            (1u << 31)
#define GG_FRER_STREAM_ENCODE_MASK_WORD  1u
#define GG_FRER_STREAM_ENCODE_MASK_MASK  0x0000FFFFu

/* TBL_FRER_GEN, STAGE0 */
#define GG_FRER_GEN_SEQ_MASK             0x0000FFFFu

/* TBL_FRER_RECOV configuration, STAGE0 to STAGE3 */
#define GG_FRER_RECOV_MATCH_ALG          (1u << 0)
#define GG_FRER_RECOV_TAKE_NO_SEQ        (1u << 1)
#define GG_FRER_RECOV_LATENT_EN          (1u << 2)
#define GG_FRER_RECOV_SQ_EN              (1u << 3)
#define GG_FRER_RECOV_SQ_SHIFT           4
#define GG_FRER_RECOV_SQ_MASK            0x000000F0u
#define GG_FRER_RECOV_HISTORY_LEN_SHIFT  8
#define GG_FRER_RECOV_HISTORY_LEN_MASK   0x00003F00u
#define GG_FRER_RECOV_HISTORY_LEN_MIN    2u
#define GG_FRER_RECOV_HISTORY_LEN_MAX    32u
#define GG_FRER_RECOV_RESET_TIMEOUT_SHIFT 16
#define GG_FRER_RECOV_RESET_TIMEOUT_MASK 0xFFFF0000u
#define GG_FRER_RECOV_PATHS_WORD         1u
#define GG_FRER_RECOV_PATHS_MASK         0x000000FFu
#define GG_FRER_RECOV_THRESHOLD_WORD     2u
#define GG_FRER_RECOV_PERIODS_WORD       3u
#define GG_FRER_RECOV_TEST_PERIOD_SHIFT  0
#define GG_FRER_RECOV_TEST_PERIOD_MASK   0x0000FFFFu
#define GG_FRER_RECOV_RESET_PERIOD_SHIFT 16
#define GG_FRER_RECOV_RESET_PERIOD_MASK  0xFFFF0000u

/* TBL_FRER_RECOV state as read back, STAGE4 to STAGE7 */
#define GG_FRER_RECOV_STATE_WORD         4u
#define GG_FRER_RECOV_SEQ_MASK           0x0000FFFFu
#define GG_FRER_RECOV_TAKE_ANY           (1u << 16)
#define GG_FRER_RECOV_LATENT_ERROR       (1u << 17)
#define GG_FRER_RECOV_HISTORY_WORD       5u
#define GG_FRER_RECOV_LAST_PASS_MS_WORD  6u
#define GG_FRER_RECOV_LATENT_DIFF_WORD   7u

/* TS_IN_INFO and TS_OUT_INFO */
#define GG_TS_INFO_SEQ_MASK     0x0000FFFFu
#define GG_TS_INFO_MSG_SHIFT    16
#define GG_TS_INFO_MSG_MASK     0x000F0000u
#define GG_TS_INFO_PORT_SHIFT   24
#define GG_TS_INFO_PORT_MASK    0x0F000000u
#define GG_TS_INFO_VALID        (1u << 31)

#endif
