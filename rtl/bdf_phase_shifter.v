// Phase shifter

module bdf_phase_shifter #(
    parameter integer NUM_CHAINS = 32,
    parameter integer PRPG_WIDTH = 32
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [PRPG_WIDTH-1:0] ring,
    output wire [NUM_CHAINS-1:0] ps_bits
);

  `include "bdf_ps_table.vh"

  localparam integer TAP_STRIDE = 64;
  localparam [32767:0] PS_TAPS = bdf_ps_taps(PRPG_WIDTH);

  reg  [NUM_CHAINS-1:0] ps_bits_q;
  wire [NUM_CHAINS-1:0] ps_parity;

  // XOR the tapped ring stages of each chain
  genvar chain;
  generate
    for (chain = 0; chain < NUM_CHAINS; chain = chain + 1) begin : g_chain
      localparam [PRPG_WIDTH-1:0] TAPS = PS_TAPS[TAP_STRIDE*chain+:PRPG_WIDTH];
      assign ps_parity[chain] = ^(ring & TAPS);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ps_bits_q <= {NUM_CHAINS{1'b0}};
    end else begin
      ps_bits_q <= ps_parity;
    end
  end

  assign ps_bits = ps_bits_q;

endmodule
