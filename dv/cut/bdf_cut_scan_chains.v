// CUT scan chain stitching

module bdf_cut_scan_chains #(
    parameter integer NUM_CHAINS = 1,
    parameter integer NUM_DOMAINS = 1,
    parameter integer NUM_CELLS = 2,
    parameter integer LEN_WIDTH = 13,
    parameter integer DOMAIN_WIDTH = 3,
    parameter [NUM_CHAINS*LEN_WIDTH-1:0] CHAIN_LEN = 2,
    parameter [NUM_CHAINS*DOMAIN_WIDTH-1:0] CHAIN_DOMAIN = 0,
    parameter [NUM_DOMAINS-1:0] SYNC_RESET = 0
) (
    input  wire [NUM_DOMAINS-1:0] clk,
    input  wire [NUM_DOMAINS-1:0] rst_n,
    input  wire [NUM_DOMAINS-1:0] se,
    input  wire [ NUM_CHAINS-1:0] si,
    output wire [ NUM_CHAINS-1:0] so,
    input  wire [  NUM_CELLS-1:0] cell_d,
    output wire [  NUM_CELLS-1:0] cell_q
);

  // Cells are numbered chain-major, head first, so chain c starts at the
  // sum of the lengths of chains 0 to c-1. The offsets are built once as a
  // table because a per-chain sum makes elaboration quadratic.
  function [NUM_CHAINS*32-1:0] first_table;
    input integer unused;
    integer index;
    reg [31:0] first;
    begin
      first = 32'd0;
      for (index = 0; index < NUM_CHAINS; index = index + 1) begin
        first_table[index*32+:32] = first;
        first = first + {{(32 - LEN_WIDTH) {1'b0}}, CHAIN_LEN[index*LEN_WIDTH+:LEN_WIDTH]};
      end
    end
  endfunction

  localparam [NUM_CHAINS*32-1:0] CHAIN_FIRST = first_table(0);

  genvar chain;
  generate
    for (chain = 0; chain < NUM_CHAINS; chain = chain + 1) begin : g_chain
      localparam integer FIRST = CHAIN_FIRST[chain*32+:32];
      localparam integer LEN = {{(32 - LEN_WIDTH) {1'b0}}, CHAIN_LEN[chain*LEN_WIDTH+:LEN_WIDTH]};
      localparam integer DOMAIN = {
        {(32 - DOMAIN_WIDTH) {1'b0}}, CHAIN_DOMAIN[chain*DOMAIN_WIDTH+:DOMAIN_WIDTH]
      };

      reg  [LEN-1:0] chain_q;
      wire [LEN-1:0] shift_d = {chain_q[LEN-2:0], si[chain]};

      // Shift or capture one chain
      if (SYNC_RESET[DOMAIN]) begin : g_sync
        always @(posedge clk[DOMAIN]) begin
          if (!rst_n[DOMAIN]) begin
            chain_q <= {LEN{1'b0}};
          end else if (se[DOMAIN]) begin
            chain_q <= shift_d;
          end else begin
            chain_q <= cell_d[FIRST+:LEN];
          end
        end
      end else begin : g_async
        always @(posedge clk[DOMAIN] or negedge rst_n[DOMAIN]) begin
          if (!rst_n[DOMAIN]) begin
            chain_q <= {LEN{1'b0}};
          end else if (se[DOMAIN]) begin
            chain_q <= shift_d;
          end else begin
            chain_q <= cell_d[FIRST+:LEN];
          end
        end
      end

      assign cell_q[FIRST+:LEN] = chain_q;
      assign so[chain] = chain_q[LEN-1];
    end
  endgenerate

endmodule
