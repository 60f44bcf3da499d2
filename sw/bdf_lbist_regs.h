/* Bideford-LBIST registers */

#ifndef BDF_LBIST_REGS_H
#define BDF_LBIST_REGS_H

#include <stdint.h>

/* Register access, offsets are relative to the block base address */
#define BDF_REG(base, offset) (*(volatile uint32_t *)((uintptr_t)(base) + (uintptr_t)(offset)))

/* Address window */
#define BDF_ADDR_WIDTH 16u

/* Global registers */
#define BDF_ID           0x0000u
#define BDF_PARAM0       0x0004u
#define BDF_PARAM1       0x0008u
#define BDF_PARAM2       0x000Cu
#define BDF_PARAM3       0x0010u
#define BDF_PARAM4       0x0014u
#define BDF_PARAM5       0x0018u
#define BDF_CTRL         0x0020u
#define BDF_RUN_CFG      0x0024u
#define BDF_STATUS       0x0028u
#define BDF_STICKY       0x002Cu
#define BDF_IRQ_EN       0x0030u
#define BDF_ERROR_INFO   0x0034u
#define BDF_PATTERN_LIVE 0x0038u
#define BDF_SHIFT_CFG    0x0040u
#define BDF_TIMEOUT      0x0044u

/* Windows */
#define BDF_SESSION_BASE     0x0400u
#define BDF_SESSION_STRIDE   0x0040u
#define BDF_RESULT_BASE      0x0800u
#define BDF_RESULT_STRIDE    0x0020u
#define BDF_SEED_BASE        0x1000u
#define BDF_SEED_STRIDE      0x0008u
#define BDF_STATIC_MASK_BASE 0x2000u
#define BDF_TP_BASE          0x3000u
#define BDF_TP_STRIDE        0x0040u
#define BDF_TP_OBS_OFFSET    0x0020u
#define BDF_GOLDEN_BASE      0x4000u
#define BDF_GOLDEN_STRIDE    0x0008u
#define BDF_MEM_BASE         0x6000u
#define BDF_MEM_STRIDE       0x0020u
#define BDF_STREAM_BASE      0x7000u
#define BDF_THR_BASE         0x7400u

/* Window entries */
#define BDF_SESSION_ADDR(s, offset) (BDF_SESSION_BASE + (s) * BDF_SESSION_STRIDE + (offset))
#define BDF_RESULT_ADDR(s, offset)  (BDF_RESULT_BASE + (s) * BDF_RESULT_STRIDE + (offset))
#define BDF_SEED_LO_ADDR(i)         (BDF_SEED_BASE + (i) * BDF_SEED_STRIDE)
#define BDF_SEED_HI_ADDR(i)         (BDF_SEED_LO_ADDR(i) + 4u)
#define BDF_STATIC_MASK_ADDR(i)     (BDF_STATIC_MASK_BASE + (i) * 4u)
#define BDF_TP_CTRL_ADDR(s, i)      (BDF_TP_BASE + (s) * BDF_TP_STRIDE + (i) * 4u)
#define BDF_TP_OBS_ADDR(s, i)       (BDF_TP_CTRL_ADDR(s, i) + BDF_TP_OBS_OFFSET)
#define BDF_GOLDEN_LO_ADDR(i)       (BDF_GOLDEN_BASE + (i) * BDF_GOLDEN_STRIDE)
#define BDF_GOLDEN_HI_ADDR(i)       (BDF_GOLDEN_LO_ADDR(i) + 4u)
#define BDF_MEM_ADDR(m, offset)     (BDF_MEM_BASE + (m) * BDF_MEM_STRIDE + (offset))

/* Session entry offsets */
#define BDF_SESS_CTRL         0x00u
#define BDF_SESS_PATTERNS     0x04u
#define BDF_SESS_RESEED       0x08u
#define BDF_SESS_CHECKPOINT   0x0Cu
#define BDF_SESS_BASES        0x10u
#define BDF_SESS_PULSE_COUNT  0x14u
#define BDF_SESS_PULSE_START  0x18u
#define BDF_SESS_MASK_SEED_LO 0x1Cu
#define BDF_SESS_MASK_SEED_HI 0x20u
#define BDF_SESS_XSLICE0      0x24u
#define BDF_SESS_XSLICE1      0x28u
#define BDF_SESS_XSLICE2      0x2Cu
#define BDF_SESS_XSLICE3      0x30u
#define BDF_SESS_DIAG         0x34u
#define BDF_SESS_MBIST        0x38u
#define BDF_SESS_MEM_SET      0x3Cu

