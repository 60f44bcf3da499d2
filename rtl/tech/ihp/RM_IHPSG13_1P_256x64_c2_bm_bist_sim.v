// IHP 256x64 SRAM macro, simulation model only

// The module takes the macro's name so that the wrapper binds to it, and the file
// name marks it as a model.
/* verilator lint_off DECLFILENAME */
module RM_IHPSG13_1P_256x64_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 7:0] A_ADDR,
    input  wire [63:0] A_DIN,
    // A_DLY trims internal timing only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        A_DLY,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [63:0] A_DOUT,
    input  wire [63:0] A_BM,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 7:0] A_BIST_ADDR,
    input  wire [63:0] A_BIST_DIN,
    input  wire [63:0] A_BIST_BM
);

  localparam integer WORDS = 256;
  localparam integer WIDTH = 64;

  reg [WIDTH-1:0] memory_array[0:WORDS-1];
  reg [WIDTH-1:0] dout_q;
  integer word;

  // Select the functional or BIST port
  wire port_clk = A_BIST_EN ? A_BIST_CLK : A_CLK;
  wire port_men = A_BIST_EN ? A_BIST_MEN : A_MEN;
  wire port_wen = A_BIST_EN ? A_BIST_WEN : A_WEN;
  wire port_ren = A_BIST_EN ? A_BIST_REN : A_REN;
  wire [7:0] port_addr = A_BIST_EN ? A_BIST_ADDR : A_ADDR;
  wire [WIDTH-1:0] port_din = A_BIST_EN ? A_BIST_DIN : A_DIN;
  wire [WIDTH-1:0] port_bm = A_BIST_EN ? A_BIST_BM : A_BM;

  // Merge the masked write into the stored word
  wire [WIDTH-1:0] merged_word = (memory_array[port_addr] & ~port_bm) | (port_din & port_bm);

  // Unknown controls or address corrupt what they could reach
  wire control_unknown = (^{A_BIST_EN, port_men} === 1'bx) ||
      (port_men && (^{port_wen, port_ren} === 1'bx));
  wire address_unknown = port_men && (port_wen || port_ren) && (^port_addr === 1'bx);

  // Write, read, write-through or hold
  always @(posedge port_clk) begin
    if (control_unknown || address_unknown) begin
      dout_q <= {WIDTH{1'bx}};
      if (port_wen !== 1'b0) begin
        for (word = 0; word < WORDS; word = word + 1) begin
          memory_array[word] <= {WIDTH{1'bx}};
        end
      end
    end else if (port_men && port_wen) begin
      memory_array[port_addr] <= merged_word;
      if (port_ren) begin
        dout_q <= merged_word;
      end
    end else if (port_men && port_ren) begin
      dout_q <= memory_array[port_addr];
    end
  end

  assign A_DOUT = dout_q;

endmodule
/* verilator lint_on DECLFILENAME */
