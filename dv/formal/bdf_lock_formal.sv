// Register lock proof wrapper

module bdf_lock_formal (
    input logic        clk,
    input logic        PSEL,
    input logic        PENABLE,
    input logic        PWRITE,
    input logic [15:0] PADDR,
    input logic [31:0] PWDATA,
    input logic [ 3:0] PSTRB,
    input logic [15:0] paddr_other,
    input logic [31:0] pwdata_other,
    input logic [ 3:0] pstrb_other,
    input logic        bridge_req_valid,
    input logic        bridge_req_write,
    input logic [15:0] bridge_req_addr,
    input logic [31:0] bridge_req_wdata,
    input logic [15:0] bridge_addr_other,
    input logic [31:0] bridge_wdata_other,
    input logic        seq_busy_free,
    input logic        seq_test_mode,
    input logic        seq_tap_started,
    input logic        seq_rst_req,
    input logic [ 3:0] seq_state,
    input logic [ 2:0] seq_session,
    input logic [23:0] seq_pattern,
    input logic [ 2:0] seq_sess_sel,
    input logic [ 5:0] seq_seed_index,
    input logic        seq_evt_done,
    input logic        seq_evt_aborted,
    input logic        seq_evt_timeout,
    input logic        seq_evt_cfg_error,
    input logic [ 7:0] seq_cfg_code,
    input logic [ 2:0] seq_cfg_session,
    input logic        seq_evt_hs_timeout,
    input logic [ 2:0] seq_abort_source,
    input logic        seq_res_clear,
    input logic        seq_res_ran,
    input logic        seq_res_aborted,
    input logic        diag_golden_req,
    input logic        diag_golden_index,
    input logic        diag_res_update,
    input logic        diag_res_fail_first,
    input logic [15:0] diag_res_interval,
    input logic [23:0] diag_res_pattern,
    input logic [15:0] diag_res_signature,
    input logic        diag_evt_fail,
    input logic        ssn_overrun,
    input logic        ssn_in_step,
    input logic        ssn_node_on,
    input logic [23:0] ssn_rx_count,
    input logic [23:0] ssn_tx_count,
    input logic        seq_evt_thermal,
    input logic [ 5:0] thr_code,
    input logic [ 2:0] thr_flags,
    input logic        thr_critical,
    input logic        thr_warn,
    input logic        thr_supply_on,
    input logic        thr_valid,
    input logic        thr_stale,
    input logic [ 1:0] thr_level,
    input logic        thr_crit_req,
    input logic [ 1:0] thr_max_level,
    input logic        thr_throttled,
    input logic [31:0] thr_added
);

  `include "bdf_regmap.vh"

  localparam integer NUM_CHAINS = 4;
  localparam integer PRPG_WIDTH = 16;
  localparam integer MISR_WIDTH = 16;
  localparam integer NUM_TP = 2;
  localparam integer TEMP_WIDTH = 6;

  // Hold reset for the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic start_past_q;
  logic busy_past_q;
  logic [1:0] start;

  // Let busy rise only in the cycle after the START pulse. Building the rule into the
  // input, rather than assuming it, leaves no constraint to fold, so ABC scorr can merge
  // the registers that the two copies hold equal.
  wire seq_busy = seq_busy_free && (busy_past_q || start_past_q);

  // Track the lock at the ports, from the START pulse until busy falls
  logic start_seen_q;
  wire locked = seq_busy || start[0] || start_seen_q;

  always_ff @(posedge clk) begin
    start_past_q <= rst_n && start[0];
    busy_past_q  <= rst_n && seq_busy;
    if (!rst_n) begin
      start_seen_q <= 1'b0;
    end else if (start[0]) begin
      start_seen_q <= 1'b1;
    end else if (seq_busy) begin
      start_seen_q <= 1'b0;
    end
  end

  // Copy 1 sees other addresses, data and strobes in every write made under the lock
  wire abort_apb = PADDR[15:2] == RM_CTRL[15:2] && PWDATA == RM_KEY_ABORT && PSTRB == 4'hF;
  wire abort_apb_other = paddr_other[15:2] == RM_CTRL[15:2] && pwdata_other == RM_KEY_ABORT &&
      pstrb_other == 4'hF;
  wire abort_bridge = bridge_req_addr[15:2] == RM_CTRL[15:2] && bridge_req_wdata == RM_KEY_ABORT;
  wire abort_bridge_other = bridge_addr_other[15:2] == RM_CTRL[15:2] && bridge_wdata_other == RM_KEY_ABORT;
  wire vary_apb = locked && PWRITE && !abort_apb && !abort_apb_other;
  wire vary_bridge = locked && bridge_req_write && !abort_bridge && !abort_bridge_other;

  wire [15:0] copy_paddr[2];
  wire [31:0] copy_pwdata[2];
  wire [3:0] copy_pstrb[2];
  wire [15:0] copy_bridge_addr[2];
  wire [31:0] copy_bridge_wdata[2];

  assign copy_paddr[0] = PADDR;
  assign copy_pwdata[0] = PWDATA;
  assign copy_pstrb[0] = PSTRB;
  assign copy_bridge_addr[0] = bridge_req_addr;
  assign copy_bridge_wdata[0] = bridge_req_wdata;
  assign copy_paddr[1] = vary_apb ? paddr_other : PADDR;
  assign copy_pwdata[1] = vary_apb ? pwdata_other : PWDATA;
  assign copy_pstrb[1] = vary_apb ? pstrb_other : PSTRB;
  assign copy_bridge_addr[1] = vary_bridge ? bridge_addr_other : bridge_req_addr;
  assign copy_bridge_wdata[1] = vary_bridge ? bridge_wdata_other : bridge_req_wdata;

  // Everything the two copies show at their ports
  logic [1023:0] seen[2];
  logic [2+24+5*TEMP_WIDTH+16:0] thr_seen[2];

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    logic                  apb_req_valid;
    logic                  apb_req_write;
    logic [          15:0] apb_req_addr;
    logic [          31:0] apb_req_wdata;
    logic [           3:0] apb_req_strb;
    logic                  apb_rsp_valid;
    logic [          31:0] apb_rsp_rdata;
    logic                  apb_rsp_error;
    logic                  PREADY;
    logic [          31:0] PRDATA;
    logic                  PSLVERR;
    logic                  bridge_rsp_valid;
    logic [          31:0] bridge_rsp_rdata;
    logic                  bridge_rsp_error;
    logic [           3:0] rf_run_sessions;
    logic [           1:0] rf_div_sel;
    logic [           3:0] rf_se_pre;
    logic [           3:0] rf_se_post;
    logic [          23:0] rf_timeout;
    logic [NUM_CHAINS-1:0] rf_static_mask;
    logic [           1:0] rf_sess_mode;
    logic [           7:0] rf_sess_domains;
    logic [           2:0] rf_sess_fill;
    logic                  rf_sess_dyn_mask;
    logic [           6:0] rf_sess_init;
    logic [          23:0] rf_sess_patterns;
    logic [          23:0] rf_sess_reseed;
    logic [          23:0] rf_sess_checkpoint;
    logic [           5:0] rf_sess_seed_base;
    logic [           9:0] rf_sess_golden_base;
    logic [          15:0] rf_sess_pulse_count;
    logic [          31:0] rf_sess_pulse_start;
    logic [PRPG_WIDTH-1:0] rf_sess_mask_seed;
    logic [         127:0] rf_sess_xslice;
    logic [           2:0] rf_sess_diag_session;
    logic [          15:0] rf_sess_diag_interval;
    logic [    NUM_TP-1:0] rf_tp_ctrl;
    logic [    NUM_TP-1:0] rf_tp_obs;
    logic [PRPG_WIDTH-1:0] rf_seed;
    logic [MISR_WIDTH-1:0] rf_golden_rdata;
    logic                  rf_golden_valid;
    logic                  rf_start;
    logic                  rf_start_tap;
    logic                  rf_abort;
    logic                  rf_abort_tap;
    logic                  rf_irq;
    logic                  rf_ssn_source;
    logic                  rf_ssn_node_en;
    logic                  rf_ssn_rx_en;
    logic                  rf_ssn_tx_en;
    logic [           7:0] rf_ssn_packet_m1;
    logic [          12:0] rf_ssn_offset;

    bdf_apb_slave u_apb_slave (
        .clk(clk),
        .rst_n(rst_n),
        .PSEL(PSEL),
        .PENABLE(PENABLE),
        .PWRITE(PWRITE),
        .PADDR(copy_paddr[copy]),
        .PWDATA(copy_pwdata[copy]),
        .PSTRB(copy_pstrb[copy]),
        .PPROT(3'd0),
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
        .MAX_CHAIN_LEN(2),
        .NUM_CHANNELS(1),
        .NUM_DOMAINS(2),
        .PRPG_WIDTH(PRPG_WIDTH),
        .MISR_WIDTH(MISR_WIDTH),
        .NUM_SESSIONS(1),
        .NUM_SEEDS(1),
        .GOLDEN_DEPTH(2),
        .NUM_TP_CTRL(NUM_TP),
        .NUM_TP_OBS(NUM_TP),
        .TEMP_WIDTH(TEMP_WIDTH)
    ) u_regfile (
        .clk(clk),
        .rst_n(rst_n),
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
        .bridge_req_addr(copy_bridge_addr[copy]),
        .bridge_req_wdata(copy_bridge_wdata[copy]),
        .bridge_rsp_valid(bridge_rsp_valid),
        .bridge_rsp_rdata(bridge_rsp_rdata),
        .bridge_rsp_error(bridge_rsp_error),
        .rf_run_sessions(rf_run_sessions),
        .rf_div_sel(rf_div_sel),
        .rf_se_pre(rf_se_pre),
        .rf_se_post(rf_se_post),
        .rf_timeout(rf_timeout),
        .rf_run_scope(),
        .rf_run_domain(),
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
        .rf_sess_mem_mode(),
        .rf_sess_mem_algorithm(),
        .rf_sess_mem_backgrounds(),
        .rf_sess_mem_set(),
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
        .seq_scope(1'b0),
        .seq_scope_domain(3'd0),
        .seq_domain_test({2{seq_test_mode}}),
        .seq_tap_started(seq_tap_started),
        .seq_rst_req(seq_rst_req),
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
        .seq_res_mem_fail(1'b0),
        .seq_res_mem_repaired(1'b0),
        .diag_golden_req(diag_golden_req),
        .diag_golden_index(diag_golden_index),
        .diag_res_update(diag_res_update),
        .diag_res_fail_first(diag_res_fail_first),
        .diag_res_interval(diag_res_interval),
        .diag_res_pattern(diag_res_pattern),
        .diag_res_signature(diag_res_signature),
        .diag_evt_fail(diag_evt_fail),
        .mb_win_rd_index(4'd0),
        .mb_win_rd_word(3'd0),
        .rf_win_rdata(),
        .mb_win_we(1'b0),
        .mb_win_wr_index(4'd0),
        .mb_win_wr_word(3'd0),
        .mb_win_wdata(32'd0),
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
        .rf_thr_enable(thr_seen[copy][0]),
        .rf_thr_supply_level(thr_seen[copy][2:1]),
        .rf_thr_gap_1(thr_seen[copy][10:3]),
        .rf_thr_gap_2(thr_seen[copy][18:11]),
        .rf_thr_max_age(thr_seen[copy][26:19]),
        .rf_thr_th_1(thr_seen[copy][27+:TEMP_WIDTH]),
        .rf_thr_th_2(thr_seen[copy][27+TEMP_WIDTH+:TEMP_WIDTH]),
        .rf_thr_th_3(thr_seen[copy][27+2*TEMP_WIDTH+:TEMP_WIDTH]),
        .rf_thr_th_crit(thr_seen[copy][27+3*TEMP_WIDTH+:TEMP_WIDTH]),
        .rf_thr_hyst(thr_seen[copy][27+4*TEMP_WIDTH+:TEMP_WIDTH]),
        .rf_thr_supply_hold(thr_seen[copy][27+5*TEMP_WIDTH+:16]),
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

    assign start[copy] = rf_start;
    assign seen[copy] = 1024'({
      PREADY,
      PRDATA,
      PSLVERR,
      bridge_rsp_valid,
      bridge_rsp_rdata,
      bridge_rsp_error,
      rf_run_sessions,
      rf_div_sel,
      rf_se_pre,
      rf_se_post,
      rf_timeout,
      rf_static_mask,
      rf_sess_mode,
      rf_sess_domains,
      rf_sess_fill,
      rf_sess_dyn_mask,
      rf_sess_init,
      rf_sess_patterns,
      rf_sess_reseed,
      rf_sess_checkpoint,
      rf_sess_seed_base,
      rf_sess_golden_base,
      rf_sess_pulse_count,
      rf_sess_pulse_start,
      rf_sess_mask_seed,
      rf_sess_xslice,
      rf_sess_diag_session,
      rf_sess_diag_interval,
      rf_tp_ctrl,
      rf_tp_obs,
      rf_seed,
      rf_golden_rdata,
      rf_golden_valid,
      rf_start,
      rf_start_tap,
      rf_abort,
      rf_abort_tap,
      rf_irq,
      rf_ssn_source,
      rf_ssn_node_en,
      rf_ssn_rx_en,
      rf_ssn_tx_en,
      rf_ssn_packet_m1,
      rf_ssn_offset
    });
  end

  // A write under the lock changes nothing, so the copies never differ
  always @(posedge clk) begin
    if (rst_n) begin
      assert (seen[0] == seen[1]);
      assert (thr_seen[0] == thr_seen[1]);
    end
  end

endmodule
