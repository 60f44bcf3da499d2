// Shared encodings and limits

// Each unit uses only part of the shared constants, so unused ones are not reported
/* verilator lint_off UNUSEDPARAM */

// Session modes
localparam [1:0] MODE_BIST = 2'd0;
localparam [1:0] MODE_TOPUP = 2'd1;
localparam [1:0] MODE_RERUN = 2'd2;
localparam [1:0] MODE_MEMORY = 2'd3;

// Shift division select
localparam [1:0] DIV_SEL_2 = 2'd0;
localparam [1:0] DIV_SEL_4 = 2'd1;
localparam [1:0] DIV_SEL_8 = 2'd2;

// Low-toggle fill settings (hold probability)
localparam [2:0] FILL_OFF = 3'd0;
localparam [2:0] FILL_HALF = 3'd1;
localparam [2:0] FILL_3_4 = 3'd2;
localparam [2:0] FILL_7_8 = 3'd3;
localparam [2:0] FILL_15_16 = 3'd4;

// Configuration error codes, checked in this order
localparam [7:0] CFG_OK = 8'd0;
localparam [7:0] CFG_ERR_SESSION_COUNT = 8'd1;
localparam [7:0] CFG_ERR_DIV = 8'd2;
localparam [7:0] CFG_ERR_SE_PRE = 8'd3;
localparam [7:0] CFG_ERR_SE_POST = 8'd4;
localparam [7:0] CFG_ERR_MEM_MODE = 8'd5;
localparam [7:0] CFG_ERR_PATTERNS = 8'd6;
localparam [7:0] CFG_ERR_DOMAINS = 8'd7;
localparam [7:0] CFG_ERR_PULSES = 8'd8;
localparam [7:0] CFG_ERR_SEEDS = 8'd9;
localparam [7:0] CFG_ERR_GOLDENS = 8'd10;
localparam [7:0] CFG_ERR_FILL = 8'd11;
localparam [7:0] CFG_ERR_INIT = 8'd12;
localparam [7:0] CFG_ERR_XSLICE = 8'd13;
localparam [7:0] CFG_ERR_TARGET = 8'd14;
localparam [7:0] CFG_ERR_INTERVAL = 8'd15;
localparam [7:0] CFG_ERR_MEM_SET = 8'd16;
localparam [7:0] CFG_ERR_ALGORITHM = 8'd17;
localparam [7:0] CFG_ERR_BACKGROUNDS = 8'd18;
localparam [7:0] CFG_ERR_STREAM_TIMEOUT = 8'd19;
localparam [7:0] CFG_ERR_STREAM_OVERRUN = 8'd20;
localparam [7:0] CFG_ERR_STREAM_FIELD = 8'd21;
localparam [7:0] CFG_ERR_STREAM_RX_OFF = 8'd22;
localparam [7:0] CFG_ERR_STREAM_TX_OFF = 8'd23;
localparam [7:0] CFG_ERR_STREAM_BANDWIDTH = 8'd24;
localparam [7:0] CFG_ERR_SCOPE_DOMAIN = 8'd25;
localparam [7:0] CFG_ERR_SCOPE_MODE = 8'd26;
localparam [7:0] CFG_ERR_SCOPE_SET = 8'd27;
localparam [7:0] CFG_ERR_SCOPE_TEST_POINT = 8'd28;
localparam [7:0] CFG_ERR_THR_CRITICAL = 8'd29;
localparam [7:0] CFG_ERR_THR_STALE = 8'd30;
localparam [7:0] CFG_ERR_THR_TIMEOUT = 8'd31;

// Sequencer states, visible in STATUS
localparam [3:0] SEQ_IDLE = 4'd0;
localparam [3:0] SEQ_CHECK = 4'd1;
localparam [3:0] SEQ_ENTER = 4'd2;
localparam [3:0] SEQ_SETUP = 4'd3;
localparam [3:0] SEQ_RUN = 4'd4;
localparam [3:0] SEQ_DRAIN = 4'd5;
localparam [3:0] SEQ_EXIT_STOP = 4'd6;
localparam [3:0] SEQ_EXIT_REQ = 4'd7;
localparam [3:0] SEQ_EXIT_RELEASE = 4'd8;
localparam [3:0] SEQ_EXIT_WAIT = 4'd9;

// Shift controller states
localparam [2:0] SHIFT_IDLE = 3'd0;
localparam [2:0] SHIFT_LEAD = 3'd1;
localparam [2:0] SHIFT_LOAD = 3'd2;
localparam [2:0] SHIFT_WINDOW = 3'd3;
localparam [2:0] SHIFT_TAIL = 3'd4;
localparam [2:0] SHIFT_UNLOAD = 3'd5;

