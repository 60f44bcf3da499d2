// Seed, static mask and test point tables

module bdf_regfile_tables #(
    parameter integer NUM_CHAINS   = 32,
    parameter integer PRPG_WIDTH   = 32,
    parameter integer NUM_SESSIONS = 4,
    parameter integer NUM_SEEDS    = 8,
    parameter integer NUM_TP_CTRL  = 16,
    parameter integer NUM_TP_OBS   = 16,
    parameter integer TP_CTRL_BITS = (NUM_TP_CTRL > 0) ? NUM_TP_CTRL : 1,
    parameter integer TP_OBS_BITS  = (NUM_TP_OBS > 0) ? NUM_TP_OBS : 1
) (
    input wire clk,
    input wire rst_n,

    input wire        seed_write,
    input wire        mask_write,
    input wire        tp_ctrl_write,
    input wire        tp_obs_write,
    input wire [ 6:0] write_address,
    input wire [31:0] write_data,
    input wire [31:0] write_mask,

    input  wire [ 6:0] read_address,
    output wire [31:0] seed_read_data,
    output wire [31:0] mask_read_data,
    output wire [31:0] tp_ctrl_read_data,
    output wire [31:0] tp_obs_read_data,

    input wire [2:0] seq_sess_sel,
    input wire [5:0] seq_seed_index,

    output reg  [  PRPG_WIDTH-1:0] rf_seed,
    output wire [  NUM_CHAINS-1:0] rf_static_mask,
    output reg  [TP_CTRL_BITS-1:0] rf_tp_ctrl,
    output reg  [ TP_OBS_BITS-1:0] rf_tp_obs
);

  localparam integer MAX_SEEDS = 64;
  localparam integer MAX_SESSIONS = 8;
  localparam integer MAX_MASK_WORDS = 16;
  localparam integer MAX_TP_WORDS = 8;
  localparam [63:0] SEED_BITS = {64{1'b1}} >> (64 - PRPG_WIDTH);

  // Mask of the bits of word 'word' in a table of 'width' bits
  function [31:0] word_bits;
    input integer width;
    input integer word;
    begin
      if (width >= 32 * word + 32) word_bits = 32'hFFFF_FFFF;
      else if (width <= 32 * word) word_bits = 32'd0;
      else word_bits = {32{1'b1}} >> (32 * word + 32 - width);
    end
  endfunction

  genvar entry;
  genvar half;

  // Seed table, padded to 64 entries of two words
  wire [MAX_SEEDS*64-1:0] seed_bus;

  generate
    for (entry = 0; entry < MAX_SEEDS; entry = entry + 1) begin : g_seed
      for (half = 0; half < 2; half = half + 1) begin : g_half
        localparam [31:0] MASK = SEED_BITS[32*half+:32];
        localparam integer ADDRESS = 2 * entry + half;

        if (entry < NUM_SEEDS && MASK != 32'd0) begin : g_stored
          reg [31:0] word_q;

          // Write the strobed bytes of the seed
          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              word_q <= 32'd0;
            end else if (seed_write && write_address == ADDRESS[6:0]) begin
              word_q <= ((word_q & ~write_mask) | (write_data & write_mask)) & MASK;
            end
          end

          assign seed_bus[ADDRESS*32+:32] = word_q;
        end else begin : g_empty
          assign seed_bus[ADDRESS*32+:32] = 32'd0;
        end
      end
    end
  endgenerate

  assign seed_read_data = seed_bus[{read_address, 5'd0}+:32];

  // Static chain mask, padded to 16 words
  wire [MAX_MASK_WORDS*32-1:0] mask_bus;

  generate
    for (entry = 0; entry < MAX_MASK_WORDS; entry = entry + 1) begin : g_mask
      localparam [31:0] MASK = word_bits(NUM_CHAINS, entry);

      if (MASK != 32'd0) begin : g_stored
        reg [31:0] word_q;

        // Write the strobed bytes of the mask word
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            word_q <= 32'd0;
          end else if (mask_write && write_address[3:0] == entry) begin
            word_q <= ((word_q & ~write_mask) | (write_data & write_mask)) & MASK;
          end
        end

        assign mask_bus[entry*32+:32] = word_q;
      end else begin : g_empty
        assign mask_bus[entry*32+:32] = 32'd0;
      end
    end
  endgenerate

  assign mask_read_data = mask_bus[{read_address[3:0], 5'd0}+:32];
  assign rf_static_mask = mask_bus[NUM_CHAINS-1:0];

  // Test point enables, padded to eight sessions of eight words
  wire [MAX_SESSIONS*MAX_TP_WORDS*32-1:0] tp_ctrl_bus;
  wire [MAX_SESSIONS*MAX_TP_WORDS*32-1:0] tp_obs_bus;

  generate
    for (entry = 0; entry < MAX_SESSIONS * MAX_TP_WORDS; entry = entry + 1) begin : g_tp
      localparam integer SESSION = entry / MAX_TP_WORDS;
      localparam integer WORD = entry % MAX_TP_WORDS;
      localparam [31:0] CTRL_MASK = (SESSION < NUM_SESSIONS) ? word_bits(NUM_TP_CTRL, WORD) : 32'd0;
      localparam [31:0] OBS_MASK = (SESSION < NUM_SESSIONS) ? word_bits(NUM_TP_OBS, WORD) : 32'd0;
      localparam [5:0] ADDRESS = entry;

      if (CTRL_MASK != 32'd0) begin : g_ctrl
        reg [31:0] word_q;

        // Write the strobed bytes of the control point word
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            word_q <= 32'd0;
          end else if (tp_ctrl_write && {write_address[6:4], write_address[2:0]} == ADDRESS) begin
            word_q <= ((word_q & ~write_mask) | (write_data & write_mask)) & CTRL_MASK;
          end
        end

        assign tp_ctrl_bus[entry*32+:32] = word_q;
      end else begin : g_ctrl_empty
        assign tp_ctrl_bus[entry*32+:32] = 32'd0;
      end

      if (OBS_MASK != 32'd0) begin : g_obs
        reg [31:0] word_q;

        // Write the strobed bytes of the observe point word
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            word_q <= 32'd0;
          end else if (tp_obs_write && {write_address[6:4], write_address[2:0]} == ADDRESS) begin
            word_q <= ((word_q & ~write_mask) | (write_data & write_mask)) & OBS_MASK;
          end
        end

        assign tp_obs_bus[entry*32+:32] = word_q;
      end else begin : g_obs_empty
        assign tp_obs_bus[entry*32+:32] = 32'd0;
      end
    end
  endgenerate

  assign tp_ctrl_read_data = tp_ctrl_bus[{read_address[6:4], read_address[2:0], 5'd0}+:32];
  assign tp_obs_read_data  = tp_obs_bus[{read_address[6:4], read_address[2:0], 5'd0}+:32];

  // Select the seed and test points the sequencer asks for
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rf_seed    <= {PRPG_WIDTH{1'b0}};
      rf_tp_ctrl <= {TP_CTRL_BITS{1'b0}};
      rf_tp_obs  <= {TP_OBS_BITS{1'b0}};
    end else begin
      rf_seed    <= seed_bus[{seq_seed_index, 6'd0}+:PRPG_WIDTH];
      rf_tp_ctrl <= tp_ctrl_bus[{seq_sess_sel, 8'd0}+:TP_CTRL_BITS];
      rf_tp_obs  <= tp_obs_bus[{seq_sess_sel, 8'd0}+:TP_OBS_BITS];
    end
  end

endmodule
