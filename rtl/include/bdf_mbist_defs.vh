// Memory BIST encodings

// Each unit uses only part of the shared constants, so unused ones are not reported
/* verilator lint_off UNUSEDPARAM */

// Command bus operations
localparam integer MB_OP_WIDTH = 3;
localparam [2:0] MB_OP_NOP = 3'd0;
localparam [2:0] MB_OP_WRITE = 3'd1;
localparam [2:0] MB_OP_READ = 3'd2;
localparam [2:0] MB_OP_PASS_START = 3'd3;
localparam [2:0] MB_OP_PASS_END = 3'd4;
localparam [2:0] MB_OP_CAPTURE = 3'd5;
localparam [2:0] MB_OP_SHIFT = 3'd6;
localparam [2:0] MB_OP_UPDATE = 3'd7;

// Bus field widths
localparam integer MB_BACKGROUND_WIDTH = 2;
localparam integer MB_ELEMENT_WIDTH = 3;

// Passes
localparam MB_PASS_TEST = 1'b0;
localparam MB_PASS_VERIFY = 1'b1;

// Memory modes of a memory session
localparam [1:0] MB_MODE_TEST = 2'd0;
localparam [1:0] MB_MODE_REPAIR = 2'd1;
localparam [1:0] MB_MODE_LOAD = 2'd2;
localparam [1:0] MB_MODE_RESERVED = 2'd3;

// Algorithms
localparam [3:0] MB_ALG_MATS_PLUS = 4'd0;
localparam [3:0] MB_ALG_MARCH_C_MINUS = 4'd1;
localparam [3:0] MB_ALG_MARCH_SS = 4'd2;
localparam integer MB_ALG_COUNT = 3;

// Data backgrounds, in the order they run
localparam [1:0] MB_BG_SOLID = 2'd0;
localparam [1:0] MB_BG_CHECKER = 2'd1;
localparam [1:0] MB_BG_ROW_STRIPE = 2'd2;
localparam [1:0] MB_BG_COL_STRIPE = 2'd3;
localparam integer MB_BG_COUNT = 4;

// Memory status
localparam integer MB_STATUS_WIDTH = 3;
localparam [2:0] MB_STATUS_NOT_TESTED = 3'd0;
localparam [2:0] MB_STATUS_PASSED = 3'd1;
localparam [2:0] MB_STATUS_REPAIRED = 3'd2;
localparam [2:0] MB_STATUS_UNREPAIRABLE = 3'd3;
localparam [2:0] MB_STATUS_FAILED_REPAIR = 3'd4;
localparam [2:0] MB_STATUS_FAILED = 3'd5;

// Pass and chain phase gaps, in cycles
localparam integer MB_DRAIN_CYCLES = 8;
localparam integer MB_RESOLVE_CYCLES = 16;
localparam integer MB_CHAIN_LEAD_CYCLES = 4;
localparam integer MB_END_CYCLES = 8;
localparam integer MB_READ_DONE_CYCLES = 8;

// Result chain segment, the layout of a result window
localparam integer MB_SEGMENT_WIDTH = 256;
localparam integer MB_WORD_WIDTH = 32;

// MEM_STATUS word
localparam integer MB_SEG_STATUS_LSB = 0;
localparam integer MB_SEG_FAIL_COUNT_LSB = 16;
localparam integer MB_FAIL_COUNT_WIDTH = 16;

// MEM_FIRST_FAIL word
localparam integer MB_SEG_FIRST_FAIL_WORD = 1;
localparam integer MB_LOG_ADDR_LSB = 0;
localparam integer MB_LOG_ADDR_WIDTH = 16;
localparam integer MB_LOG_BIT_LSB = 16;
localparam integer MB_BIT_INDEX_WIDTH = 7;
localparam integer MB_LOG_ELEMENT_LSB = 24;
localparam integer MB_LOG_BACKGROUND_LSB = 28;
localparam integer MB_LOG_VALID_BIT = 31;

// Repair words, three words each
localparam integer MB_SEG_SHADOW_WORD = 2;
localparam integer MB_SEG_APPLIED_WORD = 5;
localparam integer MB_REPAIR_WORDS = 3;
localparam integer MB_REPAIR_WIDTH = 96;
localparam integer MB_MAX_SPARE_ROWS = 4;
localparam integer MB_MAX_SPARE_COLS = 2;
localparam integer MB_ROW_FIELD_WIDTH = 16;
localparam integer MB_COL_FIELD_LSB = 64;
localparam integer MB_COL_FIELD_STRIDE = 8;
localparam integer MB_ROW_VALID_LSB = 80;
localparam integer MB_COL_VALID_LSB = 84;

/* verilator lint_on UNUSEDPARAM */
