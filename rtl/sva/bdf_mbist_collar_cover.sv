// Collar cover points

module bdf_mbist_collar_cover #(
    parameter integer BUS_ADDR_WIDTH = 12,
    parameter integer ADDR_WIDTH     = 10,
    parameter integer SPARE_ROWS     = 1,
    parameter integer SPARE_COLS     = 1
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,
    input wire collar_sel_q,
    input wire [2:0] collar_op_q,
    input wire [BUS_ADDR_WIDTH-1:0] collar_addr_q,
    input wire [2:0] collar_status_q,
    input wire [15:0] collar_fail_count_q,
    input wire collar_test_fail,
    input wire [((SPARE_ROWS * (SPARE_COLS + 1) > 0) ? SPARE_ROWS * (SPARE_COLS + 1) : 1)-1:0] bira_pend_valid,
    input wire bira_take_row,
    input wire bira_take_cols,
    input wire bira_res_take_row,
    input wire bira_res_take_cols,
    input wire bira_resolving,
    input wire bira_overflow
);

  `include "bdf_mbist_defs.vh"

  localparam integer PEND_SLOTS = SPARE_ROWS * (SPARE_COLS + 1);
  localparam [15:0] FAIL_COUNT_MAX = 16'hFFFF;

  wire access = (collar_op_q == MB_OP_READ) || (collar_op_q == MB_OP_WRITE);
  wire beyond_depth = (collar_addr_q >> ADDR_WIDTH) != {BUS_ADDR_WIDTH{1'b0}};

  // Previous status and overflow, to see them change
  reg [2:0] status_before_q;
  reg overflow_before_q;
  reg resolving_before_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_before_q    <= MB_STATUS_NOT_TESTED;
      overflow_before_q  <= 1'b0;
      resolving_before_q <= 1'b0;
    end else begin
      status_before_q    <= collar_status_q;
      overflow_before_q  <= bira_overflow;
      resolving_before_q <= bira_resolving;
    end
  end

  wire overflow_rise = bira_overflow && !overflow_before_q;

  // Status codes reached
  cover_status_passed :
  cover property (@(posedge clk) disable iff (!rst_n)
      (collar_status_q == MB_STATUS_PASSED) && (status_before_q != MB_STATUS_PASSED));
  cover_status_repaired :
  cover property (@(posedge clk) disable iff (!rst_n)
      (collar_status_q == MB_STATUS_REPAIRED) && (status_before_q != MB_STATUS_REPAIRED));
  cover_status_unrepairable :
  cover property (@(posedge clk) disable iff (!rst_n)
      (collar_status_q == MB_STATUS_UNREPAIRABLE) && (status_before_q != MB_STATUS_UNREPAIRABLE));
  cover_status_failed_after_repair :
  cover property (@(posedge clk) disable iff (!rst_n)
      (collar_status_q == MB_STATUS_FAILED_REPAIR) && (status_before_q != MB_STATUS_FAILED_REPAIR));
  cover_status_failed :
  cover property (@(posedge clk) disable iff (!rst_n)
      (collar_status_q == MB_STATUS_FAILED) && (status_before_q != MB_STATUS_FAILED));

  // Bus cases of a single collar
  cover_idle_beyond_depth :
  cover property (@(posedge clk) disable iff (!rst_n)
      test_en && collar_sel_q && access && beyond_depth);
  cover_shift_unselected :
  cover property (@(posedge clk) disable iff (!rst_n)
      test_en && !collar_sel_q && (collar_op_q == MB_OP_SHIFT));
  cover_fail_count_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      collar_test_fail && (collar_fail_count_q == FAIL_COUNT_MAX));

  // Allocation rule
  cover_row_must_repair :
  cover property (@(posedge clk) disable iff (!rst_n) bira_take_row);
  cover_column_must_repair :
  cover property (@(posedge clk) disable iff (!rst_n) bira_take_cols);
  cover_pending_table_full :
  cover property (@(posedge clk) disable iff (!rst_n) (PEND_SLOTS > 0) && (&bira_pend_valid));
  cover_resolve_to_row :
  cover property (@(posedge clk) disable iff (!rst_n) bira_res_take_row);
  cover_resolve_to_columns :
  cover property (@(posedge clk) disable iff (!rst_n) bira_res_take_cols);
  cover_overflow_in_pass :
  cover property (@(posedge clk) disable iff (!rst_n) overflow_rise && !resolving_before_q);
  cover_overflow_in_resolution :
  cover property (@(posedge clk) disable iff (!rst_n) overflow_rise && resolving_before_q);

endmodule