/* Result record offsets */
#define BDF_RES_STATUS        0x00u
#define BDF_RES_FAIL_INTERVAL 0x04u
#define BDF_RES_FAIL_PATTERN  0x08u
#define BDF_RES_FAIL_SIG_LO   0x0Cu
#define BDF_RES_FAIL_SIG_HI   0x10u
#define BDF_RES_LAST_SIG_LO   0x14u
#define BDF_RES_LAST_SIG_HI   0x18u
#define BDF_RES_INTERVALS     0x1Cu

/* Memory result window offsets, words 0 to 4 read-only */
#define BDF_MEM_STATUS          0x00u
#define BDF_MEM_FIRST_FAIL      0x04u
#define BDF_MEM_SHADOW_ROWS_LO  0x08u
#define BDF_MEM_SHADOW_ROWS_HI  0x0Cu
#define BDF_MEM_SHADOW_COLS     0x10u
#define BDF_MEM_APPLIED_ROWS_LO 0x14u
#define BDF_MEM_APPLIED_ROWS_HI 0x18u
#define BDF_MEM_APPLIED_COLS    0x1Cu
#define BDF_MEM_WORDS           8u
#define BDF_MEM_FIRST_RW_WORD   5u

/* Identification */
#define BDF_ID_VALUE 0xBDF00100u

/* Command keys, written to CTRL as full words */
#define BDF_KEY_START 0x53545254u
#define BDF_KEY_ABORT 0x41425254u

/* PARAM0 to PARAM5 fields */
#define BDF_PARAM0_NUM_CHAINS_SHIFT    0u
#define BDF_PARAM0_NUM_CHAINS_MASK     0x0000FFFFu
#define BDF_PARAM0_NUM_CHANNELS_SHIFT  16u
#define BDF_PARAM0_NUM_CHANNELS_MASK   0x00FF0000u
#define BDF_PARAM0_NUM_DOMAINS_SHIFT   24u
#define BDF_PARAM0_NUM_DOMAINS_MASK    0xFF000000u
#define BDF_PARAM1_MAX_CHAIN_LEN_SHIFT 0u
#define BDF_PARAM1_MAX_CHAIN_LEN_MASK  0x0000FFFFu
#define BDF_PARAM1_PRPG_WIDTH_SHIFT    16u
#define BDF_PARAM1_PRPG_WIDTH_MASK     0x00FF0000u
#define BDF_PARAM1_MISR_WIDTH_SHIFT    24u
#define BDF_PARAM1_MISR_WIDTH_MASK     0xFF000000u
#define BDF_PARAM2_NUM_SESSIONS_SHIFT  0u
#define BDF_PARAM2_NUM_SESSIONS_MASK   0x000000FFu
#define BDF_PARAM2_NUM_SEEDS_SHIFT     8u
#define BDF_PARAM2_NUM_SEEDS_MASK      0x0000FF00u
#define BDF_PARAM2_GOLDEN_DEPTH_SHIFT  16u
#define BDF_PARAM2_GOLDEN_DEPTH_MASK   0xFFFF0000u
#define BDF_PARAM3_NUM_TP_CTRL_SHIFT   0u
#define BDF_PARAM3_NUM_TP_CTRL_MASK    0x0000FFFFu
#define BDF_PARAM3_NUM_TP_OBS_SHIFT    16u
#define BDF_PARAM3_NUM_TP_OBS_MASK     0xFFFF0000u
#define BDF_PARAM4_NUM_MEMS_SHIFT         0u
#define BDF_PARAM4_NUM_MEMS_MASK          0x0000001Fu
#define BDF_PARAM4_MBIST_ADDR_WIDTH_SHIFT 8u
#define BDF_PARAM4_MBIST_ADDR_WIDTH_MASK  0x00001F00u
#define BDF_PARAM4_MBIST_PIPE_SHIFT       16u
#define BDF_PARAM4_MBIST_PIPE_MASK        0x00070000u
#define BDF_PARAM4_SSN_WIDTH_SHIFT        24u
#define BDF_PARAM4_SSN_WIDTH_MASK         0x3F000000u
#define BDF_PARAM4_ADDR_WIDTH_SHIFT       BDF_PARAM4_MBIST_ADDR_WIDTH_SHIFT
#define BDF_PARAM4_PIPE_SHIFT             BDF_PARAM4_MBIST_PIPE_SHIFT
#define BDF_PARAM5_TEMP_WIDTH_SHIFT       0u
#define BDF_PARAM5_TEMP_WIDTH_MASK        0x0000001Fu

