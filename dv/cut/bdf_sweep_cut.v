// Parameter sweep CUT

module bdf_sweep_cut #(
    parameter integer NUM_CHAINS = 4,
    parameter integer MAX_CHAIN_LEN = 8,
    parameter integer NUM_DOMAINS = 2,
    parameter integer NUM_TP_CTRL = 1,
    parameter integer NUM_TP_OBS = 1,
    parameter integer UNEQUAL = 0,
    parameter integer X_CELL = 0,
    parameter integer FAULT_CELL = -1,
    parameter integer FAULT_VALUE = 0
) (
    input  wire [                            NUM_DOMAINS-1:0] clk,
    input  wire [                            NUM_DOMAINS-1:0] se,
    input  wire [                             NUM_CHAINS-1:0] si,
    output wire [                             NUM_CHAINS-1:0] so,
    input  wire [                            NUM_DOMAINS-1:0] domain_test,
    // Which enables, clamps and X sources are read depends on the
    // parameters, and the observe point enables are never read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                            NUM_DOMAINS-1:0] iso,
    input  wire [((NUM_TP_CTRL > 0) ? NUM_TP_CTRL : 1) - 1:0] tp_ctrl_en,
    input  wire [  ((NUM_TP_OBS > 0) ? NUM_TP_OBS : 1) - 1:0] tp_obs_en,
    input  wire [                            NUM_DOMAINS-1:0] func_rst_n,
    input  wire [                                        7:0] x_src
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam integer LEN_WIDTH = 13;
  localparam integer DOMAIN_WIDTH = 3;
  localparam integer LEN_STEP = (MAX_CHAIN_LEN + 7) / 8;

  function integer sweep_len;
    input integer chain;
    integer len;
    begin
      if (UNEQUAL == 0 || chain == 0) begin
        len = MAX_CHAIN_LEN;
      end else begin
        len = MAX_CHAIN_LEN - (chain % 4) * LEN_STEP;
      end
      sweep_len = (len < 2) ? 2 : len;
    end
  endfunction

  // Closed form of the sum of the lengths of chains 0 to chain-1, so
  // elaboration stays fast at 512 chains
  function integer sweep_first;
    input integer chain;
    integer residue;
    integer count;
    begin
      sweep_first = 0;
      if (chain > 0) begin
        sweep_first = MAX_CHAIN_LEN;
        for (residue = 0; residue < 4; residue = residue + 1) begin
          if (residue == 0) begin
            count = (chain - 1) / 4;
          end else if (chain - 1 >= residue) begin
            count = (chain - 1 - residue) / 4 + 1;
          end else begin
            count = 0;
          end
          sweep_first = sweep_first + count * sweep_len((residue == 0) ? 4 : residue);
        end
      end
    end
  endfunction

  function [NUM_CHAINS*LEN_WIDTH-1:0] len_table;
    input integer unused;
    integer index;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [31:0] len;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      len_table = {NUM_CHAINS * LEN_WIDTH{1'b0}};
      for (index = 0; index < NUM_CHAINS; index = index + 1) begin
        len = sweep_len(index);
        len_table[index*LEN_WIDTH+:LEN_WIDTH] = len[LEN_WIDTH-1:0];
      end
    end
  endfunction

  function [NUM_CHAINS*DOMAIN_WIDTH-1:0] domain_table;
    input integer unused;
    integer index;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [31:0] domain;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      domain_table = {NUM_CHAINS * DOMAIN_WIDTH{1'b0}};
      for (index = 0; index < NUM_CHAINS; index = index + 1) begin
        domain = index % NUM_DOMAINS;
        domain_table[index*DOMAIN_WIDTH+:DOMAIN_WIDTH] = domain[DOMAIN_WIDTH-1:0];
      end
    end
  endfunction

  localparam integer NUM_CELLS = sweep_first(NUM_CHAINS);

  wire [  NUM_CELLS-1:0] sweep_cell_q;
  wire [  NUM_CELLS-1:0] sweep_cell_d;
  // The stuck cell's functional input is left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  NUM_CELLS-1:0] sweep_func_d;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_DOMAINS-1:0] sweep_rst_n = func_rst_n | domain_test;

  // Build each chain's capture function
  genvar chain;
  generate
    for (chain = 0; chain < NUM_CHAINS; chain = chain + 1) begin : g_chain
      localparam integer FIRST = sweep_first(chain);
      localparam integer LEN = sweep_len(chain);
      localparam integer NEXT_HEAD = sweep_first((chain + 1) % NUM_CHAINS);
      localparam integer DOMAIN = chain % NUM_DOMAINS;
      localparam integer NEXT_DOMAIN = ((chain + 1) % NUM_CHAINS) % NUM_DOMAINS;

      wire [LEN-1:0] cell_q = sweep_cell_q[FIRST+:LEN];
      wire           next_head_q;
      wire [LEN-1:0] neighbour_q = {cell_q[LEN-2:0], next_head_q};
      wire           tp_bit;
      wire [LEN-1:0] x_bits;

      // Clamp the head of the next chain when it lies in another domain
      if (NEXT_DOMAIN != DOMAIN) begin : g_iso
        assign next_head_q = sweep_cell_q[NEXT_HEAD] & ~(iso[NEXT_DOMAIN] | iso[DOMAIN]);
      end else begin : g_no_iso
        assign next_head_q = sweep_cell_q[NEXT_HEAD];
      end

      if (NUM_TP_CTRL > 0) begin : g_tp
        assign tp_bit = tp_ctrl_en[chain%NUM_TP_CTRL];
      end else begin : g_no_tp
        assign tp_bit = 1'b0;
      end

      if (X_CELL != 0 && chain == NUM_CHAINS - 1) begin : g_x
        assign x_bits = {x_src[0], {(LEN - 1) {1'b0}}};
      end else begin : g_no_x
        assign x_bits = {LEN{1'b0}};
      end

      assign sweep_func_d[FIRST+:LEN] = cell_q ^ neighbour_q ^ {LEN{tp_bit}} ^ x_bits;
    end
  endgenerate

  // Plant a stuck functional input for diagnosis tests
  generate
    if (FAULT_CELL >= 0 && FAULT_CELL < NUM_CELLS) begin : g_fault
      genvar index;
      for (index = 0; index < NUM_CELLS; index = index + 1) begin : g_cell
        if (index == FAULT_CELL) begin : g_stuck
          assign sweep_cell_d[index] = (FAULT_VALUE != 0);
        end else begin : g_free
          assign sweep_cell_d[index] = sweep_func_d[index];
        end
      end
    end else begin : g_no_fault
      assign sweep_cell_d = sweep_func_d;
    end
  endgenerate

  bdf_cut_scan_chains #(
      .NUM_CHAINS(NUM_CHAINS),
      .NUM_DOMAINS(NUM_DOMAINS),
      .NUM_CELLS(NUM_CELLS),
      .LEN_WIDTH(LEN_WIDTH),
      .DOMAIN_WIDTH(DOMAIN_WIDTH),
      .CHAIN_LEN(len_table(0)),
      .CHAIN_DOMAIN(domain_table(0))
  ) u_scan (
      .clk   (clk),
      .rst_n (sweep_rst_n),
      .se    (se),
      .si    (si),
      .so    (so),
      .cell_d(sweep_cell_d),
      .cell_q(sweep_cell_q)
  );

endmodule
