// Register map

// Each unit uses only part of the shared constants, so unused ones are not reported
/* verilator lint_off UNUSEDPARAM */

// Address window
localparam integer RM_ADDR_WIDTH = 16;

// Global registers
localparam [15:0] RM_ID = 16'h0000;
localparam [15:0] RM_PARAM0 = 16'h0004;
localparam [15:0] RM_PARAM1 = 16'h0008;
localparam [15:0] RM_PARAM2 = 16'h000C;
localparam [15:0] RM_PARAM3 = 16'h0010;
localparam [15:0] RM_PARAM4 = 16'h0014;
localparam [15:0] RM_PARAM5 = 16'h0018;
localparam [15:0] RM_CTRL = 16'h0020;
localparam [15:0] RM_RUN_CFG = 16'h0024;
localparam [15:0] RM_STATUS = 16'h0028;
localparam [15:0] RM_STICKY = 16'h002C;
localparam [15:0] RM_IRQ_EN = 16'h0030;
localparam [15:0] RM_ERROR_INFO = 16'h0034;
localparam [15:0] RM_PATTERN_LIVE = 16'h0038;
localparam [15:0] RM_SHIFT_CFG = 16'h0040;
localparam [15:0] RM_TIMEOUT = 16'h0044;

// Windows
localparam [15:0] RM_SESSION_BASE = 16'h0400;
localparam [15:0] RM_SESSION_STRIDE = 16'h0040;
localparam [15:0] RM_RESULT_BASE = 16'h0800;
localparam [15:0] RM_RESULT_STRIDE = 16'h0020;
localparam [15:0] RM_SEED_BASE = 16'h1000;
localparam [15:0] RM_SEED_STRIDE = 16'h0008;
localparam [15:0] RM_STATIC_MASK_BASE = 16'h2000;
localparam [15:0] RM_TP_BASE = 16'h3000;
localparam [15:0] RM_TP_STRIDE = 16'h0040;
localparam [15:0] RM_TP_OBS_OFFSET = 16'h0020;
localparam [15:0] RM_GOLDEN_BASE = 16'h4000;
localparam [15:0] RM_GOLDEN_STRIDE = 16'h0008;
localparam [15:0] RM_MEM_BASE = 16'h6000;
localparam [15:0] RM_MEM_STRIDE = 16'h0020;
localparam [15:0] RM_STREAM_BASE = 16'h7000;

// Stream registers
localparam [15:0] RM_STREAM_CTRL = 16'h7000;
localparam [15:0] RM_STREAM_NODE = 16'h7004;
localparam [15:0] RM_STREAM_STATUS = 16'h7008;
localparam [15:0] RM_STREAM_RX_COUNT = 16'h700C;
localparam [15:0] RM_STREAM_TX_COUNT = 16'h7010;
localparam integer RM_STREAM_WORDS = 5;

// Throttle window
localparam [15:0] RM_THR_BASE = 16'h7400;
localparam [15:0] RM_THR_CTRL = 16'h7400;
localparam [15:0] RM_THR_TH_LOW = 16'h7404;
localparam [15:0] RM_THR_TH_HIGH = 16'h7408;
localparam [15:0] RM_THR_HOLD = 16'h740C;
localparam [15:0] RM_THR_STATUS = 16'h7410;
localparam [15:0] RM_THR_RUN = 16'h7414;
localparam [15:0] RM_THR_ADDED = 16'h7418;
localparam integer RM_THR_WORDS = 7;