/* STATUS fields */
#define BDF_STATUS_BUSY_BIT        0u
#define BDF_STATUS_BUSY            (1u << BDF_STATUS_BUSY_BIT)
#define BDF_STATUS_TEST_MODE_BIT   1u
#define BDF_STATUS_TEST_MODE       (1u << BDF_STATUS_TEST_MODE_BIT)
#define BDF_STATUS_TAP_STARTED_BIT 2u
#define BDF_STATUS_TAP_STARTED     (1u << BDF_STATUS_TAP_STARTED_BIT)
#define BDF_STATUS_RST_REQ_BIT     3u
#define BDF_STATUS_RST_REQ         (1u << BDF_STATUS_RST_REQ_BIT)
#define BDF_STATUS_SESSION_SHIFT   4u
#define BDF_STATUS_SESSION_MASK    (0x7u << BDF_STATUS_SESSION_SHIFT)
#define BDF_STATUS_STATE_SHIFT     8u
#define BDF_STATUS_STATE_MASK      (0xFu << BDF_STATUS_STATE_SHIFT)
#define BDF_STATUS_SCOPE_BIT       12u
#define BDF_STATUS_SCOPE           (1u << BDF_STATUS_SCOPE_BIT)
#define BDF_STATUS_DOMAIN_SHIFT    13u
#define BDF_STATUS_DOMAIN_MASK     (0x7u << BDF_STATUS_DOMAIN_SHIFT)

/* Sequencer states in STATUS */
#define BDF_SEQ_IDLE         0u
#define BDF_SEQ_CHECK        1u
#define BDF_SEQ_ENTER        2u
#define BDF_SEQ_SETUP        3u
#define BDF_SEQ_RUN          4u
#define BDF_SEQ_DRAIN        5u
#define BDF_SEQ_EXIT_STOP    6u
#define BDF_SEQ_EXIT_REQ     7u
#define BDF_SEQ_EXIT_RELEASE 8u
#define BDF_SEQ_EXIT_WAIT    9u

/* STICKY and IRQ_EN bits */
#define BDF_STICKY_DONE_BIT              0u
#define BDF_STICKY_DONE                  (1u << BDF_STICKY_DONE_BIT)
#define BDF_STICKY_FAIL_BIT              1u
#define BDF_STICKY_FAIL                  (1u << BDF_STICKY_FAIL_BIT)
#define BDF_STICKY_ABORTED_BIT           2u
#define BDF_STICKY_ABORTED               (1u << BDF_STICKY_ABORTED_BIT)
#define BDF_STICKY_TIMEOUT_BIT           3u
#define BDF_STICKY_TIMEOUT               (1u << BDF_STICKY_TIMEOUT_BIT)
#define BDF_STICKY_CONFIG_ERROR_BIT      4u
#define BDF_STICKY_CONFIG_ERROR          (1u << BDF_STICKY_CONFIG_ERROR_BIT)
#define BDF_STICKY_HANDSHAKE_TIMEOUT_BIT 5u
#define BDF_STICKY_HANDSHAKE_TIMEOUT     (1u << BDF_STICKY_HANDSHAKE_TIMEOUT_BIT)
#define BDF_STICKY_MEM_REPAIRED_BIT      6u
#define BDF_STICKY_MEM_REPAIRED          (1u << BDF_STICKY_MEM_REPAIRED_BIT)
#define BDF_STICKY_STREAM_ERROR_BIT      7u
#define BDF_STICKY_STREAM_ERROR          (1u << BDF_STICKY_STREAM_ERROR_BIT)
#define BDF_STICKY_THERMAL_BIT           8u
#define BDF_STICKY_THERMAL               (1u << BDF_STICKY_THERMAL_BIT)
#define BDF_STICKY_WIDTH                 9u
#define BDF_STICKY_MASK                  ((1u << BDF_STICKY_WIDTH) - 1u)

