// Bideford-LBIST top level

module bdf_lbist_top #(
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

    parameter integer        NUM_MEMS         = 4,
    parameter integer        MBIST_ADDR_WIDTH = 12,
    parameter         [79:0] MEM_ADDR_WIDTH   = 80'h0000000000000003214C,
    parameter         [47:0] MEM_DOMAIN       = 48'h000000000208,
    parameter integer        MBIST_PIPE       = 1,

    parameter integer TEMP_WIDTH = 10,

    parameter [1535:0] CHAIN_DOMAIN     = 1536'd0,
    parameter [ 767:0] TP_CTRL_DOMAIN   = 768'd0,
    parameter [ 767:0] TP_OBS_DOMAIN    = 768'd0,
    // Eight 13-bit chain lengths, domain 0 lowest
    parameter [ 103:0] DOMAIN_CHAIN_LEN = {8{MAX_CHAIN_LEN[12:0]}}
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

  `include "bdf_defs.vh"
  `include "bdf_regmap.vh"
  `include "bdf_ps_table.vh"

  localparam integer TP_CTRL_BITS = (NUM_TP_CTRL > 0) ? NUM_TP_CTRL : 1;
  localparam integer TP_OBS_BITS = (NUM_TP_OBS > 0) ? NUM_TP_OBS : 1;
  localparam integer SLICE_BITS = (MAX_CHAIN_LEN > 2) ? $clog2(MAX_CHAIN_LEN) : 1;
  localparam integer GOLDEN_BITS = (GOLDEN_DEPTH > 1) ? $clog2(GOLDEN_DEPTH) : 1;
  localparam integer CHAIN_LOG2 = (NUM_CHAINS > 1) ? $clog2(NUM_CHAINS) : 0;

  // Reject configurations outside the legal region
  localparam LEGAL_SIZES = (NUM_CHAINS >= 1) && (NUM_CHAINS <= 512) &&
      (MAX_CHAIN_LEN >= 2) && (MAX_CHAIN_LEN <= 4096) &&
      (NUM_CHANNELS >= 1) && (NUM_CHANNELS <= 16) &&
      (NUM_DOMAINS >= 1) && (NUM_DOMAINS <= 8) &&
      (PRPG_WIDTH >= 16) && (PRPG_WIDTH <= 64) &&
      (MISR_WIDTH >= 16) && (MISR_WIDTH <= 64) &&
      (NUM_SESSIONS >= 1) && (NUM_SESSIONS <= 8) &&
      (NUM_SEEDS >= 1) && (NUM_SEEDS <= 64) &&
      (GOLDEN_DEPTH >= 1) && (GOLDEN_DEPTH <= 1024) &&
      (NUM_TP_CTRL >= 0) && (NUM_TP_CTRL <= 256) &&
      (NUM_TP_OBS >= 0) && (NUM_TP_OBS <= 256) &&
      (CPU_IN_CUT >= 0) && (CPU_IN_CUT <= 1) &&
      (SSN_WIDTH >= 1) && (SSN_WIDTH <= 32) &&
      (TEMP_WIDTH >= 6) && (TEMP_WIDTH <= 16);
  localparam LEGAL_SEPARATION = MAX_CHAIN_LEN <= bdf_ps_sep(PRPG_WIDTH, CHAIN_LOG2);

  // Reject memory tables with an entry out of range or without a memory of full depth
  localparam integer MAX_MEMS = 16;
  localparam integer MEM_WIDTH_FIELD = 5;
  localparam integer MEM_DOMAIN_FIELD = 3;
  localparam integer MEM_INDEX_BITS = 4;

  function mem_table_legal;
    input integer memories;
    integer memory;
    integer width;
    integer domain;
    reg deepest;
    begin
      mem_table_legal = 1'b1;
      deepest = 1'b0;
      for (memory = 0; memory < MAX_MEMS; memory = memory + 1) begin
        if (memory < memories) begin
          width  = {27'd0, MEM_ADDR_WIDTH[MEM_WIDTH_FIELD*memory+:MEM_WIDTH_FIELD]};
          domain = {29'd0, MEM_DOMAIN[MEM_DOMAIN_FIELD*memory+:MEM_DOMAIN_FIELD]};
          if ((width < 4) || (width > MBIST_ADDR_WIDTH) || (domain >= NUM_DOMAINS)) begin
            mem_table_legal = 1'b0;
          end
          if (width == MBIST_ADDR_WIDTH) begin
            deepest = 1'b1;
          end
        end
      end
      mem_table_legal = mem_table_legal && deepest;
    end
  endfunction

  localparam LEGAL_MBIST = (NUM_MEMS >= 1) && (NUM_MEMS <= MAX_MEMS) &&
      (MBIST_ADDR_WIDTH >= 4) && (MBIST_ADDR_WIDTH <= 16) &&
      (MBIST_PIPE >= 1) && (MBIST_PIPE <= 4) && mem_table_legal(
      NUM_MEMS
  );

  // Reject domain tables with a used entry out of range or no domain of full length
  localparam integer MAX_DOMAINS = 8;
  localparam integer MAX_TABLE_CHAINS = 512;
  localparam integer MAX_TABLE_POINTS = 256;

  function domain_tables_legal;
    input integer domains;
    integer index;
    integer owner;
    integer length;
    reg longest;
    begin
      domain_tables_legal = 1'b1;
      longest = 1'b0;
      for (index = 0; index < MAX_TABLE_CHAINS; index = index + 1) begin
        owner = {29'd0, CHAIN_DOMAIN[DOMAIN_FIELD*index+:DOMAIN_FIELD]};
        if ((index < NUM_CHAINS) && (owner >= domains)) begin
          domain_tables_legal = 1'b0;
        end
      end
      for (index = 0; index < MAX_TABLE_POINTS; index = index + 1) begin
        owner = {29'd0, TP_CTRL_DOMAIN[DOMAIN_FIELD*index+:DOMAIN_FIELD]};
        if ((index < NUM_TP_CTRL) && (owner >= domains)) begin
          domain_tables_legal = 1'b0;
        end
        owner = {29'd0, TP_OBS_DOMAIN[DOMAIN_FIELD*index+:DOMAIN_FIELD]};
        if ((index < NUM_TP_OBS) && (owner >= domains)) begin
          domain_tables_legal = 1'b0;
        end
      end
      for (index = 0; index < MAX_DOMAINS; index = index + 1) begin
        length = {19'd0, DOMAIN_CHAIN_LEN[DOMAIN_LEN_FIELD*index+:DOMAIN_LEN_FIELD]};
        if (index < domains) begin
          if ((length < 2) || (length > MAX_CHAIN_LEN)) begin
            domain_tables_legal = 1'b0;
          end
          if (length == MAX_CHAIN_LEN) begin
            longest = 1'b1;
          end
        end
      end
      domain_tables_legal = domain_tables_legal && longest;
    end
  endfunction

  localparam LEGAL_DOMAINS = domain_tables_legal(NUM_DOMAINS);

  generate
    if (!(LEGAL_SIZES && LEGAL_SEPARATION && LEGAL_MBIST && LEGAL_DOMAINS)) begin : g_illegal
      bdf_illegal_configuration u_illegal_configuration ();
    end
  endgenerate

  // Reset synchronizer
  wire rst_sync_n;

  bdf_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(rst_sync_n)
  );

  // APB slave to register file
  wire                      apb_req_valid;
  wire                      apb_req_write;
  wire [              15:0] apb_req_addr;
  wire [              31:0] apb_req_wdata;
  wire [               3:0] apb_req_strb;
  wire                      apb_rsp_valid;
  wire [              31:0] apb_rsp_rdata;
  wire                      apb_rsp_error;

  // Bridge to register file
  wire                      bridge_req_valid;
  wire                      bridge_req_write;
  wire [              15:0] bridge_req_addr;
  wire [              31:0] bridge_req_wdata;
  wire                      bridge_rsp_valid;
  wire [              31:0] bridge_rsp_rdata;
  wire                      bridge_rsp_error;
  wire                      tap_reset_level;

  // Register file outputs
  wire [               3:0] rf_run_sessions;
  wire [               1:0] rf_div_sel;
  wire [               3:0] rf_se_pre;
  wire [               3:0] rf_se_post;
  wire [              23:0] rf_timeout;
  wire [    NUM_CHAINS-1:0] rf_static_mask;
  wire [               1:0] rf_sess_mode;
  wire [               7:0] rf_sess_domains;
  wire [               2:0] rf_sess_fill;
  wire                      rf_sess_dyn_mask;
  wire [               6:0] rf_sess_init;
  wire [              23:0] rf_sess_patterns;
  wire [              23:0] rf_sess_reseed;
  wire [              23:0] rf_sess_checkpoint;
  wire [               5:0] rf_sess_seed_base;
  wire [               9:0] rf_sess_golden_base;
  wire [              15:0] rf_sess_pulse_count;
  wire [              31:0] rf_sess_pulse_start;
  wire [    PRPG_WIDTH-1:0] rf_sess_mask_seed;
  wire [             127:0] rf_sess_xslice;
  wire [               2:0] rf_sess_diag_session;
  wire [              15:0] rf_sess_diag_interval;
  wire [               1:0] rf_sess_mem_mode;
  wire [               3:0] rf_sess_mem_algorithm;
  wire [               3:0] rf_sess_mem_backgrounds;
  wire [              15:0] rf_sess_mem_set;
  wire [  TP_CTRL_BITS-1:0] rf_tp_ctrl;
  wire [   TP_OBS_BITS-1:0] rf_tp_obs;
  wire [    PRPG_WIDTH-1:0] rf_seed;
  wire [    MISR_WIDTH-1:0] rf_golden_rdata;
  wire                      rf_golden_valid;
  wire                      rf_start;
  wire                      rf_start_tap;
  wire                      rf_abort;
  wire                      rf_abort_tap;
  wire                      rf_irq;
  wire                      rf_ssn_source;
  wire                      rf_ssn_node_en;
  wire                      rf_ssn_rx_en;
  wire                      rf_ssn_tx_en;
  wire [               7:0] rf_ssn_packet_m1;
  wire [              12:0] rf_ssn_offset;

  // Run of one domain
  wire                      rf_run_scope;
  wire [               2:0] rf_run_domain;
  wire                      seq_scope;
  wire [               2:0] seq_scope_domain;
  wire [   NUM_DOMAINS-1:0] seq_domain_run;
  wire [   NUM_DOMAINS-1:0] seq_domain_test;
  wire [   NUM_DOMAINS-1:0] seq_iso;
  wire [   NUM_DOMAINS-1:0] seq_rst_domains;

  // Sequencer outputs
  wire                      seq_busy;
  wire                      seq_test_mode;
  wire                      seq_tap_started;
  wire [               3:0] seq_state;
  wire [               2:0] seq_session;
  wire [              23:0] seq_pattern;
  wire [               2:0] seq_sess_sel;
  wire [               5:0] seq_seed_index;
  wire                      seq_evt_done;
  wire                      seq_evt_aborted;
  wire                      seq_evt_timeout;
  wire                      seq_evt_cfg_error;
  wire [               7:0] seq_cfg_code;
  wire [               2:0] seq_cfg_session;
  wire                      seq_evt_hs_timeout;
  wire [               2:0] seq_abort_source;
  wire                      seq_res_clear;
  wire                      seq_res_ran;
  wire                      seq_res_aborted;
  wire                      seq_res_mem_fail;
  wire                      seq_res_mem_repaired;
  wire                      seq_sess_start;
  wire                      seq_mb_start;
  wire                      seq_mb_abort;
  wire                      seq_stop;
  wire                      seq_scan_on;
  wire                      seq_gates_open;
  wire                      seq_tp_load;
  wire                      seq_tp_clear;
  wire                      seq_ff_load;
  wire                      seq_ff_step;
  wire                      seq_load_last;
  wire [               1:0] seq_div_sel;
  wire [               3:0] seq_se_pre;
  wire [               3:0] seq_se_post;
  wire [               4:0] seq_nslot;
  wire [               6:0] seq_window;
  wire [   NUM_DOMAINS-1:0] seq_domains;
  wire [              15:0] seq_pulse_count;
  wire [              31:0] seq_pulse_start;
  wire [               1:0] seq_mode;
  wire [               6:0] seq_init;
  wire [               2:0] seq_fill;
  wire                      seq_dyn_mask;
  wire [    PRPG_WIDTH-1:0] seq_mask_seed;
  wire [             127:0] seq_xslice;
  wire                      seq_load_first;
  wire                      seq_interval_end;
  wire                      seq_reseed_next;
  wire [              15:0] seq_interval;
  wire [               9:0] seq_golden_base;
  wire                      seq_run_start;
  wire                      seq_abort;
  wire [              13:0] seq_lead_extra;

  // Shift controller outputs
  wire                      shift_pulse_early;
  wire                      shift_capture_valid;
  wire [               3:0] shift_capture_slot;
  wire                      shift_slice;
  wire                      shift_slice_first;
  wire [    SLICE_BITS-1:0] shift_slice_index;
  wire                      shift_lead_w0;
  wire                      shift_window_w0;
  wire                      shift_tail_w0;
  wire                      shift_load_start;
  wire                      shift_done;
  wire                      shift_topup_clear;
  wire                      shift_topup_inject;
  wire                      shift_raw_slice;
  wire                      shift_raw_first;
  wire                      shift_raw_end;
  wire                      shift_rx_take;
  wire                      shift_tx_push;
  wire                      shift_cut;
  wire                      shift_chan_strobe;

  // Streaming scan node and link
  wire                      ssn_stream;
  wire                      ssn_rx_ok;
  wire                      ssn_tx_ok;
  wire [  NUM_CHANNELS-1:0] ssn_rx_word;
  wire                      ssn_overrun;
  wire                      ssn_in_step;
  wire                      ssn_node_on;
  wire [              23:0] ssn_rx_count;
  wire [              23:0] ssn_tx_count;
  wire [  NUM_CHANNELS-1:0] prpg_chan_in;
  wire [  NUM_CHANNELS-1:0] bypass_chan_in;
  wire [  NUM_CHANNELS-1:0] bypass_chan_out;

  // Datapath
  wire [    PRPG_WIDTH-1:0] prpg_ring;
  wire [    PRPG_WIDTH-1:0] prpg_toggle;
  wire [    PRPG_WIDTH-1:0] prpg_mask_seed;
  wire [    NUM_CHAINS-1:0] ps_bits;
  wire [    NUM_CHAINS-1:0] xmask_bits;
  wire [    NUM_CHAINS-1:0] cmp_so_sample;
  wire [    NUM_CHAINS-1:0] bypass_si;
  wire [    MISR_WIDTH-1:0] cmp_misr_in;
  wire                      cmp_misr_valid;
  wire [    MISR_WIDTH-1:0] misr_state;

  // Diagnosis outputs
  wire                      diag_misr_clear;
  wire                      diag_golden_req;
  wire [   GOLDEN_BITS-1:0] diag_golden_index;
  wire                      diag_res_update;
  wire                      diag_res_fail_first;
  wire [              15:0] diag_res_interval;
  wire [              23:0] diag_res_pattern;
  wire [    MISR_WIDTH-1:0] diag_res_signature;
  wire                      diag_evt_fail;

  // Memory BIST controller
  wire                      mb_active;
  wire [   NUM_DOMAINS-1:0] mb_domains_run;
  wire                      mb_done;
  wire                      mb_res_fail;
  wire                      mb_res_repaired;
  wire [MEM_INDEX_BITS-1:0] mb_win_rd_index;
  wire [               2:0] mb_win_rd_word;
  wire [              31:0] rf_win_rdata;
  wire                      mb_win_we;
  wire [MEM_INDEX_BITS-1:0] mb_win_wr_index;
  wire [               2:0] mb_win_wr_word;
  wire [              31:0] mb_win_wdata;

  // Shift throttle
  wire                      rf_thr_enable;
  wire [               1:0] rf_thr_supply_level;
  wire [               7:0] rf_thr_gap_1;
  wire [               7:0] rf_thr_gap_2;
  wire [               7:0] rf_thr_max_age;
  wire [    TEMP_WIDTH-1:0] rf_thr_th_1;
  wire [    TEMP_WIDTH-1:0] rf_thr_th_2;
  wire [    TEMP_WIDTH-1:0] rf_thr_th_3;
  wire [    TEMP_WIDTH-1:0] rf_thr_th_crit;
  wire [    TEMP_WIDTH-1:0] rf_thr_hyst;
  wire [              15:0] rf_thr_supply_hold;
  wire [    TEMP_WIDTH-1:0] thr_code;
  wire [               2:0] thr_flags;
  wire                      thr_critical;
  wire                      thr_warn;
  wire                      thr_supply_on;
  wire                      thr_valid;
  wire                      thr_stale;
  wire [               1:0] thr_level;
  wire [               1:0] thr_level_next;
  wire                      thr_crit_req;
  wire [               1:0] thr_max_level;
  wire                      thr_throttled;
  wire [              31:0] thr_added;
  wire                      seq_throttle;
  wire                      seq_thr_run;
  wire                      seq_evt_thermal;
  wire                      shift_thr_wait;

  // Test access port, IJTAG network and bridge
  wire [               3:0] tap_state;
  wire                      tap_ijtag_select;
  wire                      tap_reset_tck;
  wire                      tap_reset_async;
  wire                      ijtag_tdo;
  wire [               9:0] ijtag_busy;
  wire [               9:0] ijtag_write;
  wire [             139:0] ijtag_offset;
  wire [             319:0] ijtag_wdata;
  wire [               9:0] bridge_tck_done;
  wire [              31:0] bridge_tck_rdata;
  wire                      bridge_tck_error;

  bdf_tap u_tap (
      .tck(tck),
      .trst_n(trst_n),
      .tms(tms),
      .tdi(tdi),
      .ijtag_tdo(ijtag_tdo),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .tap_state(tap_state),
      .tap_ijtag_select(tap_ijtag_select),
      .tap_reset_tck(tap_reset_tck),
      .tap_reset_async(tap_reset_async)
  );

  bdf_ijtag u_ijtag (
      .tck(tck),
      .trst_n(trst_n),
      .tdi(tdi),
      .tap_state(tap_state),
      .tap_ijtag_select(tap_ijtag_select),
      .tap_reset_tck(tap_reset_tck),
      .bridge_tck_done(bridge_tck_done),
      .bridge_tck_rdata(bridge_tck_rdata),
      .bridge_tck_error(bridge_tck_error),
      .ijtag_tdo(ijtag_tdo),
      .ijtag_busy(ijtag_busy),
      .ijtag_write(ijtag_write),
      .ijtag_offset(ijtag_offset),
      .ijtag_wdata(ijtag_wdata)
  );

  bdf_jtag_bridge u_jtag_bridge (
      .tck(tck),
      .trst_n(trst_n),
      .tap_reset_tck(tap_reset_tck),
      .tap_reset_async(tap_reset_async),
      .ijtag_busy(ijtag_busy),
      .ijtag_write(ijtag_write),
      .ijtag_offset(ijtag_offset),
      .ijtag_wdata(ijtag_wdata),
      .bridge_tck_done(bridge_tck_done),
      .bridge_tck_rdata(bridge_tck_rdata),
      .bridge_tck_error(bridge_tck_error),
      .clk(clk),
      .rst_n(rst_sync_n),
      .bridge_req_valid(bridge_req_valid),
      .bridge_req_write(bridge_req_write),
      .bridge_req_addr(bridge_req_addr),
      .bridge_req_wdata(bridge_req_wdata),
      .bridge_rsp_valid(bridge_rsp_valid),
      .bridge_rsp_rdata(bridge_rsp_rdata),
      .bridge_rsp_error(bridge_rsp_error),
      .tap_reset_level(tap_reset_level)
  );

  bdf_apb_slave #(
      .CPU_IN_CUT(CPU_IN_CUT)
  ) u_apb_slave (
      .clk(clk),
      .rst_n(rst_sync_n),
      .PSEL(PSEL),
      .PENABLE(PENABLE),
      .PWRITE(PWRITE),
      .PADDR(PADDR),
      .PWDATA(PWDATA),
      .PSTRB(PSTRB),
      .PPROT(PPROT),
      .PREADY(PREADY),
      .PRDATA(PRDATA),
      .PSLVERR(PSLVERR),
      .seq_test_mode(seq_test_mode),
      .apb_req_valid(apb_req_valid),
      .apb_req_write(apb_req_write),
      .apb_req_addr(apb_req_addr),
      .apb_req_wdata(apb_req_wdata),
      .apb_req_strb(apb_req_strb),
      .apb_rsp_valid(apb_rsp_valid),
      .apb_rsp_rdata(apb_rsp_rdata),
      .apb_rsp_error(apb_rsp_error)
  );

  bdf_regfile #(
      .NUM_CHAINS(NUM_CHAINS),
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_DOMAINS(NUM_DOMAINS),
      .PRPG_WIDTH(PRPG_WIDTH),
      .MISR_WIDTH(MISR_WIDTH),
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_SEEDS(NUM_SEEDS),
      .GOLDEN_DEPTH(GOLDEN_DEPTH),
      .NUM_TP_CTRL(NUM_TP_CTRL),
      .NUM_TP_OBS(NUM_TP_OBS),
      .NUM_MEMS(NUM_MEMS),
      .MBIST_ADDR_WIDTH(MBIST_ADDR_WIDTH),
      .MBIST_PIPE(MBIST_PIPE),
      .MEM_INDEX_BITS(MEM_INDEX_BITS),
      .SSN_WIDTH(SSN_WIDTH),
      .TEMP_WIDTH(TEMP_WIDTH)
  ) u_regfile (
      .clk(clk),
      .rst_n(rst_sync_n),
      .apb_req_valid(apb_req_valid),
      .apb_req_write(apb_req_write),
      .apb_req_addr(apb_req_addr),
      .apb_req_wdata(apb_req_wdata),
      .apb_req_strb(apb_req_strb),
      .apb_rsp_valid(apb_rsp_valid),
      .apb_rsp_rdata(apb_rsp_rdata),
      .apb_rsp_error(apb_rsp_error),
      .bridge_req_valid(bridge_req_valid),
      .bridge_req_write(bridge_req_write),
      .bridge_req_addr(bridge_req_addr),
      .bridge_req_wdata(bridge_req_wdata),
      .bridge_rsp_valid(bridge_rsp_valid),
      .bridge_rsp_rdata(bridge_rsp_rdata),
      .bridge_rsp_error(bridge_rsp_error),
      .rf_run_sessions(rf_run_sessions),
      .rf_run_scope(rf_run_scope),
      .rf_run_domain(rf_run_domain),
      .rf_div_sel(rf_div_sel),
      .rf_se_pre(rf_se_pre),
      .rf_se_post(rf_se_post),
      .rf_timeout(rf_timeout),
      .rf_static_mask(rf_static_mask),
      .rf_sess_mode(rf_sess_mode),
      .rf_sess_domains(rf_sess_domains),
      .rf_sess_fill(rf_sess_fill),
      .rf_sess_dyn_mask(rf_sess_dyn_mask),
      .rf_sess_init(rf_sess_init),
      .rf_sess_patterns(rf_sess_patterns),
      .rf_sess_reseed(rf_sess_reseed),
      .rf_sess_checkpoint(rf_sess_checkpoint),
      .rf_sess_seed_base(rf_sess_seed_base),
      .rf_sess_golden_base(rf_sess_golden_base),
      .rf_sess_pulse_count(rf_sess_pulse_count),
      .rf_sess_pulse_start(rf_sess_pulse_start),
      .rf_sess_mask_seed(rf_sess_mask_seed),
      .rf_sess_xslice(rf_sess_xslice),
      .rf_sess_diag_session(rf_sess_diag_session),
      .rf_sess_diag_interval(rf_sess_diag_interval),
      .rf_sess_mem_mode(rf_sess_mem_mode),
      .rf_sess_mem_algorithm(rf_sess_mem_algorithm),
      .rf_sess_mem_backgrounds(rf_sess_mem_backgrounds),
      .rf_sess_mem_set(rf_sess_mem_set),
      .rf_tp_ctrl(rf_tp_ctrl),
      .rf_tp_obs(rf_tp_obs),
      .rf_seed(rf_seed),
      .rf_golden_rdata(rf_golden_rdata),
      .rf_golden_valid(rf_golden_valid),
      .rf_start(rf_start),
      .rf_start_tap(rf_start_tap),
      .rf_abort(rf_abort),
      .rf_abort_tap(rf_abort_tap),
      .rf_irq(rf_irq),
      .seq_busy(seq_busy),
      .seq_test_mode(seq_test_mode),
      .seq_scope(seq_scope),
      .seq_scope_domain(seq_scope_domain),
      .seq_domain_test(seq_domain_test),
      .seq_tap_started(seq_tap_started),
      .seq_rst_req(rst_req),
      .seq_state(seq_state),
      .seq_session(seq_session),
      .seq_pattern(seq_pattern),
      .seq_sess_sel(seq_sess_sel),
      .seq_seed_index(seq_seed_index),
      .seq_evt_done(seq_evt_done),
      .seq_evt_aborted(seq_evt_aborted),
      .seq_evt_timeout(seq_evt_timeout),
      .seq_evt_cfg_error(seq_evt_cfg_error),
      .seq_cfg_code(seq_cfg_code),
      .seq_cfg_session(seq_cfg_session),
      .seq_evt_hs_timeout(seq_evt_hs_timeout),
      .seq_abort_source(seq_abort_source),
      .seq_evt_thermal(seq_evt_thermal),
      .seq_res_clear(seq_res_clear),
      .seq_res_ran(seq_res_ran),
      .seq_res_aborted(seq_res_aborted),
      .seq_res_mem_fail(seq_res_mem_fail),
      .seq_res_mem_repaired(seq_res_mem_repaired),
      .diag_golden_req(diag_golden_req),
      .diag_golden_index(diag_golden_index),
      .diag_res_update(diag_res_update),
      .diag_res_fail_first(diag_res_fail_first),
      .diag_res_interval(diag_res_interval),
      .diag_res_pattern(diag_res_pattern),
      .diag_res_signature(diag_res_signature),
      .diag_evt_fail(diag_evt_fail),
      .mb_win_rd_index(mb_win_rd_index),
      .mb_win_rd_word(mb_win_rd_word),
      .rf_win_rdata(rf_win_rdata),
      .mb_win_we(mb_win_we),
      .mb_win_wr_index(mb_win_wr_index),
      .mb_win_wr_word(mb_win_wr_word),
      .mb_win_wdata(mb_win_wdata),
      .rf_ssn_source(rf_ssn_source),
      .rf_ssn_node_en(rf_ssn_node_en),
      .rf_ssn_rx_en(rf_ssn_rx_en),
      .rf_ssn_tx_en(rf_ssn_tx_en),
      .rf_ssn_packet_m1(rf_ssn_packet_m1),
      .rf_ssn_offset(rf_ssn_offset),
      .ssn_overrun(ssn_overrun),
      .ssn_in_step(ssn_in_step),
      .ssn_node_on(ssn_node_on),
      .ssn_rx_count(ssn_rx_count),
      .ssn_tx_count(ssn_tx_count),
      .rf_thr_enable(rf_thr_enable),
      .rf_thr_supply_level(rf_thr_supply_level),
      .rf_thr_gap_1(rf_thr_gap_1),
      .rf_thr_gap_2(rf_thr_gap_2),
      .rf_thr_max_age(rf_thr_max_age),
      .rf_thr_th_1(rf_thr_th_1),
      .rf_thr_th_2(rf_thr_th_2),
      .rf_thr_th_3(rf_thr_th_3),
      .rf_thr_th_crit(rf_thr_th_crit),
      .rf_thr_hyst(rf_thr_hyst),
      .rf_thr_supply_hold(rf_thr_supply_hold),
      .thr_code(thr_code),
      .thr_flags(thr_flags),
      .thr_critical(thr_critical),
      .thr_warn(thr_warn),
      .thr_supply_on(thr_supply_on),
      .thr_valid(thr_valid),
      .thr_stale(thr_stale),
      .thr_level(thr_level),
      .thr_crit_req(thr_crit_req),
      .thr_max_level(thr_max_level),
      .thr_throttled(thr_throttled),
      .thr_added(thr_added)
  );

  // Temperature sensor and supply monitor
  bdf_throttle #(
      .TEMP_WIDTH(TEMP_WIDTH)
  ) u_throttle (
      .clk(clk),
      .rst_n(rst_sync_n),
      .mon_temp_code(mon_temp_code),
      .mon_temp_toggle(mon_temp_toggle),
      .mon_vdd_warn(mon_vdd_warn),
      .rf_thr_enable(rf_thr_enable),
      .rf_thr_supply_level(rf_thr_supply_level),
      .rf_thr_max_age(rf_thr_max_age),
      .rf_thr_th_1(rf_thr_th_1),
      .rf_thr_th_2(rf_thr_th_2),
      .rf_thr_th_3(rf_thr_th_3),
      .rf_thr_th_crit(rf_thr_th_crit),
      .rf_thr_hyst(rf_thr_hyst),
      .rf_thr_supply_hold(rf_thr_supply_hold),
      .seq_run_start(seq_run_start),
      .seq_thr_run(seq_thr_run),
      .shift_thr_wait(shift_thr_wait),
      .thr_code(thr_code),
      .thr_flags(thr_flags),
      .thr_critical(thr_critical),
      .thr_warn(thr_warn),
      .thr_supply_on(thr_supply_on),
      .thr_valid(thr_valid),
      .thr_stale(thr_stale),
      .thr_level(thr_level),
      .thr_level_next(thr_level_next),
      .thr_crit_req(thr_crit_req),
      .thr_max_level(thr_max_level),
      .thr_throttled(thr_throttled),
      .thr_added(thr_added)
  );

  bdf_seq #(
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_DOMAINS(NUM_DOMAINS),
      .PRPG_WIDTH(PRPG_WIDTH),
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_SEEDS(NUM_SEEDS),
      .GOLDEN_DEPTH(GOLDEN_DEPTH),
      .NUM_MEMS(NUM_MEMS),
      .SSN_WIDTH(SSN_WIDTH),
      .NUM_TP_CTRL(NUM_TP_CTRL),
      .NUM_TP_OBS(NUM_TP_OBS),
      .TP_CTRL_DOMAIN(TP_CTRL_DOMAIN),
      .TP_OBS_DOMAIN(TP_OBS_DOMAIN)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_sync_n),
      .rf_start(rf_start),
      .rf_start_tap(rf_start_tap),
      .rf_abort(rf_abort),
      .rf_abort_tap(rf_abort_tap),
      .tap_reset_level(tap_reset_level),
      .rst_ack(rst_ack),
      .rf_run_sessions(rf_run_sessions),
      .rf_run_scope(rf_run_scope),
      .rf_run_domain(rf_run_domain),
      .rf_tp_ctrl(rf_tp_ctrl),
      .rf_tp_obs(rf_tp_obs),
      .rf_div_sel(rf_div_sel),
      .rf_se_pre(rf_se_pre),
      .rf_se_post(rf_se_post),
      .rf_timeout(rf_timeout),
      .rf_sess_mode(rf_sess_mode),
      .rf_sess_domains(rf_sess_domains),
      .rf_sess_fill(rf_sess_fill),
      .rf_sess_dyn_mask(rf_sess_dyn_mask),
      .rf_sess_init(rf_sess_init),
      .rf_sess_patterns(rf_sess_patterns),
      .rf_sess_reseed(rf_sess_reseed),
      .rf_sess_checkpoint(rf_sess_checkpoint),
      .rf_sess_seed_base(rf_sess_seed_base),
      .rf_sess_golden_base(rf_sess_golden_base),
      .rf_sess_pulse_count(rf_sess_pulse_count),
      .rf_sess_pulse_start(rf_sess_pulse_start),
      .rf_sess_mask_seed(rf_sess_mask_seed),
      .rf_sess_xslice(rf_sess_xslice),
      .rf_sess_diag_session(rf_sess_diag_session),
      .rf_sess_diag_interval(rf_sess_diag_interval),
      .rf_sess_mem_mode(rf_sess_mem_mode),
      .rf_sess_mem_algorithm(rf_sess_mem_algorithm),
      .rf_sess_mem_backgrounds(rf_sess_mem_backgrounds),
      .rf_sess_mem_set(rf_sess_mem_set),
      .rf_ssn_source(rf_ssn_source),
      .rf_ssn_node_en(rf_ssn_node_en),
      .rf_ssn_rx_en(rf_ssn_rx_en),
      .rf_ssn_tx_en(rf_ssn_tx_en),
      .rf_ssn_packet_m1(rf_ssn_packet_m1),
      .rf_ssn_offset(rf_ssn_offset),
      .ssn_overrun(ssn_overrun),
      .rf_thr_enable(rf_thr_enable),
      .thr_critical(thr_critical),
      .thr_stale(thr_stale),
      .thr_valid(thr_valid),
      .thr_crit_req(thr_crit_req),
      .shift_cut(shift_cut),
      .shift_load_start(shift_load_start),
      .shift_raw_end(shift_raw_end),
      .shift_done(shift_done),
      .mb_done(mb_done),
      .mb_res_fail(mb_res_fail),
      .mb_res_repaired(mb_res_repaired),
      .seq_busy(seq_busy),
      .seq_test_mode(seq_test_mode),
      .seq_scope(seq_scope),
      .seq_scope_domain(seq_scope_domain),
      .seq_domain_run(seq_domain_run),
      .seq_domain_test(seq_domain_test),
      .seq_iso(seq_iso),
      .seq_rst_domains(seq_rst_domains),
      .seq_tap_started(seq_tap_started),
      .seq_rst_req(rst_req),
      .seq_state(seq_state),
      .seq_session(seq_session),
      .seq_pattern(seq_pattern),
      .seq_sess_sel(seq_sess_sel),
      .seq_seed_index(seq_seed_index),
      .seq_evt_done(seq_evt_done),
      .seq_evt_aborted(seq_evt_aborted),
      .seq_evt_timeout(seq_evt_timeout),
      .seq_evt_cfg_error(seq_evt_cfg_error),
      .seq_cfg_code(seq_cfg_code),
      .seq_cfg_session(seq_cfg_session),
      .seq_evt_hs_timeout(seq_evt_hs_timeout),
      .seq_evt_thermal(seq_evt_thermal),
      .seq_abort_source(seq_abort_source),
      .seq_res_clear(seq_res_clear),
      .seq_res_ran(seq_res_ran),
      .seq_res_aborted(seq_res_aborted),
      .seq_res_mem_fail(seq_res_mem_fail),
      .seq_res_mem_repaired(seq_res_mem_repaired),
      .seq_sess_start(seq_sess_start),
      .seq_mb_start(seq_mb_start),
      .seq_mb_abort(seq_mb_abort),
      .seq_stop(seq_stop),
      .seq_scan_on(seq_scan_on),
      .seq_gates_open(seq_gates_open),
      .seq_tp_load(seq_tp_load),
      .seq_tp_clear(seq_tp_clear),
      .seq_ff_load(seq_ff_load),
      .seq_ff_step(seq_ff_step),
      .seq_load_last(seq_load_last),
      .seq_div_sel(seq_div_sel),
      .seq_se_pre(seq_se_pre),
      .seq_se_post(seq_se_post),
      .seq_nslot(seq_nslot),
      .seq_window(seq_window),
      .seq_domains(seq_domains),
      .seq_pulse_count(seq_pulse_count),
      .seq_pulse_start(seq_pulse_start),
      .seq_mode(seq_mode),
      .seq_init(seq_init),
      .seq_fill(seq_fill),
      .seq_dyn_mask(seq_dyn_mask),
      .seq_mask_seed(seq_mask_seed),
      .seq_xslice(seq_xslice),
      .seq_load_first(seq_load_first),
      .seq_interval_end(seq_interval_end),
      .seq_reseed_next(seq_reseed_next),
      .seq_interval(seq_interval),
      .seq_golden_base(seq_golden_base),
      .seq_run_start(seq_run_start),
      .seq_throttle(seq_throttle),
      .seq_thr_run(seq_thr_run),
      .seq_abort(seq_abort),
      .seq_lead_extra(seq_lead_extra)
  );

  assign cut_test_mode = seq_test_mode;
  assign cut_domain_test = seq_domain_test;
  assign cut_iso = seq_iso;
  assign rst_domains = seq_rst_domains;

  // Hold the interrupt quiet while a CPU inside the CUT is being scanned
  generate
    if (CPU_IN_CUT != 0) begin : g_cpu_in_cut
      assign irq = rf_irq & ~seq_test_mode;
    end else begin : g_cpu_outside
      assign irq = rf_irq;
    end
  endgenerate

  bdf_shift_ctrl #(
      .NUM_DOMAINS  (NUM_DOMAINS),
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
      .NUM_CHAINS   (NUM_CHAINS),
      .NUM_CHANNELS (NUM_CHANNELS),
      .DOMAIN_CHAIN_LEN(DOMAIN_CHAIN_LEN)
  ) u_shift_ctrl (
      .clk(clk),
      .rst_n(rst_sync_n),
      .seq_sess_start(seq_sess_start),
      .seq_stop(seq_stop),
      .seq_load_last(seq_load_last),
      .seq_scan_on(seq_scan_on),
      .seq_scope(seq_scope),
      .seq_scope_domain(seq_scope_domain),
      .seq_div_sel(seq_div_sel),
      .seq_se_pre(seq_se_pre),
      .seq_se_post(seq_se_post),
      .seq_nslot(seq_nslot),
      .seq_window(seq_window),
      .seq_domains(seq_domains),
      .seq_mode(seq_mode),
      .seq_init(seq_init),
      .mb_active(mb_active),
      .cut_se(cut_se),
      .chan_strobe(shift_chan_strobe),
      .shift_pulse_early(shift_pulse_early),
      .shift_capture_valid(shift_capture_valid),
      .shift_capture_slot(shift_capture_slot),
      .shift_slice(shift_slice),
      .shift_slice_first(shift_slice_first),
      .shift_slice_index(shift_slice_index),
      .shift_lead_w0(shift_lead_w0),
      .shift_window_w0(shift_window_w0),
      .shift_tail_w0(shift_tail_w0),
      .shift_load_start(shift_load_start),
      .shift_done(shift_done),
      .shift_topup_clear(shift_topup_clear),
      .shift_topup_inject(shift_topup_inject),
      .shift_raw_slice(shift_raw_slice),
      .shift_raw_first(shift_raw_first),
      .shift_raw_end(shift_raw_end),
      .seq_abort(seq_abort),
      .seq_lead_extra(seq_lead_extra),
      .ssn_stream(ssn_stream),
      .ssn_rx_ok(ssn_rx_ok),
      .ssn_tx_ok(ssn_tx_ok),
      .seq_throttle(seq_throttle),
      .thr_level_next(thr_level_next),
      .rf_thr_gap_1(rf_thr_gap_1),
      .rf_thr_gap_2(rf_thr_gap_2),
      .shift_thr_wait(shift_thr_wait),
      .shift_rx_take(shift_rx_take),
      .shift_tx_push(shift_tx_push),
      .shift_cut(shift_cut)
  );

  bdf_occ #(
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_occ (
      .clk(clk),
      .rst_n(rst_sync_n),
      .seq_gates_open(seq_gates_open),
      .seq_domain_run(seq_domain_run),
      .seq_domains(seq_domains),
      .seq_pulse_count(seq_pulse_count),
      .seq_pulse_start(seq_pulse_start),
      .shift_pulse_early(shift_pulse_early),
      .shift_capture_valid(shift_capture_valid),
      .shift_capture_slot(shift_capture_slot),
      .mb_domains_run(mb_domains_run),
      .cut_clk(cut_clk)
  );

  bdf_tp_ctrl #(
      .TP_CTRL_BITS(TP_CTRL_BITS),
      .TP_OBS_BITS (TP_OBS_BITS)
  ) u_tp_ctrl (
      .clk(clk),
      .rst_n(rst_sync_n),
      .seq_tp_load(seq_tp_load),
      .seq_tp_clear(seq_tp_clear),
      .rf_tp_ctrl(rf_tp_ctrl),
      .rf_tp_obs(rf_tp_obs),
      .cut_tp_ctrl_en(cut_tp_ctrl_en),
      .cut_tp_obs_en(cut_tp_obs_en)
  );

  bdf_mbist_ctrl #(
      .NUM_MEMS(NUM_MEMS),
      .NUM_DOMAINS(NUM_DOMAINS),
      .MBIST_ADDR_WIDTH(MBIST_ADDR_WIDTH),
      .MEM_ADDR_WIDTH(MEM_ADDR_WIDTH),
      .MEM_DOMAIN(MEM_DOMAIN),
      .MBIST_PIPE(MBIST_PIPE)
  ) u_mbist_ctrl (
      .clk(clk),
      .rst_n(rst_sync_n),
      .seq_mb_start(seq_mb_start),
      .seq_mb_abort(seq_mb_abort),
      .rf_sess_mem_mode(rf_sess_mem_mode),
      .rf_sess_mem_algorithm(rf_sess_mem_algorithm),
      .rf_sess_mem_backgrounds(rf_sess_mem_backgrounds),
      .rf_sess_mem_set(rf_sess_mem_set),
      .mb_active(mb_active),
      .mb_domains_run(mb_domains_run),
      .mb_done(mb_done),
      .mb_res_fail(mb_res_fail),
      .mb_res_repaired(mb_res_repaired),
      .mb_win_rd_index(mb_win_rd_index),
      .mb_win_rd_word(mb_win_rd_word),
      .rf_win_rdata(rf_win_rdata),
      .mb_win_we(mb_win_we),
      .mb_win_wr_index(mb_win_wr_index),
      .mb_win_wr_word(mb_win_wr_word),
      .mb_win_wdata(mb_win_wdata),
      .mbist_cmd_op(mbist_cmd_op),
      .mbist_cmd_addr(mbist_cmd_addr),
      .mbist_cmd_data(mbist_cmd_data),
      .mbist_cmd_background(mbist_cmd_background),
      .mbist_cmd_element(mbist_cmd_element),
      .mbist_cmd_pass(mbist_cmd_pass),
      .mbist_cmd_repair(mbist_cmd_repair),
      .mbist_mem_sel(mbist_mem_sel),
      .mbist_chain_si(mbist_chain_si),
      .mbist_chain_so(mbist_chain_so)
  );

  // Streaming scan node, its FIFOs and the clk-side link
  bdf_ssn #(
      .SSN_WIDTH   (SSN_WIDTH),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_ssn (
      .clk(clk),
      .rst_n(rst_sync_n),
      .rst_n_async(rst_n),
      .ssn_clk(ssn_clk),
      .ssn_data_in(ssn_data_in),
      .ssn_data_out(ssn_data_out),
      .rf_ssn_source(rf_ssn_source),
      .rf_ssn_node_en(rf_ssn_node_en),
      .rf_ssn_rx_en(rf_ssn_rx_en),
      .rf_ssn_tx_en(rf_ssn_tx_en),
      .rf_ssn_packet_m1(rf_ssn_packet_m1),
      .rf_ssn_offset(rf_ssn_offset),
      .seq_run_start(seq_run_start),
      .shift_rx_take(shift_rx_take),
      .shift_tx_push(shift_tx_push),
      .bypass_chan_out(bypass_chan_out),
      .ssn_stream(ssn_stream),
      .ssn_rx_ok(ssn_rx_ok),
      .ssn_tx_ok(ssn_tx_ok),
      .ssn_rx_word(ssn_rx_word),
      .ssn_overrun(ssn_overrun),
      .ssn_in_step(ssn_in_step),
      .ssn_node_on(ssn_node_on),
      .ssn_rx_count(ssn_rx_count),
      .ssn_tx_count(ssn_tx_count)
  );

  // Take channel words from the receive FIFO in stream mode and keep the channel pins quiet
  assign prpg_chan_in = ssn_stream ? ssn_rx_word : chan_in;
  assign bypass_chan_in = ssn_stream ? {NUM_CHANNELS{1'b0}} : chan_in;
  assign chan_out = ssn_stream ? {NUM_CHANNELS{1'b0}} : bypass_chan_out;
  assign chan_strobe = shift_chan_strobe && !ssn_stream;

  bdf_prpg #(
      .PRPG_WIDTH  (PRPG_WIDTH),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_prpg (
      .clk(clk),
      .rst_n(rst_sync_n),
      .rf_seed(rf_seed),
      .seq_mode(seq_mode),
      .seq_reseed_next(seq_reseed_next),
      .seq_ff_load(seq_ff_load),
      .seq_ff_step(seq_ff_step),
      .shift_lead_w0(shift_lead_w0),
      .shift_window_w0(shift_window_w0),
      .shift_slice(shift_slice),
      .shift_topup_clear(shift_topup_clear),
      .shift_topup_inject(shift_topup_inject),
      .chan_in(prpg_chan_in),
      .prpg_ring(prpg_ring),
      .prpg_toggle(prpg_toggle),
      .prpg_mask_seed(prpg_mask_seed)
  );

  bdf_phase_shifter #(
      .NUM_CHAINS(NUM_CHAINS),
      .PRPG_WIDTH(PRPG_WIDTH)
  ) u_phase_shifter (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ring(prpg_ring),
      .ps_bits(ps_bits)
  );

  bdf_scan_in #(
      .NUM_CHAINS(NUM_CHAINS),
      .PRPG_WIDTH(PRPG_WIDTH)
  ) u_scan_in (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ps_bits(ps_bits),
      .prpg_toggle(prpg_toggle),
      .seq_fill(seq_fill),
      .seq_mode(seq_mode),
      .shift_slice(shift_slice),
      .shift_slice_first(shift_slice_first),
      .bypass_si(bypass_si),
      .shift_raw_slice(shift_raw_slice),
      .shift_raw_first(shift_raw_first),
      .cut_si(cut_si)
  );

  bdf_bypass #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_bypass (
      .clk(clk),
      .rst_n(rst_sync_n),
      .chan_in(bypass_chan_in),
      .cut_so(cut_so),
      .cmp_so_sample(cmp_so_sample),
      .shift_raw_slice(shift_raw_slice),
      .shift_raw_end(shift_raw_end),
      .shift_done(shift_done),
      .bypass_si(bypass_si),
      .chan_out(bypass_chan_out)
  );

  bdf_xmask #(
      .NUM_CHAINS(NUM_CHAINS),
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
      .PRPG_WIDTH(PRPG_WIDTH),
      .CHAIN_DOMAIN(CHAIN_DOMAIN)
  ) u_xmask (
      .clk(clk),
      .rst_n(rst_sync_n),
      .rf_static_mask(rf_static_mask),
      .seq_mode(seq_mode),
      .seq_dyn_mask(seq_dyn_mask),
      .seq_scope(seq_scope),
      .seq_scope_domain(seq_scope_domain),
      .seq_mask_seed(seq_mask_seed),
      .seq_xslice(seq_xslice),
      .prpg_mask_seed(prpg_mask_seed),
      .shift_lead_w0(shift_lead_w0),
      .shift_window_w0(shift_window_w0),
      .shift_topup_clear(shift_topup_clear),
      .shift_slice(shift_slice),
      .shift_slice_first(shift_slice_first),
      .shift_slice_index(shift_slice_index),
      .xmask_bits(xmask_bits)
  );

  bdf_compactor #(
      .NUM_CHAINS(NUM_CHAINS),
      .MISR_WIDTH(MISR_WIDTH)
  ) u_compactor (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cut_so(cut_so),
      .shift_slice(shift_slice),
      .shift_raw_slice(shift_raw_slice),
      .seq_mode(seq_mode),
      .seq_load_first(seq_load_first),
      .xmask_bits(xmask_bits),
      .cmp_so_sample(cmp_so_sample),
      .cmp_misr_in(cmp_misr_in),
      .cmp_misr_valid(cmp_misr_valid)
  );

  bdf_misr #(
      .MISR_WIDTH(MISR_WIDTH)
  ) u_misr (
      .clk(clk),
      .rst_n(rst_sync_n),
      .diag_misr_clear(diag_misr_clear),
      .cmp_misr_in(cmp_misr_in),
      .cmp_misr_valid(cmp_misr_valid),
      .misr_state(misr_state)
  );

  bdf_diag #(
      .MISR_WIDTH  (MISR_WIDTH),
      .GOLDEN_DEPTH(GOLDEN_DEPTH)
  ) u_diag (
      .clk(clk),
      .rst_n(rst_sync_n),
      .misr_state(misr_state),
      .seq_mode(seq_mode),
      .seq_sess_start(seq_sess_start),
      .seq_interval_end(seq_interval_end),
      .seq_interval(seq_interval),
      .seq_pattern(seq_pattern),
      .seq_golden_base(seq_golden_base),
      .shift_lead_w0(shift_lead_w0),
      .shift_window_w0(shift_window_w0),
      .shift_tail_w0(shift_tail_w0),
      .rf_golden_rdata(rf_golden_rdata),
      .rf_golden_valid(rf_golden_valid),
      .diag_misr_clear(diag_misr_clear),
      .diag_golden_req(diag_golden_req),
      .diag_golden_index(diag_golden_index),
      .diag_res_update(diag_res_update),
      .diag_res_fail_first(diag_res_fail_first),
      .diag_res_interval(diag_res_interval),
      .diag_res_pattern(diag_res_pattern),
      .diag_res_signature(diag_res_signature),
      .diag_evt_fail(diag_evt_fail)
  );

endmodule
