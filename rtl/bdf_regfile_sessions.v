// Session list

module bdf_regfile_sessions #(
    parameter integer NUM_SESSIONS = 4,
    parameter integer PRPG_WIDTH   = 32
) (
    input wire clk,
    input wire rst_n,

    input wire        write_enable,
    input wire [ 6:0] write_address,
    input wire [31:0] write_data,
    input wire [31:0] write_mask,

    input  wire [ 6:0] read_address,
    output wire [31:0] read_data,

    input wire [2:0] seq_sess_sel,

    output reg [           1:0] rf_sess_mode,
    output reg [           7:0] rf_sess_domains,
    output reg [           2:0] rf_sess_fill,
    output reg                  rf_sess_dyn_mask,
    output reg [           6:0] rf_sess_init,
    output reg [          23:0] rf_sess_patterns,
    output reg [          23:0] rf_sess_reseed,
    output reg [          23:0] rf_sess_checkpoint,
    output reg [           5:0] rf_sess_seed_base,
    output reg [           9:0] rf_sess_golden_base,
    output reg [          15:0] rf_sess_pulse_count,
    output reg [          31:0] rf_sess_pulse_start,
    output reg [PRPG_WIDTH-1:0] rf_sess_mask_seed,
    output reg [         127:0] rf_sess_xslice,
    output reg [           2:0] rf_sess_diag_session,
    output reg [          15:0] rf_sess_diag_interval,
    output reg [           1:0] rf_sess_mem_mode,
    output reg [           3:0] rf_sess_mem_algorithm,
    output reg [           3:0] rf_sess_mem_backgrounds,
    output reg [          15:0] rf_sess_mem_set
);

  `include "bdf_regmap.vh"

  localparam integer MAX_SESSIONS = 8;
  localparam integer MAX_DOMAINS = 8;
  localparam integer WORD_BITS = $clog2(RM_SESSION_STRIDE / 4);
  localparam integer WORDS = 1 << WORD_BITS;
  localparam integer ENTRY_BITS = 32 * WORDS;

  localparam [3:0] W_CTRL = RM_SESS_CTRL[5:2];
  localparam [3:0] W_PATTERNS = RM_SESS_PATTERNS[5:2];
  localparam [3:0] W_RESEED = RM_SESS_RESEED[5:2];
  localparam [3:0] W_CHECKPOINT = RM_SESS_CHECKPOINT[5:2];
  localparam [3:0] W_BASES = RM_SESS_BASES[5:2];
  localparam [3:0] W_PULSE_COUNT = RM_SESS_PULSE_COUNT[5:2];
  localparam [3:0] W_PULSE_START = RM_SESS_PULSE_START[5:2];
  localparam [3:0] W_MASK_SEED_LO = RM_SESS_MASK_SEED_LO[5:2];
  localparam [3:0] W_MASK_SEED_HI = RM_SESS_MASK_SEED_HI[5:2];
  localparam [3:0] W_XSLICE0 = RM_SESS_XSLICE0[5:2];
  localparam [3:0] W_XSLICE1 = RM_SESS_XSLICE1[5:2];
  localparam [3:0] W_XSLICE2 = RM_SESS_XSLICE2[5:2];
  localparam [3:0] W_XSLICE3 = RM_SESS_XSLICE3[5:2];
  localparam [3:0] W_DIAG = RM_SESS_DIAG[5:2];
  localparam [3:0] W_MBIST = RM_SESS_MBIST[5:2];
  localparam [3:0] W_MEM_SET = RM_SESS_MEM_SET[5:2];

  // Packed fields of one session, in output order
  localparam integer FIELD_BITS = 330 + PRPG_WIDTH;
  localparam integer SLOT_BITS = 512;

  // Field masks
  localparam [31:0] FIELD_MODE = ((32'd1 << RM_SESS_MODE_WIDTH) - 1) << RM_SESS_MODE_LSB;
  localparam [31:0] FIELD_DOMAINS = ((32'd1 << RM_SESS_DOMAINS_WIDTH) - 1) << RM_SESS_DOMAINS_LSB;
  localparam [31:0] FIELD_FILL = ((32'd1 << RM_SESS_FILL_WIDTH) - 1) << RM_SESS_FILL_LSB;
  localparam [31:0] FIELD_DYN_MASK = 32'd1 << RM_SESS_DYN_MASK_BIT;
  localparam [31:0] FIELD_INIT = ((32'd1 << RM_SESS_INIT_WIDTH) - 1) << RM_SESS_INIT_LSB;
  localparam [31:0] FIELD_COUNT = (32'd1 << RM_COUNT_WIDTH) - 1;
  localparam [31:0] FIELD_SEED_INDEX = ((32'd1 << RM_SEED_INDEX_WIDTH) - 1) << RM_SEED_INDEX_LSB;
  localparam [31:0] FIELD_GOLDEN_INDEX =
      ((32'd1 << RM_GOLDEN_INDEX_WIDTH) - 1) << RM_GOLDEN_INDEX_LSB;
  localparam [31:0] FIELD_XSLICE_ENTRY =
      ((32'd1 << RM_XSLICE_INDEX_WIDTH) - 1) | (32'd1 << RM_XSLICE_VALID_BIT);
  localparam [31:0] FIELD_DIAG_SESSION =
      ((32'd1 << RM_DIAG_SESSION_WIDTH) - 1) << RM_DIAG_SESSION_LSB;
  localparam [63:0] FIELD_DIAG_INTERVAL =
      ((64'd1 << RM_DIAG_INTERVAL_WIDTH) - 1) << RM_DIAG_INTERVAL_LSB;
  localparam [63:0] FIELD_SEED = {64{1'b1}} >> (64 - PRPG_WIDTH);
  localparam [31:0] FIELD_MEM_MODE = ((32'd1 << RM_MBIST_MODE_WIDTH) - 1) << RM_MBIST_MODE_LSB;
  localparam [31:0] FIELD_ALGORITHM =
      ((32'd1 << RM_MBIST_ALGORITHM_WIDTH) - 1) << RM_MBIST_ALGORITHM_LSB;
  localparam [31:0] FIELD_BACKGROUNDS =
      ((32'd1 << RM_MBIST_BACKGROUNDS_WIDTH) - 1) << RM_MBIST_BACKGROUNDS_LSB;
  localparam [31:0] FIELD_MEM_SET = (32'd1 << RM_MEM_SET_WIDTH) - 1;

  function [31:0] word_mask;
    input [3:0] word;
    begin
      case (word)
        W_CTRL: word_mask = FIELD_MODE | FIELD_DOMAINS | FIELD_FILL | FIELD_DYN_MASK | FIELD_INIT;
        W_PATTERNS, W_RESEED, W_CHECKPOINT: word_mask = FIELD_COUNT;
        W_BASES: word_mask = FIELD_SEED_INDEX | FIELD_GOLDEN_INDEX;
        W_PULSE_COUNT: word_mask = (32'd1 << (MAX_DOMAINS * RM_PULSE_COUNT_FIELD)) - 1;
        W_PULSE_START: word_mask = 32'hFFFF_FFFF;
        W_MASK_SEED_LO: word_mask = FIELD_SEED[31:0];
        W_MASK_SEED_HI: word_mask = FIELD_SEED[63:32];
        W_XSLICE0, W_XSLICE1, W_XSLICE2, W_XSLICE3:
        word_mask = FIELD_XSLICE_ENTRY | (FIELD_XSLICE_ENTRY << 16);
        W_DIAG: word_mask = FIELD_DIAG_SESSION | FIELD_DIAG_INTERVAL[31:0];
        W_MBIST: word_mask = FIELD_MEM_MODE | FIELD_ALGORITHM | FIELD_BACKGROUNDS;
        W_MEM_SET: word_mask = FIELD_MEM_SET;
        default: word_mask = 32'd0;
      endcase
    end
  endfunction

  // Storage, padded to eight sessions of sixteen words
  wire [MAX_SESSIONS*ENTRY_BITS-1:0] session_bus;

  genvar session;
  genvar word_index;
  generate
    for (session = 0; session < MAX_SESSIONS; session = session + 1) begin : g_session
      for (word_index = 0; word_index < WORDS; word_index = word_index + 1) begin : g_word
        localparam [31:0] MASK = word_mask(word_index[3:0]);
        localparam integer ADDRESS = session * WORDS + word_index;

        if (session < NUM_SESSIONS && MASK != 32'd0) begin : g_stored
          reg [31:0] word_q;

          // Write the strobed bytes of the defined fields
          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              word_q <= 32'd0;
            end else if (write_enable && write_address == ADDRESS[6:0]) begin
              word_q <= ((word_q & ~write_mask) | (write_data & write_mask)) & MASK;
            end
          end

          assign session_bus[ADDRESS*32+:32] = word_q;
        end else begin : g_empty
          assign session_bus[ADDRESS*32+:32] = 32'd0;
        end
      end
    end
  endgenerate

  // Read port
  assign read_data = session_bus[{read_address, 5'd0}+:32];

  // Gather the fields of each session
  wire [MAX_SESSIONS*SLOT_BITS-1:0] field_bus;

  generate
    for (session = 0; session < MAX_SESSIONS; session = session + 1) begin : g_field
      localparam integer BASE = session * ENTRY_BITS;
      localparam integer CTRL = BASE + W_CTRL * 32;
      localparam integer BASES = BASE + W_BASES * 32;
      localparam integer DIAG = BASE + W_DIAG * 32;
      localparam integer MBIST = BASE + W_MBIST * 32;

      // The mask seed words are adjacent, so the seed is one slice
      assign field_bus[session*SLOT_BITS+:SLOT_BITS] = {
        {(SLOT_BITS - FIELD_BITS) {1'b0}},
        session_bus[CTRL+RM_SESS_MODE_LSB+:RM_SESS_MODE_WIDTH],
        session_bus[CTRL+RM_SESS_DOMAINS_LSB+:RM_SESS_DOMAINS_WIDTH],
        session_bus[CTRL+RM_SESS_FILL_LSB+:RM_SESS_FILL_WIDTH],
        session_bus[CTRL+RM_SESS_DYN_MASK_BIT],
        session_bus[CTRL+RM_SESS_INIT_LSB+:RM_SESS_INIT_WIDTH],
        session_bus[BASE+W_PATTERNS*32+:RM_COUNT_WIDTH],
        session_bus[BASE+W_RESEED*32+:RM_COUNT_WIDTH],
        session_bus[BASE+W_CHECKPOINT*32+:RM_COUNT_WIDTH],
        session_bus[BASES+RM_SEED_INDEX_LSB+:RM_SEED_INDEX_WIDTH],
        session_bus[BASES+RM_GOLDEN_INDEX_LSB+:RM_GOLDEN_INDEX_WIDTH],
        session_bus[BASE+W_PULSE_COUNT*32+:16],
        session_bus[BASE+W_PULSE_START*32+:32],
        session_bus[BASE+W_MASK_SEED_LO*32+:PRPG_WIDTH],
        session_bus[BASE+W_XSLICE0*32+:128],
        session_bus[DIAG+RM_DIAG_SESSION_LSB+:RM_DIAG_SESSION_WIDTH],
        session_bus[DIAG+RM_DIAG_INTERVAL_LSB+:RM_DIAG_INTERVAL_WIDTH],
        session_bus[MBIST+RM_MBIST_MODE_LSB+:RM_MBIST_MODE_WIDTH],
        session_bus[MBIST+RM_MBIST_ALGORITHM_LSB+:RM_MBIST_ALGORITHM_WIDTH],
        session_bus[MBIST+RM_MBIST_BACKGROUNDS_LSB+:RM_MBIST_BACKGROUNDS_WIDTH],
        session_bus[BASE+W_MEM_SET*32+:RM_MEM_SET_WIDTH]
      };

    end
  endgenerate

  // Select the session the sequencer asks for
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rf_sess_mode            <= 2'd0;
      rf_sess_domains         <= 8'd0;
      rf_sess_fill            <= 3'd0;
      rf_sess_dyn_mask        <= 1'b0;
      rf_sess_init            <= 7'd0;
      rf_sess_patterns        <= 24'd0;
      rf_sess_reseed          <= 24'd0;
      rf_sess_checkpoint      <= 24'd0;
      rf_sess_seed_base       <= 6'd0;
      rf_sess_golden_base     <= 10'd0;
      rf_sess_pulse_count     <= 16'd0;
      rf_sess_pulse_start     <= 32'd0;
      rf_sess_mask_seed       <= {PRPG_WIDTH{1'b0}};
      rf_sess_xslice          <= 128'd0;
      rf_sess_diag_session    <= 3'd0;
      rf_sess_diag_interval   <= 16'd0;
      rf_sess_mem_mode        <= 2'd0;
      rf_sess_mem_algorithm   <= 4'd0;
      rf_sess_mem_backgrounds <= 4'd0;
      rf_sess_mem_set         <= 16'd0;
    end else begin
      {rf_sess_mode,
       rf_sess_domains,
       rf_sess_fill,
       rf_sess_dyn_mask,
       rf_sess_init,
       rf_sess_patterns,
       rf_sess_reseed,
       rf_sess_checkpoint,
       rf_sess_seed_base,
       rf_sess_golden_base,
       rf_sess_pulse_count,
       rf_sess_pulse_start,
       rf_sess_mask_seed,
       rf_sess_xslice,
       rf_sess_diag_session,
       rf_sess_diag_interval,
       rf_sess_mem_mode,
       rf_sess_mem_algorithm,
       rf_sess_mem_backgrounds,
       rf_sess_mem_set} <= field_bus[{
        seq_sess_sel, 9'd0
      }+:FIELD_BITS];
    end
  end

endmodule