/* ERROR_INFO fields */
#define BDF_ERROR_CODE_SHIFT    0u
#define BDF_ERROR_CODE_MASK     (0xFFu << BDF_ERROR_CODE_SHIFT)
#define BDF_ERROR_SESSION_SHIFT 8u
#define BDF_ERROR_SESSION_MASK  (0x7u << BDF_ERROR_SESSION_SHIFT)
#define BDF_ABORT_SOURCE_SHIFT  12u
#define BDF_ABORT_SOURCE_MASK   (0x7u << BDF_ABORT_SOURCE_SHIFT)

/* Configuration error codes in ERROR_INFO */
#define BDF_CFG_OK                0u
#define BDF_CFG_ERR_SESSION_COUNT 1u
#define BDF_CFG_ERR_DIV           2u
#define BDF_CFG_ERR_SE_PRE        3u
#define BDF_CFG_ERR_SE_POST       4u
#define BDF_CFG_ERR_MEM_MODE      5u
#define BDF_CFG_ERR_PATTERNS      6u
#define BDF_CFG_ERR_DOMAINS       7u
#define BDF_CFG_ERR_PULSES        8u
#define BDF_CFG_ERR_SEEDS         9u
#define BDF_CFG_ERR_GOLDENS       10u
#define BDF_CFG_ERR_FILL          11u
#define BDF_CFG_ERR_INIT          12u
#define BDF_CFG_ERR_XSLICE        13u
#define BDF_CFG_ERR_TARGET        14u
#define BDF_CFG_ERR_INTERVAL      15u
#define BDF_CFG_ERR_MEM_SET       16u
#define BDF_CFG_ERR_ALGORITHM     17u
#define BDF_CFG_ERR_BACKGROUNDS   18u
#define BDF_CFG_ERR_STREAM_TIMEOUT   19u
#define BDF_CFG_ERR_STREAM_OVERRUN   20u
#define BDF_CFG_ERR_STREAM_FIELD     21u
#define BDF_CFG_ERR_STREAM_RX_OFF    22u
#define BDF_CFG_ERR_STREAM_TX_OFF    23u
#define BDF_CFG_ERR_STREAM_BANDWIDTH 24u
#define BDF_CFG_ERR_SCOPE_DOMAIN     25u
#define BDF_CFG_ERR_SCOPE_MODE       26u
#define BDF_CFG_ERR_SCOPE_SET        27u
#define BDF_CFG_ERR_SCOPE_TEST_POINT 28u
#define BDF_CFG_ERR_THR_CRITICAL     29u
#define BDF_CFG_ERR_THR_STALE        30u
#define BDF_CFG_ERR_THR_TIMEOUT      31u

/* Abort sources in ERROR_INFO */
#define BDF_ABORT_SRC_NONE      0u
#define BDF_ABORT_SRC_KEY       1u
#define BDF_ABORT_SRC_TAP_RESET 2u
#define BDF_ABORT_SRC_TIMEOUT   3u
#define BDF_ABORT_SRC_STREAM    4u
#define BDF_ABORT_SRC_THERMAL   5u

/* RUN_CFG fields */
#define BDF_RUN_SESSIONS_SHIFT 0u
#define BDF_RUN_SESSIONS_MASK  (0xFu << BDF_RUN_SESSIONS_SHIFT)
#define BDF_RUN_SCOPE_BIT      8u
#define BDF_RUN_SCOPE          (1u << BDF_RUN_SCOPE_BIT)
#define BDF_RUN_DOMAIN_SHIFT   12u
#define BDF_RUN_DOMAIN_MASK    (0x7u << BDF_RUN_DOMAIN_SHIFT)

/* SHIFT_CFG fields */
#define BDF_SHIFT_DIV_SHIFT     0u
#define BDF_SHIFT_DIV_MASK      (0x3u << BDF_SHIFT_DIV_SHIFT)
#define BDF_SHIFT_SE_PRE_SHIFT  4u
#define BDF_SHIFT_SE_PRE_MASK   (0xFu << BDF_SHIFT_SE_PRE_SHIFT)
#define BDF_SHIFT_SE_POST_SHIFT 8u
#define BDF_SHIFT_SE_POST_MASK  (0xFu << BDF_SHIFT_SE_POST_SHIFT)

