// Single-port RAM, IHP SG13G2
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

  generate
    if ((DEPTH == 256) && (WIDTH == 64) && (ADDR_WIDTH == 8)) begin : g_macro
      // Tie off the BIST port
      wire [ 7:0] bist_address = 8'd0;
      wire [63:0] bist_data = 64'd0;
      wire [63:0] bist_mask = 64'd0;

      // Keep A_REN low on writes, because write-through would load the output
      // register and the wrapper holds read data across writes.
      RM_IHPSG13_1P_256x64_c2_bm_bist u_sram (
          .A_CLK(clk),
          .A_MEN(enable),
          .A_WEN(write_enable),
          .A_REN(!write_enable),
          .A_ADDR(address),
          .A_DIN(write_data),
          .A_DLY(1'b1),
          .A_DOUT(read_data),
          .A_BM({WIDTH{1'b1}}),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR(bist_address),
          .A_BIST_DIN(bist_data),
          .A_BIST_BM(bist_mask)
      );
    end else begin : g_flops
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
    end
  endgenerate

endmodule
