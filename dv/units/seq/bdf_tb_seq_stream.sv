// Sequencer and timing engine bench with a stand-in stream link

module bdf_tb_seq_stream #(
    parameter integer MAX_CHAIN_LEN = 8,
    parameter integer NUM_CHAINS    = 4,
    parameter integer NUM_CHANNELS  = 2,
    parameter integer NUM_DOMAINS   = 2,
    parameter integer PRPG_WIDTH    = 32,
    parameter integer NUM_SESSIONS  = 4,
    parameter integer NUM_SEEDS     = 8,
    parameter integer GOLDEN_DEPTH  = 32,
    parameter integer NUM_MEMS      = 4,
    parameter integer SSN_WIDTH     = 8
) (
    input wire clk,
    input wire rst_n,

    input wire rf_start,
    input wire rf_abort,
    input wire rst_ack,

    input wire [ 3:0] rf_run_sessions,
    input wire [ 1:0] rf_div_sel,
    input wire [ 3:0] rf_se_pre,
    input wire [ 3:0] rf_se_post,
    input wire [23:0] rf_timeout,

    input wire        rf_ssn_source,
    input wire        rf_ssn_node_en,
    input wire        rf_ssn_rx_en,
    input wire        rf_ssn_tx_en,
    input wire [ 7:0] rf_ssn_packet_m1,
    input wire [12:0] rf_ssn_offset,
    input wire        ssn_overrun,

    input wire [ 1:0] rf_sess_mode,
    input wire [ 7:0] rf_sess_domains,
    input wire [ 6:0] rf_sess_init,
    input wire [23:0] rf_sess_patterns,
    input wire [23:0] rf_sess_reseed,
    input wire [23:0] rf_sess_checkpoint,
    input wire [ 5:0] rf_sess_seed_base,
    input wire [15:0] rf_sess_pulse_count,
    input wire [31:0] rf_sess_pulse_start,
    input wire [ 2:0] rf_sess_diag_session,
    input wire [15:0] rf_sess_diag_interval,
    input wire [ 1:0] rf_sess_mem_mode,
    input wire [15:0] rf_sess_mem_set,
    input wire        mb_done,

    // Stand-in link: a word arrives, a transmit entry is freed
    input wire rx_arrive,
    input wire tx_free_up,

    output wire [NUM_DOMAINS-1:0] cut_clk,
    output wire [NUM_DOMAINS-1:0] cut_se,
    output reg                    tb_rx_under,
    output reg                    tb_tx_over,
    output reg  [            5:0] tb_rx_count,
    output reg  [            3:0] tb_tx_free
);

  localparam integer SLICE_BITS = (MAX_CHAIN_LEN > 2) ? $clog2(MAX_CHAIN_LEN) : 1;
  localparam [5:0] RX_DEPTH = 6'd32;
  localparam [3:0] TX_DEPTH = 4'd8;

  wire shift_rx_take;
  wire shift_tx_push;

  // Count the receive words and the free transmit entries as the link would
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_rx_count <= 6'd0;
      tb_tx_free  <= TX_DEPTH;
      tb_rx_under <= 1'b0;
      tb_tx_over  <= 1'b0;
    end else begin
      tb_rx_count <= tb_rx_count + {5'd0, rx_arrive && (tb_rx_count != RX_DEPTH)} -
          {5'd0, shift_rx_take};
      tb_tx_free <= tb_tx_free + {3'd0, tx_free_up && (tb_tx_free != TX_DEPTH)} -
          {3'd0, shift_tx_push};
      if (shift_rx_take && (tb_rx_count == 6'd0)) begin
        tb_rx_under <= 1'b1;
      end
      if (shift_tx_push && (tb_tx_free == 4'd0)) begin
        tb_tx_over <= 1'b1;
      end
    end
  end

  wire                   ssn_rx_ok = tb_rx_count > {5'd0, shift_rx_take};
  wire                   ssn_tx_ok = tb_tx_free > {3'd0, shift_tx_push};

  // Sequencer
  wire                   seq_rst_req;
  wire [            2:0] seq_sess_sel;
  wire                   seq_sess_start;
  wire                   seq_stop;
  wire                   seq_abort;
  wire                   seq_scope;
  wire [            2:0] seq_scope_domain;
  wire [NUM_DOMAINS-1:0] seq_domain_run;
  wire [           13:0] seq_lead_extra;
  wire                   seq_scan_on;
  wire                   seq_gates_open;
  wire                   seq_load_last;
  wire [            1:0] seq_div_sel;
  wire [            3:0] seq_se_pre;
  wire [            3:0] seq_se_post;
  wire [            4:0] seq_nslot;
  wire [            6:0] seq_window;
  wire [NUM_DOMAINS-1:0] seq_domains;
  wire [           15:0] seq_pulse_count;
  wire [           31:0] seq_pulse_start;
  wire [            1:0] seq_mode;
  wire [            6:0] seq_init;
  wire                   shift_load_start;
  wire                   shift_raw_end;
  wire                   shift_done;
  wire                   shift_cut;
  wire                   shift_pulse_early;
  wire                   shift_capture_valid;
  wire [            3:0] shift_capture_slot;

  bdf_seq #(
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_DOMAINS(NUM_DOMAINS),
      .PRPG_WIDTH(PRPG_WIDTH),
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_SEEDS(NUM_SEEDS),
      .GOLDEN_DEPTH(GOLDEN_DEPTH),
      .NUM_MEMS(NUM_MEMS),
      .SSN_WIDTH(SSN_WIDTH)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .rf_start(rf_start),
      .rf_start_tap(1'b0),
      .rf_abort(rf_abort),
      .rf_abort_tap(1'b0),
      .tap_reset_level(1'b0),
      .rst_ack(rst_ack),
      .rf_run_sessions(rf_run_sessions),
      .rf_div_sel(rf_div_sel),
      .rf_se_pre(rf_se_pre),
      .rf_se_post(rf_se_post),
      .rf_timeout(rf_timeout),
      .rf_run_scope(1'b0),
      .rf_run_domain(3'd0),
      .rf_ssn_source(rf_ssn_source),
      .rf_ssn_node_en(rf_ssn_node_en),
      .rf_ssn_rx_en(rf_ssn_rx_en),
      .rf_ssn_tx_en(rf_ssn_tx_en),
      .rf_ssn_packet_m1(rf_ssn_packet_m1),
      .rf_ssn_offset(rf_ssn_offset),
      .ssn_overrun(ssn_overrun),
      .rf_thr_enable(1'b0),
      .thr_critical(1'b0),
      .thr_stale(1'b0),
      .thr_valid(1'b1),
      .thr_crit_req(1'b0),
      .rf_sess_mode(rf_sess_mode),
      .rf_sess_domains(rf_sess_domains),
      .rf_sess_fill(3'd0),
      .rf_sess_dyn_mask(1'b0),
      .rf_sess_init(rf_sess_init),
      .rf_sess_patterns(rf_sess_patterns),
      .rf_sess_reseed(rf_sess_reseed),
      .rf_sess_checkpoint(rf_sess_checkpoint),
      .rf_sess_seed_base(rf_sess_seed_base),
      .rf_sess_golden_base(10'd0),
      .rf_sess_pulse_count(rf_sess_pulse_count),
      .rf_sess_pulse_start(rf_sess_pulse_start),
      .rf_sess_mask_seed({PRPG_WIDTH{1'b0}}),
      .rf_sess_xslice(128'd0),
      .rf_sess_diag_session(rf_sess_diag_session),
      .rf_sess_diag_interval(rf_sess_diag_interval),
      .rf_sess_mem_mode(rf_sess_mem_mode),
      .rf_sess_mem_algorithm(4'd0),
      .rf_sess_mem_backgrounds(4'd1),
      .rf_sess_mem_set(rf_sess_mem_set),
      .rf_tp_ctrl(16'd0),
      .rf_tp_obs(16'd0),
      .shift_load_start(shift_load_start),
      .shift_raw_end(shift_raw_end),
      .shift_done(shift_done),
      .shift_cut(shift_cut),
      .mb_done(mb_done),
      .mb_res_fail(1'b0),
      .mb_res_repaired(1'b0),
      .seq_busy(),
      .seq_test_mode(),
      .seq_tap_started(),
      .seq_rst_req(seq_rst_req),
      .seq_state(),
      .seq_session(),
      .seq_pattern(),
      .seq_sess_sel(seq_sess_sel),
      .seq_seed_index(),
      .seq_scope(seq_scope),
      .seq_scope_domain(seq_scope_domain),
      .seq_domain_run(seq_domain_run),
      .seq_domain_test(),
      .seq_iso(),
      .seq_rst_domains(),
      .seq_evt_done(),
      .seq_evt_aborted(),
      .seq_evt_timeout(),
      .seq_evt_cfg_error(),
      .seq_cfg_code(),
      .seq_cfg_session(),
      .seq_evt_hs_timeout(),
      .seq_evt_thermal(),
      .seq_abort_source(),
      .seq_res_clear(),
      .seq_res_ran(),
      .seq_res_aborted(),
      .seq_res_mem_fail(),
      .seq_res_mem_repaired(),
      .seq_run_start(),
      .seq_throttle(),
      .seq_thr_run(),
      .seq_sess_start(seq_sess_start),
      .seq_mb_start(seq_mb_start),
      .seq_mb_abort(),
      .seq_stop(seq_stop),
      .seq_abort(seq_abort),
      .seq_lead_extra(seq_lead_extra),
      .seq_scan_on(seq_scan_on),
      .seq_gates_open(seq_gates_open),
      .seq_tp_load(),
      .seq_tp_clear(),
      .seq_ff_load(),
      .seq_ff_step(),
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
      .seq_fill(),
      .seq_dyn_mask(),
      .seq_mask_seed(),
      .seq_xslice(),
      .seq_load_first(),
      .seq_interval_end(),
      .seq_reseed_next(),
      .seq_interval(),
      .seq_golden_base()
  );

  // Timing engine
  wire                  chan_strobe;
  wire                  shift_slice;
  wire                  shift_slice_first;
  wire [SLICE_BITS-1:0] shift_slice_index;
  wire                  shift_lead_w0;
  wire                  shift_window_w0;
  wire                  shift_tail_w0;
  wire                  shift_topup_clear;
  wire                  shift_topup_inject;
  wire                  shift_raw_slice;
  wire                  shift_raw_first;
  wire                  seq_mb_start;
  reg                   memory_active;

  // Pulse every domain through a memory session, as the memory controller's run enables do
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      memory_active <= 1'b0;
    end else if (seq_mb_start) begin
      memory_active <= 1'b1;
    end else if (mb_done) begin
      memory_active <= 1'b0;
    end
  end

  bdf_shift_ctrl #(
      .NUM_DOMAINS  (NUM_DOMAINS),
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
      .NUM_CHAINS   (NUM_CHAINS),
      .NUM_CHANNELS (NUM_CHANNELS)
  ) u_shift_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .seq_sess_start(seq_sess_start),
      .seq_stop(seq_stop),
      .seq_load_last(seq_load_last),
      .seq_scan_on(seq_scan_on),
      .seq_div_sel(seq_div_sel),
      .seq_se_pre(seq_se_pre),
      .seq_se_post(seq_se_post),
      .seq_nslot(seq_nslot),
      .seq_window(seq_window),
      .seq_domains(seq_domains),
      .seq_mode(seq_mode),
      .seq_init(seq_init),
      .mb_active(1'b0),
      .seq_scope(seq_scope),
      .seq_scope_domain(seq_scope_domain),
      .seq_abort(seq_abort),
      .seq_lead_extra(seq_lead_extra),
      .ssn_stream(rf_ssn_source),
      .ssn_rx_ok(ssn_rx_ok),
      .ssn_tx_ok(ssn_tx_ok),
      .seq_throttle(1'b0),
      .thr_level_next(2'd0),
      .rf_thr_gap_1(8'd0),
      .rf_thr_gap_2(8'd0),
      .shift_thr_wait(),
      .cut_se(cut_se),
      .chan_strobe(chan_strobe),
      .shift_rx_take(shift_rx_take),
      .shift_tx_push(shift_tx_push),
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
      .shift_cut(shift_cut),
      .shift_topup_clear(shift_topup_clear),
      .shift_topup_inject(shift_topup_inject),
      .shift_raw_slice(shift_raw_slice),
      .shift_raw_first(shift_raw_first),
      .shift_raw_end(shift_raw_end)
  );

  // Clock controller, for the pulse edges at the CUT
  bdf_occ #(
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_occ (
      .clk(clk),
      .rst_n(rst_n),
      .seq_gates_open(seq_gates_open),
      .seq_domain_run(seq_domain_run),
      .seq_domains(seq_domains),
      .seq_pulse_count(seq_pulse_count),
      .seq_pulse_start(seq_pulse_start),
      .shift_pulse_early(shift_pulse_early),
      .shift_capture_valid(shift_capture_valid),
      .shift_capture_slot(shift_capture_slot),
      .mb_domains_run({NUM_DOMAINS{memory_active}}),
      .cut_clk(cut_clk)
  );

  bdf_shift_checker #(
      .NUM_DOMAINS  (NUM_DOMAINS),
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
      .NUM_CHAINS   (NUM_CHAINS),
      .NUM_CHANNELS (NUM_CHANNELS)
  ) u_shift_checker (
      .clk(u_seq.u_clock_hold.clk_held),
      .rst_n(rst_n),
      .seq_sess_start(seq_sess_start),
      .seq_scan_on(seq_scan_on),
      .seq_div_sel(seq_div_sel),
      .seq_se_pre(seq_se_pre),
      .seq_se_post(seq_se_post),
      .seq_nslot(seq_nslot),
      .seq_window(seq_window),
      .seq_domains(seq_domains),
      .seq_mode(seq_mode),
      .seq_init(seq_init),
      .mb_active(1'b0),
      .seq_scope(seq_scope),
      .seq_scope_domain(seq_scope_domain),
      .cut_se(cut_se),
      .chan_strobe(chan_strobe),
      .shift_pulse_early(shift_pulse_early),
      .shift_capture_valid(shift_capture_valid),
      .shift_slice(shift_slice),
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
      .ssn_stream(rf_ssn_source),
      .ssn_rx_ok(ssn_rx_ok),
      .ssn_tx_ok(ssn_tx_ok),
      .shift_rx_take(shift_rx_take),
      .shift_tx_push(shift_tx_push),
      .shift_cut(shift_cut),
      .shift_load_wait(u_shift_ctrl.shift_load_wait),
      .shift_init_wait(u_shift_ctrl.shift_init_wait),
      .shift_raw_wait(u_shift_ctrl.shift_raw_wait),
      .shift_thr_wait(u_shift_ctrl.shift_thr_wait)
  );

  bdf_occ_checker #(
      .NUM_DOMAINS  (NUM_DOMAINS),
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
      .NUM_CHAINS   (NUM_CHAINS),
      .NUM_CHANNELS (NUM_CHANNELS)
  ) u_occ_checker (
      .clk(u_seq.u_clock_hold.clk_held),
      .rst_n(rst_n),
      .seq_scope(seq_scope),
      .seq_scope_domain(seq_scope_domain),
      .seq_gates_open(seq_gates_open),
      .seq_div_sel(seq_div_sel),
      .seq_se_pre(seq_se_pre),
      .seq_nslot(seq_nslot),
      .seq_domains(seq_domains),
      .seq_pulse_count(seq_pulse_count),
      .seq_pulse_start(seq_pulse_start),
      .shift_load_start(shift_load_start),
      .shift_raw_first(shift_raw_first),
      .shift_window_w0(shift_window_w0),
      .shift_cut(shift_cut),
      .ssn_stream(rf_ssn_source),
      .shift_load_wait(u_shift_ctrl.shift_load_wait),
      .shift_raw_wait(u_shift_ctrl.shift_raw_wait),
      .shift_thr_wait(u_shift_ctrl.shift_thr_wait),
      .mb_domains_run({NUM_DOMAINS{memory_active}}),
      .occ_enable(u_occ.occ_enable_q)
  );

endmodule