/* Shift division selects */
#define BDF_DIV_SEL_2 0u
#define BDF_DIV_SEL_4 1u
#define BDF_DIV_SEL_8 2u

/* TIMEOUT field, in units of 1024 cycles */
#define BDF_TIMEOUT_WIDTH 24u
#define BDF_TIMEOUT_MASK  ((1u << BDF_TIMEOUT_WIDTH) - 1u)

/* Session CTRL fields */
#define BDF_SESS_MODE_SHIFT    0u
#define BDF_SESS_MODE_MASK     (0x3u << BDF_SESS_MODE_SHIFT)
#define BDF_SESS_DOMAINS_SHIFT 8u
#define BDF_SESS_DOMAINS_MASK  (0xFFu << BDF_SESS_DOMAINS_SHIFT)
#define BDF_SESS_FILL_SHIFT    16u
#define BDF_SESS_FILL_MASK     (0x7u << BDF_SESS_FILL_SHIFT)
#define BDF_SESS_DYN_MASK_BIT  20u
#define BDF_SESS_DYN_MASK      (1u << BDF_SESS_DYN_MASK_BIT)
#define BDF_SESS_INIT_SHIFT    24u
#define BDF_SESS_INIT_MASK     (0x7Fu << BDF_SESS_INIT_SHIFT)

/* Session modes */
#define BDF_MODE_BIST     0u
#define BDF_MODE_TOPUP    1u
#define BDF_MODE_RERUN    2u
#define BDF_MODE_MEMORY   3u

/* Low-toggle fill settings */
#define BDF_FILL_OFF   0u
#define BDF_FILL_HALF  1u
#define BDF_FILL_3_4   2u
#define BDF_FILL_7_8   3u
#define BDF_FILL_15_16 4u

/* Pattern counts, reseed and checkpoint intervals */
#define BDF_COUNT_WIDTH 24u
#define BDF_COUNT_MASK  ((1u << BDF_COUNT_WIDTH) - 1u)

/* Session BASES fields */
#define BDF_SEED_INDEX_SHIFT   0u
#define BDF_SEED_INDEX_MASK    (0x3Fu << BDF_SEED_INDEX_SHIFT)
#define BDF_GOLDEN_INDEX_SHIFT 16u
#define BDF_GOLDEN_INDEX_MASK  (0x3FFu << BDF_GOLDEN_INDEX_SHIFT)

/* Pulse program, COUNT_d - 1 and START_d of domain d */
#define BDF_PULSE_COUNT_FIELD    2u
#define BDF_PULSE_START_FIELD    4u
#define BDF_PULSE_COUNT_SHIFT(d) ((d) * BDF_PULSE_COUNT_FIELD)
#define BDF_PULSE_START_SHIFT(d) ((d) * BDF_PULSE_START_FIELD)

/* X slice list, entry e in its word at BDF_XSLICE_OFFSET(e) */
#define BDF_XSLICE_INDEX_WIDTH 13u
#define BDF_XSLICE_INDEX_MASK  ((1u << BDF_XSLICE_INDEX_WIDTH) - 1u)
#define BDF_XSLICE_VALID_BIT   15u
#define BDF_XSLICE_VALID       (1u << BDF_XSLICE_VALID_BIT)
#define BDF_XSLICE_ENTRIES     8u
#define BDF_XSLICE_OFFSET(e)   (BDF_SESS_XSLICE0 + ((e) >> 1) * 4u)
#define BDF_XSLICE_SHIFT(e)    (((e) & 1u) * 16u)

/* Session DIAG fields */
#define BDF_DIAG_SESSION_SHIFT  0u
#define BDF_DIAG_SESSION_MASK   (0x7u << BDF_DIAG_SESSION_SHIFT)
#define BDF_DIAG_INTERVAL_SHIFT 16u
#define BDF_DIAG_INTERVAL_MASK  (0xFFFFu << BDF_DIAG_INTERVAL_SHIFT)

/* Result RES_STATUS bits */
#define BDF_RES_RAN_BIT     0u
#define BDF_RES_RAN         (1u << BDF_RES_RAN_BIT)
#define BDF_RES_FAIL_BIT    1u
#define BDF_RES_FAIL        (1u << BDF_RES_FAIL_BIT)
#define BDF_RES_ABORTED_BIT 2u
#define BDF_RES_ABORTED     (1u << BDF_RES_ABORTED_BIT)
#define BDF_RES_REPAIRED_BIT 3u
#define BDF_RES_REPAIRED     (1u << BDF_RES_REPAIRED_BIT)