// Pulse program limits
localparam integer CAPTURE_SLOTS = 16;
localparam integer MAX_PULSES = 4;

// Fixed counts
localparam integer HANDSHAKE_TIMEOUT_CYCLES = 65536;
localparam integer TIMEOUT_UNIT_CYCLES = 1024;
localparam integer TAIL_CYCLES = 4;

// Run of one domain
localparam integer ISO_SETTLE_CYCLES = 2;
localparam integer ISO_RELEASE_CYCLES = 2;
localparam integer DOMAIN_FIELD = 3;
localparam integer DOMAIN_LEN_FIELD = 13;

// Shift throttling
localparam integer THR_LEVEL_WIDTH = 2;
localparam integer THR_GAP_WIDTH = 8;
localparam integer THR_AGE_WIDTH = 8;
localparam integer THR_AGE_UNIT_CYCLES = 1024;
localparam integer THR_HOLD_WIDTH = 16;
localparam integer THR_ADDED_WIDTH = 32;
localparam [1:0] THR_LEVEL_HOLD = 2'd3;

// Streaming scan
localparam integer SSN_RX_DEPTH_LOG2 = 5;
localparam integer SSN_TX_DEPTH_LOG2 = 3;
localparam integer SSN_AHEAD_WORDS = 24;
localparam integer SSN_MARGIN_CYCLES = 8;
localparam integer SSN_MAX_INIT = 16;
localparam integer SSN_FIRST_WORD_CYCLES = 32;
localparam integer SSN_LEAD_PACKETS = 32;
localparam integer SSN_ENTRY_UNIT = 64;

// TAP
localparam integer TAP_IR_WIDTH = 4;
localparam [3:0] TAP_IR_IDCODE = 4'b0001;
localparam [3:0] TAP_IR_IJTAG = 4'b1000;
localparam [3:0] TAP_IR_BYPASS = 4'b1111;
localparam [31:0] TAP_IDCODE_VALUE = 32'h1BDF_0001;

// TAP controller states, the encoding of the 1149.1 example design
localparam [3:0] TAP_EXIT2_DR = 4'h0;
localparam [3:0] TAP_EXIT1_DR = 4'h1;
localparam [3:0] TAP_SHIFT_DR = 4'h2;
localparam [3:0] TAP_PAUSE_DR = 4'h3;
localparam [3:0] TAP_SELECT_IR_SCAN = 4'h4;
localparam [3:0] TAP_UPDATE_DR = 4'h5;
localparam [3:0] TAP_CAPTURE_DR = 4'h6;
localparam [3:0] TAP_SELECT_DR_SCAN = 4'h7;
localparam [3:0] TAP_EXIT2_IR = 4'h8;
localparam [3:0] TAP_EXIT1_IR = 4'h9;
localparam [3:0] TAP_SHIFT_IR = 4'hA;
localparam [3:0] TAP_PAUSE_IR = 4'hB;
localparam [3:0] TAP_RUN_TEST_IDLE = 4'hC;
localparam [3:0] TAP_UPDATE_IR = 4'hD;
localparam [3:0] TAP_CAPTURE_IR = 4'hE;
localparam [3:0] TAP_TEST_LOGIC_RESET = 4'hF;

// TAP instruction capture and data register lengths
localparam [3:0] TAP_IR_CAPTURE = 4'b0101;
localparam integer TAP_IDCODE_WIDTH = 32;

// IJTAG network
localparam integer TAP_SIB_COUNT = 10;
localparam integer TAP_SIB_INDEX_WIDTH = 4;
localparam integer TAP_SEGMENT_WIDTH = 52;

// IJTAG segment fields
localparam integer TAP_SEG_REQUEST_BIT = 0;
localparam integer TAP_SEG_WRITE_BIT = 1;
localparam integer TAP_SEG_OFFSET_LSB = 2;
localparam integer TAP_SEG_OFFSET_WIDTH = 14;
localparam integer TAP_SEG_DATA_LSB = 16;
localparam integer TAP_SEG_DATA_WIDTH = 32;
localparam integer TAP_SEG_STATUS_LSB = 48;
localparam integer TAP_SEG_STATUS_WIDTH = 2;

// IJTAG segment status
localparam [1:0] TAP_STATUS_IDLE = 2'd0;
localparam [1:0] TAP_STATUS_BUSY = 2'd1;
localparam [1:0] TAP_STATUS_DONE = 2'd2;
localparam [1:0] TAP_STATUS_ERROR = 2'd3;

/* verilator lint_on UNUSEDPARAM */
