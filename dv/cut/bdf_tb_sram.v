// Testbench SRAM with spares and faults

module bdf_tb_sram #(
    parameter integer ADDR_WIDTH   = 6,
    parameter integer DATA_WIDTH   = 8,
    parameter integer COL_MUX      = 1,
    parameter integer READ_LATENCY = 1,
    parameter integer SPARE_ROWS   = 1,
    parameter integer SPARE_COLS   = 1
) (
    input wire clk,

    input  wire                  mem_ce,
    input  wire                  mem_we,
    input  wire [ADDR_WIDTH-1:0] mem_addr,
    input  wire [DATA_WIDTH-1:0] mem_wdata,
    output reg  [DATA_WIDTH-1:0] mem_rdata,

    input wire [((SPARE_ROWS > 0) ? SPARE_ROWS : 1)-1:0] mem_row_repair_en,
    input wire [((SPARE_ROWS > 0) ? SPARE_ROWS : 1)*(ADDR_WIDTH-((COL_MUX == 8) ? 3 : (COL_MUX == 4) ? 2 : (COL_MUX == 2) ? 1 : 0))-1:0] mem_row_repair_addr,
    input wire [((SPARE_COLS > 0) ? SPARE_COLS : 1)-1:0] mem_col_repair_en,
    input wire [((SPARE_COLS > 0) ? SPARE_COLS : 1)*7-1:0] mem_col_repair_bit
);

  localparam integer MUX_BITS = (COL_MUX == 8) ? 3 : (COL_MUX == 4) ? 2 : (COL_MUX == 2) ? 1 : 0;
  localparam integer ROW_WIDTH = ADDR_WIDTH - MUX_BITS;
  localparam integer ROWS = 1 << ROW_WIDTH;
  localparam integer ARRAY_ROWS = ROWS + SPARE_ROWS;
  localparam integer ARRAY_BITS = DATA_WIDTH + SPARE_COLS;
  localparam integer ARRAY_WORDS = ARRAY_ROWS * COL_MUX;
  localparam integer COL_BIT_WIDTH = 7;

  // Fault table
  localparam integer FAULT_SLOTS = 8;
  localparam integer KIND_WIDTH = 4;
  localparam integer ROW_FIELD_WIDTH = 16;
  localparam integer COLUMN_FIELD_WIDTH = 11;
  localparam integer ADDR_FIELD_WIDTH = 16;

  // Fault kinds, in the order of the Python SRAM model's kinds
  localparam [3:0] FAULT_STUCK_AT = 4'd1;
  localparam [3:0] FAULT_TRANSITION_UP = 4'd2;
  localparam [3:0] FAULT_TRANSITION_DOWN = 4'd3;
  localparam [3:0] FAULT_READ_DESTRUCTIVE = 4'd4;
  localparam [3:0] FAULT_STUCK_ROW = 4'd5;
  localparam [3:0] FAULT_STUCK_COLUMN = 4'd6;
  localparam [3:0] FAULT_DECODER_NONE = 4'd7;
  localparam [3:0] FAULT_DECODER_OTHER = 4'd8;
  localparam [3:0] FAULT_DECODER_MULTI = 4'd9;
  localparam [3:0] FAULT_INVERSION = 4'd10;
  localparam [3:0] FAULT_IDEMPOTENT = 4'd11;
  localparam [3:0] FAULT_STATE = 4'd12;

  // Array words, index array row * COL_MUX + mux position
  reg [ARRAY_BITS-1:0] array_words[0:ARRAY_WORDS-1];

  // Fault slots, written by the testbench between runs
  reg [FAULT_SLOTS*KIND_WIDTH-1:0] fault_kind;
  reg [FAULT_SLOTS*ROW_FIELD_WIDTH-1:0] fault_row;
  reg [FAULT_SLOTS*COLUMN_FIELD_WIDTH-1:0] fault_column;
  reg [FAULT_SLOTS*ROW_FIELD_WIDTH-1:0] fault_aggressor_row;
  reg [FAULT_SLOTS*COLUMN_FIELD_WIDTH-1:0] fault_aggressor_column;
  reg [FAULT_SLOTS*ADDR_FIELD_WIDTH-1:0] fault_address;
  reg [FAULT_SLOTS*ADDR_FIELD_WIDTH-1:0] fault_target;
  reg [FAULT_SLOTS-1:0] fault_trigger;
  reg [FAULT_SLOTS-1:0] fault_value;

  // Array fill, taken on each rising edge of fill_request
  reg fill_request;
  reg fill_value;

  // Access counters and input check results
  reg [31:0] read_count;
  reg [31:0] write_count;
  reg [31:0] error_count;

  reg [DATA_WIDTH-1:0] read_word_value;
  reg read_now;
  reg read_stage_q;
  reg [DATA_WIDTH-1:0] read_stage_data_q;

  integer fill_index;

  initial begin
    fault_kind = {FAULT_SLOTS * KIND_WIDTH{1'b0}};
    fault_row = {FAULT_SLOTS * ROW_FIELD_WIDTH{1'b0}};
    fault_column = {FAULT_SLOTS * COLUMN_FIELD_WIDTH{1'b0}};
    fault_aggressor_row = {FAULT_SLOTS * ROW_FIELD_WIDTH{1'b0}};
    fault_aggressor_column = {FAULT_SLOTS * COLUMN_FIELD_WIDTH{1'b0}};
    fault_address = {FAULT_SLOTS * ADDR_FIELD_WIDTH{1'b0}};
    fault_target = {FAULT_SLOTS * ADDR_FIELD_WIDTH{1'b0}};
    fault_trigger = {FAULT_SLOTS{1'b0}};
    fault_value = {FAULT_SLOTS{1'b0}};
    fill_request = 1'b0;
    fill_value = 1'b0;
    read_count = 32'd0;
    write_count = 32'd0;
    error_count = 32'd0;
    read_stage_q = 1'b0;
  end

  // Slot fields
  function [KIND_WIDTH-1:0] slot_kind;
    input integer slot;
    begin
      slot_kind = fault_kind[slot*KIND_WIDTH+:KIND_WIDTH];
    end
  endfunction

  function integer slot_row;
    input integer slot;
    begin
      slot_row = {16'd0, fault_row[slot*ROW_FIELD_WIDTH+:ROW_FIELD_WIDTH]};
    end
  endfunction

  function integer slot_column;
    input integer slot;
    begin
      slot_column = {21'd0, fault_column[slot*COLUMN_FIELD_WIDTH+:COLUMN_FIELD_WIDTH]};
    end
  endfunction

  function integer slot_aggressor_row;
    input integer slot;
    begin
      slot_aggressor_row = {16'd0, fault_aggressor_row[slot*ROW_FIELD_WIDTH+:ROW_FIELD_WIDTH]};
    end
  endfunction

  function integer slot_aggressor_column;
    input integer slot;
    begin
      slot_aggressor_column = {
        21'd0, fault_aggressor_column[slot*COLUMN_FIELD_WIDTH+:COLUMN_FIELD_WIDTH]
      };
    end
  endfunction

  function integer slot_address;
    input integer slot;
    begin
      slot_address = {16'd0, fault_address[slot*ADDR_FIELD_WIDTH+:ADDR_FIELD_WIDTH]};
    end
  endfunction

  function integer slot_target;
    input integer slot;
    begin
      slot_target = {16'd0, fault_target[slot*ADDR_FIELD_WIDTH+:ADDR_FIELD_WIDTH]};
    end
  endfunction

  // Array word and bit of a cell (row, column)
  function integer cell_word;
    input integer row;
    input integer column;
    begin
      cell_word = row * COL_MUX + column % COL_MUX;
    end
  endfunction

  function integer cell_bit;
    input integer column;
    begin
      cell_bit = column / COL_MUX;
    end
  endfunction

  // Cells of a word held at 0 and at 1, a 1 winning over a 0
  function [ARRAY_BITS-1:0] stuck_mask;
    input integer word;
    input value;
    integer slot;
    begin
      stuck_mask = {ARRAY_BITS{1'b0}};
      for (slot = 0; slot < FAULT_SLOTS; slot = slot + 1) begin
        if (fault_value[slot] == value) begin
          case (slot_kind(
              slot
          ))
            FAULT_STUCK_AT: begin
              if (cell_word(slot_row(slot), slot_column(slot)) == word) begin
                stuck_mask[cell_bit(slot_column(slot))] = 1'b1;
              end
            end
            FAULT_STUCK_ROW: begin
              if (word / COL_MUX == slot_row(slot)) begin
                stuck_mask = {ARRAY_BITS{1'b1}};
              end
            end
            FAULT_STUCK_COLUMN: begin
              if (word % COL_MUX == slot_column(slot) % COL_MUX) begin
                stuck_mask[cell_bit(slot_column(slot))] = 1'b1;
              end
            end
            default: ;
          endcase
        end
      end
    end
  endfunction

  // Cells of a word with one kind of single-cell fault
  function [ARRAY_BITS-1:0] cell_mask;
    input integer word;
    input [3:0] kind;
    integer slot;
    begin
      cell_mask = {ARRAY_BITS{1'b0}};
      for (slot = 0; slot < FAULT_SLOTS; slot = slot + 1) begin
        if (slot_kind(slot) == kind && cell_word(slot_row(slot), slot_column(slot)) == word) begin
          cell_mask[cell_bit(slot_column(slot))] = 1'b1;
        end
      end
    end
  endfunction

  // Stored word with its stuck cells applied
  function [ARRAY_BITS-1:0] enforced;
    input integer word;
    input [ARRAY_BITS-1:0] value;
    reg [ARRAY_BITS-1:0] ones;
    begin
      ones = stuck_mask(word, 1'b1);
      enforced = (value & ~(stuck_mask(word, 1'b0) & ~ones)) | ones;
    end
  endfunction

  function [ARRAY_BITS-1:0] word_value;
    input integer word;
    begin
      word_value = enforced(word, array_words[word]);
    end
  endfunction

  task force_bit;
    input integer word;
    input integer bit_index;
    input value;
    reg [ARRAY_BITS-1:0] current;
    begin
      current = word_value(word);
      current[bit_index] = value;
      array_words[word] = enforced(word, current);
    end
  endtask

  // Decoder fault at an address, or -1
  function integer decoder_slot;
    input integer address;
    integer slot;
    begin
      decoder_slot = -1;
      for (slot = FAULT_SLOTS - 1; slot >= 0; slot = slot - 1) begin
        if ((slot_kind(
                slot
            ) == FAULT_DECODER_NONE || slot_kind(
                slot
            ) == FAULT_DECODER_OTHER || slot_kind(
                slot
            ) == FAULT_DECODER_MULTI) && slot_address(
                slot
            ) == address) begin
          decoder_slot = slot;
        end
      end
    end
  endfunction

  // Array row of an address under the row repair, lowest spare first
  function integer array_row;
    input integer address;
    integer index;
    reg [ROW_WIDTH-1:0] row;
    begin
      array_row = address >> MUX_BITS;
      for (index = SPARE_ROWS - 1; index >= 0; index = index - 1) begin
        row = mem_row_repair_addr[index*ROW_WIDTH+:ROW_WIDTH];
        if (mem_row_repair_en[index] && {{(32 - ROW_WIDTH) {1'b0}}, row} == address >> MUX_BITS)
        begin
          array_row = ROWS + index;
        end
      end
    end
  endfunction

  // Array bit of a data bit under the column repair
  // A spare whose bit is past the word or already taken by a lower spare is ignored.
  function integer array_bit;
    input integer data_bit;
    integer index;
    integer other;
    reg [COL_BIT_WIDTH-1:0] replaced;
    reg [COL_BIT_WIDTH-1:0] lower;
    reg taken;
    begin
      array_bit = data_bit;
      for (index = SPARE_COLS - 1; index >= 0; index = index - 1) begin
        replaced = mem_col_repair_bit[index*COL_BIT_WIDTH+:COL_BIT_WIDTH];
        taken = 1'b0;
        for (other = 0; other < index; other = other + 1) begin
          lower = mem_col_repair_bit[other*COL_BIT_WIDTH+:COL_BIT_WIDTH];
          if (mem_col_repair_en[other] && lower == replaced) begin
            taken = 1'b1;
          end
        end
        if (mem_col_repair_en[index] && !taken && {25'd0, replaced} == data_bit) begin
          array_bit = DATA_WIDTH + index;
        end
      end
    end
  endfunction

  // Words that an address selects, count 0 to 2
  task accessed;
    input integer address;
    output integer first;
    output integer second;
    output integer count;
    integer slot;
    integer own;
    integer target;
    begin
      own = array_row(address) * COL_MUX + address % COL_MUX;
      first = own;
      second = own;
      count = 1;
      slot = decoder_slot(address);
      if (slot >= 0 && own < ROWS * COL_MUX) begin
        target = slot_target(slot);
        case (slot_kind(
            slot
        ))
          FAULT_DECODER_NONE:  count = 0;
          FAULT_DECODER_OTHER: first = target;
          default: begin
            second = target;
            count  = 2;
          end
        endcase
      end
    end
  endtask

  // Couple one word's transitions into their victims
  task couple;
    input integer word;
    input [ARRAY_BITS-1:0] changed;
    input [ARRAY_BITS-1:0] now_value;
    integer slot;
    integer bit_index;
    integer victim;
    integer victim_bit;
    reg [ARRAY_BITS-1:0] victim_value;
    begin
      for (slot = 0; slot < FAULT_SLOTS; slot = slot + 1) begin
        if ((slot_kind(
                slot
            ) == FAULT_INVERSION || slot_kind(
                slot
            ) == FAULT_IDEMPOTENT) && cell_word(
                slot_aggressor_row(slot), slot_aggressor_column(slot)
            ) == word) begin
          bit_index = cell_bit(slot_aggressor_column(slot));
          victim = cell_word(slot_row(slot), slot_column(slot));
          victim_bit = cell_bit(slot_column(slot));
          if (changed[bit_index] && now_value[bit_index] == fault_trigger[slot]) begin
            if (slot_kind(slot) == FAULT_INVERSION) begin
              victim_value = word_value(victim);
              force_bit(victim, victim_bit, !victim_value[victim_bit]);
            end else begin
              force_bit(victim, victim_bit, fault_value[slot]);
            end
          end
        end
      end
    end
  endtask

  task hold_states;
    integer slot;
    reg [ARRAY_BITS-1:0] aggressor;
    begin
      for (slot = 0; slot < FAULT_SLOTS; slot = slot + 1) begin
        if (slot_kind(slot) == FAULT_STATE) begin
          aggressor = word_value(cell_word(slot_aggressor_row(slot), slot_aggressor_column(slot)));
          if (aggressor[cell_bit(slot_aggressor_column(slot))] == fault_trigger[slot]) begin
            force_bit(cell_word(slot_row(slot), slot_column(slot)), cell_bit(slot_column(slot)),
                      fault_value[slot]);
          end
        end
      end
    end
  endtask

  // Write one word through the repair and the faults
  task write_word;
    input integer address;
    input [DATA_WIDTH-1:0] data;
    integer first;
    integer second;
    integer count;
    integer index;
    integer word;
    integer bit_index;
    reg [ARRAY_BITS-1:0] old_value;
    reg [ARRAY_BITS-1:0] new_value;
    begin
      accessed(address, first, second, count);
      for (index = 0; index < count; index = index + 1) begin
        word = (index == 0) ? first : second;
        old_value = word_value(word);
        new_value = old_value;
        for (bit_index = 0; bit_index < DATA_WIDTH; bit_index = bit_index + 1) begin
          new_value[array_bit(bit_index)] = data[bit_index];
        end

        // Block the transitions that a transition fault forbids
        new_value = new_value & ~(cell_mask(word, FAULT_TRANSITION_UP) & ~old_value);
        new_value = new_value | (cell_mask(word, FAULT_TRANSITION_DOWN) & old_value);
        array_words[word] = enforced(word, new_value);
        new_value = array_words[word];
        couple(word, old_value ^ new_value, new_value);
      end
      hold_states;
    end
  endtask

  // Read one word through the repair and the faults
  task read_word;
    input integer address;
    output [DATA_WIDTH-1:0] data;
    integer first;
    integer second;
    integer count;
    integer slot;
    integer bit_index;
    reg [ARRAY_BITS-1:0] first_value;
    reg [ARRAY_BITS-1:0] second_value;
    reg [ARRAY_BITS-1:0] flips;
    reg [DATA_WIDTH-1:0] other;
    reg flipped;
    begin
      accessed(address, first, second, count);
      slot = decoder_slot(address);
      if (count == 0) begin
        data = {DATA_WIDTH{fault_value[slot]}};
      end else begin
        first_value  = word_value(first);
        second_value = word_value(second);
        for (bit_index = 0; bit_index < DATA_WIDTH; bit_index = bit_index + 1) begin
          data[bit_index]  = first_value[array_bit(bit_index)];
          other[bit_index] = second_value[array_bit(bit_index)];
        end
        if (count == 2) begin
          data = fault_value[slot] ? (data | other) : (data & other);
        end

        // Flip the deceptive read destructive cells after the read
        flipped = 1'b0;
        flips   = cell_mask(first, FAULT_READ_DESTRUCTIVE);
        if (flips != {ARRAY_BITS{1'b0}}) begin
          array_words[first] = enforced(first, first_value ^ flips);
          flipped = 1'b1;
        end
        flips = cell_mask(second, FAULT_READ_DESTRUCTIVE);
        if (count == 2 && flips != {ARRAY_BITS{1'b0}}) begin
          array_words[second] = enforced(second, word_value(second) ^ flips);
          flipped = 1'b1;
        end
        if (flipped) begin
          hold_states;
        end
      end
    end
  endtask

  // Flag unknown or out-of-range inputs of an access
  task check_inputs;
    integer index;
    reg [COL_BIT_WIDTH-1:0] replaced;
    begin
      if (^{mem_ce, mem_we, mem_addr} === 1'bx || (mem_we && ^mem_wdata === 1'bx)) begin
        error_count = error_count + 32'd1;
        $display("%m: access with unknown control, address or data at %0t", $time);
      end
      if (^{mem_row_repair_en, mem_col_repair_en} === 1'bx) begin
        error_count = error_count + 32'd1;
        $display("%m: access with unknown repair enables at %0t", $time);
      end
      for (index = 0; index < SPARE_ROWS; index = index + 1) begin
        if (mem_row_repair_en[index] && ^mem_row_repair_addr[index*ROW_WIDTH+:ROW_WIDTH] === 1'bx)
        begin
          error_count = error_count + 32'd1;
          $display("%m: spare row %0d enabled with an unknown row at %0t", index, $time);
        end
      end
      for (index = 0; index < SPARE_COLS; index = index + 1) begin
        replaced = mem_col_repair_bit[index*COL_BIT_WIDTH+:COL_BIT_WIDTH];
        if (mem_col_repair_en[index] && !({25'd0, replaced} < DATA_WIDTH)) begin
          error_count = error_count + 32'd1;
          $display("%m: spare column %0d enabled for bit %0d of %0d at %0t", index, replaced,
                   DATA_WIDTH, $time);
        end
      end
    end
  endtask

  // Fill the array for the testbench
  always @(posedge fill_request) begin
    for (fill_index = 0; fill_index < ARRAY_WORDS; fill_index = fill_index + 1) begin
      array_words[fill_index] = {ARRAY_BITS{fill_value}};
    end
  end

  // Perform one access and present its data after READ_LATENCY edges
  always @(posedge clk) begin
    read_now = 1'b0;
    if (mem_ce !== 1'b0) begin
      check_inputs;
    end
    if (mem_ce === 1'b1 && mem_we === 1'b1) begin
      write_count = write_count + 32'd1;
      write_word({{(32 - ADDR_WIDTH) {1'b0}}, mem_addr}, mem_wdata);
    end else if (mem_ce === 1'b1 && mem_we === 1'b0) begin
      read_count = read_count + 32'd1;
      read_word({{(32 - ADDR_WIDTH) {1'b0}}, mem_addr}, read_word_value);
      read_now = 1'b1;
    end

    if (READ_LATENCY == 1) begin
      if (read_now) begin
        mem_rdata <= read_word_value;
      end
    end else begin
      read_stage_q <= read_now;
      if (read_now) begin
        read_stage_data_q <= read_word_value;
      end
      if (read_stage_q) begin
        mem_rdata <= read_stage_data_q;
      end
    end
  end

endmodule
