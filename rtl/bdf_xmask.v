// X mask

module bdf_xmask #(
    parameter integer NUM_CHAINS    = 32,
    parameter integer MAX_CHAIN_LEN = 256,
    parameter integer PRPG_WIDTH    = 32,
    parameter integer SLICE_BITS    = (MAX_CHAIN_LEN > 2) ? $clog2(MAX_CHAIN_LEN) : 1,

    parameter [1535:0] CHAIN_DOMAIN = 1536'd0
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [NUM_CHAINS-1:0] rf_static_mask,
    input  wire [           1:0] seq_mode,
    input  wire                  seq_dyn_mask,
    input  wire                  seq_scope,
    input  wire [           2:0] seq_scope_domain,
    input  wire [PRPG_WIDTH-1:0] seq_mask_seed,
    input  wire [         127:0] seq_xslice,
    input  wire [PRPG_WIDTH-1:0] prpg_mask_seed,
    input  wire                  shift_lead_w0,
    input  wire                  shift_window_w0,
    input  wire                  shift_topup_clear,
    input  wire                  shift_slice,
    input  wire                  shift_slice_first,
    input  wire [SLICE_BITS-1:0] shift_slice_index,
    output wire [NUM_CHAINS-1:0] xmask_bits
);

  `include "bdf_defs.vh"
  `include "bdf_regmap.vh"
  `include "bdf_poly_table.vh"

  localparam [63:0] POLY_MASK = bdf_poly_mask(PRPG_WIDTH);
  localparam integer RING_WIDTH = PRPG_WIDTH;
  localparam integer ENTRY_BITS = 16;
  localparam integer INDEX_BITS = RM_XSLICE_INDEX_WIDTH;
  localparam [INDEX_BITS-1:0] SLICE_ZERO = {INDEX_BITS{1'b0}};
  localparam [INDEX_BITS-1:0] SLICE_ONE = {{(INDEX_BITS - 1) {1'b0}}, 1'b1};

  // The seed events already mark slice 0, so the first-slice flag is not needed here
  wire unused_slice_first = shift_slice_first;

  // Step the mask LFSR like the ring generator
  `include "bdf_ring_step.vh"

  reg  [       PRPG_WIDTH-1:0] xmask_lfsr_q;
  reg  [       PRPG_WIDTH-1:0] xmask_lfsr_next;
  reg                          xmask_topup_load_q;
  reg                          xmask_listed_q;
  reg                          xmask_top_q;
  reg  [       NUM_CHAINS-1:0] xmask_bits_q;

  wire                         xmask_topup;
  wire                         xmask_bist_load;
  wire [       INDEX_BITS-1:0] xmask_slice_next;
  wire [RM_XSLICE_ENTRIES-1:0] xmask_hit_zero;
  wire [RM_XSLICE_ENTRIES-1:0] xmask_hit_next;
  wire [       NUM_CHAINS-1:0] xmask_sel;
  wire                         xmask_dyn_en;

  // Decode the seed events
  assign xmask_topup = (seq_mode == MODE_TOPUP);
  assign xmask_bist_load = !xmask_topup && (shift_lead_w0 || shift_window_w0);

  // The PRPG updates its mask seed at the clear edge, so the copy is taken one cycle later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xmask_topup_load_q <= 1'b0;
    end else begin
      xmask_topup_load_q <= xmask_topup && shift_topup_clear;
    end
  end

  // Select the next mask LFSR state
  always @* begin
    if (xmask_bist_load) begin
      xmask_lfsr_next = seq_mask_seed;
    end else if (xmask_topup_load_q) begin
      xmask_lfsr_next = prpg_mask_seed;
    end else if (shift_slice) begin
      xmask_lfsr_next = bdf_ring_step(xmask_lfsr_q);
    end else begin
      xmask_lfsr_next = xmask_lfsr_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xmask_lfsr_q <= {PRPG_WIDTH{1'b0}};
    end else begin
      xmask_lfsr_q <= xmask_lfsr_next;
    end
  end

  // The shifter and the top-bit term take the next state, not the register. A top-up seed
  // with INIT_eff of 1 arrives only two cycles before slice 0, and the registered shifter
  // output must already hold PS(M(0)) in the cycle before that slice edge.
  bdf_phase_shifter #(
      .NUM_CHAINS(NUM_CHAINS),
      .PRPG_WIDTH(PRPG_WIDTH)
  ) u_mask_shifter (
      .clk(clk),
      .rst_n(rst_n),
      .ring(xmask_lfsr_next),
      .ps_bits(xmask_sel)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xmask_top_q <= 1'b0;
    end else begin
      xmask_top_q <= &xmask_lfsr_next[PRPG_WIDTH-1:PRPG_WIDTH-3];
    end
  end

  // Match the X slice list one slice ahead
  assign xmask_slice_next = {{(INDEX_BITS - SLICE_BITS) {1'b0}}, shift_slice_index} + SLICE_ONE;

  genvar entry;
  generate
    for (entry = 0; entry < RM_XSLICE_ENTRIES; entry = entry + 1) begin : g_entry
      wire [ENTRY_BITS-1:0] field = seq_xslice[ENTRY_BITS*entry+:ENTRY_BITS];
      wire                  valid = field[RM_XSLICE_VALID_BIT];
      wire [INDEX_BITS-1:0] index = field[INDEX_BITS-1:0];
      wire                  unused_spare = ^field[RM_XSLICE_VALID_BIT-1:INDEX_BITS];

      assign xmask_hit_zero[entry] = valid && (index == SLICE_ZERO);
      assign xmask_hit_next[entry] = valid && (index == xmask_slice_next);
    end
  endgenerate

  // Every load follows a window start, where the flag is set up for slice 0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xmask_listed_q <= 1'b0;
    end else if (shift_lead_w0 || shift_window_w0) begin
      xmask_listed_q <= |xmask_hit_zero;
    end else if (shift_slice) begin
      xmask_listed_q <= |xmask_hit_next;
    end
  end

  assign xmask_dyn_en = seq_dyn_mask && (xmask_listed_q || (xmask_topup && xmask_top_q));

  // Mask the chains of running domains in a run of one domain
  reg [NUM_CHAINS-1:0] xmask_outside_q;

  genvar chain;
  generate
    for (chain = 0; chain < NUM_CHAINS; chain = chain + 1) begin : g_chain
      localparam [DOMAIN_FIELD-1:0] CHAIN_OWNER = CHAIN_DOMAIN[DOMAIN_FIELD*chain+:DOMAIN_FIELD];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          xmask_outside_q[chain] <= 1'b0;
        end else begin
          xmask_outside_q[chain] <= seq_scope && (seq_scope_domain != CHAIN_OWNER);
        end
      end
    end
  endgenerate

  // Align the mask with the unload sample
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xmask_bits_q <= {NUM_CHAINS{1'b0}};
    end else if (shift_slice) begin
      xmask_bits_q <= rf_static_mask | xmask_outside_q | ({NUM_CHAINS{xmask_dyn_en}} & xmask_sel);
    end
  end

  assign xmask_bits = xmask_bits_q;

endmodule
