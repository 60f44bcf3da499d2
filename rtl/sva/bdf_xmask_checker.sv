// X mask checker

module bdf_xmask_checker #(
    parameter integer NUM_CHAINS    = 32,
    parameter integer MAX_CHAIN_LEN = 256,
    parameter integer PRPG_WIDTH    = 32,
    parameter integer SLICE_BITS    = (MAX_CHAIN_LEN > 2) ? $clog2(MAX_CHAIN_LEN) : 1,

    parameter [1535:0] CHAIN_DOMAIN = 1536'd0
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [NUM_CHAINS-1:0] rf_static_mask,
    input wire [           1:0] seq_mode,
    input wire                  seq_dyn_mask,
    input wire                  seq_scope,
    input wire [           2:0] seq_scope_domain,
    input wire [PRPG_WIDTH-1:0] seq_mask_seed,
    input wire [         127:0] seq_xslice,
    input wire [PRPG_WIDTH-1:0] prpg_mask_seed,
    input wire                  shift_lead_w0,
    input wire                  shift_window_w0,
    input wire                  shift_topup_clear,
    input wire                  shift_slice,
    input wire                  shift_slice_first,
    input wire [SLICE_BITS-1:0] shift_slice_index,
    input wire [PRPG_WIDTH-1:0] xmask_lfsr,
    input wire [NUM_CHAINS-1:0] xmask_bits,
    input wire [NUM_CHAINS-1:0] cmp_masked
);

  `include "bdf_defs.vh"
  `include "bdf_regmap.vh"
  `include "bdf_poly_table.vh"
  `include "bdf_ps_table.vh"

  localparam [63:0] POLY_MASK = bdf_poly_mask(PRPG_WIDTH);
  localparam [32767:0] PS_TAPS = bdf_ps_taps(PRPG_WIDTH);

  logic                  topup;
  logic                  listed;
  logic                  enabled;
  logic [NUM_CHAINS-1:0] selected;
  logic [PRPG_WIDTH-1:0] stepped;
  logic [PRPG_WIDTH-1:0] expected_seed;
  logic [NUM_CHAINS-1:0] static_past_q;
  logic [NUM_CHAINS-1:0] expected_past_q;
  logic [PRPG_WIDTH-1:0] stepped_past_q;
  logic [PRPG_WIDTH-1:0] lfsr_past_q;
  logic                  topup_clear_past_q;
  logic                  seed_event;

  // Decode the mode and the seed of slice 0
  assign topup = (seq_mode == MODE_TOPUP);
  assign expected_seed = topup ? prpg_mask_seed : seq_mask_seed;

  // Compare the slice with the X slice list
  always_comb begin
    logic [RM_XSLICE_INDEX_WIDTH-1:0] slice;
    slice  = RM_XSLICE_INDEX_WIDTH'(shift_slice_index);
    listed = 1'b0;
    for (int entry = 0; entry < RM_XSLICE_ENTRIES; entry++) begin
      if (seq_xslice[16*entry+RM_XSLICE_VALID_BIT] &&
          (seq_xslice[16*entry+:RM_XSLICE_INDEX_WIDTH] == slice)) begin
        listed = 1'b1;
      end
    end
  end

  assign enabled = seq_dyn_mask && (listed || (topup && (&xmask_lfsr[PRPG_WIDTH-1-:3])));

  // Work out sel(c, t) from the current mask state
  for (genvar chain = 0; chain < NUM_CHAINS; chain++) begin : g_chain
    assign selected[chain] = ^(xmask_lfsr & PS_TAPS[64*chain+:PRPG_WIDTH]);
  end

  // Chains of the domains that keep running in a run of one domain
  logic [NUM_CHAINS-1:0] outside;
  logic [NUM_CHAINS-1:0] fixed;

  for (genvar chain = 0; chain < NUM_CHAINS; chain++) begin : g_outside
    assign outside[chain] = seq_scope && (CHAIN_DOMAIN[3*chain+:3] != seq_scope_domain);
  end

  assign fixed = rf_static_mask | outside;

  // Step the mask state the way the ring does
  assign stepped = {xmask_lfsr[PRPG_WIDTH-2:0], 1'b0} ^
      ({PRPG_WIDTH{xmask_lfsr[PRPG_WIDTH-1]}} & POLY_MASK[PRPG_WIDTH-1:0]);

  // Keep the values of the previous cycle
  always_ff @(posedge clk) begin
    static_past_q      <= fixed;
    expected_past_q    <= fixed | ({NUM_CHAINS{enabled}} & selected);
    stepped_past_q     <= stepped;
    lfsr_past_q        <= xmask_lfsr;
    topup_clear_past_q <= shift_topup_clear;
  end

  assign seed_event = shift_lead_w0 || shift_window_w0 || topup_clear_past_q;

  // No unknown value leaves the unit
  xmask_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(xmask_bits));

  // Every statically masked chain, and every chain outside a run's domain, is masked in every
  // slice
  xmask_static_honoured :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_slice |=> &(xmask_bits | ~static_past_q));

  // Outside the enabled slices the mask is exactly the static and domain mask
  xmask_dynamic_only_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_slice && !enabled |=> xmask_bits == static_past_q);

  // Every slice masks the static chains and, when enabled, the selected ones
  xmask_dynamic_selected :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_slice |=> xmask_bits == expected_past_q);

  // The mask LFSR holds its seed at slice 0 of every unload
  xmask_seeded_at_slice_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_slice && shift_slice_first |-> xmask_lfsr == expected_seed);

  // The mask LFSR steps once at each slice edge
  xmask_lfsr_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_slice |=> xmask_lfsr == stepped_past_q);

  // Apart from a seed event the mask LFSR only moves at a slice edge
  xmask_lfsr_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      !shift_slice && !seed_event |=> xmask_lfsr == lfsr_past_q);

  // The mask only changes at a slice edge
  xmask_bits_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !shift_slice |=> $stable(xmask_bits));

  // A masked chain never reaches the compactor
  xmask_compactor_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_slice |=> (cmp_masked & xmask_bits) == '0);

endmodule
