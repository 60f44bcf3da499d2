// Built-in redundancy analysis

module bdf_mbist_bira #(
    parameter integer DATA_WIDTH = 32,
    parameter integer ROW_WIDTH  = 8,
    parameter integer SPARE_ROWS = 1,
    parameter integer SPARE_COLS = 1
) (
    input wire clk,
    input wire rst_n,

    input wire                                                              collar_load,
    input wire [                   ((SPARE_ROWS > 0) ? SPARE_ROWS : 1)-1:0] collar_load_row_used,
    input wire [         ((SPARE_ROWS > 0) ? SPARE_ROWS : 1)*ROW_WIDTH-1:0] collar_load_row_addr,
    input wire [                   ((SPARE_COLS > 0) ? SPARE_COLS : 1)-1:0] collar_load_col_used,
    input wire [((SPARE_COLS > 0) ? SPARE_COLS : 1)*$clog2(DATA_WIDTH)-1:0] collar_load_col_bit,

    input wire                  collar_fail_valid,
    input wire [ ROW_WIDTH-1:0] collar_fail_row,
    input wire [DATA_WIDTH-1:0] collar_fail_bits,
    input wire                  collar_resolve_start,

    output wire [                   ((SPARE_ROWS > 0) ? SPARE_ROWS : 1)-1:0] bira_row_used,
    output wire [         ((SPARE_ROWS > 0) ? SPARE_ROWS : 1)*ROW_WIDTH-1:0] bira_row_addr,
    output wire [                   ((SPARE_COLS > 0) ? SPARE_COLS : 1)-1:0] bira_col_used,
    output wire [((SPARE_COLS > 0) ? SPARE_COLS : 1)*$clog2(DATA_WIDTH)-1:0] bira_col_bit,
    output wire                                                              bira_overflow,
    output wire                                                              bira_resolve_done
);

  localparam integer ROW_SLOTS = (SPARE_ROWS > 0) ? SPARE_ROWS : 1;
  localparam integer COL_SLOTS = (SPARE_COLS > 0) ? SPARE_COLS : 1;
  localparam integer PEND_SLOTS = SPARE_ROWS * (SPARE_COLS + 1);
  localparam integer PEND_ENTRIES = (PEND_SLOTS > 0) ? PEND_SLOTS : 1;
  localparam integer BIT_WIDTH = $clog2(DATA_WIDTH);
  localparam integer SLOT_WIDTH = (PEND_ENTRIES > 1) ? $clog2(PEND_ENTRIES) : 1;
  localparam integer ENTRY_COUNT_WIDTH = 3;
  localparam [ROW_SLOTS-1:0] ROW_EXISTS = (SPARE_ROWS > 0) ? {ROW_SLOTS{1'b1}} : {ROW_SLOTS{1'b0}};
  localparam [COL_SLOTS-1:0] COL_EXISTS = (SPARE_COLS > 0) ? {COL_SLOTS{1'b1}} : {COL_SLOTS{1'b0}};
  localparam [PEND_ENTRIES-1:0] PEND_EXISTS = (PEND_SLOTS > 0) ? {PEND_ENTRIES{1'b1}} :
      {PEND_ENTRIES{1'b0}};
  localparam [2:0] ROWS_TOTAL = SPARE_ROWS[2:0];
  localparam [1:0] COLS_TOTAL = SPARE_COLS[1:0];
  localparam integer LAST_SLOT_INDEX = PEND_ENTRIES - 1;
  localparam [SLOT_WIDTH-1:0] LAST_SLOT = LAST_SLOT_INDEX[SLOT_WIDTH-1:0];

  // Spares in use, the shadow repair word
  reg     [              ROW_SLOTS-1:0] bira_row_used_q;
  reg     [    ROW_SLOTS*ROW_WIDTH-1:0] bira_row_addr_q;
  reg     [              COL_SLOTS-1:0] bira_col_used_q;
  reg     [    COL_SLOTS*BIT_WIDTH-1:0] bira_col_bit_q;

  // Pending table, with the bits of a free entry kept at zero
  reg     [           PEND_ENTRIES-1:0] bira_pend_valid_q;
  reg     [ PEND_ENTRIES*ROW_WIDTH-1:0] bira_pend_row_q;
  reg     [PEND_ENTRIES*DATA_WIDTH-1:0] bira_pend_bits_q;

  reg                                   bira_overflow_q;
  reg                                   bira_resolving_q;
  reg     [             SLOT_WIDTH-1:0] bira_slot_q;
  reg                                   bira_done_q;

  // Spares left
  reg     [                        2:0] bira_rows_left;
  reg     [                        1:0] bira_cols_left;
  integer                               spare;

  always @* begin
    bira_rows_left = ROWS_TOTAL;
    for (spare = 0; spare < ROW_SLOTS; spare = spare + 1) begin
      if (bira_row_used_q[spare]) begin
        bira_rows_left = bira_rows_left - 3'd1;
      end
    end
    bira_cols_left = COLS_TOTAL;
    for (spare = 0; spare < COL_SLOTS; spare = spare + 1) begin
      if (bira_col_used_q[spare]) begin
        bira_cols_left = bira_cols_left - 2'd1;
      end
    end
  end

  // Rows covered by spare rows
  reg bira_fail_row_covered;
  reg bira_res_row_covered;

  // Entry under resolution
  reg bira_res_valid;
  reg [ROW_WIDTH-1:0] bira_res_row;
  reg [DATA_WIDTH-1:0] bira_res_entry;
  integer entry;

  always @* begin
    bira_res_valid = 1'b0;
    bira_res_row   = {ROW_WIDTH{1'b0}};
    bira_res_entry = {DATA_WIDTH{1'b0}};
    for (entry = 0; entry < PEND_ENTRIES; entry = entry + 1) begin
      if (bira_slot_q == entry[SLOT_WIDTH-1:0]) begin
        bira_res_valid = bira_pend_valid_q[entry];
        bira_res_row   = bira_pend_row_q[entry*ROW_WIDTH+:ROW_WIDTH];
        bira_res_entry = bira_pend_bits_q[entry*DATA_WIDTH+:DATA_WIDTH];
      end
    end
  end

  integer held;

  always @* begin
    bira_fail_row_covered = 1'b0;
    bira_res_row_covered  = 1'b0;
    for (held = 0; held < ROW_SLOTS; held = held + 1) begin
      if (bira_row_used_q[held] &&
          (bira_row_addr_q[held*ROW_WIDTH+:ROW_WIDTH] == collar_fail_row)) begin
        bira_fail_row_covered = 1'b1;
      end
      if (bira_row_used_q[held] && (bira_row_addr_q[held*ROW_WIDTH+:ROW_WIDTH] == bira_res_row)) begin
        bira_res_row_covered = 1'b1;
      end
    end
  end

  // Pending entry of the failing row
  wire [PEND_ENTRIES-1:0] bira_hit;

  genvar slot;
  generate
    for (slot = 0; slot < PEND_ENTRIES; slot = slot + 1) begin : g_hit
      assign bira_hit[slot] = bira_pend_valid_q[slot] &&
          (bira_pend_row_q[slot*ROW_WIDTH+:ROW_WIDTH] == collar_fail_row);
    end
  endgenerate

  // Per bit: column coverage, the hit entry's bits and the column must-repair test
  // The count includes the hit entry, so a bit that the hit entry holds needs one more.
  wire [DATA_WIDTH-1:0] bira_col_mask;
  wire [DATA_WIDTH-1:0] bira_hit_bits;
  wire [DATA_WIDTH-1:0] bira_col_must;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < DATA_WIDTH; bit_index = bit_index + 1) begin : g_bit
      localparam [BIT_WIDTH-1:0] BIT_VALUE = bit_index;

      wire [PEND_ENTRIES-1:0] entry_holds;
      wire [COL_SLOTS-1:0] col_match;
      wire [ENTRY_COUNT_WIDTH-1:0] entry_count;

      for (slot = 0; slot < PEND_ENTRIES; slot = slot + 1) begin : g_slot
        assign entry_holds[slot] = bira_pend_bits_q[slot*DATA_WIDTH+bit_index];
      end

      for (slot = 0; slot < COL_SLOTS; slot = slot + 1) begin : g_col_match
        assign col_match[slot] = bira_col_used_q[slot] &&
            (bira_col_bit_q[slot*BIT_WIDTH+:BIT_WIDTH] == BIT_VALUE);
      end

      bdf_mbist_bit_count #(
          .WIDTH      (PEND_ENTRIES),
          .COUNT_WIDTH(ENTRY_COUNT_WIDTH)
      ) u_entry_count (
          .bits (entry_holds),
          .count(entry_count)
      );

      assign bira_col_mask[bit_index] = |col_match;
      assign bira_hit_bits[bit_index] = |(entry_holds & bira_hit);
      assign bira_col_must[bit_index] = bira_hit_bits[bit_index] ?
          ({1'b0, entry_count} > {1'b0, bira_rows_left}) : (entry_count >= bira_rows_left);
    end
  endgenerate

  // Fail path, steps 1 to 3
  wire [DATA_WIDTH-1:0] bira_uncovered = collar_fail_bits & ~bira_col_mask;
  wire [DATA_WIDTH-1:0] bira_merged = bira_uncovered | bira_hit_bits;
  wire [DATA_WIDTH-1:0] bira_must_bits = bira_merged & bira_col_must;
  wire [1:0] bira_merged_count;
  wire [1:0] bira_must_count;

  bdf_mbist_bit_count #(
      .WIDTH      (DATA_WIDTH),
      .COUNT_WIDTH(2)
  ) u_merged_count (
      .bits (bira_merged),
      .count(bira_merged_count)
  );

  bdf_mbist_bit_count #(
      .WIDTH      (DATA_WIDTH),
      .COUNT_WIDTH(2)
  ) u_must_count (
      .bits (bira_must_bits),
      .count(bira_must_count)
  );

  wire bira_fail_act = collar_fail_valid && !bira_resolving_q && !bira_overflow_q &&
      !bira_fail_row_covered && (bira_uncovered != {DATA_WIDTH{1'b0}});

  // Step 4, row must-repair
  wire bira_row_must = bira_merged_count > bira_cols_left;
  wire bira_take_row = bira_fail_act && bira_row_must && (bira_rows_left != 3'd0);
  wire bira_row_overflow = bira_fail_act && bira_row_must && (bira_rows_left == 3'd0);

  // Step 5, column must-repair
  wire bira_col_step = bira_fail_act && !bira_row_must;
  wire bira_col_overflow = bira_col_step && (bira_must_count > bira_cols_left);
  wire bira_take_cols = bira_col_step && !bira_col_overflow && (bira_must_count != 2'd0);
  wire [DATA_WIDTH-1:0] bira_taken_bits = bira_take_cols ? bira_must_bits : {DATA_WIDTH{1'b0}};
  wire [DATA_WIDTH-1:0] bira_rest = bira_merged & ~bira_taken_bits;

  // Step 6, pending entry
  // Every entry that step 5 empties is free, the failing row's own one included, so the
  // row then takes the lowest free slot.
  wire bira_pend_step = bira_col_step && !bira_col_overflow && (bira_rest != {DATA_WIDTH{1'b0}});
  wire [PEND_ENTRIES-1:0] bira_free_after;

  generate
    for (slot = 0; slot < PEND_ENTRIES; slot = slot + 1) begin : g_free
      assign bira_free_after[slot] = PEND_EXISTS[slot] && (!bira_pend_valid_q[slot] ||
          (bira_take_cols && ((bira_pend_bits_q[slot*DATA_WIDTH+:DATA_WIDTH] & ~bira_must_bits) ==
            {DATA_WIDTH{1'b0}})));
    end
  endgenerate

  wire [PEND_ENTRIES-1:0] bira_new_slot = bira_free_after & ~(bira_free_after - 1'b1);
  wire bira_hit_kept = |(bira_hit & ~bira_free_after);
  wire [PEND_ENTRIES-1:0] bira_target = bira_hit_kept ? bira_hit : bira_new_slot;
  wire bira_pend_overflow = bira_pend_step && !bira_hit_kept &&
      (bira_free_after == {PEND_ENTRIES{1'b0}});
  wire bira_fail_overflow = bira_row_overflow || bira_col_overflow || bira_pend_overflow;

  // Resolution of the entry in bira_slot_q
  wire [DATA_WIDTH-1:0] bira_res_bits = bira_res_entry & ~bira_col_mask;
  wire [1:0] bira_res_count;

  bdf_mbist_bit_count #(
      .WIDTH      (DATA_WIDTH),
      .COUNT_WIDTH(2)
  ) u_res_count (
      .bits (bira_res_bits),
      .count(bira_res_count)
  );

  wire bira_res_act = bira_resolving_q && !bira_overflow_q && bira_res_valid &&
      !bira_res_row_covered && (bira_res_bits != {DATA_WIDTH{1'b0}});
  wire bira_res_take_row = bira_res_act && (bira_rows_left != 3'd0);
  wire bira_res_cols_fit = bira_res_count <= bira_cols_left;
  wire bira_res_take_cols = bira_res_act && (bira_rows_left == 3'd0) && bira_res_cols_fit;
  wire bira_res_overflow = bira_res_act && (bira_rows_left == 3'd0) && !bira_res_cols_fit;

  // New spares, lowest free index first
  wire bira_alloc_row = bira_resolving_q ? bira_res_take_row : bira_take_row;
  wire [ROW_WIDTH-1:0] bira_alloc_row_addr = bira_resolving_q ? bira_res_row : collar_fail_row;
  wire bira_alloc_cols = bira_resolving_q ? bira_res_take_cols : bira_take_cols;
  wire [DATA_WIDTH-1:0] bira_alloc_bits = bira_resolving_q ? bira_res_bits : bira_must_bits;
  wire bira_alloc_two = (bira_resolving_q ? bira_res_count : bira_must_count) == 2'd2;
  wire [BIT_WIDTH-1:0] bira_alloc_low;
  wire [BIT_WIDTH-1:0] bira_alloc_high;

  bdf_mbist_bit_index #(
      .WIDTH  (DATA_WIDTH),
      .HIGHEST(0)
  ) u_alloc_low (
      .bits (bira_alloc_bits),
      .index(bira_alloc_low)
  );

  bdf_mbist_bit_index #(
      .WIDTH  (DATA_WIDTH),
      .HIGHEST(1)
  ) u_alloc_high (
      .bits (bira_alloc_bits),
      .index(bira_alloc_high)
  );

  wire [ROW_SLOTS-1:0] bira_row_free = ~bira_row_used_q & ROW_EXISTS;
  wire [ROW_SLOTS-1:0] bira_row_pick = bira_row_free & ~(bira_row_free - 1'b1);
  wire [COL_SLOTS-1:0] bira_col_free = ~bira_col_used_q & COL_EXISTS;
  wire [COL_SLOTS-1:0] bira_col_first = bira_col_free & ~(bira_col_free - 1'b1);
  wire [COL_SLOTS-1:0] bira_col_rest = bira_col_free & ~bira_col_first;
  wire [COL_SLOTS-1:0] bira_col_second = bira_col_rest & ~(bira_col_rest - 1'b1);

  // Spare rows
  genvar index;
  generate
    for (index = 0; index < ROW_SLOTS; index = index + 1) begin : g_row_spare
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bira_row_used_q[index] <= 1'b0;
          bira_row_addr_q[index*ROW_WIDTH+:ROW_WIDTH] <= {ROW_WIDTH{1'b0}};
        end else if (collar_load) begin
          bira_row_used_q[index] <= collar_load_row_used[index] && ROW_EXISTS[index];
          bira_row_addr_q[index*ROW_WIDTH+:ROW_WIDTH] <=
              collar_load_row_addr[index*ROW_WIDTH+:ROW_WIDTH];
        end else if (bira_alloc_row && bira_row_pick[index]) begin
          bira_row_used_q[index] <= 1'b1;
          bira_row_addr_q[index*ROW_WIDTH+:ROW_WIDTH] <= bira_alloc_row_addr;
        end
      end
    end
  endgenerate

  // Spare columns, the lower bit to the lower spare
  generate
    for (index = 0; index < COL_SLOTS; index = index + 1) begin : g_col_spare
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bira_col_used_q[index] <= 1'b0;
          bira_col_bit_q[index*BIT_WIDTH+:BIT_WIDTH] <= {BIT_WIDTH{1'b0}};
        end else if (collar_load) begin
          bira_col_used_q[index] <= collar_load_col_used[index] && COL_EXISTS[index];
          bira_col_bit_q[index*BIT_WIDTH+:BIT_WIDTH] <=
              collar_load_col_bit[index*BIT_WIDTH+:BIT_WIDTH];
        end else if (bira_alloc_cols && bira_col_first[index]) begin
          bira_col_used_q[index] <= 1'b1;
          bira_col_bit_q[index*BIT_WIDTH+:BIT_WIDTH] <= bira_alloc_low;
        end else if (bira_alloc_cols && bira_alloc_two && bira_col_second[index]) begin
          bira_col_used_q[index] <= 1'b1;
          bira_col_bit_q[index*BIT_WIDTH+:BIT_WIDTH] <= bira_alloc_high;
        end
      end
    end
  endgenerate

  // Pending entries
  generate
    for (slot = 0; slot < PEND_ENTRIES; slot = slot + 1) begin : g_entry
      localparam [SLOT_WIDTH-1:0] SLOT_VALUE = slot;

      wire [DATA_WIDTH-1:0] entry_bits = bira_pend_bits_q[slot*DATA_WIDTH+:DATA_WIDTH];
      wire [DATA_WIDTH-1:0] entry_kept = entry_bits & ~bira_taken_bits;
      wire entry_freed = (bira_take_row && bira_hit[slot]) ||
          (bira_col_step && !bira_col_overflow && !bira_pend_step && bira_hit[slot]) ||
          (bira_resolving_q && !bira_overflow_q && !bira_res_overflow &&
           (bira_slot_q == SLOT_VALUE));
      wire entry_write = bira_pend_step && !bira_pend_overflow && bira_target[slot];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bira_pend_valid_q[slot] <= 1'b0;
          bira_pend_row_q[slot*ROW_WIDTH+:ROW_WIDTH] <= {ROW_WIDTH{1'b0}};
          bira_pend_bits_q[slot*DATA_WIDTH+:DATA_WIDTH] <= {DATA_WIDTH{1'b0}};
        end else if (collar_load || (entry_freed && PEND_EXISTS[slot])) begin
          bira_pend_valid_q[slot] <= 1'b0;
          bira_pend_bits_q[slot*DATA_WIDTH+:DATA_WIDTH] <= {DATA_WIDTH{1'b0}};
        end else if (entry_write) begin
          bira_pend_valid_q[slot] <= 1'b1;
          bira_pend_row_q[slot*ROW_WIDTH+:ROW_WIDTH] <= collar_fail_row;
          bira_pend_bits_q[slot*DATA_WIDTH+:DATA_WIDTH] <= bira_rest;
        end else if (bira_take_cols) begin
          bira_pend_valid_q[slot] <= bira_pend_valid_q[slot] && (entry_kept != {DATA_WIDTH{1'b0}});
          bira_pend_bits_q[slot*DATA_WIDTH+:DATA_WIDTH] <= entry_kept;
        end
      end
    end
  endgenerate

  // Overflow and the resolution walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bira_overflow_q  <= 1'b0;
      bira_resolving_q <= 1'b0;
      bira_slot_q      <= {SLOT_WIDTH{1'b0}};
      bira_done_q      <= 1'b0;
    end else if (collar_load) begin
      bira_overflow_q  <= 1'b0;
      bira_resolving_q <= 1'b0;
      bira_slot_q      <= {SLOT_WIDTH{1'b0}};
      bira_done_q      <= 1'b0;
    end else if (collar_resolve_start) begin
      bira_resolving_q <= (PEND_SLOTS > 0);
      bira_slot_q      <= {SLOT_WIDTH{1'b0}};
      bira_done_q      <= (PEND_SLOTS == 0);
    end else if (bira_resolving_q) begin
      bira_overflow_q  <= bira_overflow_q || bira_res_overflow;
      bira_resolving_q <= bira_slot_q != LAST_SLOT;
      bira_slot_q      <= bira_slot_q + 1'b1;
      bira_done_q      <= bira_slot_q == LAST_SLOT;
    end else begin
      bira_overflow_q <= bira_overflow_q || bira_fail_overflow;
      bira_done_q     <= 1'b0;
    end
  end

  assign bira_row_used = bira_row_used_q;
  assign bira_row_addr = bira_row_addr_q;
  assign bira_col_used = bira_col_used_q;
  assign bira_col_bit = bira_col_bit_q;
  assign bira_overflow = bira_overflow_q;
  assign bira_resolve_done = bira_done_q;

endmodule
