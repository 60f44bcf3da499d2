// Collar harness with a behavioural SRAM

module tb_mbist_collar #(
    parameter integer BUS_ADDR_WIDTH = 6,
    parameter integer ADDR_WIDTH     = 5,
    parameter integer DATA_WIDTH     = 8,
    parameter integer COL_MUX        = 2,
    parameter integer READ_LATENCY   = 1,
    parameter integer SPARE_ROWS     = 1,
    parameter integer SPARE_COLS     = 1
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      test_en,
    input  wire                      sel,
    input  wire [               2:0] cmd_op,
    input  wire [BUS_ADDR_WIDTH-1:0] cmd_addr,
    input  wire                      cmd_data,
    input  wire [               1:0] cmd_background,
    input  wire [               2:0] cmd_element,
    input  wire                      cmd_pass,
    input  wire                      cmd_repair,
    input  wire                      chain_si,
    output wire                      chain_so,
    input  wire                      func_ce,
    input  wire                      func_we,
    input  wire [    ADDR_WIDTH-1:0] func_addr,
    input  wire [    DATA_WIDTH-1:0] func_wdata,
    output wire [    DATA_WIDTH-1:0] func_rdata,
    input  wire                      fault_we,
    input  wire [    ADDR_WIDTH-1:0] fault_addr,
    input  wire [    DATA_WIDTH-1:0] fault_mask,
    input  wire [    DATA_WIDTH-1:0] fault_value,
    output wire [    DATA_WIDTH-1:0] tb_mem_rdata
);

  localparam integer DEPTH = 1 << ADDR_WIDTH;
  localparam integer MUX_WIDTH = $clog2(COL_MUX);
  localparam integer ROW_WIDTH = ADDR_WIDTH - MUX_WIDTH;
  localparam integer ROW_SLOTS = (SPARE_ROWS > 0) ? SPARE_ROWS : 1;
  localparam integer COL_SLOTS = (SPARE_COLS > 0) ? SPARE_COLS : 1;

  // Hold clk low until the testbench turns it on
  reg  tb_clocks_on;
  wire tb_clk = clk & tb_clocks_on;

  initial tb_clocks_on = 1'b0;

  wire                           mem_ce;
  wire                           mem_we;
  wire [         ADDR_WIDTH-1:0] mem_addr;
  wire [         DATA_WIDTH-1:0] mem_wdata;
  reg  [         DATA_WIDTH-1:0] mem_rdata;
  wire [          ROW_SLOTS-1:0] mem_row_repair_en;
  wire [ROW_SLOTS*ROW_WIDTH-1:0] mem_row_repair_addr;
  wire [          COL_SLOTS-1:0] mem_col_repair_en;
  wire [        COL_SLOTS*7-1:0] mem_col_repair_bit;

  bdf_mbist_collar #(
      .BUS_ADDR_WIDTH(BUS_ADDR_WIDTH),
      .ADDR_WIDTH    (ADDR_WIDTH),
      .DATA_WIDTH    (DATA_WIDTH),
      .COL_MUX       (COL_MUX),
      .READ_LATENCY  (READ_LATENCY),
      .SPARE_ROWS    (SPARE_ROWS),
      .SPARE_COLS    (SPARE_COLS)
  ) u_collar (
      .clk                (tb_clk),
      .rst_n              (rst_n),
      .test_en            (test_en),
      .sel                (sel),
      .cmd_op             (cmd_op),
      .cmd_addr           (cmd_addr),
      .cmd_data           (cmd_data),
      .cmd_background     (cmd_background),
      .cmd_element        (cmd_element),
      .cmd_pass           (cmd_pass),
      .cmd_repair         (cmd_repair),
      .chain_si           (chain_si),
      .chain_so           (chain_so),
      .func_ce            (func_ce),
      .func_we            (func_we),
      .func_addr          (func_addr),
      .func_wdata         (func_wdata),
      .func_rdata         (func_rdata),
      .mem_ce             (mem_ce),
      .mem_we             (mem_we),
      .mem_addr           (mem_addr),
      .mem_wdata          (mem_wdata),
      .mem_rdata          (mem_rdata),
      .mem_row_repair_en  (mem_row_repair_en),
      .mem_row_repair_addr(mem_row_repair_addr),
      .mem_col_repair_en  (mem_col_repair_en),
      .mem_col_repair_bit (mem_col_repair_bit)
  );

  // Main array with stuck cells, spare rows and spare columns
  reg [DATA_WIDTH-1:0] sram_word[0:DEPTH-1];
  reg [DATA_WIDTH-1:0] sram_stuck_mask[0:DEPTH-1];
  reg [DATA_WIDTH-1:0] sram_stuck_value[0:DEPTH-1];
  reg [DATA_WIDTH-1:0] sram_spare_row[0:ROW_SLOTS*COL_MUX-1];
  reg [DEPTH-1:0] sram_spare_col[0:COL_SLOTS-1];
  reg [DATA_WIDTH-1:0] sram_read_q;

  integer index;

  initial begin
    for (index = 0; index < DEPTH; index = index + 1) begin
      sram_stuck_mask[index]  = {DATA_WIDTH{1'b0}};
      sram_stuck_value[index] = {DATA_WIDTH{1'b0}};
    end
  end

  // Program faults from the testbench
  always @(posedge clk) begin
    if (fault_we) begin
      sram_stuck_mask[fault_addr]  <= fault_mask;
      sram_stuck_value[fault_addr] <= fault_value;
    end
  end

  // Spare column bit and mux position as integers
  function integer spare_bit;
    input integer spare;
    begin
      spare_bit = {25'd0, mem_col_repair_bit[spare*7+:7]};
    end
  endfunction

  function integer mux_position;
    input [ADDR_WIDTH-1:0] address;
    begin
      mux_position = {{(32 - ADDR_WIDTH) {1'b0}}, address} % COL_MUX;
    end
  endfunction

  // Read one word through the repair
  function [DATA_WIDTH-1:0] read_word;
    input [ADDR_WIDTH-1:0] address;
    integer spare;
    integer bit_index;
    reg [DATA_WIDTH-1:0] word;
    begin
      word = (sram_word[address] & ~sram_stuck_mask[address]) |
          (sram_stuck_value[address] & sram_stuck_mask[address]);
      for (spare = 0; spare < SPARE_COLS; spare = spare + 1) begin
        bit_index = spare_bit(spare);
        if (mem_col_repair_en[spare] && bit_index < DATA_WIDTH) begin
          word[bit_index] = sram_spare_col[spare][address];
        end
      end
      for (spare = 0; spare < SPARE_ROWS; spare = spare + 1) begin
        if (mem_row_repair_en[spare] &&
            mem_row_repair_addr[spare*ROW_WIDTH+:ROW_WIDTH] == address[ADDR_WIDTH-1:MUX_WIDTH]) begin
          word = sram_spare_row[spare*COL_MUX+mux_position(address)];
        end
      end
      read_word = word;
    end
  endfunction

  // Write every copy of the word, read through the repair
  integer spare;

  always @(posedge tb_clk) begin
    if (mem_ce && mem_we) begin
      sram_word[mem_addr] <= mem_wdata;
      for (spare = 0; spare < SPARE_ROWS; spare = spare + 1) begin
        if (mem_row_repair_en[spare] &&
            mem_row_repair_addr[spare*ROW_WIDTH+:ROW_WIDTH] == mem_addr[ADDR_WIDTH-1:MUX_WIDTH]) begin
          sram_spare_row[spare*COL_MUX+mux_position(mem_addr)] <= mem_wdata;
        end
      end
      for (spare = 0; spare < SPARE_COLS; spare = spare + 1) begin
        if (mem_col_repair_en[spare] && spare_bit(spare) < DATA_WIDTH) begin
          sram_spare_col[spare][mem_addr] <= mem_wdata[spare_bit(spare)];
        end
      end
    end else if (mem_ce) begin
      sram_read_q <= read_word(mem_addr);
    end
  end

  // Read data one or two edges after the read edge
  generate
    if (READ_LATENCY > 1) begin : g_late
      always @(posedge tb_clk) mem_rdata <= sram_read_q;
    end else begin : g_early
      always @* mem_rdata = sram_read_q;
    end
  endgenerate

  assign tb_mem_rdata = mem_rdata;

endmodule