// Session entry offsets
localparam [5:0] RM_SESS_CTRL = 6'h00;
localparam [5:0] RM_SESS_PATTERNS = 6'h04;
localparam [5:0] RM_SESS_RESEED = 6'h08;
localparam [5:0] RM_SESS_CHECKPOINT = 6'h0C;
localparam [5:0] RM_SESS_BASES = 6'h10;
localparam [5:0] RM_SESS_PULSE_COUNT = 6'h14;
localparam [5:0] RM_SESS_PULSE_START = 6'h18;
localparam [5:0] RM_SESS_MASK_SEED_LO = 6'h1C;
localparam [5:0] RM_SESS_MASK_SEED_HI = 6'h20;
localparam [5:0] RM_SESS_XSLICE0 = 6'h24;
localparam [5:0] RM_SESS_XSLICE1 = 6'h28;
localparam [5:0] RM_SESS_XSLICE2 = 6'h2C;
localparam [5:0] RM_SESS_XSLICE3 = 6'h30;
localparam [5:0] RM_SESS_DIAG = 6'h34;
localparam [5:0] RM_SESS_MBIST = 6'h38;
localparam [5:0] RM_SESS_MEM_SET = 6'h3C;

// Result record offsets
localparam [4:0] RM_RES_STATUS = 5'h00;
localparam [4:0] RM_RES_FAIL_INTERVAL = 5'h04;
localparam [4:0] RM_RES_FAIL_PATTERN = 5'h08;
localparam [4:0] RM_RES_FAIL_SIG_LO = 5'h0C;
localparam [4:0] RM_RES_FAIL_SIG_HI = 5'h10;
localparam [4:0] RM_RES_LAST_SIG_LO = 5'h14;
localparam [4:0] RM_RES_LAST_SIG_HI = 5'h18;
localparam [4:0] RM_RES_INTERVALS = 5'h1C;

// Memory result window offsets
localparam [4:0] RM_MEM_STATUS = 5'h00;
localparam [4:0] RM_MEM_FIRST_FAIL = 5'h04;
localparam [4:0] RM_MEM_SHADOW_ROWS_LO = 5'h08;
localparam [4:0] RM_MEM_SHADOW_ROWS_HI = 5'h0C;
localparam [4:0] RM_MEM_SHADOW_COLS = 5'h10;
localparam [4:0] RM_MEM_APPLIED_ROWS_LO = 5'h14;
localparam [4:0] RM_MEM_APPLIED_ROWS_HI = 5'h18;
localparam [4:0] RM_MEM_APPLIED_COLS = 5'h1C;
localparam integer RM_MEM_WORDS = 8;
localparam integer RM_MEM_FIRST_RW_WORD = 5;

// Identification
localparam [31:0] RM_ID_VALUE = 32'hBDF0_0100;

// Command keys
localparam [31:0] RM_KEY_START = 32'h5354_5254;
localparam [31:0] RM_KEY_ABORT = 32'h4142_5254;

// STATUS fields
localparam integer RM_STATUS_BUSY_BIT = 0;
localparam integer RM_STATUS_TEST_MODE_BIT = 1;
localparam integer RM_STATUS_TAP_STARTED_BIT = 2;
localparam integer RM_STATUS_RST_REQ_BIT = 3;
localparam integer RM_STATUS_SESSION_LSB = 4;
localparam integer RM_STATUS_SESSION_WIDTH = 3;
localparam integer RM_STATUS_STATE_LSB = 8;
localparam integer RM_STATUS_STATE_WIDTH = 4;
localparam integer RM_STATUS_SCOPE_BIT = 12;
localparam integer RM_STATUS_DOMAIN_LSB = 13;
localparam integer RM_STATUS_DOMAIN_WIDTH = 3;

// STICKY and IRQ_EN bits
localparam integer RM_STICKY_DONE_BIT = 0;
localparam integer RM_STICKY_FAIL_BIT = 1;
localparam integer RM_STICKY_ABORTED_BIT = 2;
localparam integer RM_STICKY_TIMEOUT_BIT = 3;
localparam integer RM_STICKY_CONFIG_ERROR_BIT = 4;
localparam integer RM_STICKY_HANDSHAKE_TIMEOUT_BIT = 5;
localparam integer RM_STICKY_MEM_REPAIRED_BIT = 6;
localparam integer RM_STICKY_STREAM_ERROR_BIT = 7;
localparam integer RM_STICKY_THERMAL_BIT = 8;
localparam integer RM_STICKY_WIDTH = 9;

