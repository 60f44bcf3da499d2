// Memory BIST collar

module bdf_mbist_collar #(
    parameter integer BUS_ADDR_WIDTH = 12,
    parameter integer ADDR_WIDTH     = 10,
    parameter integer DATA_WIDTH     = 32,
    parameter integer COL_MUX        = 4,
    parameter integer READ_LATENCY   = 1,
    parameter integer SPARE_ROWS     = 1,
    parameter integer SPARE_COLS     = 1
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,
    input wire sel,

    input wire [               2:0] cmd_op,
    input wire [BUS_ADDR_WIDTH-1:0] cmd_addr,
    input wire                      cmd_data,
    input wire [               1:0] cmd_background,
    input wire [               2:0] cmd_element,
    input wire                      cmd_pass,
    input wire                      cmd_repair,

    input  wire chain_si,
    output wire chain_so,

    input  wire                  func_ce,
    input  wire                  func_we,
    input  wire [ADDR_WIDTH-1:0] func_addr,
    input  wire [DATA_WIDTH-1:0] func_wdata,
    output wire [DATA_WIDTH-1:0] func_rdata,

    output wire                  mem_ce,
    output wire                  mem_we,
    output wire [ADDR_WIDTH-1:0] mem_addr,
    output wire [DATA_WIDTH-1:0] mem_wdata,
    input  wire [DATA_WIDTH-1:0] mem_rdata,

    output wire [((SPARE_ROWS > 0) ? SPARE_ROWS : 1)-1:0] mem_row_repair_en,
    output wire [((SPARE_ROWS > 0) ? SPARE_ROWS : 1)*(ADDR_WIDTH-(COL_MUX>4)-(COL_MUX>2)-(COL_MUX>1))-1:0] mem_row_repair_addr,
    output wire [((SPARE_COLS > 0) ? SPARE_COLS : 1)-1:0] mem_col_repair_en,
    output wire [((SPARE_COLS > 0) ? SPARE_COLS : 1)*7-1:0] mem_col_repair_bit
);

  `include "bdf_mbist_defs.vh"

  localparam integer MUX_WIDTH = $clog2(COL_MUX);
  localparam integer ROW_WIDTH = ADDR_WIDTH - MUX_WIDTH;
  localparam integer BIT_WIDTH = $clog2(DATA_WIDTH);
  localparam integer ROW_SLOTS = (SPARE_ROWS > 0) ? SPARE_ROWS : 1;
  localparam integer COL_SLOTS = (SPARE_COLS > 0) ? SPARE_COLS : 1;
  localparam integer LOG_ADDR_WIDTH = MB_LOG_ADDR_WIDTH;
  localparam integer COL_FIELD_WIDTH = MB_BIT_INDEX_WIDTH;
  localparam [MB_FAIL_COUNT_WIDTH-1:0] FAIL_COUNT_MAX = {MB_FAIL_COUNT_WIDTH{1'b1}};

  // Reject configurations outside the legal region
  localparam LEGAL_SIZES = (BUS_ADDR_WIDTH >= 4) && (BUS_ADDR_WIDTH <= 16) &&
      (ADDR_WIDTH >= 4) && (ADDR_WIDTH <= BUS_ADDR_WIDTH) &&
      (DATA_WIDTH >= 4) && (DATA_WIDTH <= 128) &&
      ((COL_MUX == 1) || (COL_MUX == 2) || (COL_MUX == 4) || (COL_MUX == 8)) &&
      ((READ_LATENCY == 1) || (READ_LATENCY == 2)) &&
      (SPARE_ROWS >= 0) && (SPARE_ROWS <= MB_MAX_SPARE_ROWS) &&
      (SPARE_COLS >= 0) && (SPARE_COLS <= MB_MAX_SPARE_COLS);

  generate
    if (!LEGAL_SIZES) begin : g_illegal
      bdf_illegal_configuration u_illegal_configuration ();
    end
  endgenerate

  // Command register
  reg [MB_OP_WIDTH-1:0] collar_op_q;
  reg [BUS_ADDR_WIDTH-1:0] collar_addr_q;
  reg collar_data_q;
  reg [MB_BACKGROUND_WIDTH-1:0] collar_background_q;
  reg [MB_ELEMENT_WIDTH-1:0] collar_element_q;
  reg collar_pass_q;
  reg collar_repair_q;
  reg collar_sel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collar_op_q         <= MB_OP_NOP;
      collar_addr_q       <= {BUS_ADDR_WIDTH{1'b0}};
      collar_data_q       <= 1'b0;
      collar_background_q <= MB_BG_SOLID;
      collar_element_q    <= {MB_ELEMENT_WIDTH{1'b0}};
      collar_pass_q       <= MB_PASS_TEST;
      collar_repair_q     <= 1'b0;
      collar_sel_q        <= 1'b0;
    end else begin
      collar_op_q         <= cmd_op;
      collar_addr_q       <= cmd_addr;
      collar_data_q       <= cmd_data;
      collar_background_q <= cmd_background;
      collar_element_q    <= cmd_element;
      collar_pass_q       <= cmd_pass;
      collar_repair_q     <= cmd_repair;
      collar_sel_q        <= sel;
    end
  end

  // Decode the registered operation
  wire collar_active = test_en && collar_sel_q;
  wire collar_in_range;

  generate
    if (BUS_ADDR_WIDTH > ADDR_WIDTH) begin : g_range
      assign collar_in_range = collar_addr_q[BUS_ADDR_WIDTH-1:ADDR_WIDTH] ==
          {(BUS_ADDR_WIDTH - ADDR_WIDTH) {1'b0}};
    end else begin : g_full_range
      assign collar_in_range = 1'b1;
    end
  endgenerate

  wire collar_write = collar_active && collar_in_range && (collar_op_q == MB_OP_WRITE);
  wire collar_read = collar_active && collar_in_range && (collar_op_q == MB_OP_READ);
  wire collar_pass_start = collar_active && (collar_op_q == MB_OP_PASS_START);
  wire collar_pass_end = collar_active && (collar_op_q == MB_OP_PASS_END);
  wire collar_capture = collar_active && (collar_op_q == MB_OP_CAPTURE);
  wire collar_shift = test_en && (collar_op_q == MB_OP_SHIFT);
  wire collar_update = collar_active && (collar_op_q == MB_OP_UPDATE);
  wire collar_test_pass = collar_pass_q == MB_PASS_TEST;

  wire collar_row_odd = collar_addr_q[MUX_WIDTH];
  wire collar_mux_odd = (COL_MUX > 1) ? collar_addr_q[0] : 1'b0;

  // Background word
  // With COL_MUX 1 the column parity is the bit's own parity, else the mux position's.
  function [DATA_WIDTH-1:0] odd_bits;
    input integer width;
    integer bit_index;
    begin
      odd_bits = {DATA_WIDTH{1'b0}};
      for (bit_index = 1; bit_index < width; bit_index = bit_index + 2) begin
        odd_bits[bit_index] = 1'b1;
      end
    end
  endfunction

  localparam [DATA_WIDTH-1:0] ODD_BITS = odd_bits(DATA_WIDTH);

  function [DATA_WIDTH-1:0] background_word;
    input [MB_BACKGROUND_WIDTH-1:0] background;
    input data;
    input row_odd;
    input mux_odd;
    reg [DATA_WIDTH-1:0] column_odd;
    begin
      column_odd = (COL_MUX == 1) ? ODD_BITS : {DATA_WIDTH{mux_odd}};
      case (background)
        MB_BG_CHECKER:    background_word = column_odd ^ {DATA_WIDTH{row_odd}};
        MB_BG_ROW_STRIPE: background_word = {DATA_WIDTH{row_odd}};
        MB_BG_COL_STRIPE: background_word = column_odd;
        default:          background_word = {DATA_WIDTH{1'b0}};
      endcase
      background_word = background_word ^ {DATA_WIDTH{data}};
    end
  endfunction

  // Test multiplexer
  assign mem_ce = test_en ? (collar_write || collar_read) : func_ce;
  assign mem_we = test_en ? collar_write : func_we;
  assign mem_addr = test_en ? collar_addr_q[ADDR_WIDTH-1:0] : func_addr;
  assign mem_wdata = test_en ? background_word(
      collar_background_q, collar_data_q, collar_row_odd, collar_mux_odd
  ) : func_wdata;
  assign func_rdata = test_en ? {DATA_WIDTH{1'b0}} : mem_rdata;

  // Read context, one stage per edge until the read data is registered
  localparam integer CONTEXT_WIDTH = 1 + 1 + 1 + MB_BACKGROUND_WIDTH + MB_ELEMENT_WIDTH +
      ADDR_WIDTH + 1 + 1;

  wire [CONTEXT_WIDTH-1:0] collar_context = {
    collar_read,
    collar_pass_q,
    collar_repair_q,
    collar_background_q,
    collar_element_q,
    collar_addr_q[ADDR_WIDTH-1:0],
    collar_data_q,
    collar_mux_odd
  };

  reg [READ_LATENCY*CONTEXT_WIDTH-1:0] collar_context_q;

  generate
    if (READ_LATENCY > 1) begin : g_context_delay
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          collar_context_q <= {(READ_LATENCY * CONTEXT_WIDTH) {1'b0}};
        end else begin
          collar_context_q <= {
            collar_context_q[(READ_LATENCY-1)*CONTEXT_WIDTH-1:0], collar_context
          };
        end
      end
    end else begin : g_context
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          collar_context_q <= {CONTEXT_WIDTH{1'b0}};
        end else begin
          collar_context_q <= collar_context;
        end
      end
    end
  endgenerate

  wire [CONTEXT_WIDTH-1:0] collar_late = collar_context_q[(READ_LATENCY-1)*CONTEXT_WIDTH+:
      CONTEXT_WIDTH];
  wire collar_late_read = collar_late[CONTEXT_WIDTH-1];
  wire [ADDR_WIDTH-1:0] collar_late_addr = collar_late[2+:ADDR_WIDTH];
  wire collar_late_data = collar_late[1];
  wire collar_late_mux_odd = collar_late[0];
  wire [MB_BACKGROUND_WIDTH-1:0] collar_late_background =
      collar_late[2+ADDR_WIDTH+MB_ELEMENT_WIDTH+:MB_BACKGROUND_WIDTH];
  wire [CONTEXT_WIDTH-2:0] collar_late_fields = collar_late[CONTEXT_WIDTH-2:0];

  // Read data and expected data
  reg collar_data_valid_s1;
  reg [CONTEXT_WIDTH-2:0] collar_fields_s1;
  reg [DATA_WIDTH-1:0] collar_rdata_s1;
  reg [DATA_WIDTH-1:0] collar_expected_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collar_data_valid_s1 <= 1'b0;
      collar_fields_s1     <= {(CONTEXT_WIDTH - 1) {1'b0}};
      collar_rdata_s1      <= {DATA_WIDTH{1'b0}};
      collar_expected_s1   <= {DATA_WIDTH{1'b0}};
    end else begin
      collar_data_valid_s1 <= collar_late_read;
      if (collar_late_read) begin
        collar_fields_s1 <= collar_late_fields;
        collar_rdata_s1 <= mem_rdata;
        collar_expected_s1 <= background_word(
            collar_late_background,
            collar_late_data,
            collar_late_addr[MUX_WIDTH],
            collar_late_mux_odd
        );
      end
    end
  end

  // Registered compare
  reg collar_fail_s2;
  reg [CONTEXT_WIDTH-2:0] collar_fields_s2;
  reg [DATA_WIDTH-1:0] collar_diff_s2;

  wire [DATA_WIDTH-1:0] collar_diff = collar_rdata_s1 ^ collar_expected_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collar_fail_s2   <= 1'b0;
      collar_fields_s2 <= {(CONTEXT_WIDTH - 1) {1'b0}};
      collar_diff_s2   <= {DATA_WIDTH{1'b0}};
    end else begin
      collar_fail_s2 <= collar_data_valid_s1 && (collar_diff != {DATA_WIDTH{1'b0}});
      if (collar_data_valid_s1) begin
        collar_fields_s2 <= collar_fields_s1;
        collar_diff_s2   <= collar_diff;
      end
    end
  end

  wire collar_fail_pass = collar_fields_s2[CONTEXT_WIDTH-2];
  wire collar_fail_repair = collar_fields_s2[CONTEXT_WIDTH-3];
  wire [MB_BACKGROUND_WIDTH-1:0] collar_fail_background =
      collar_fields_s2[2+ADDR_WIDTH+MB_ELEMENT_WIDTH+:MB_BACKGROUND_WIDTH];
  wire [MB_ELEMENT_WIDTH-1:0] collar_fail_element =
      collar_fields_s2[2+ADDR_WIDTH+:MB_ELEMENT_WIDTH];
  wire [ADDR_WIDTH-1:0] collar_fail_addr = collar_fields_s2[2+:ADDR_WIDTH];
  wire collar_test_fail = collar_fail_s2 && (collar_fail_pass == MB_PASS_TEST);
  wire collar_verify_fail = collar_fail_s2 && (collar_fail_pass == MB_PASS_VERIFY);

  // Lowest failing bit
  wire [BIT_WIDTH-1:0] collar_fail_bit;

  bdf_mbist_bit_index #(
      .WIDTH  (DATA_WIDTH),
      .HIGHEST(0)
  ) u_fail_bit (
      .bits (collar_diff_s2),
      .index(collar_fail_bit)
  );

  // Result chain segment
  reg [MB_SEGMENT_WIDTH-1:0] collar_segment_q;

  wire [MB_REPAIR_WIDTH-1:0] collar_segment_applied =
      collar_segment_q[MB_SEG_APPLIED_WORD*MB_WORD_WIDTH+:MB_REPAIR_WIDTH];

  // Redundancy analysis
  wire [ROW_SLOTS-1:0] collar_applied_row_used;
  wire [ROW_SLOTS*ROW_WIDTH-1:0] collar_applied_row_addr;
  wire [COL_SLOTS-1:0] collar_applied_col_used;
  wire [COL_SLOTS*BIT_WIDTH-1:0] collar_applied_col_bit;
  wire [ROW_SLOTS-1:0] collar_load_row_used;
  wire [ROW_SLOTS*ROW_WIDTH-1:0] collar_load_row_addr;
  wire [COL_SLOTS-1:0] collar_load_col_used;
  wire [COL_SLOTS*BIT_WIDTH-1:0] collar_load_col_bit;
  wire [ROW_SLOTS-1:0] collar_update_row_used;
  wire [ROW_SLOTS*ROW_WIDTH-1:0] collar_update_row_addr;
  wire [COL_SLOTS-1:0] collar_update_col_used;
  wire [COL_SLOTS*BIT_WIDTH-1:0] collar_update_col_bit;
  wire [ROW_SLOTS-1:0] bira_row_used;
  wire [ROW_SLOTS*ROW_WIDTH-1:0] bira_row_addr;
  wire [COL_SLOTS-1:0] bira_col_used;
  wire [COL_SLOTS*BIT_WIDTH-1:0] bira_col_bit;
  wire bira_overflow;
  wire bira_resolve_done;

  wire collar_load = (collar_pass_start && collar_test_pass) || collar_update;

  assign collar_load_row_used = collar_update ? collar_update_row_used : collar_applied_row_used;
  assign collar_load_row_addr = collar_update ? collar_update_row_addr : collar_applied_row_addr;
  assign collar_load_col_used = collar_update ? collar_update_col_used : collar_applied_col_used;
  assign collar_load_col_bit  = collar_update ? collar_update_col_bit : collar_applied_col_bit;

  bdf_mbist_bira #(
      .DATA_WIDTH(DATA_WIDTH),
      .ROW_WIDTH (ROW_WIDTH),
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_COLS(SPARE_COLS)
  ) u_bira (
      .clk                 (clk),
      .rst_n               (rst_n),
      .collar_load         (collar_load),
      .collar_load_row_used(collar_load_row_used),
      .collar_load_row_addr(collar_load_row_addr),
      .collar_load_col_used(collar_load_col_used),
      .collar_load_col_bit (collar_load_col_bit),
      .collar_fail_valid   (collar_test_fail && collar_fail_repair),
      .collar_fail_row     (collar_fail_addr[ADDR_WIDTH-1:MUX_WIDTH]),
      .collar_fail_bits    (collar_diff_s2),
      .collar_resolve_start(collar_pass_end && collar_test_pass && collar_repair_q),
      .bira_row_used       (bira_row_used),
      .bira_row_addr       (bira_row_addr),
      .bira_col_used       (bira_col_used),
      .bira_col_bit        (bira_col_bit),
      .bira_overflow       (bira_overflow),
      .bira_resolve_done   (bira_resolve_done)
  );

  // Fail count, first fail and verify flag
  reg [MB_FAIL_COUNT_WIDTH-1:0] collar_fail_count_q;
  reg collar_logged_q;
  reg [ADDR_WIDTH-1:0] collar_log_addr_q;
  reg [BIT_WIDTH-1:0] collar_log_bit_q;
  reg [MB_ELEMENT_WIDTH-1:0] collar_log_element_q;
  reg [MB_BACKGROUND_WIDTH-1:0] collar_log_background_q;
  reg collar_verify_failed_q;

  wire collar_clear_log = (collar_pass_start && collar_test_pass) || collar_update;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collar_fail_count_q     <= {MB_FAIL_COUNT_WIDTH{1'b0}};
      collar_logged_q         <= 1'b0;
      collar_log_addr_q       <= {ADDR_WIDTH{1'b0}};
      collar_log_bit_q        <= {BIT_WIDTH{1'b0}};
      collar_log_element_q    <= {MB_ELEMENT_WIDTH{1'b0}};
      collar_log_background_q <= MB_BG_SOLID;
    end else if (collar_clear_log) begin
      collar_fail_count_q     <= {MB_FAIL_COUNT_WIDTH{1'b0}};
      collar_logged_q         <= 1'b0;
      collar_log_addr_q       <= {ADDR_WIDTH{1'b0}};
      collar_log_bit_q        <= {BIT_WIDTH{1'b0}};
      collar_log_element_q    <= {MB_ELEMENT_WIDTH{1'b0}};
      collar_log_background_q <= MB_BG_SOLID;
    end else if (collar_test_fail) begin
      if (collar_fail_count_q != FAIL_COUNT_MAX) begin
        collar_fail_count_q <= collar_fail_count_q + 1'b1;
      end
      if (!collar_logged_q) begin
        collar_logged_q         <= 1'b1;
        collar_log_addr_q       <= collar_fail_addr;
        collar_log_bit_q        <= collar_fail_bit;
        collar_log_element_q    <= collar_fail_element;
        collar_log_background_q <= collar_fail_background;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collar_verify_failed_q <= 1'b0;
    end else if (collar_pass_start && !collar_test_pass) begin
      collar_verify_failed_q <= 1'b0;
    end else if (collar_verify_fail) begin
      collar_verify_failed_q <= 1'b1;
    end
  end

  // Status
  reg [MB_STATUS_WIDTH-1:0] collar_status_q;

  wire collar_no_fails = collar_fail_count_q == {MB_FAIL_COUNT_WIDTH{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collar_status_q <= MB_STATUS_NOT_TESTED;
    end else if (collar_update) begin
      collar_status_q <= MB_STATUS_NOT_TESTED;
    end else if (bira_resolve_done) begin
      collar_status_q <= collar_no_fails ? MB_STATUS_PASSED :
          bira_overflow ? MB_STATUS_UNREPAIRABLE : MB_STATUS_REPAIRED;
    end else if (collar_pass_end && collar_test_pass && !collar_repair_q) begin
      collar_status_q <= collar_no_fails ? MB_STATUS_PASSED : MB_STATUS_FAILED;
    end else if (collar_pass_end && !collar_test_pass && collar_verify_failed_q &&
                 ((collar_status_q == MB_STATUS_PASSED) ||
                  (collar_status_q == MB_STATUS_REPAIRED))) begin
      collar_status_q <= MB_STATUS_FAILED_REPAIR;
    end
  end

  // Applied repair register, loaded after the resolution or by UPDATE
  reg [ROW_SLOTS-1:0] collar_applied_row_used_q;
  reg [ROW_SLOTS*ROW_WIDTH-1:0] collar_applied_row_addr_q;
  reg [COL_SLOTS-1:0] collar_applied_col_used_q;
  reg [COL_SLOTS*BIT_WIDTH-1:0] collar_applied_col_bit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collar_applied_row_used_q <= {ROW_SLOTS{1'b0}};
      collar_applied_row_addr_q <= {(ROW_SLOTS * ROW_WIDTH) {1'b0}};
      collar_applied_col_used_q <= {COL_SLOTS{1'b0}};
      collar_applied_col_bit_q  <= {(COL_SLOTS * BIT_WIDTH) {1'b0}};
    end else if (collar_update) begin
      collar_applied_row_used_q <= collar_update_row_used;
      collar_applied_row_addr_q <= collar_update_row_addr;
      collar_applied_col_used_q <= collar_update_col_used;
      collar_applied_col_bit_q  <= collar_update_col_bit;
    end else if (bira_resolve_done) begin
      collar_applied_row_used_q <= bira_row_used;
      collar_applied_row_addr_q <= bira_row_addr;
      collar_applied_col_used_q <= bira_col_used;
      collar_applied_col_bit_q  <= bira_col_bit;
    end
  end

  assign collar_applied_row_used = collar_applied_row_used_q;
  assign collar_applied_row_addr = collar_applied_row_addr_q;
  assign collar_applied_col_used = collar_applied_col_used_q;
  assign collar_applied_col_bit  = collar_applied_col_bit_q;

  // Repair words in the window layout, fields past the spares and widths at zero
  // UPDATE loads the field of a spare not in use as zero, so it is captured as zero too.
  wire [MB_REPAIR_WIDTH-1:0] collar_shadow_word;
  wire [MB_REPAIR_WIDTH-1:0] collar_applied_word;

  genvar index;
  generate
    for (index = 0; index < MB_MAX_SPARE_ROWS; index = index + 1) begin : g_row_field
      if (index < SPARE_ROWS) begin : g_spare
        assign collar_shadow_word[index*MB_ROW_FIELD_WIDTH+:MB_ROW_FIELD_WIDTH] = {
          {(MB_ROW_FIELD_WIDTH - ROW_WIDTH) {1'b0}}, bira_row_addr[index*ROW_WIDTH+:ROW_WIDTH]
        };
        assign collar_applied_word[index*MB_ROW_FIELD_WIDTH+:MB_ROW_FIELD_WIDTH] = {
          {(MB_ROW_FIELD_WIDTH - ROW_WIDTH) {1'b0}},
          collar_applied_row_addr_q[index*ROW_WIDTH+:ROW_WIDTH]
        };
        assign collar_shadow_word[MB_ROW_VALID_LSB+index] = bira_row_used[index];
        assign collar_applied_word[MB_ROW_VALID_LSB+index] = collar_applied_row_used_q[index];
        assign collar_update_row_used[index] = collar_segment_applied[MB_ROW_VALID_LSB+index];
        assign collar_update_row_addr[index*ROW_WIDTH+:ROW_WIDTH] =
            collar_segment_applied[index*MB_ROW_FIELD_WIDTH+:ROW_WIDTH] &
            {ROW_WIDTH{collar_update_row_used[index]}};
      end else begin : g_absent
        assign collar_shadow_word[index*MB_ROW_FIELD_WIDTH+:MB_ROW_FIELD_WIDTH] = {
          MB_ROW_FIELD_WIDTH{1'b0}
        };
        assign collar_applied_word[index*MB_ROW_FIELD_WIDTH+:MB_ROW_FIELD_WIDTH] = {
          MB_ROW_FIELD_WIDTH{1'b0}
        };
        assign collar_shadow_word[MB_ROW_VALID_LSB+index] = 1'b0;
        assign collar_applied_word[MB_ROW_VALID_LSB+index] = 1'b0;
      end
    end

    for (index = 0; index < MB_MAX_SPARE_COLS; index = index + 1) begin : g_col_field
      localparam integer LSB = MB_COL_FIELD_LSB + index * MB_COL_FIELD_STRIDE;

      if (index < SPARE_COLS) begin : g_spare
        assign collar_shadow_word[LSB+:MB_COL_FIELD_STRIDE] = {
          {(MB_COL_FIELD_STRIDE - BIT_WIDTH) {1'b0}}, bira_col_bit[index*BIT_WIDTH+:BIT_WIDTH]
        };
        assign collar_applied_word[LSB+:MB_COL_FIELD_STRIDE] = {
          {(MB_COL_FIELD_STRIDE - BIT_WIDTH) {1'b0}},
          collar_applied_col_bit_q[index*BIT_WIDTH+:BIT_WIDTH]
        };
        assign collar_shadow_word[MB_COL_VALID_LSB+index] = bira_col_used[index];
        assign collar_applied_word[MB_COL_VALID_LSB+index] = collar_applied_col_used_q[index];
        assign collar_update_col_used[index] = collar_segment_applied[MB_COL_VALID_LSB+index];
        assign collar_update_col_bit[index*BIT_WIDTH+:BIT_WIDTH] =
            collar_segment_applied[LSB+:BIT_WIDTH] & {BIT_WIDTH{collar_update_col_used[index]}};
      end else begin : g_absent
        assign collar_shadow_word[LSB+:MB_COL_FIELD_STRIDE] = {MB_COL_FIELD_STRIDE{1'b0}};
        assign collar_applied_word[LSB+:MB_COL_FIELD_STRIDE] = {MB_COL_FIELD_STRIDE{1'b0}};
        assign collar_shadow_word[MB_COL_VALID_LSB+index] = 1'b0;
        assign collar_applied_word[MB_COL_VALID_LSB+index] = 1'b0;
      end
    end

    if ((SPARE_ROWS == 0) && (SPARE_COLS == 0)) begin : g_no_spares
      wire unused_segment = ^collar_segment_applied;
    end

    if (SPARE_ROWS == 0) begin : g_no_rows
      assign collar_update_row_used = 1'b0;
      assign collar_update_row_addr = {ROW_WIDTH{1'b0}};
    end

    if (SPARE_COLS == 0) begin : g_no_cols
      assign collar_update_col_used = 1'b0;
      assign collar_update_col_bit  = {BIT_WIDTH{1'b0}};
    end
  endgenerate

  assign collar_shadow_word[MB_REPAIR_WIDTH-1:MB_COL_VALID_LSB+MB_MAX_SPARE_COLS] = {
    (MB_REPAIR_WIDTH - MB_COL_VALID_LSB - MB_MAX_SPARE_COLS) {1'b0}
  };
  assign collar_applied_word[MB_REPAIR_WIDTH-1:MB_COL_VALID_LSB+MB_MAX_SPARE_COLS] = {
    (MB_REPAIR_WIDTH - MB_COL_VALID_LSB - MB_MAX_SPARE_COLS) {1'b0}
  };

  // Status and first-fail words
  wire [MB_WORD_WIDTH-1:0] collar_status_word = {
    collar_fail_count_q, {(MB_SEG_FAIL_COUNT_LSB - MB_STATUS_WIDTH) {1'b0}}, collar_status_q
  };
  wire [MB_WORD_WIDTH-1:0] collar_log_word = {
    collar_logged_q,
    1'b0,
    collar_log_background_q,
    1'b0,
    collar_log_element_q,
    1'b0,
    {(COL_FIELD_WIDTH - BIT_WIDTH) {1'b0}},
    collar_log_bit_q,
    {(LOG_ADDR_WIDTH - ADDR_WIDTH) {1'b0}},
    collar_log_addr_q
  };

  // Capture, shift toward chain_so
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collar_segment_q <= {MB_SEGMENT_WIDTH{1'b0}};
    end else if (collar_capture) begin
      collar_segment_q <= {
        collar_applied_word, collar_shadow_word, collar_log_word, collar_status_word
      };
    end else if (collar_shift) begin
      collar_segment_q <= {chain_si, collar_segment_q[MB_SEGMENT_WIDTH-1:1]};
    end
  end

  bdf_lockup_latch u_lockup_latch (
      .clk     (clk),
      .data_in (collar_segment_q[0]),
      .data_out(chain_so)
  );

  // Repair outputs from the applied register
  assign mem_row_repair_en   = collar_applied_row_used_q;
  assign mem_row_repair_addr = collar_applied_row_addr_q;
  assign mem_col_repair_en   = collar_applied_col_used_q;

  generate
    for (index = 0; index < COL_SLOTS; index = index + 1) begin : g_col_out
      assign mem_col_repair_bit[index*COL_FIELD_WIDTH+:COL_FIELD_WIDTH] = {
        {(COL_FIELD_WIDTH - BIT_WIDTH) {1'b0}}, collar_applied_col_bit_q[index*BIT_WIDTH+:BIT_WIDTH]
      };
    end
  endgenerate

endmodule