/* Session MBIST and MEM_SET fields */
#define BDF_MBIST_MODE_SHIFT        0u
#define BDF_MBIST_MODE_MASK         (0x3u << BDF_MBIST_MODE_SHIFT)
#define BDF_MBIST_ALGORITHM_SHIFT   4u
#define BDF_MBIST_ALGORITHM_MASK    (0xFu << BDF_MBIST_ALGORITHM_SHIFT)
#define BDF_MBIST_BACKGROUNDS_SHIFT 8u
#define BDF_MBIST_BACKGROUNDS_MASK  (0xFu << BDF_MBIST_BACKGROUNDS_SHIFT)
#define BDF_MEM_SET_WIDTH           16u
#define BDF_MEM_SET_MASK            ((1u << BDF_MEM_SET_WIDTH) - 1u)

/* Interval fields */
#define BDF_INTERVAL_WIDTH 16u
#define BDF_INTERVAL_MASK  ((1u << BDF_INTERVAL_WIDTH) - 1u)

/* Stream registers */
#define BDF_STREAM_CTRL     0x7000u
#define BDF_STREAM_NODE     0x7004u
#define BDF_STREAM_STATUS   0x7008u
#define BDF_STREAM_RX_COUNT 0x700Cu
#define BDF_STREAM_TX_COUNT 0x7010u
#define BDF_STREAM_WORDS    5u

/* STREAM_CTRL fields */
#define BDF_STREAM_SOURCE_BIT  0u
#define BDF_STREAM_SOURCE      (1u << BDF_STREAM_SOURCE_BIT)
#define BDF_STREAM_NODE_EN_BIT 1u
#define BDF_STREAM_NODE_EN     (1u << BDF_STREAM_NODE_EN_BIT)

/* STREAM_NODE fields, written only while the node is disabled */
#define BDF_STREAM_RX_EN_BIT    0u
#define BDF_STREAM_RX_EN        (1u << BDF_STREAM_RX_EN_BIT)
#define BDF_STREAM_TX_EN_BIT    1u
#define BDF_STREAM_TX_EN        (1u << BDF_STREAM_TX_EN_BIT)
#define BDF_STREAM_PACKET_SHIFT 8u
#define BDF_STREAM_PACKET_MASK  (0xFFu << BDF_STREAM_PACKET_SHIFT)
#define BDF_STREAM_OFFSET_SHIFT 16u
#define BDF_STREAM_OFFSET_MASK  (0x1FFFu << BDF_STREAM_OFFSET_SHIFT)

/* STREAM_STATUS bits and the word counts */
#define BDF_STREAM_OVERRUN_BIT 0u
#define BDF_STREAM_OVERRUN     (1u << BDF_STREAM_OVERRUN_BIT)
#define BDF_STREAM_IN_STEP_BIT 1u
#define BDF_STREAM_IN_STEP     (1u << BDF_STREAM_IN_STEP_BIT)
#define BDF_STREAM_NODE_ON_BIT 2u
#define BDF_STREAM_NODE_ON     (1u << BDF_STREAM_NODE_ON_BIT)
#define BDF_STREAM_COUNT_WIDTH 24u
#define BDF_STREAM_COUNT_MASK  ((1u << BDF_STREAM_COUNT_WIDTH) - 1u)

/* Throttle registers */
#define BDF_THR_CTRL     0x7400u
#define BDF_THR_TH_LOW   0x7404u
#define BDF_THR_TH_HIGH  0x7408u
#define BDF_THR_HOLD     0x740Cu
#define BDF_THR_STATUS   0x7410u
#define BDF_THR_RUN      0x7414u
#define BDF_THR_ADDED    0x7418u
#define BDF_THR_WORDS    7u

