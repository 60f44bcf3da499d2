// Sequencer proof wrapper

module bdf_seq_formal (
    input logic clk,
    input logic rf_start,
    input logic rf_start_tap,
    input logic rf_abort,
    input logic rf_abort_tap,
    input logic tap_reset_level,
    input logic rst_ack_free,
    input logic rst_ack_step
);

  `include "bdf_defs.vh"

  localparam integer MAX_CHAIN_LEN = 2;
  localparam integer NUM_CHAINS = 2;
  localparam integer NUM_CHANNELS = 1;
  localparam integer NUM_DOMAINS = 2;
  localparam integer PRPG_WIDTH = 16;
  localparam integer NUM_SESSIONS = 2;
  localparam integer NUM_SEEDS = 2;
  localparam integer GOLDEN_DEPTH = 2;
  localparam integer SLICE_BITS = 1;

  // Response bound and the reset controller's answer time
  localparam integer ACK_DELAY = 3;
  localparam integer RUN_BOUND = 80;

  // Hold reset for the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Hold one configuration for the whole run. The X slice list, the mask seed and the
  // timeout are zero, and patterns, reseed and checkpoint intervals are 0 to 3, because
  // their counters only slow the proofs down and ABORT reaches the same abort path.
  logic [3:0] cfg_run_sessions;
  logic [1:0] cfg_div_sel;
  logic [3:0] cfg_se_pre;
  logic [3:0] cfg_se_post;
  logic [23:0] cfg_timeout;
  logic [1:0] cfg_mode[NUM_SESSIONS];
  logic [7:0] cfg_domains[NUM_SESSIONS];
  logic [2:0] cfg_fill[NUM_SESSIONS];
  logic cfg_dyn_mask[NUM_SESSIONS];
  logic [6:0] cfg_init[NUM_SESSIONS];
  logic [23:0] cfg_patterns[NUM_SESSIONS];
  logic [23:0] cfg_reseed[NUM_SESSIONS];
  logic [23:0] cfg_checkpoint[NUM_SESSIONS];
  logic [5:0] cfg_seed_base[NUM_SESSIONS];
  logic [9:0] cfg_golden_base[NUM_SESSIONS];
  logic [15:0] cfg_pulse_count[NUM_SESSIONS];
  logic [31:0] cfg_pulse_start[NUM_SESSIONS];
  logic [PRPG_WIDTH-1:0] cfg_mask_seed[NUM_SESSIONS];
  logic [127:0] cfg_xslice[NUM_SESSIONS];
  logic [2:0] cfg_diag_session[NUM_SESSIONS];
  logic [15:0] cfg_diag_interval[NUM_SESSIONS];

  always_ff @(posedge clk) begin
    cfg_run_sessions <= cfg_run_sessions;
    cfg_div_sel <= cfg_div_sel;
    cfg_se_pre <= cfg_se_pre;
    cfg_se_post <= cfg_se_post;
    cfg_timeout <= cfg_timeout;
    cfg_mode <= cfg_mode;
    cfg_domains <= cfg_domains;
    cfg_fill <= cfg_fill;
    cfg_dyn_mask <= cfg_dyn_mask;
    cfg_init <= cfg_init;
    cfg_patterns <= cfg_patterns;
    cfg_reseed <= cfg_reseed;
    cfg_checkpoint <= cfg_checkpoint;
    cfg_seed_base <= cfg_seed_base;
    cfg_golden_base <= cfg_golden_base;
    cfg_pulse_count <= cfg_pulse_count;
    cfg_pulse_start <= cfg_pulse_start;
    cfg_mask_seed <= cfg_mask_seed;
    cfg_xslice <= cfg_xslice;
    cfg_diag_session <= cfg_diag_session;
    cfg_diag_interval <= cfg_diag_interval;
  end

  // Answer the reset request, within ACK_DELAY cycles for the response proof
  logic rst_ack_q;
  logic [2:0] ack_wait_q;
  logic rst_ack;
  logic seq_rst_req;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rst_ack_q  <= 1'b0;
      ack_wait_q <= 3'd0;
    end else begin
      if (rst_ack_step) begin
        rst_ack_q <= seq_rst_req;
      end
      ack_wait_q <= (rst_ack_q != seq_rst_req && ack_wait_q != 3'd7) ? ack_wait_q + 3'd1 : 3'd0;
    end
  end

`ifdef RESPONSE
  assign rst_ack = rst_ack_q;
