// Throttle registers

module bdf_regfile_throttle #(
    parameter integer TEMP_WIDTH = 10
) (
    input wire clk,
    input wire rst_n,

    input  wire        write_enable,
    input  wire [ 2:0] write_address,
    input  wire [31:0] write_data,
    input  wire [31:0] write_mask,
    input  wire [ 2:0] read_address,
    output reg  [31:0] read_data,

    input wire [TEMP_WIDTH-1:0] thr_code,
    input wire [           2:0] thr_flags,
    input wire                  thr_critical,
    input wire                  thr_warn,
    input wire                  thr_supply_on,
    input wire                  thr_valid,
    input wire                  thr_stale,
    input wire [           1:0] thr_level,
    input wire                  thr_crit_req,
    input wire [           1:0] thr_max_level,
    input wire                  thr_throttled,
    input wire [          31:0] thr_added,

    output wire                  rf_thr_enable,
    output wire [           1:0] rf_thr_supply_level,
    output wire [           7:0] rf_thr_gap_1,
    output wire [           7:0] rf_thr_gap_2,
    output wire [           7:0] rf_thr_max_age,
    output wire [TEMP_WIDTH-1:0] rf_thr_th_1,
    output wire [TEMP_WIDTH-1:0] rf_thr_th_2,
    output wire [TEMP_WIDTH-1:0] rf_thr_th_3,
    output wire [TEMP_WIDTH-1:0] rf_thr_th_crit,
    output wire [TEMP_WIDTH-1:0] rf_thr_hyst,
    output wire [          15:0] rf_thr_supply_hold
);

  `include "bdf_regmap.vh"

  // Register fields
  localparam [31:0] TEMP_MASK = (32'd1 << TEMP_WIDTH) - 1;
  localparam [31:0] CTRL_MASK =
      (32'd1 << RM_THR_ENABLE_BIT) |
      (((32'd1 << RM_THR_SUPPLY_LEVEL_WIDTH) - 1) << RM_THR_SUPPLY_LEVEL_LSB) |
      (((32'd1 << RM_THR_GAP_1_WIDTH) - 1) << RM_THR_GAP_1_LSB) |
      (((32'd1 << RM_THR_GAP_2_WIDTH) - 1) << RM_THR_GAP_2_LSB) |
      (((32'd1 << RM_THR_MAX_AGE_WIDTH) - 1) << RM_THR_MAX_AGE_LSB);
  localparam [31:0] TH_LOW_MASK = (TEMP_MASK << RM_THR_TH_1_LSB) | (TEMP_MASK << RM_THR_TH_2_LSB);
  localparam [31:0] TH_HIGH_MASK =
      (TEMP_MASK << RM_THR_TH_3_LSB) | (TEMP_MASK << RM_THR_TH_CRIT_LSB);
  localparam [31:0] HOLD_MASK =
      (TEMP_MASK << RM_THR_HYST_LSB) |
      (((32'd1 << RM_THR_SUPPLY_HOLD_WIDTH) - 1) << RM_THR_SUPPLY_HOLD_LSB);

  // Window words
  localparam [2:0] WORD_CTRL = RM_THR_CTRL[4:2];
  localparam [2:0] WORD_TH_LOW = RM_THR_TH_LOW[4:2];
  localparam [2:0] WORD_TH_HIGH = RM_THR_TH_HIGH[4:2];
  localparam [2:0] WORD_HOLD = RM_THR_HOLD[4:2];
  localparam [2:0] WORD_STATUS = RM_THR_STATUS[4:2];
  localparam [2:0] WORD_RUN = RM_THR_RUN[4:2];
  localparam [2:0] WORD_ADDED = RM_THR_ADDED[4:2];

  reg [31:0] thr_ctrl_q;
  reg [31:0] thr_th_low_q;
  reg [31:0] thr_th_high_q;
  reg [31:0] thr_hold_q;

  // Write the configuration words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_ctrl_q    <= 32'd0;
      thr_th_low_q  <= 32'd0;
      thr_th_high_q <= 32'd0;
      thr_hold_q    <= 32'd0;
    end else if (write_enable) begin
      case (write_address)
        WORD_CTRL:
        thr_ctrl_q <= ((thr_ctrl_q & ~write_mask) | (write_data & write_mask)) & CTRL_MASK;
        WORD_TH_LOW:
        thr_th_low_q <= ((thr_th_low_q & ~write_mask) | (write_data & write_mask)) & TH_LOW_MASK;
        WORD_TH_HIGH:
        thr_th_high_q <= ((thr_th_high_q & ~write_mask) | (write_data & write_mask)) & TH_HIGH_MASK;
        WORD_HOLD:
        thr_hold_q <= ((thr_hold_q & ~write_mask) | (write_data & write_mask)) & HOLD_MASK;
        default: ;
      endcase
    end
  end

  assign rf_thr_enable = thr_ctrl_q[RM_THR_ENABLE_BIT];
  assign rf_thr_supply_level = thr_ctrl_q[RM_THR_SUPPLY_LEVEL_LSB+:RM_THR_SUPPLY_LEVEL_WIDTH];
  assign rf_thr_gap_1 = thr_ctrl_q[RM_THR_GAP_1_LSB+:RM_THR_GAP_1_WIDTH];
  assign rf_thr_gap_2 = thr_ctrl_q[RM_THR_GAP_2_LSB+:RM_THR_GAP_2_WIDTH];
  assign rf_thr_max_age = thr_ctrl_q[RM_THR_MAX_AGE_LSB+:RM_THR_MAX_AGE_WIDTH];
  assign rf_thr_th_1 = thr_th_low_q[RM_THR_TH_1_LSB+:TEMP_WIDTH];
  assign rf_thr_th_2 = thr_th_low_q[RM_THR_TH_2_LSB+:TEMP_WIDTH];
  assign rf_thr_th_3 = thr_th_high_q[RM_THR_TH_3_LSB+:TEMP_WIDTH];
  assign rf_thr_th_crit = thr_th_high_q[RM_THR_TH_CRIT_LSB+:TEMP_WIDTH];
  assign rf_thr_hyst = thr_hold_q[RM_THR_HYST_LSB+:TEMP_WIDTH];
  assign rf_thr_supply_hold = thr_hold_q[RM_THR_SUPPLY_HOLD_LSB+:RM_THR_SUPPLY_HOLD_WIDTH];

  // Build the status and run words
  reg [31:0] status_word;
  reg [31:0] run_word;
  always @* begin
    status_word = 32'd0;
    status_word[RM_THR_CODE_LSB+:TEMP_WIDTH] = thr_code;
    status_word[RM_THR_FLAGS_LSB+:RM_THR_FLAGS_WIDTH] = thr_flags;
    status_word[RM_THR_CRITICAL_BIT] = thr_critical;
    status_word[RM_THR_WARN_BIT] = thr_warn;
    status_word[RM_THR_SUPPLY_ON_BIT] = thr_supply_on;
    status_word[RM_THR_VALID_BIT] = thr_valid;
    status_word[RM_THR_STALE_BIT] = thr_stale;
    status_word[RM_THR_LEVEL_LSB+:RM_THR_LEVEL_WIDTH] = thr_level;
    status_word[RM_THR_CRIT_REQ_BIT] = thr_crit_req;

    run_word = 32'd0;
    run_word[RM_THR_MAX_LEVEL_LSB+:RM_THR_MAX_LEVEL_WIDTH] = thr_max_level;
    run_word[RM_THR_THROTTLED_BIT] = thr_throttled;
  end

  // Select a word of the window
  always @* begin
    case (read_address)
      WORD_CTRL: read_data = thr_ctrl_q;
      WORD_TH_LOW: read_data = thr_th_low_q;
      WORD_TH_HIGH: read_data = thr_th_high_q;
      WORD_HOLD: read_data = thr_hold_q;
      WORD_STATUS: read_data = status_word;
      WORD_RUN: read_data = run_word;
      WORD_ADDED: read_data = thr_added;
      default: read_data = 32'd0;
    endcase
  end

endmodule