/* THR_CTRL fields, TEMP_MAX_AGE in units of BDF_THR_AGE_UNIT_CYCLES */
#define BDF_THR_ENABLE_BIT         0u
#define BDF_THR_ENABLE             (1u << BDF_THR_ENABLE_BIT)
#define BDF_THR_SUPPLY_LEVEL_SHIFT 4u
#define BDF_THR_SUPPLY_LEVEL_MASK  (0x3u << BDF_THR_SUPPLY_LEVEL_SHIFT)
#define BDF_THR_GAP_1_SHIFT        8u
#define BDF_THR_GAP_1_MASK         (0xFFu << BDF_THR_GAP_1_SHIFT)
#define BDF_THR_GAP_2_SHIFT        16u
#define BDF_THR_GAP_2_MASK         (0xFFu << BDF_THR_GAP_2_SHIFT)
#define BDF_THR_MAX_AGE_SHIFT      24u
#define BDF_THR_MAX_AGE_MASK       (0xFFu << BDF_THR_MAX_AGE_SHIFT)
#define BDF_THR_AGE_UNIT_CYCLES    1024u

/* Temperature fields, of which the low TEMP_WIDTH bits are held */
#define BDF_THR_TEMP_FIELD_WIDTH 16u
#define BDF_THR_TEMP_FIELD_MASK  ((1u << BDF_THR_TEMP_FIELD_WIDTH) - 1u)
#define BDF_THR_TH_1_SHIFT       0u
#define BDF_THR_TH_1_MASK        (BDF_THR_TEMP_FIELD_MASK << BDF_THR_TH_1_SHIFT)
#define BDF_THR_TH_2_SHIFT       16u
#define BDF_THR_TH_2_MASK        (BDF_THR_TEMP_FIELD_MASK << BDF_THR_TH_2_SHIFT)
#define BDF_THR_TH_3_SHIFT       0u
#define BDF_THR_TH_3_MASK        (BDF_THR_TEMP_FIELD_MASK << BDF_THR_TH_3_SHIFT)
#define BDF_THR_TH_CRIT_SHIFT    16u
#define BDF_THR_TH_CRIT_MASK     (BDF_THR_TEMP_FIELD_MASK << BDF_THR_TH_CRIT_SHIFT)
#define BDF_THR_HYST_SHIFT       0u
#define BDF_THR_HYST_MASK        (BDF_THR_TEMP_FIELD_MASK << BDF_THR_HYST_SHIFT)

/* THR_HOLD supply field, in cycles */
#define BDF_THR_SUPPLY_HOLD_SHIFT 16u
#define BDF_THR_SUPPLY_HOLD_MASK  (0xFFFFu << BDF_THR_SUPPLY_HOLD_SHIFT)

/* THR_STATUS fields */
#define BDF_THR_CODE_SHIFT      0u
#define BDF_THR_CODE_MASK       (BDF_THR_TEMP_FIELD_MASK << BDF_THR_CODE_SHIFT)
#define BDF_THR_FLAGS_SHIFT     16u
#define BDF_THR_FLAGS_MASK      (0x7u << BDF_THR_FLAGS_SHIFT)
#define BDF_THR_CRITICAL_BIT    19u
#define BDF_THR_CRITICAL        (1u << BDF_THR_CRITICAL_BIT)
#define BDF_THR_WARN_BIT        20u
#define BDF_THR_WARN            (1u << BDF_THR_WARN_BIT)
#define BDF_THR_SUPPLY_ON_BIT   21u
#define BDF_THR_SUPPLY_ON       (1u << BDF_THR_SUPPLY_ON_BIT)
#define BDF_THR_VALID_BIT       22u
#define BDF_THR_VALID           (1u << BDF_THR_VALID_BIT)
#define BDF_THR_STALE_BIT       23u
#define BDF_THR_STALE           (1u << BDF_THR_STALE_BIT)
#define BDF_THR_LEVEL_SHIFT     24u
#define BDF_THR_LEVEL_MASK      (0x3u << BDF_THR_LEVEL_SHIFT)
#define BDF_THR_CRIT_REQ_BIT    27u
#define BDF_THR_CRIT_REQ        (1u << BDF_THR_CRIT_REQ_BIT)
#define BDF_THR_LEVEL_HOLD      3u

/* THR_RUN fields and the added cycle count */
#define BDF_THR_MAX_LEVEL_SHIFT 0u
#define BDF_THR_MAX_LEVEL_MASK  (0x3u << BDF_THR_MAX_LEVEL_SHIFT)
#define BDF_THR_THROTTLED_BIT   8u
#define BDF_THR_THROTTLED       (1u << BDF_THR_THROTTLED_BIT)
#define BDF_THR_ADDED_MASK      0xFFFFFFFFu

#endif
