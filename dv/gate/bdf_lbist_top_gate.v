// Netlist wrapper for gate-level simulation

module bdf_lbist_top #(
    parameter integer        NUM_CHAINS       = 32,
    parameter integer        MAX_CHAIN_LEN    = 256,
    parameter integer        NUM_CHANNELS     = 2,
    parameter integer        NUM_DOMAINS      = 2,
    parameter integer        PRPG_WIDTH       = 32,
    parameter integer        MISR_WIDTH       = 32,
    parameter integer        NUM_SESSIONS     = 4,
    parameter integer        NUM_SEEDS        = 8,
    parameter integer        GOLDEN_DEPTH     = 32,
    parameter integer        NUM_TP_CTRL      = 16,
    parameter integer        NUM_TP_OBS       = 16,
    parameter integer        CPU_IN_CUT       = 0,
    parameter integer        SSN_WIDTH        = 8,
    parameter integer        NUM_MEMS         = 4,
    parameter integer        MBIST_ADDR_WIDTH = 12,
    parameter         [79:0] MEM_ADDR_WIDTH   = 80'h0000000000000003214C,
    parameter         [47:0] MEM_DOMAIN       = 48'h000000000208,
    parameter integer        MBIST_PIPE       = 1,
    parameter integer        TEMP_WIDTH       = 10,

    parameter [1535:0] CHAIN_DOMAIN     = 1536'd0,
    parameter [ 767:0] TP_CTRL_DOMAIN   = 768'd0,
    parameter [ 767:0] TP_OBS_DOMAIN    = 768'd0,
    parameter [ 103:0] DOMAIN_CHAIN_LEN = MAX_CHAIN_LEN * 104'h0000080040020010008004002001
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
    input  wire [                           NUM_CHAINS-1:0] cut_so,
    output wire [                          NUM_DOMAINS-1:0] cut_se,
    output wire [                          NUM_DOMAINS-1:0] cut_clk,
    output wire                                             cut_test_mode,
    output wire [((NUM_TP_CTRL > 0) ? NUM_TP_CTRL : 1)-1:0] cut_tp_ctrl_en,
    output wire [  ((NUM_TP_OBS > 0) ? NUM_TP_OBS : 1)-1:0] cut_tp_obs_en,

    output wire                   rst_req,
    input  wire                   rst_ack,
    output wire [NUM_DOMAINS-1:0] cut_domain_test,
    output wire [NUM_DOMAINS-1:0] cut_iso,
    output wire [NUM_DOMAINS-1:0] rst_domains,

    output wire irq,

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
    input  wire                        mbist_chain_so,

    input wire [TEMP_WIDTH-1:0] mon_temp_code,
    input wire                  mon_temp_toggle,
    input wire                  mon_vdd_warn
);

  // The memory and domain tables are fixed in the netlist
  wire [127:0] unused_tables = {MEM_ADDR_WIDTH, MEM_DOMAIN};
  wire [3175:0] unused_domain_tables = {
    CHAIN_DOMAIN, TP_CTRL_DOMAIN, TP_OBS_DOMAIN, DOMAIN_CHAIN_LEN
  };

  // Synthesized netlist, renamed by the gate runner
  // The netlist has no parameters, so its sizes are fixed at synthesis and the port
  // widths here must match them.
  bdf_lbist_top_netlist u_netlist (
      .clk                 (clk),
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
      .tck                 (tck),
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
      .ssn_clk             (ssn_clk),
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

endmodule
