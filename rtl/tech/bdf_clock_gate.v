// Integrated clock gate
module bdf_clock_gate (
    input  wire clk,
    input  wire enable,
    input  wire test_enable,
    output wire gated_clk
);

  reg cg_enable_lat;

  // Hold enable while clk is high
  always @* begin
    if (!clk) begin
      cg_enable_lat = enable | test_enable;
    end
  end

  assign gated_clk = clk & cg_enable_lat;

endmodule
