// Reference CUT map

// Every module includes the whole map and reads only part of it.
/* verilator lint_off UNUSEDPARAM */

// Structure
localparam integer REF_NUM_CHAINS = 64;
localparam integer REF_NUM_DOMAINS = 4;
localparam integer REF_NUM_TP_CTRL = 16;
localparam integer REF_NUM_TP_OBS = 16;
localparam integer REF_LEN_WIDTH = 8;
localparam integer REF_DOMAIN_WIDTH = 2;

localparam integer CHIRP_PROFILES = 8;
localparam integer RX_CHANNELS = 4;
localparam integer RX_TAPS = 12;

// Control points on hold enables, each with its own control cell
localparam integer CHIRP_LOAD_POINTS = 7;
localparam integer RX_LOAD_POINTS = 3;
localparam integer DECIM_LOAD_POINTS = RX_CHANNELS * RX_LOAD_POINTS + 1;
localparam integer CPU_LOAD_POINTS = 15;

// State widths per block
localparam integer CHIRP_STATE_WIDTH = 1002;
localparam integer RX_STATE_WIDTH = 627;
localparam integer RX_CTRL_STATE_WIDTH = 114;
localparam integer CPU_STATE_WIDTH = 1281;

localparam integer DECIM_STATE_WIDTH = RX_CHANNELS * RX_STATE_WIDTH + RX_CTRL_STATE_WIDTH;
localparam integer REF_DOMAIN0_BASE = 0;
localparam integer REF_DOMAIN1_BASE = REF_DOMAIN0_BASE + CHIRP_STATE_WIDTH;
localparam integer REF_DOMAIN2_BASE = REF_DOMAIN1_BASE + DECIM_STATE_WIDTH;
localparam integer REF_NUM_CELLS = REF_DOMAIN2_BASE + CPU_STATE_WIDTH;

// Chain lengths and domains, chain 63 leftmost. Domain 0 holds chains 0 to
// 9, domain 1 chains 10 to 43 and domain 2 chains 44 to 63. Domain 3 has no
// cells. The lengths of each domain's chains add up to its state width.
// verilog_format: off
localparam [REF_NUM_CHAINS*REF_LEN_WIDTH-1:0] REF_CHAIN_LEN = {
  8'd63, 8'd62, 8'd66, 8'd63, 8'd60, 8'd69, 8'd61, 8'd64,
  8'd62, 8'd67, 8'd60, 8'd65, 8'd63, 8'd64, 8'd61, 8'd66,
  8'd62, 8'd64, 8'd64, 8'd75, 8'd76, 8'd79, 8'd71, 8'd90,
  8'd60, 8'd73, 8'd84, 8'd68, 8'd77, 8'd70, 8'd86, 8'd60,
  8'd80, 8'd72, 8'd60, 8'd92, 8'd76, 8'd70, 8'd82, 8'd60,
  8'd88, 8'd74, 8'd68, 8'd78, 8'd96, 8'd60, 8'd70, 8'd84,
  8'd75, 8'd90, 8'd60, 8'd80, 8'd85, 8'd128, 8'd90, 8'd90,
  8'd97, 8'd92, 8'd100, 8'd88, 8'd110, 8'd96, 8'd111, 8'd128
};
// verilog_format: on

localparam [REF_NUM_CHAINS*REF_DOMAIN_WIDTH-1:0] REF_CHAIN_DOMAIN = {
  {20{2'd2}}, {34{2'd1}}, {10{2'd0}}
};

// Domains whose functional reset is synchronous
localparam [REF_NUM_DOMAINS-1:0] REF_SYNC_RESET = 4'b0010;

// Configuration bus pages and registers
localparam [1:0] CFG_PAGE_CHIRP = 2'd0;
localparam [1:0] CFG_PAGE_RX = 2'd1;
localparam [1:0] CFG_PAGE_COMMON = 2'd2;
localparam [1:0] CFG_PAGE_CPU = 2'd3;

localparam [2:0] CFG_CHIRP_CONTROL = 3'd0;
localparam [2:0] CFG_CHIRP_COUNT = 3'd1;
localparam [2:0] CFG_CHIRP_FRAMES = 3'd2;
localparam [2:0] CFG_CHIRP_LIMIT = 3'd3;
localparam [2:0] CFG_CHIRP_TX_STEP = 3'd4;
localparam [2:0] CFG_CHIRP_LOCK_REF = 3'd5;
localparam [2:0] CFG_CHIRP_KICK = 3'd6;
localparam [2:0] CFG_CHIRP_CLEAR = 3'd7;

localparam [3:0] CFG_RX_DC_OFFSET = 4'd12;
localparam [3:0] CFG_RX_GAIN = 4'd13;
localparam [3:0] CFG_RX_THRESHOLD = 4'd14;
localparam [3:0] CFG_RX_CLEAR = 4'd15;

localparam [5:0] CFG_COMMON_DECIM = 6'd0;

localparam [5:0] CFG_CPU_IRQ_ACK = 6'd0;
localparam [5:0] CFG_CPU_TIMER_CMP = 6'd1;
localparam [5:0] CFG_CPU_IRQ_EN = 6'd2;

// ALU operations
localparam [3:0] ALU_ADD = 4'd0;
localparam [3:0] ALU_SUB = 4'd1;
localparam [3:0] ALU_AND = 4'd2;
localparam [3:0] ALU_OR = 4'd3;
localparam [3:0] ALU_XOR = 4'd4;
localparam [3:0] ALU_SLL = 4'd5;
localparam [3:0] ALU_SRL = 4'd6;
localparam [3:0] ALU_SRA = 4'd7;
localparam [3:0] ALU_SLT = 4'd8;
localparam [3:0] ALU_SLTU = 4'd9;
localparam [3:0] ALU_MUL = 4'd10;
localparam [3:0] ALU_NOR = 4'd11;
localparam [3:0] ALU_PASS = 4'd12;

/* verilator lint_on UNUSEDPARAM */