// ERROR_INFO fields
localparam integer RM_ERROR_CODE_LSB = 0;
localparam integer RM_ERROR_CODE_WIDTH = 8;
localparam integer RM_ERROR_SESSION_LSB = 8;
localparam integer RM_ERROR_SESSION_WIDTH = 3;
localparam integer RM_ABORT_SOURCE_LSB = 12;
localparam integer RM_ABORT_SOURCE_WIDTH = 3;

// Abort sources
localparam [2:0] RM_ABORT_SRC_NONE = 3'd0;
localparam [2:0] RM_ABORT_SRC_KEY = 3'd1;
localparam [2:0] RM_ABORT_SRC_TAP_RESET = 3'd2;
localparam [2:0] RM_ABORT_SRC_TIMEOUT = 3'd3;
localparam [2:0] RM_ABORT_SRC_STREAM = 3'd4;
localparam [2:0] RM_ABORT_SRC_THERMAL = 3'd5;

// RUN_CFG fields
localparam integer RM_RUN_SESSIONS_LSB = 0;
localparam integer RM_RUN_SESSIONS_WIDTH = 4;
localparam integer RM_RUN_SCOPE_BIT = 8;
localparam integer RM_RUN_DOMAIN_LSB = 12;
localparam integer RM_RUN_DOMAIN_WIDTH = 3;

// SHIFT_CFG fields
localparam integer RM_SHIFT_DIV_LSB = 0;
localparam integer RM_SHIFT_DIV_WIDTH = 2;
localparam integer RM_SHIFT_SE_PRE_LSB = 4;
localparam integer RM_SHIFT_SE_PRE_WIDTH = 4;
localparam integer RM_SHIFT_SE_POST_LSB = 8;
localparam integer RM_SHIFT_SE_POST_WIDTH = 4;

// TIMEOUT field
localparam integer RM_TIMEOUT_WIDTH = 24;

// Session CTRL fields
localparam integer RM_SESS_MODE_LSB = 0;
localparam integer RM_SESS_MODE_WIDTH = 2;
localparam integer RM_SESS_DOMAINS_LSB = 8;
localparam integer RM_SESS_DOMAINS_WIDTH = 8;
localparam integer RM_SESS_FILL_LSB = 16;
localparam integer RM_SESS_FILL_WIDTH = 3;
localparam integer RM_SESS_DYN_MASK_BIT = 20;
localparam integer RM_SESS_INIT_LSB = 24;
localparam integer RM_SESS_INIT_WIDTH = 7;

// Session counts and bases
localparam integer RM_COUNT_WIDTH = 24;
localparam integer RM_SEED_INDEX_LSB = 0;
localparam integer RM_SEED_INDEX_WIDTH = 6;
localparam integer RM_GOLDEN_INDEX_LSB = 16;
localparam integer RM_GOLDEN_INDEX_WIDTH = 10;

// Pulse program, per domain d
localparam integer RM_PULSE_COUNT_FIELD = 2;
localparam integer RM_PULSE_START_FIELD = 4;

// X slice list entry, two per word
localparam integer RM_XSLICE_INDEX_WIDTH = 13;
localparam integer RM_XSLICE_VALID_BIT = 15;
localparam integer RM_XSLICE_ENTRIES = 8;

// Diagnostic re-run target
localparam integer RM_DIAG_SESSION_LSB = 0;
localparam integer RM_DIAG_SESSION_WIDTH = 3;
localparam integer RM_DIAG_INTERVAL_LSB = 16;
localparam integer RM_DIAG_INTERVAL_WIDTH = 16;

// Memory session fields
localparam integer RM_MBIST_MODE_LSB = 0;
localparam integer RM_MBIST_MODE_WIDTH = 2;
localparam integer RM_MBIST_ALGORITHM_LSB = 4;
localparam integer RM_MBIST_ALGORITHM_WIDTH = 4;
localparam integer RM_MBIST_BACKGROUNDS_LSB = 8;
localparam integer RM_MBIST_BACKGROUNDS_WIDTH = 4;
localparam integer RM_MEM_SET_WIDTH = 16;

