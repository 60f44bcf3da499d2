// Single-port RAM
module bdf_ram_1p #(
    parameter DEPTH      = 256,
    parameter WIDTH      = 64,
    parameter ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire                  clk,
    input  wire                  enable,
    input  wire                  write_enable,
    input  wire [ADDR_WIDTH-1:0] address,
    input  wire [     WIDTH-1:0] write_data,
    output wire [     WIDTH-1:0] read_data
);

  reg [WIDTH-1:0] ram_array  [0:DEPTH-1];
  reg [WIDTH-1:0] ram_read_q;

  // Write or registered read
  always @(posedge clk) begin
    if (enable) begin
      if (write_enable) begin
        ram_array[address] <= write_data;
      end else begin
        ram_read_q <= ram_array[address];
      end
    end
  end

  assign read_data = ram_read_q;

endmodule
