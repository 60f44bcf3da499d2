// Memory BIST collar checker

module bdf_mbist_collar_checker #(
    parameter integer BUS_ADDR_WIDTH = 12,
    parameter integer ADDR_WIDTH     = 10,
    parameter integer DATA_WIDTH     = 32,
    parameter integer ROW_WIDTH      = 8,
    parameter integer SPARE_ROWS     = 1,
    parameter integer SPARE_COLS     = 1
) (
    input logic clk,
    input logic rst_n,
    input logic test_en,
    input logic collar_sel_q,
    input logic [2:0] collar_op_q,
    input logic [BUS_ADDR_WIDTH-1:0] collar_addr_q,
    input logic collar_pass_q,
    input logic collar_repair_q,
    input logic mem_ce,
    input logic [DATA_WIDTH-1:0] func_rdata,
    input logic collar_load,
    input logic [((SPARE_ROWS > 0) ? SPARE_ROWS : 1)-1:0] collar_load_row_used,
    input logic [((SPARE_ROWS > 0) ? SPARE_ROWS : 1)*ROW_WIDTH-1:0] collar_load_row_addr,
    input logic [((SPARE_COLS > 0) ? SPARE_COLS : 1)-1:0] collar_load_col_used,
    input logic [((SPARE_COLS > 0) ? SPARE_COLS : 1)*$clog2(DATA_WIDTH)-1:0] collar_load_col_bit,
    input logic [((SPARE_ROWS > 0) ? SPARE_ROWS : 1)-1:0] bira_row_used,
    input logic [((SPARE_ROWS > 0) ? SPARE_ROWS : 1)*ROW_WIDTH-1:0] bira_row_addr,
    input logic [((SPARE_COLS > 0) ? SPARE_COLS : 1)-1:0] bira_col_used,
    input logic [((SPARE_COLS > 0) ? SPARE_COLS : 1)*$clog2(DATA_WIDTH)-1:0] bira_col_bit,
    input logic [((SPARE_ROWS > 0) ? SPARE_ROWS : 1)-1:0] collar_applied_row_used_q,
    input logic [((SPARE_ROWS > 0) ? SPARE_ROWS : 1)*ROW_WIDTH-1:0] collar_applied_row_addr_q,
    input logic [((SPARE_COLS > 0) ? SPARE_COLS : 1)-1:0] collar_applied_col_used_q,
    input logic [((SPARE_COLS > 0) ? SPARE_COLS : 1)*$clog2(
DATA_WIDTH
)-1:0] collar_applied_col_bit_q
);

  `include "bdf_mbist_defs.vh"

  localparam integer ROW_SLOTS = (SPARE_ROWS > 0) ? SPARE_ROWS : 1;
  localparam integer COL_SLOTS = (SPARE_COLS > 0) ? SPARE_COLS : 1;
  localparam integer BIT_WIDTH = $clog2(DATA_WIDTH);
  localparam integer REPAIR_BITS = ROW_SLOTS * (1 + ROW_WIDTH) + COL_SLOTS * (1 + BIT_WIDTH);
  localparam integer AGE_LIMIT = MB_RESOLVE_CYCLES + 1;

  // Test-side memory access
  logic in_range;
  logic test_access;

  assign in_range = (BUS_ADDR_WIDTH == ADDR_WIDTH) || ((collar_addr_q >> ADDR_WIDTH) == '0);
  assign test_access = collar_sel_q && in_range &&
      ((collar_op_q == MB_OP_READ) || (collar_op_q == MB_OP_WRITE));

  memory_access_own_ops :
  assert property (@(posedge clk) disable iff (!rst_n) test_en && mem_ce |-> test_access);

  func_rdata_zero_in_test :
  assert property (@(posedge clk) disable iff (!rst_n) test_en |-> func_rdata == '0);

  // Applied repair changes, once after PASS_END of a test pass with repair or after UPDATE
  logic [REPAIR_BITS-1:0] applied;
  logic [REPAIR_BITS-1:0] shadow;
  logic [REPAIR_BITS-1:0] applied_past_q;
  logic update_past_q;
  logic resolve_start;
  logic [4:0] resolve_age_q;
  logic copied_q;
  logic applied_change;

  assign applied = {
    collar_applied_row_used_q,
    collar_applied_row_addr_q,
    collar_applied_col_used_q,
    collar_applied_col_bit_q
  };
  assign shadow = {bira_row_used, bira_row_addr, bira_col_used, bira_col_bit};
  assign resolve_start = test_en && collar_sel_q && (collar_op_q == MB_OP_PASS_END) &&
      (collar_pass_q == MB_PASS_TEST) && collar_repair_q;
  assign applied_change = applied != applied_past_q;

  // Skip the first edge after reset, against the values held before it
  logic fresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= 1'b1;
    end else begin
      fresh_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    applied_past_q <= applied;
    update_past_q  <= test_en && collar_sel_q && (collar_op_q == MB_OP_UPDATE);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolve_age_q <= 5'd0;
      copied_q <= 1'b0;
    end else if (resolve_start) begin
      resolve_age_q <= 5'd1;
      copied_q <= 1'b0;
    end else begin
      if (resolve_age_q != 5'd0 && resolve_age_q != 5'(AGE_LIMIT)) begin
        resolve_age_q <= resolve_age_q + 5'd1;
      end
      if (applied_change) begin
        copied_q <= 1'b1;
      end
    end
  end

  applied_changes_when_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      applied_change && !fresh_q |-> update_past_q ||
      (resolve_age_q != 5'd0 && resolve_age_q <= 5'(MB_RESOLVE_CYCLES) && !copied_q));

  applied_copies_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      applied_change && !fresh_q && !update_past_q |-> applied == shadow);

  // Spares allocated once
  // A repair load may carry two equal entries, which the collar keeps, so the check on
  // equal entries holds from the first load without them.
  logic load_duplicate;
  logic shadow_duplicate;
  logic loaded_duplicate_q;
  logic load_past_q;
  logic [ROW_SLOTS-1:0] row_used_past_q;
  logic [ROW_SLOTS*ROW_WIDTH-1:0] row_addr_past_q;
  logic [COL_SLOTS-1:0] col_used_past_q;
  logic [COL_SLOTS*BIT_WIDTH-1:0] col_bit_past_q;
  logic spare_reallocated;
  logic spare_moved;

  always_comb begin
    load_duplicate   = 1'b0;
    shadow_duplicate = 1'b0;
    for (int first = 0; first < ROW_SLOTS; first++) begin
      for (int second = first + 1; second < ROW_SLOTS; second++) begin
        if (collar_load_row_used[first] && collar_load_row_used[second] &&
            collar_load_row_addr[first*ROW_WIDTH+:ROW_WIDTH] ==
            collar_load_row_addr[second*ROW_WIDTH+:ROW_WIDTH]) begin
          load_duplicate = 1'b1;
        end
        if (bira_row_used[first] && bira_row_used[second] &&
            bira_row_addr[first*ROW_WIDTH+:ROW_WIDTH] ==
            bira_row_addr[second*ROW_WIDTH+:ROW_WIDTH]) begin
          shadow_duplicate = 1'b1;
        end
      end
    end
    for (int first = 0; first < COL_SLOTS; first++) begin
      for (int second = first + 1; second < COL_SLOTS; second++) begin
        if (collar_load_col_used[first] && collar_load_col_used[second] &&
            collar_load_col_bit[first*BIT_WIDTH+:BIT_WIDTH] ==
            collar_load_col_bit[second*BIT_WIDTH+:BIT_WIDTH]) begin
          load_duplicate = 1'b1;
        end
        if (bira_col_used[first] && bira_col_used[second] &&
            bira_col_bit[first*BIT_WIDTH+:BIT_WIDTH] ==
            bira_col_bit[second*BIT_WIDTH+:BIT_WIDTH]) begin
          shadow_duplicate = 1'b1;
        end
      end
    end
  end

  // Compare each new spare with the spares held before it
  always_comb begin
    spare_reallocated = 1'b0;
    spare_moved = 1'b0;
    for (int spare = 0; spare < ROW_SLOTS; spare++) begin
      if (row_used_past_q[spare] && (!bira_row_used[spare] ||
          bira_row_addr[spare*ROW_WIDTH+:ROW_WIDTH] !=
          row_addr_past_q[spare*ROW_WIDTH+:ROW_WIDTH])) begin
        spare_moved = 1'b1;
      end
      if (bira_row_used[spare] && !row_used_past_q[spare]) begin
        for (int held = 0; held < ROW_SLOTS; held++) begin
          if (row_used_past_q[held] && row_addr_past_q[held*ROW_WIDTH+:ROW_WIDTH] ==
              bira_row_addr[spare*ROW_WIDTH+:ROW_WIDTH]) begin
            spare_reallocated = 1'b1;
          end
        end
      end
    end
    for (int spare = 0; spare < COL_SLOTS; spare++) begin
      if (col_used_past_q[spare] && (!bira_col_used[spare] ||
          bira_col_bit[spare*BIT_WIDTH+:BIT_WIDTH] !=
          col_bit_past_q[spare*BIT_WIDTH+:BIT_WIDTH])) begin
        spare_moved = 1'b1;
      end
      if (bira_col_used[spare] && !col_used_past_q[spare]) begin
        for (int held = 0; held < COL_SLOTS; held++) begin
          if (col_used_past_q[held] && col_bit_past_q[held*BIT_WIDTH+:BIT_WIDTH] ==
              bira_col_bit[spare*BIT_WIDTH+:BIT_WIDTH]) begin
            spare_reallocated = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    row_used_past_q <= bira_row_used;
    row_addr_past_q <= bira_row_addr;
    col_used_past_q <= bira_col_used;
    col_bit_past_q  <= bira_col_bit;
    load_past_q     <= collar_load;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_duplicate_q <= 1'b0;
    end else if (collar_load) begin
      loaded_duplicate_q <= load_duplicate;
    end
  end

  no_equal_spares :
  assert property (@(posedge clk) disable iff (!rst_n) !loaded_duplicate_q |-> !shadow_duplicate);

  covered_never_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) !fresh_q && !load_past_q |-> !spare_reallocated);

  spare_kept_until_load :
  assert property (@(posedge clk) disable iff (!rst_n) !fresh_q && !load_past_q |-> !spare_moved);

endmodule
