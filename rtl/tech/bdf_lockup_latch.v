// Lockup latch
module bdf_lockup_latch (
    input  wire clk,
    input  wire data_in,
    output wire data_out
);

  reg lockup_data_lat;

  // Pass data while clk is low
  /* verilator lint_off LATCH */
  always @* begin
    if (!clk) begin
      lockup_data_lat = data_in;
    end
  end
  /* verilator lint_on LATCH */

  assign data_out = lockup_data_lat;

endmodule
