// Register file answer bound proof wrapper

module bdf_answer_formal #(
    parameter integer ANSWER_EDGES = 8,
    parameter integer PREFETCH_GAP = 5
) (
    input logic        clk,
    input logic        apb_req_valid,
    input logic        apb_req_write,
    input logic [15:0] apb_req_addr,
    input logic [31:0] apb_req_wdata,
    input logic [ 3:0] apb_req_strb,
    input logic        bridge_req_valid,
    input logic        bridge_req_write,
    input logic [15:0] bridge_req_addr,
    input logic [31:0] bridge_req_wdata,
    input logic        seq_busy,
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
    input logic        seq_res_mem_fail,
    input logic        seq_res_mem_repaired,
    input logic [ 3:0] mb_win_rd_index,
    input logic [ 2:0] mb_win_rd_word,
    input logic        mb_win_we,
    input logic [ 3:0] mb_win_wr_index,
    input logic [ 2:0] mb_win_wr_word,
    input logic [31:0] mb_win_wdata,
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

  localparam integer NUM_CHAINS = 4;
  localparam integer PRPG_WIDTH = 16;
  localparam integer MISR_WIDTH = 16;
  localparam integer NUM_TP = 2;

  // Hold reset for the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Design under proof, with both request ports free in every cycle
  logic                  apb_rsp_valid;
  logic [          31:0] apb_rsp_rdata;
  logic                  apb_rsp_error;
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
      .NUM_MEMS(1),
      .TEMP_WIDTH(6)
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
      .bridge_req_addr(bridge_req_addr),
      .bridge_req_wdata(bridge_req_wdata),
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
      .rf_win_rdata(),
      .mb_win_we(mb_win_we),
      .mb_win_wr_index(mb_win_wr_index),
      .mb_win_wr_word(mb_win_wr_word),
      .mb_win_wdata(mb_win_wdata),
      .rf_ssn_source(),
      .rf_ssn_node_en(),
      .rf_ssn_rx_en(),
      .rf_ssn_tx_en(),
      .rf_ssn_packet_m1(),
      .rf_ssn_offset(),
      .ssn_overrun(ssn_overrun),
      .ssn_in_step(ssn_in_step),
      .ssn_node_on(ssn_node_on),
      .ssn_rx_count(ssn_rx_count),
      .ssn_tx_count(ssn_tx_count),
      .rf_thr_enable(),
      .rf_thr_supply_level(),
      .rf_thr_gap_1(),
      .rf_thr_gap_2(),
      .rf_thr_max_age(),
      .rf_thr_th_1(),
      .rf_thr_th_2(),
      .rf_thr_th_3(),
      .rf_thr_th_crit(),
      .rf_thr_hyst(),
      .rf_thr_supply_hold(),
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

  // Space the golden prefetches as the pattern period does. Prefetches four cycles apart
  // could turn a golden write back to its read twice.
  logic [2:0] prefetch_gap_q = 3'(PREFETCH_GAP);

  always_ff @(posedge clk) begin
    if (diag_golden_req) begin
      prefetch_gap_q <= 3'd1;
    end else if (prefetch_gap_q != 3'(PREFETCH_GAP)) begin
      prefetch_gap_q <= prefetch_gap_q + 3'd1;
    end
  end

  always @* begin
    if (diag_golden_req) begin
      assume (prefetch_gap_q == 3'(PREFETCH_GAP));
    end
  end

  // Count the edges that a bridge request has waited for its answer
  logic [3:0] answer_wait_q = 4'd0;
  wire bridge_waiting = bridge_req_valid && !bridge_rsp_valid;

  always_ff @(posedge clk) begin
    if (rst_n && bridge_waiting && answer_wait_q != 4'(ANSWER_EDGES)) begin
      answer_wait_q <= answer_wait_q + 4'd1;
    end else if (!bridge_waiting) begin
      answer_wait_q <= 4'd0;
    end
  end

  // The answer comes by the ANSWER_EDGES-th edge of the request
  always @* begin
    if (rst_n && bridge_waiting) begin
      assert (answer_wait_q < 4'(ANSWER_EDGES));
    end
  end

endmodule
