// Memory result windows

module bdf_regfile_mem #(
    parameter integer NUM_MEMS       = 4,
    parameter integer MEM_INDEX_BITS = 4
) (
    input wire clk,
    input wire rst_n,

    input wire        write_enable,
    input wire [ 6:0] write_address,
    input wire [31:0] write_data,
    input wire [31:0] write_mask,

    input  wire [ 6:0] read_address,
    output wire [31:0] read_data,

    input wire seq_res_clear,

    input  wire [MEM_INDEX_BITS-1:0] mb_win_rd_index,
    input  wire [               2:0] mb_win_rd_word,
    output reg  [              31:0] rf_win_rdata,
    input  wire                      mb_win_we,
    input  wire [MEM_INDEX_BITS-1:0] mb_win_wr_index,
    input  wire [               2:0] mb_win_wr_word,
    input  wire [              31:0] mb_win_wdata
);

  `include "bdf_regmap.vh"
  `include "bdf_mbist_defs.vh"

  localparam integer MAX_MEMS = 16;
  localparam integer WORDS = RM_MEM_WORDS;
  localparam integer WINDOW_BITS = WORDS * MB_WORD_WIDTH;

  localparam [2:0] W_STATUS = RM_MEM_STATUS[4:2];
  localparam [2:0] W_FIRST_FAIL = RM_MEM_FIRST_FAIL[4:2];
  localparam [2:0] W_SHADOW_ROWS_LO = RM_MEM_SHADOW_ROWS_LO[4:2];
  localparam [2:0] W_SHADOW_ROWS_HI = RM_MEM_SHADOW_ROWS_HI[4:2];
  localparam [2:0] W_SHADOW_COLS = RM_MEM_SHADOW_COLS[4:2];
  localparam [2:0] W_APPLIED_ROWS_LO = RM_MEM_APPLIED_ROWS_LO[4:2];
  localparam [2:0] W_APPLIED_ROWS_HI = RM_MEM_APPLIED_ROWS_HI[4:2];
  localparam [2:0] W_APPLIED_COLS = RM_MEM_APPLIED_COLS[4:2];

  // Field masks of each word
  localparam [31:0] FIELD_STATUS =
      (((32'd1 << MB_STATUS_WIDTH) - 1) << MB_SEG_STATUS_LSB) |
      (((32'd1 << MB_FAIL_COUNT_WIDTH) - 1) << MB_SEG_FAIL_COUNT_LSB);
  localparam [31:0] FIELD_FIRST_FAIL =
      (((32'd1 << MB_LOG_ADDR_WIDTH) - 1) << MB_LOG_ADDR_LSB) |
      (((32'd1 << MB_BIT_INDEX_WIDTH) - 1) << MB_LOG_BIT_LSB) |
      (((32'd1 << MB_ELEMENT_WIDTH) - 1) << MB_LOG_ELEMENT_LSB) |
      (((32'd1 << MB_BACKGROUND_WIDTH) - 1) << MB_LOG_BACKGROUND_LSB) |
      (32'd1 << MB_LOG_VALID_BIT);
  localparam [31:0] FIELD_ROWS = 32'hFFFF_FFFF;
  localparam integer COLS_LSB = MB_COL_FIELD_LSB - 2 * MB_WORD_WIDTH;
  localparam integer ROW_VALID_LSB = MB_ROW_VALID_LSB - 2 * MB_WORD_WIDTH;
  localparam integer COL_VALID_LSB = MB_COL_VALID_LSB - 2 * MB_WORD_WIDTH;
  localparam [31:0] FIELD_COLS =
      (((32'd1 << MB_BIT_INDEX_WIDTH) - 1) << COLS_LSB) |
      (((32'd1 << MB_BIT_INDEX_WIDTH) - 1) << (COLS_LSB + MB_COL_FIELD_STRIDE)) |
      (((32'd1 << MB_MAX_SPARE_ROWS) - 1) << ROW_VALID_LSB) |
      (((32'd1 << MB_MAX_SPARE_COLS) - 1) << COL_VALID_LSB);

  function [31:0] word_mask;
    input [2:0] word;
    begin
      case (word)
        W_STATUS: word_mask = FIELD_STATUS;
        W_FIRST_FAIL: word_mask = FIELD_FIRST_FAIL;
        W_SHADOW_ROWS_LO, W_SHADOW_ROWS_HI, W_APPLIED_ROWS_LO, W_APPLIED_ROWS_HI:
        word_mask = FIELD_ROWS;
        W_SHADOW_COLS, W_APPLIED_COLS: word_mask = FIELD_COLS;
        default: word_mask = 32'd0;
      endcase
    end
  endfunction

  // Storage, padded to sixteen windows
  wire [MAX_MEMS*WINDOW_BITS-1:0] window_bus;

  genvar memory;
  genvar word_index;
  generate
    for (memory = 0; memory < MAX_MEMS; memory = memory + 1) begin : g_memory
      for (word_index = 0; word_index < WORDS; word_index = word_index + 1) begin : g_word
        localparam [31:0] MASK = word_mask(word_index[2:0]);
        localparam integer ADDRESS = memory * WORDS + word_index;
        localparam [MEM_INDEX_BITS-1:0] INDEX = memory;
        localparam [2:0] WORD = word_index;
        localparam CLEARED = (WORD == W_STATUS) || (WORD == W_FIRST_FAIL);

        if (memory < NUM_MEMS) begin : g_stored
          reg [31:0] word_q;

          wire controller_hit = mb_win_we && (mb_win_wr_index == INDEX) && (mb_win_wr_word == WORD);
          wire master_hit = write_enable && (write_address == ADDRESS[6:0]);
          wire [31:0] controller_value = controller_hit ? mb_win_wdata : word_q;
          wire [31:0] master_value = (controller_value & ~write_mask) | (write_data & write_mask);

          // Apply the controller write and then the master write
          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              word_q <= 32'd0;
            end else if (CLEARED && seq_res_clear) begin
              word_q <= 32'd0;
            end else if (controller_hit || master_hit) begin
              word_q <= (master_hit ? master_value : controller_value) & MASK;
            end
          end

          assign window_bus[ADDRESS*32+:32] = word_q;
        end else begin : g_empty
          assign window_bus[ADDRESS*32+:32] = 32'd0;
        end
      end
    end
  endgenerate

  // Read port of the masters
  assign read_data = window_bus[{read_address, 5'd0}+:32];

  // Read port of the controller
  wire [6:0] controller_address;

  generate
    if (MEM_INDEX_BITS >= 4) begin : g_index_full
      assign controller_address = {mb_win_rd_index[3:0], mb_win_rd_word};
      if (MEM_INDEX_BITS > 4) begin : g_index_unused
        wire unused_index = ^mb_win_rd_index[MEM_INDEX_BITS-1:4];
      end
    end else begin : g_index_narrow
      assign controller_address = {{(4 - MEM_INDEX_BITS) {1'b0}}, mb_win_rd_index, mb_win_rd_word};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rf_win_rdata <= 32'd0;
    end else begin
      rf_win_rdata <= window_bus[{controller_address, 5'd0}+:32];
    end
  end

endmodule