`else
  assign rst_ack = rst_ack_free;
`endif

  // Design under proof
  logic seq_busy;
  logic seq_test_mode;
  logic seq_tap_started;
  logic [3:0] seq_state;
  logic [2:0] seq_session;
  logic [23:0] seq_pattern;
  logic [2:0] seq_sess_sel;
  logic [5:0] seq_seed_index;
  logic seq_evt_done;
  logic seq_evt_aborted;
  logic seq_evt_timeout;
  logic seq_evt_cfg_error;
  logic [7:0] seq_cfg_code;
  logic [2:0] seq_cfg_session;
  logic seq_evt_hs_timeout;
  logic [2:0] seq_abort_source;
  logic seq_res_clear;
  logic seq_res_ran;
  logic seq_res_aborted;
  logic seq_sess_start;
  logic seq_stop;
  logic seq_scan_on;
  logic seq_gates_open;
  logic seq_tp_load;
  logic seq_tp_clear;
  logic seq_ff_load;
  logic seq_ff_step;
  logic seq_load_last;
  logic [1:0] seq_div_sel;
  logic [3:0] seq_se_pre;
  logic [3:0] seq_se_post;
  logic [4:0] seq_nslot;
  logic [6:0] seq_window;
  logic [NUM_DOMAINS-1:0] seq_domains;
  logic [15:0] seq_pulse_count;
  logic [31:0] seq_pulse_start;
  logic [1:0] seq_mode;
  logic [6:0] seq_init;
  logic [2:0] seq_fill;
  logic seq_dyn_mask;
  logic [PRPG_WIDTH-1:0] seq_mask_seed;
  logic [127:0] seq_xslice;
  logic seq_load_first;
  logic seq_interval_end;
  logic seq_reseed_next;
  logic [15:0] seq_interval;
  logic [9:0] seq_golden_base;

  logic [NUM_DOMAINS-1:0] cut_se;
  logic [NUM_DOMAINS-1:0] cut_clk;
  logic chan_strobe;
  logic shift_pulse_early;
  logic shift_capture_valid;
  logic [3:0] shift_capture_slot;
  logic shift_slice;
  logic shift_slice_first;
  logic [SLICE_BITS-1:0] shift_slice_index;
  logic shift_lead_w0;
  logic shift_window_w0;
  logic shift_tail_w0;
  logic shift_load_start;
  logic shift_done;
  logic shift_cut;
  logic seq_abort;
  logic [13:0] seq_lead_extra;
  logic shift_topup_clear;
  logic shift_topup_inject;
  logic shift_raw_slice;
  logic shift_raw_first;
  logic shift_raw_end;

  wire select = seq_sess_sel[0];

  bdf_seq #(
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_DOMAINS(NUM_DOMAINS),
      .PRPG_WIDTH(PRPG_WIDTH),
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_SEEDS(NUM_SEEDS),
      .GOLDEN_DEPTH(GOLDEN_DEPTH)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .rf_start(rf_start),
      .rf_start_tap(rf_start_tap),
      .rf_abort(rf_abort),
      .rf_abort_tap(rf_abort_tap),
      .tap_reset_level(tap_reset_level),
      .rst_ack(rst_ack),
      .rf_run_sessions(cfg_run_sessions),
      .rf_div_sel(cfg_div_sel),
      .rf_se_pre(cfg_se_pre),
      .rf_se_post(cfg_se_post),
      .rf_timeout(24'd0),
      .rf_run_scope(1'b0),
      .rf_run_domain(3'd0),
      .rf_ssn_source(1'b0),
      .rf_ssn_node_en(1'b0),
      .rf_ssn_rx_en(1'b0),
      .rf_ssn_tx_en(1'b0),
      .rf_ssn_packet_m1(8'd0),
      .rf_ssn_offset(13'd0),
      .ssn_overrun(1'b0),
      .rf_thr_enable(1'b0),
      .thr_critical(1'b0),
      .thr_stale(1'b0),
      .thr_valid(1'b1),
      .thr_crit_req(1'b0),
      .rf_sess_mode(cfg_mode[select]),
      .rf_sess_domains(cfg_domains[select]),
      .rf_sess_fill(cfg_fill[select]),
      .rf_sess_dyn_mask(cfg_dyn_mask[select]),
      .rf_sess_init(cfg_init[select]),
      .rf_sess_patterns({22'd0, cfg_patterns[select][1:0]}),
      .rf_sess_reseed({22'd0, cfg_reseed[select][1:0]}),
      .rf_sess_checkpoint({22'd0, cfg_checkpoint[select][1:0]}),
      .rf_sess_seed_base(cfg_seed_base[select]),
      .rf_sess_golden_base(cfg_golden_base[select]),
      .rf_sess_pulse_count(cfg_pulse_count[select]),
      .rf_sess_pulse_start(cfg_pulse_start[select]),
      .rf_sess_mask_seed('0),
      .rf_sess_xslice(128'd0),
      .rf_sess_diag_session(cfg_diag_session[select]),
      .rf_sess_diag_interval(cfg_diag_interval[select]),
      .rf_sess_mem_mode(2'd0),
      .rf_sess_mem_algorithm(4'd0),
      .rf_sess_mem_backgrounds(4'd0),
      .rf_sess_mem_set(16'd0),
      .rf_tp_ctrl(16'd0),
      .rf_tp_obs(16'd0),
      .shift_load_start(shift_load_start),
      .shift_raw_end(shift_raw_end),
      .shift_done(shift_done),
      .shift_cut(shift_cut),
      .mb_done(1'b0),
      .mb_res_fail(1'b0),
      .mb_res_repaired(1'b0),
      .seq_busy(seq_busy),
      .seq_test_mode(seq_test_mode),
      .seq_tap_started(seq_tap_started),
      .seq_rst_req(seq_rst_req),
      .seq_state(seq_state),
      .seq_session(seq_session),
      .seq_pattern(seq_pattern),
      .seq_sess_sel(seq_sess_sel),
      .seq_seed_index(seq_seed_index),
      .seq_scope(),
      .seq_scope_domain(),
      .seq_domain_run(),
      .seq_domain_test(),
      .seq_iso(),
      .seq_rst_domains(),
      .seq_evt_done(seq_evt_done),
      .seq_evt_aborted(seq_evt_aborted),
      .seq_evt_timeout(seq_evt_timeout),
      .seq_evt_cfg_error(seq_evt_cfg_error),
      .seq_cfg_code(seq_cfg_code),
      .seq_cfg_session(seq_cfg_session),
      .seq_evt_hs_timeout(seq_evt_hs_timeout),
      .seq_evt_thermal(),
      .seq_abort_source(seq_abort_source),
      .seq_res_clear(seq_res_clear),
      .seq_res_ran(seq_res_ran),
      .seq_res_aborted(seq_res_aborted),
      .seq_res_mem_fail(),
      .seq_res_mem_repaired(),
      .seq_run_start(),
      .seq_throttle(),
      .seq_thr_run(),
      .seq_sess_start(seq_sess_start),
      .seq_mb_start(),
      .seq_mb_abort(),
      .seq_stop(seq_stop),
      .seq_abort(seq_abort),
      .seq_lead_extra(seq_lead_extra),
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
      .seq_golden_base(seq_golden_base)
  );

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
      .seq_scope(1'b0),
      .seq_scope_domain(3'd0),
      .seq_div_sel(seq_div_sel),
      .seq_se_pre(seq_se_pre),
      .seq_se_post(seq_se_post),
      .seq_nslot(seq_nslot),
      .seq_window(seq_window),
      .seq_domains(seq_domains),
      .seq_mode(seq_mode),
      .seq_init(seq_init),
      .mb_active(1'b0),
      .seq_abort(seq_abort),
      .seq_lead_extra(seq_lead_extra),
      .ssn_stream(1'b0),
      .ssn_rx_ok(1'b0),
      .ssn_tx_ok(1'b0),
      .seq_throttle(1'b0),
      .thr_level_next(2'd0),
      .rf_thr_gap_1(8'd0),
      .rf_thr_gap_2(8'd0),
      .shift_thr_wait(),
      .cut_se(cut_se),
      .chan_strobe(chan_strobe),
      .shift_rx_take(),
      .shift_tx_push(),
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

  bdf_occ #(
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_occ (
      .clk(clk),
      .rst_n(rst_n),
      .seq_gates_open(seq_gates_open),
      .seq_domain_run({NUM_DOMAINS{1'b1}}),
      .seq_domains(seq_domains),
      .seq_pulse_count(seq_pulse_count),
      .seq_pulse_start(seq_pulse_start),
      .shift_pulse_early(shift_pulse_early),
      .shift_capture_valid(shift_capture_valid),
      .shift_capture_slot(shift_capture_slot),
      .mb_domains_run({NUM_DOMAINS{1'b0}}),
      .cut_clk(cut_clk)
  );

  wire [NUM_DOMAINS-1:0] occ_enable = u_occ.occ_enable_q;

  // Watch the exit handshake and the run length
  logic test_mode_past_q;
  logic rst_req_past_q;
  logic [NUM_DOMAINS-1:0] cut_se_past_q;
  logic [2:0] ack_past_q;
  logic busy_past_q;
  logic [8:0] busy_cycles_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      test_mode_past_q <= 1'b0;
      rst_req_past_q <= 1'b0;
      cut_se_past_q <= '0;
      ack_past_q <= 3'd0;
      busy_past_q <= 1'b0;
      busy_cycles_q <= 9'd0;
    end else begin
      test_mode_past_q <= seq_test_mode;
      rst_req_past_q <= seq_rst_req;
      cut_se_past_q <= cut_se;
      busy_past_q <= seq_busy;
      ack_past_q <= {ack_past_q[1:0], rst_ack};
      if (!seq_busy) begin
        busy_cycles_q <= 9'd0;
      end else if (busy_cycles_q != 9'd511) begin
        busy_cycles_q <= busy_cycles_q + 9'd1;
      end
    end
  end

  // Keep the runs short, and the reset controller prompt for the response bound
  always @(posedge clk) begin
`ifdef RESPONSE
    assume (ack_wait_q < 3'(ACK_DELAY));
`endif
`ifdef RESPONSE
    assume (cfg_div_sel == DIV_SEL_2 && cfg_run_sessions <= 4'd1);
`else
    assume (cfg_div_sel != 2'd3 && cfg_run_sessions <= 4'd2);
`endif
    assume (cfg_se_pre <= 4'd2 && cfg_se_post <= 4'd2);
    assume (cfg_timeout == 24'd0);
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      // Tie the re-run fields, because both proofs are of BIST and top-up sessions
      assume (cfg_mode[session] <= MODE_TOPUP);
      assume (cfg_diag_session[session] == 3'd0 && cfg_diag_interval[session] == 16'd0);
      assume (cfg_domains[session][7:2] == 6'd0);
      assume (cfg_pulse_count[session][15:4] == 12'd0 && cfg_pulse_start[session][31:8] == 24'd0);
      assume (cfg_fill[session] == 3'd0 && !cfg_dyn_mask[session]);
      assume (cfg_xslice[session] == 128'd0 && cfg_mask_seed[session] == '0);
      assume (cfg_seed_base[session] == 6'd0 && cfg_golden_base[session] == 10'd0);
      assume (cfg_reseed[session] <= 24'd1 && cfg_checkpoint[session] <= 24'd1);
      assume (cfg_patterns[session] <= 24'd1);
      assume (cfg_init[session] <= 7'd4);
      assume (cfg_pulse_start[session][3:0] <= 4'd2 && cfg_pulse_start[session][7:4] <= 4'd2);
    end
  end

`ifdef RESPONSE
  always @(posedge clk) begin
    if (rst_n) begin
      // Every run ends within the bound
      assert (busy_cycles_q <= 9'(RUN_BOUND));

      // A run ends with done or a configuration error
      if (busy_past_q && !seq_busy) begin
        assert (seq_evt_done || seq_evt_cfg_error);
      end
    end
  end
`else
  always @(posedge clk) begin
    if (rst_n) begin
      // Mission mode only with the request up and the acknowledge through its synchronizer
      if (test_mode_past_q && !seq_test_mode) begin
        assert (rst_req_past_q && ack_past_q[2]);
        assert (cut_se_past_q == '0 && cut_se == '0);
      end

      // Scan enables low and clocks stopped while the request waits
      if (seq_rst_req && seq_test_mode) begin
        assert (cut_se == '0 && occ_enable == '0);
      end

      // No scan outside test mode
      if (!seq_test_mode) begin
        assert (cut_se == '0);
      end
    end
  end
`endif

endmodule
