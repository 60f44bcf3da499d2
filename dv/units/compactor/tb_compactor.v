// Compactor and MISR harness

module tb_compactor #(
    parameter integer NUM_CHAINS = 32,
    parameter integer MISR_WIDTH = 32
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [NUM_CHAINS-1:0] cut_so,
    input  wire                  shift_slice,
    input  wire                  shift_raw_slice,
    input  wire [           1:0] seq_mode,
    input  wire                  seq_load_first,
    input  wire [NUM_CHAINS-1:0] xmask_bits,
    input  wire                  diag_misr_clear,
    output wire [NUM_CHAINS-1:0] cmp_so_sample,
    output wire [MISR_WIDTH-1:0] cmp_misr_in,
    output wire                  cmp_misr_valid,
    output wire [MISR_WIDTH-1:0] misr_state
);

  // Space compactor
  bdf_compactor #(
      .NUM_CHAINS(NUM_CHAINS),
      .MISR_WIDTH(MISR_WIDTH)
  ) u_compactor (
      .clk(clk),
      .rst_n(rst_n),
      .cut_so(cut_so),
      .shift_slice(shift_slice),
      .shift_raw_slice(shift_raw_slice),
      .seq_mode(seq_mode),
      .seq_load_first(seq_load_first),
      .xmask_bits(xmask_bits),
      .cmp_so_sample(cmp_so_sample),
      .cmp_misr_in(cmp_misr_in),
      .cmp_misr_valid(cmp_misr_valid)
  );

  // Signature register
  bdf_misr #(
      .MISR_WIDTH(MISR_WIDTH)
  ) u_misr (
      .clk(clk),
      .rst_n(rst_n),
      .diag_misr_clear(diag_misr_clear),
      .cmp_misr_in(cmp_misr_in),
      .cmp_misr_valid(cmp_misr_valid),
      .misr_state(misr_state)
  );

endmodule
