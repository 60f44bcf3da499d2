// X mask

module bdf_xmask #(
    parameter integer NUM_CHAINS    = 32,
    parameter integer MAX_CHAIN_LEN = 256,
    parameter integer PRPG_WIDTH    = 32,
    parameter integer SLICE_BITS    = (MAX_CHAIN_LEN > 2) ? $clog2(MAX_CHAIN_LEN) : 1
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [NUM_CHAINS-1:0] rf_static_mask,
    input  wire [           1:0] seq_mode,
    input  wire                  seq_dyn_mask,
    input  wire [PRPG_WIDTH-1:0] seq_mask_seed,
    input  wire [         127:0] seq_xslice,
    input  wire [PRPG_WIDTH-1:0] prpg_mask_seed,
    input  wire                  shift_slice,
    input  wire                  shift_slice_first,
    input  wire [SLICE_BITS-1:0] shift_slice_index,
    output wire [NUM_CHAINS-1:0] xmask_bits
);

  reg  [NUM_CHAINS-1:0] xmask_bits_q;

  // Dynamic masking is not built, so its inputs end here
  wire                  unused_dynamic;
  assign unused_dynamic = ^{
    seq_mode,
    seq_dyn_mask,
    seq_mask_seed,
    seq_xslice,
    prpg_mask_seed,
    shift_slice_first,
    shift_slice_index
  };

  // Align the static mask with the unload sample
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xmask_bits_q <= {NUM_CHAINS{1'b0}};
    end else if (shift_slice) begin
      xmask_bits_q <= rf_static_mask;
    end
  end

  assign xmask_bits = xmask_bits_q;

endmodule