// PARAM4 fields
localparam integer RM_PARAM4_NUM_MEMS_LSB = 0;
localparam integer RM_PARAM4_ADDR_WIDTH_LSB = 8;
localparam integer RM_PARAM4_PIPE_LSB = 16;
localparam integer RM_PARAM4_SSN_WIDTH_LSB = 24;
localparam integer RM_PARAM5_TEMP_WIDTH_LSB = 0;

// STREAM_CTRL fields
localparam integer RM_STREAM_SOURCE_BIT = 0;
localparam integer RM_STREAM_NODE_EN_BIT = 1;

// STREAM_NODE fields
localparam integer RM_STREAM_RX_EN_BIT = 0;
localparam integer RM_STREAM_TX_EN_BIT = 1;
localparam integer RM_STREAM_PACKET_LSB = 8;
localparam integer RM_STREAM_PACKET_WIDTH = 8;
localparam integer RM_STREAM_OFFSET_LSB = 16;
localparam integer RM_STREAM_OFFSET_WIDTH = 13;

// STREAM_STATUS bits
localparam integer RM_STREAM_OVERRUN_BIT = 0;
localparam integer RM_STREAM_IN_STEP_BIT = 1;
localparam integer RM_STREAM_NODE_ON_BIT = 2;
localparam integer RM_STREAM_COUNT_WIDTH = 24;

// THR_CTRL fields
localparam integer RM_THR_ENABLE_BIT = 0;
localparam integer RM_THR_SUPPLY_LEVEL_LSB = 4;
localparam integer RM_THR_SUPPLY_LEVEL_WIDTH = 2;
localparam integer RM_THR_GAP_1_LSB = 8;
localparam integer RM_THR_GAP_1_WIDTH = 8;
localparam integer RM_THR_GAP_2_LSB = 16;
localparam integer RM_THR_GAP_2_WIDTH = 8;
localparam integer RM_THR_MAX_AGE_LSB = 24;
localparam integer RM_THR_MAX_AGE_WIDTH = 8;

// THR_TH_LOW, THR_TH_HIGH and THR_HOLD fields
localparam integer RM_THR_TH_1_LSB = 0;
localparam integer RM_THR_TH_2_LSB = 16;
localparam integer RM_THR_TH_3_LSB = 0;
localparam integer RM_THR_TH_CRIT_LSB = 16;
localparam integer RM_THR_HYST_LSB = 0;
localparam integer RM_THR_SUPPLY_HOLD_LSB = 16;
localparam integer RM_THR_SUPPLY_HOLD_WIDTH = 16;
localparam integer RM_THR_TEMP_FIELD_WIDTH = 16;

// THR_STATUS fields
localparam integer RM_THR_CODE_LSB = 0;
localparam integer RM_THR_FLAGS_LSB = 16;
localparam integer RM_THR_FLAGS_WIDTH = 3;
localparam integer RM_THR_CRITICAL_BIT = 19;
localparam integer RM_THR_WARN_BIT = 20;
localparam integer RM_THR_SUPPLY_ON_BIT = 21;
localparam integer RM_THR_VALID_BIT = 22;
localparam integer RM_THR_STALE_BIT = 23;
localparam integer RM_THR_LEVEL_LSB = 24;
localparam integer RM_THR_LEVEL_WIDTH = 2;
localparam integer RM_THR_CRIT_REQ_BIT = 27;

// THR_RUN fields
localparam integer RM_THR_MAX_LEVEL_LSB = 0;
localparam integer RM_THR_MAX_LEVEL_WIDTH = 2;
localparam integer RM_THR_THROTTLED_BIT = 8;

// Result STATUS bits
localparam integer RM_RES_RAN_BIT = 0;
localparam integer RM_RES_FAIL_BIT = 1;
localparam integer RM_RES_ABORTED_BIT = 2;
localparam integer RM_RES_REPAIRED_BIT = 3;

// Interval and pattern fields
localparam integer RM_INTERVAL_WIDTH = 16;

/* verilator lint_on UNUSEDPARAM */
