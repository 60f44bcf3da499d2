// Two-flop synchronizer
module bdf_sync #(
    parameter             WIDTH       = 1,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] data_in,
    output wire [WIDTH-1:0] data_out
);

  reg [WIDTH-1:0] sync_meta_q;
  reg [WIDTH-1:0] sync_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_meta_q <= RESET_VALUE;
      sync_data_q <= RESET_VALUE;
    end else begin
      sync_meta_q <= data_in;
      sync_data_q <= sync_meta_q;
    end
  end

  assign data_out = sync_data_q;

endmodule
