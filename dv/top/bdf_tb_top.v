// LBIST top-level testbench

module bdf_tb_top #(
    parameter integer NUM_CHAINS    = 32,
    parameter integer MAX_CHAIN_LEN = 256,
    parameter integer NUM_CHANNELS  = 2,
    parameter integer NUM_DOMAINS   = 2,
    parameter integer PRPG_WIDTH    = 32,
    parameter integer MISR_WIDTH    = 32,
    parameter integer NUM_SESSIONS  = 4,
    parameter integer NUM_SEEDS     = 8,
    parameter integer GOLDEN_DEPTH  = 32,
    parameter integer NUM_TP_CTRL   = 16,
    parameter integer NUM_TP_OBS    = 16,
    parameter integer CPU_IN_CUT    = 0,
    parameter integer SSN_WIDTH     = 8,
    parameter integer SSN_CLK_PORT  = 0,

    parameter integer         NUM_MEMS         = 4,
    parameter integer         MBIST_ADDR_WIDTH = 12,
    parameter         [ 79:0] MEM_ADDR_WIDTH   = {5'd6, 5'd8, 5'd10, 5'd12},
    parameter         [ 47:0] MEM_DOMAIN       = {3'd1, 3'd0, 3'd1, 3'd0},
    parameter integer         MBIST_PIPE       = 1,
    parameter         [127:0] MEM_DATA_WIDTH   = {8'd16, 8'd8, 8'd16, 8'd32},
    parameter         [ 63:0] MEM_COL_MUX      = {4'd1, 4'd2, 4'd4, 4'd8},
    parameter         [ 31:0] MEM_READ_LATENCY = {2'd2, 2'd1, 2'd1, 2'd2},
    parameter         [ 47:0] MEM_SPARE_ROWS   = {3'd1, 3'd1, 3'd2, 3'd1},
    parameter         [ 31:0] MEM_SPARE_COLS   = {2'd1, 2'd2, 2'd1, 2'd1},

    parameter integer TEMP_WIDTH = 10,

    parameter [1535:0] CHAIN_DOMAIN     = 1536'd0,
    parameter [ 767:0] TP_CTRL_DOMAIN   = 768'd0,
    parameter [ 767:0] TP_OBS_DOMAIN    = 768'd0,
    parameter [ 103:0] DOMAIN_CHAIN_LEN = MAX_CHAIN_LEN * 104'h0000080040020010008004002001,

    parameter integer        CUT_UNEQUAL   = 0,
    parameter integer        CUT_X_CELL    = 0,
    parameter integer        CUT_SA_CELL   = -1,
    parameter integer        CUT_SA_VALUE  = 0,
    parameter integer        X_MODE        = 0,
    parameter         [31:0] X_SEED        = 32'h1bdf_5eed,
    parameter integer        COUNT_TOGGLES = 0
) (
    input wire clk,
    input wire rst_n,

    input  wire        PSEL,
    input  wire        PENABLE,
    input  wire        PWRITE,
    input  wire [15:0] PADDR,
    input  wire [31:0] PWDATA,
    input  wire [ 3:0] PSTRB,
    input  wire [ 2:0] PPROT,
    output wire        PREADY,
    output wire [31:0] PRDATA,
    output wire        PSLVERR,

    input  wire tck,
    input  wire tms,
    input  wire tdi,
    input  wire trst_n,
    output wire tdo,
    output wire tdo_en,

    input  wire [NUM_CHANNELS-1:0] chan_in,
    output wire [NUM_CHANNELS-1:0] chan_out,
    output wire                    chan_strobe,

    output wire [                           NUM_CHAINS-1:0] cut_si,
    output wire [                           NUM_CHAINS-1:0] cut_so,
    output wire [                          NUM_DOMAINS-1:0] cut_se,
    output wire [                          NUM_DOMAINS-1:0] cut_clk,
    output wire                                             cut_test_mode,
    output wire [((NUM_TP_CTRL > 0) ? NUM_TP_CTRL : 1)-1:0] cut_tp_ctrl_en,
    output wire [  ((NUM_TP_OBS > 0) ? NUM_TP_OBS : 1)-1:0] cut_tp_obs_en,
    output wire [                          NUM_DOMAINS-1:0] cut_domain_test,
    output wire [                          NUM_DOMAINS-1:0] cut_iso,
    output wire [                          NUM_DOMAINS-1:0] rst_domains,

    output wire                   rst_req,
    input  wire                   rst_ack,
    input  wire [NUM_DOMAINS-1:0] func_rst_n,

    output wire       irq,
    output wire [7:0] x_src,

    input  wire                 ssn_clk,
    input  wire [SSN_WIDTH-1:0] ssn_data_in,
    output wire [SSN_WIDTH-1:0] ssn_data_out,

    output wire [                 2:0] mbist_cmd_op,
    output wire [MBIST_ADDR_WIDTH-1:0] mbist_cmd_addr,
    output wire                        mbist_cmd_data,
    output wire [                 1:0] mbist_cmd_background,
    output wire [                 2:0] mbist_cmd_element,
    output wire                        mbist_cmd_pass,
    output wire                        mbist_cmd_repair,
    output wire [        NUM_MEMS-1:0] mbist_mem_sel,
    output wire                        mbist_chain_si,
    output wire                        mbist_chain_so,

    input  wire [    NUM_MEMS-1:0] func_ce,
    input  wire [    NUM_MEMS-1:0] func_we,
    input  wire [ NUM_MEMS*16-1:0] func_addr,
    input  wire [NUM_MEMS*128-1:0] func_wdata,
    output wire [NUM_MEMS*128-1:0] func_rdata,

    input wire [NUM_DOMAINS-1:0] twin_check_en,
    output wire [32*NUM_DOMAINS-1:0] twin_diffs
);

  // X source modes
  localparam integer XMODE_RANDOM = 0;
  localparam integer XMODE_HELD = 1;
  localparam integer XMODE_UNKNOWN = 2;

  reg  [31:0] tb_x_state_q;
  reg         tb_clocks_on;
  wire        tb_clk;
  wire        tb_tck;
  wire        tb_ssn_clk;

  // Hold the clocks low until the testbench turns them on
  // Each module's copy of a port starts from its own random value in Verilator, so a clock
  // that is high at time zero gives a rising edge before any reset, on which the bound
  // checkers sample random state. cocotb sets tb_clocks_on once the resets are asserted.
  initial tb_clocks_on = 1'b0;

  assign tb_clk = clk & tb_clocks_on;
  assign tb_tck = tck & tb_clocks_on;

  // Run the stream clock from clk unless the bench drives ssn_clk
  // In simulation a flop with an asynchronous reset takes the reset only at an edge of
  // the reset or of its clock. A stopped ssn_clk would leave the node's flops at their
  // random start values when rst_n starts low, and a random overrun flag would then
  // reach STICKY. On silicon the reset is a level, so ssn_clk may stay stopped.
  assign tb_ssn_clk = (SSN_CLK_PORT != 0) ? (ssn_clk & tb_clocks_on) : tb_clk;

  // Step the X source on the falling edge
  // The CUT clocks rise with clk, so x_src is stable at every capture edge.
  initial tb_x_state_q = X_SEED;

  always @(negedge clk) begin
    if (X_MODE == XMODE_RANDOM) begin
      tb_x_state_q <= tb_x_state_q ^ (tb_x_state_q << 13) ^ (tb_x_state_q >> 17)
          ^ (tb_x_state_q << 5);
    end
  end

  // Drive real X only where the simulator has four states
  assign x_src = (X_MODE == XMODE_UNKNOWN) ? 8'bxxxx_xxxx : tb_x_state_q[7:0];

  // Temperature sensor and supply monitor, quiet unless a test drives them
  reg [TEMP_WIDTH-1:0] mon_temp_code;
  reg                  mon_temp_toggle;
  reg                  mon_vdd_warn;

  initial begin
    mon_temp_code   = {TEMP_WIDTH{1'b0}};
    mon_temp_toggle = 1'b0;
    mon_vdd_warn    = 1'b0;
  end

  // Block under test
  bdf_lbist_top #(
      .NUM_CHAINS      (NUM_CHAINS),
      .MAX_CHAIN_LEN   (MAX_CHAIN_LEN),
      .NUM_CHANNELS    (NUM_CHANNELS),
      .NUM_DOMAINS     (NUM_DOMAINS),
      .PRPG_WIDTH      (PRPG_WIDTH),
      .MISR_WIDTH      (MISR_WIDTH),
      .NUM_SESSIONS    (NUM_SESSIONS),
      .NUM_SEEDS       (NUM_SEEDS),
      .GOLDEN_DEPTH    (GOLDEN_DEPTH),
      .NUM_TP_CTRL     (NUM_TP_CTRL),
      .NUM_TP_OBS      (NUM_TP_OBS),
      .CPU_IN_CUT      (CPU_IN_CUT),
      .SSN_WIDTH       (SSN_WIDTH),
      .NUM_MEMS        (NUM_MEMS),
      .MBIST_ADDR_WIDTH(MBIST_ADDR_WIDTH),
      .MEM_ADDR_WIDTH  (MEM_ADDR_WIDTH),
      .MEM_DOMAIN      (MEM_DOMAIN),
      .MBIST_PIPE      (MBIST_PIPE),
      .TEMP_WIDTH      (TEMP_WIDTH),
      .CHAIN_DOMAIN    (CHAIN_DOMAIN),
      .TP_CTRL_DOMAIN  (TP_CTRL_DOMAIN),
      .TP_OBS_DOMAIN   (TP_OBS_DOMAIN),
      .DOMAIN_CHAIN_LEN(DOMAIN_CHAIN_LEN)
  ) u_lbist (
      .clk                 (tb_clk),
      .rst_n               (rst_n),
      .PSEL                (PSEL),
      .PENABLE             (PENABLE),
      .PWRITE              (PWRITE),
      .PADDR               (PADDR),
      .PWDATA              (PWDATA),
      .PSTRB               (PSTRB),
      .PPROT               (PPROT),
      .PREADY              (PREADY),
      .PRDATA              (PRDATA),
      .PSLVERR             (PSLVERR),
      .tck                 (tb_tck),
      .tms                 (tms),
      .tdi                 (tdi),
      .trst_n              (trst_n),
      .tdo                 (tdo),
      .tdo_en              (tdo_en),
      .chan_in             (chan_in),
      .chan_out            (chan_out),
      .chan_strobe         (chan_strobe),
      .cut_si              (cut_si),
      .cut_so              (cut_so),
      .cut_se              (cut_se),
      .cut_clk             (cut_clk),
      .cut_test_mode       (cut_test_mode),
      .cut_tp_ctrl_en      (cut_tp_ctrl_en),
      .cut_tp_obs_en       (cut_tp_obs_en),
      .rst_req             (rst_req),
      .rst_ack             (rst_ack),
      .cut_domain_test     (cut_domain_test),
      .cut_iso             (cut_iso),
      .rst_domains         (rst_domains),
      .irq                 (irq),
      .ssn_clk             (tb_ssn_clk),
      .ssn_data_in         (ssn_data_in),
      .ssn_data_out        (ssn_data_out),
      .mbist_cmd_op        (mbist_cmd_op),
      .mbist_cmd_addr      (mbist_cmd_addr),
      .mbist_cmd_data      (mbist_cmd_data),
      .mbist_cmd_background(mbist_cmd_background),
      .mbist_cmd_element   (mbist_cmd_element),
      .mbist_cmd_pass      (mbist_cmd_pass),
      .mbist_cmd_repair    (mbist_cmd_repair),
      .mbist_mem_sel       (mbist_mem_sel),
      .mbist_chain_si      (mbist_chain_si),
      .mbist_chain_so      (mbist_chain_so),
      .mon_temp_code       (mon_temp_code),
      .mon_temp_toggle     (mon_temp_toggle),
      .mon_vdd_warn        (mon_vdd_warn)
  );

  // Memories in their collars, chained from collar 0 to collar NUM_MEMS - 1
  wire [NUM_MEMS:0] mem_chain;

  assign mem_chain[0]   = mbist_chain_si;
  assign mbist_chain_so = mem_chain[NUM_MEMS];

  genvar mem_index;
  generate
    for (mem_index = 0; mem_index < NUM_MEMS; mem_index = mem_index + 1) begin : g_mem
      localparam integer ADDR_WIDTH = {27'd0, MEM_ADDR_WIDTH[5*mem_index+:5]};
      localparam integer DOMAIN = {29'd0, MEM_DOMAIN[3*mem_index+:3]};
      localparam integer DATA_WIDTH = {24'd0, MEM_DATA_WIDTH[8*mem_index+:8]};
      localparam integer COL_MUX = {28'd0, MEM_COL_MUX[4*mem_index+:4]};
      localparam integer READ_LATENCY = {30'd0, MEM_READ_LATENCY[2*mem_index+:2]};
      localparam integer SPARE_ROWS = {29'd0, MEM_SPARE_ROWS[3*mem_index+:3]};
      localparam integer SPARE_COLS = {30'd0, MEM_SPARE_COLS[2*mem_index+:2]};
      localparam integer MUX_BITS = (COL_MUX == 8) ? 3 : (COL_MUX == 4) ? 2 : (COL_MUX == 2) ? 1 : 0;
      localparam integer ROW_WIDTH = ADDR_WIDTH - MUX_BITS;
      localparam integer ROW_SLOTS = (SPARE_ROWS > 0) ? SPARE_ROWS : 1;
      localparam integer COL_SLOTS = (SPARE_COLS > 0) ? SPARE_COLS : 1;

      wire                           mem_ce;
      wire                           mem_we;
      wire [         ADDR_WIDTH-1:0] mem_addr;
      wire [         DATA_WIDTH-1:0] mem_wdata;
      wire [         DATA_WIDTH-1:0] mem_rdata;
      wire [          ROW_SLOTS-1:0] mem_row_repair_en;
      wire [ROW_SLOTS*ROW_WIDTH-1:0] mem_row_repair_addr;
      wire [          COL_SLOTS-1:0] mem_col_repair_en;
      wire [        COL_SLOTS*7-1:0] mem_col_repair_bit;
      wire [         DATA_WIDTH-1:0] mem_func_rdata;

      bdf_mbist_collar #(
          .BUS_ADDR_WIDTH(MBIST_ADDR_WIDTH),
          .ADDR_WIDTH    (ADDR_WIDTH),
          .DATA_WIDTH    (DATA_WIDTH),
          .COL_MUX       (COL_MUX),
          .READ_LATENCY  (READ_LATENCY),
          .SPARE_ROWS    (SPARE_ROWS),
          .SPARE_COLS    (SPARE_COLS)
      ) u_collar (
          .clk                (cut_clk[DOMAIN]),
          .rst_n              (rst_n),
          .test_en            (cut_domain_test[DOMAIN]),
          .sel                (mbist_mem_sel[mem_index]),
          .cmd_op             (mbist_cmd_op),
          .cmd_addr           (mbist_cmd_addr),
          .cmd_data           (mbist_cmd_data),
          .cmd_background     (mbist_cmd_background),
          .cmd_element        (mbist_cmd_element),
          .cmd_pass           (mbist_cmd_pass),
          .cmd_repair         (mbist_cmd_repair),
          .chain_si           (mem_chain[mem_index]),
          .chain_so           (mem_chain[mem_index+1]),
          .func_ce            (func_ce[mem_index]),
          .func_we            (func_we[mem_index]),
          .func_addr          (func_addr[16*mem_index+:ADDR_WIDTH]),
          .func_wdata         (func_wdata[128*mem_index+:DATA_WIDTH]),
          .func_rdata         (mem_func_rdata),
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

      bdf_tb_sram #(
          .ADDR_WIDTH  (ADDR_WIDTH),
          .DATA_WIDTH  (DATA_WIDTH),
          .COL_MUX     (COL_MUX),
          .READ_LATENCY(READ_LATENCY),
          .SPARE_ROWS  (SPARE_ROWS),
          .SPARE_COLS  (SPARE_COLS)
      ) u_sram (
          .clk                (cut_clk[DOMAIN]),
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

      // Widen the read data to its 128-bit slot
      assign func_rdata[128*mem_index+:DATA_WIDTH] = mem_func_rdata;
      if (DATA_WIDTH < 128) begin : g_pad
        assign func_rdata[128*mem_index+DATA_WIDTH+:128-DATA_WIDTH] = {(128 - DATA_WIDTH) {1'b0}};
      end
    end
  endgenerate

  // Circuit under test and its mission twin
  // The twin never enters test but shares x_src, cut_iso and the functional
  // resets, so every domain that is not under test must equal its twin.
  wire [NUM_DOMAINS-1:0] twin_clk = {NUM_DOMAINS{tb_clk}};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ NUM_CHAINS-1:0] twin_so;
  /* verilator lint_on UNUSEDSIGNAL */

`ifdef BDF_REF_CUT
  bdf_ref_cut u_cut (
      .clk        (cut_clk),
      .se         (cut_se),
      .si         (cut_si),
      .so         (cut_so),
      .domain_test(cut_domain_test),
      .iso        (cut_iso),
      .tp_ctrl_en (cut_tp_ctrl_en),
      .tp_obs_en  (cut_tp_obs_en),
      .func_rst_n (func_rst_n),
      .x_src      (x_src)
  );

  bdf_ref_cut u_twin (
      .clk        (twin_clk),
      .se         ({NUM_DOMAINS{1'b0}}),
      .si         ({NUM_CHAINS{1'b0}}),
      .so         (twin_so),
      .domain_test({NUM_DOMAINS{1'b0}}),
      .iso        (cut_iso),
      .tp_ctrl_en (16'd0),
      .tp_obs_en  (16'd0),
      .func_rst_n (func_rst_n),
      .x_src      (x_src)
  );

  `include "bdf_ref_cut_map.vh"

  // Domain of each chain
  function integer chain_domain;
    input integer chain;
    begin
      chain_domain = {30'd0, REF_CHAIN_DOMAIN[chain*REF_DOMAIN_WIDTH+:REF_DOMAIN_WIDTH]};
    end
  endfunction

  // Shift toggle counters of the reference CUT
  generate
    if (COUNT_TOGGLES != 0) begin : g_toggles
      reg [REF_NUM_CELLS-1:0] tgl_prev_q;
      reg [             31:0] tgl_edges_q;
      reg [             31:0] tgl_seen_q;
      reg [             31:0] tgl_bad_q;
      reg [             47:0] tgl_toggles_q;

      function [31:0] count_ones;
        input [REF_NUM_CELLS-1:0] bits;
        integer index;
        begin
          count_ones = 32'd0;
          for (index = 0; index < REF_NUM_CELLS; index = index + 1) begin
            count_ones = count_ones + {31'd0, bits[index]};
          end
        end
      endfunction

      // Count shift pulses as the CUT sees them
      // Every domain shifts on the same edges, so domain 0 stands for all. A
      // pulse on which the scan enables of the three loaded domains disagree
      // is counted apart.
      always @(posedge cut_clk[0] or negedge rst_n) begin
        if (!rst_n) begin
          tgl_edges_q <= 32'd0;
          tgl_bad_q   <= 32'd0;
        end else if (cut_se[0]) begin
          tgl_edges_q <= tgl_edges_q + 32'd1;
          if (cut_se[2:1] != 2'b11) begin
            tgl_bad_q <= tgl_bad_q + 32'd1;
          end
        end
      end

      // Add the cells that changed on the last shift pulse
      // The CUT state is stable at the falling edge, because every cell
      // changes only on a rising edge of its domain clock.
      always @(negedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tgl_prev_q    <= {REF_NUM_CELLS{1'b0}};
          tgl_seen_q    <= 32'd0;
          tgl_toggles_q <= 48'd0;
        end else begin
          tgl_prev_q <= u_cut.cut_cell_q;
          tgl_seen_q <= tgl_edges_q;
          if (tgl_edges_q != tgl_seen_q) begin
            tgl_toggles_q <= tgl_toggles_q + {16'd0, count_ones(u_cut.cut_cell_q ^ tgl_prev_q)};
          end
        end
      end
    end
  endgenerate
`else
  bdf_sweep_cut #(
      .NUM_CHAINS   (NUM_CHAINS),
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
      .NUM_DOMAINS  (NUM_DOMAINS),
      .NUM_TP_CTRL  (NUM_TP_CTRL),
      .NUM_TP_OBS   (NUM_TP_OBS),
      .UNEQUAL      (CUT_UNEQUAL),
      .X_CELL       (CUT_X_CELL),
      .FAULT_CELL   (CUT_SA_CELL),
      .FAULT_VALUE  (CUT_SA_VALUE)
  ) u_cut (
      .clk        (cut_clk),
      .se         (cut_se),
      .si         (cut_si),
      .so         (cut_so),
      .domain_test(cut_domain_test),
      .iso        (cut_iso),
      .tp_ctrl_en (cut_tp_ctrl_en),
      .tp_obs_en  (cut_tp_obs_en),
      .func_rst_n (func_rst_n),
      .x_src      (x_src)
  );

  bdf_sweep_cut #(
      .NUM_CHAINS   (NUM_CHAINS),
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
      .NUM_DOMAINS  (NUM_DOMAINS),
      .NUM_TP_CTRL  (NUM_TP_CTRL),
      .NUM_TP_OBS   (NUM_TP_OBS),
      .UNEQUAL      (CUT_UNEQUAL),
      .X_CELL       (CUT_X_CELL),
      .FAULT_CELL   (CUT_SA_CELL),
      .FAULT_VALUE  (CUT_SA_VALUE)
  ) u_twin (
      .clk        (twin_clk),
      .se         ({NUM_DOMAINS{1'b0}}),
      .si         ({NUM_CHAINS{1'b0}}),
      .so         (twin_so),
      .domain_test({NUM_DOMAINS{1'b0}}),
      .iso        (cut_iso),
      .tp_ctrl_en ({((NUM_TP_CTRL > 0) ? NUM_TP_CTRL : 1) {1'b0}}),
      .tp_obs_en  ({((NUM_TP_OBS > 0) ? NUM_TP_OBS : 1) {1'b0}}),
      .func_rst_n (func_rst_n),
      .x_src      (x_src)
  );

  // Domain of each chain
  function integer chain_domain;
    input integer chain;
    begin
      chain_domain = chain % NUM_DOMAINS;
    end
  endfunction
`endif

  // Compare every chain with its twin
  wire [NUM_CHAINS-1:0] twin_chain_diff;

  genvar twin_chain;
  generate
    for (twin_chain = 0; twin_chain < NUM_CHAINS; twin_chain = twin_chain + 1) begin : g_twin
      assign twin_chain_diff[twin_chain] = |(u_cut.u_scan.g_chain[twin_chain].chain_q
          ^ u_twin.u_scan.g_chain[twin_chain].chain_q);
    end
  endgenerate

  // Gather the differences of each domain
  reg     [NUM_DOMAINS-1:0] twin_domain_diff;
  integer                   twin_index;

  always @(*) begin
    twin_domain_diff = {NUM_DOMAINS{1'b0}};
    for (twin_index = 0; twin_index < NUM_CHAINS; twin_index = twin_index + 1) begin
      if (twin_chain_diff[twin_index]) begin
        twin_domain_diff[chain_domain(twin_index)] = 1'b1;
      end
    end
  end

  // Count the cycles in which a domain differs from its twin
  // The count is taken at the falling edge, where every flop has settled.
  reg [32*NUM_DOMAINS-1:0] twin_diffs_q;

  genvar twin_domain;
  generate
    for (
        twin_domain = 0; twin_domain < NUM_DOMAINS; twin_domain = twin_domain + 1
    ) begin : g_twin_count
      always @(negedge tb_clk) begin
        if (!twin_check_en[twin_domain]) begin
          twin_diffs_q[32*twin_domain+:32] <= 32'd0;
        end else if (twin_domain_diff[twin_domain]) begin
          twin_diffs_q[32*twin_domain+:32] <= twin_diffs_q[32*twin_domain+:32] + 32'd1;
        end
      end
    end
  endgenerate

  assign twin_diffs = twin_diffs_q;

endmodule
