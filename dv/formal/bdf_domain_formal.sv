// Domain scope proof wrapper

module bdf_domain_formal (
    input logic clk,
    input logic rf_start,
    input logic rf_start_tap,
    input logic rf_abort,
    input logic rf_abort_tap,
    input logic tap_reset_level,
    input logic rst_ack,
    input logic run_scope_next,
    input logic [2:0] run_domain_next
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
  localparam integer NUM_TP_CTRL = 2;
  localparam integer NUM_TP_OBS = 2;

  // Control points 0 and 1 in domains 0 and 1, observe points in 1 and 0
  localparam [767:0] TP_CTRL_DOMAIN = 768'o10;
  localparam [767:0] TP_OBS_DOMAIN = 768'o01;
  localparam [103:0] DOMAIN_CHAIN_LEN = 104'h0000000000000000000000004002;

  // Hold reset for the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Take the scope and D from free inputs while idle, because RUN_CFG is locked in a run
  // and a write cannot meet the START key in the same cycle
  logic cfg_run_scope;
  logic [2:0] cfg_run_domain;
  logic seq_busy;

  always_ff @(posedge clk) begin
    if (!seq_busy && !rf_start && !rf_start_tap) begin
      cfg_run_scope  <= run_scope_next;
      cfg_run_domain <= run_domain_next;
    end
  end

  // Hold one session configuration for every run
  logic [3:0] cfg_run_sessions;
  logic [1:0] cfg_div_sel;
  logic [3:0] cfg_se_pre;
  logic [3:0] cfg_se_post;
  logic [1:0] cfg_mode[NUM_SESSIONS];
  logic [7:0] cfg_domains[NUM_SESSIONS];
  logic [6:0] cfg_init[NUM_SESSIONS];
  logic [1:0] cfg_patterns[NUM_SESSIONS];
  logic [1:0] cfg_reseed[NUM_SESSIONS];
  logic [1:0] cfg_checkpoint[NUM_SESSIONS];
  logic [15:0] cfg_pulse_count[NUM_SESSIONS];
  logic [31:0] cfg_pulse_start[NUM_SESSIONS];
  logic [NUM_TP_CTRL-1:0] cfg_tp_ctrl[NUM_SESSIONS];
  logic [NUM_TP_OBS-1:0] cfg_tp_obs[NUM_SESSIONS];

  always_ff @(posedge clk) begin
    cfg_run_sessions <= cfg_run_sessions;
    cfg_div_sel <= cfg_div_sel;
    cfg_se_pre <= cfg_se_pre;
    cfg_se_post <= cfg_se_post;
    cfg_mode <= cfg_mode;
    cfg_domains <= cfg_domains;
    cfg_init <= cfg_init;
    cfg_patterns <= cfg_patterns;
    cfg_reseed <= cfg_reseed;
    cfg_checkpoint <= cfg_checkpoint;
    cfg_pulse_count <= cfg_pulse_count;
    cfg_pulse_start <= cfg_pulse_start;
    cfg_tp_ctrl <= cfg_tp_ctrl;
    cfg_tp_obs <= cfg_tp_obs;
  end

  // Register the test point enables of the selected session, as the register file does
  logic [2:0] seq_sess_sel;
  logic [NUM_TP_CTRL-1:0] rf_tp_ctrl;
  logic [NUM_TP_OBS-1:0] rf_tp_obs;

  wire select = seq_sess_sel[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rf_tp_ctrl <= '0;
      rf_tp_obs  <= '0;
    end else begin
      rf_tp_ctrl <= cfg_tp_ctrl[select];
      rf_tp_obs  <= cfg_tp_obs[select];
    end
  end

  // Design under proof
  logic seq_rst_req;
  logic [3:0] seq_state;
  logic [2:0] seq_session;
  logic seq_scope;
  logic [2:0] seq_scope_domain;
  logic [NUM_DOMAINS-1:0] seq_domain_run;
  logic [NUM_DOMAINS-1:0] seq_domain_test;
  logic [NUM_DOMAINS-1:0] seq_iso;
  logic [NUM_DOMAINS-1:0] seq_rst_domains;
  logic seq_sess_start;
  logic seq_stop;
  logic seq_abort;
  logic [13:0] seq_lead_extra;
  logic seq_scan_on;
  logic seq_gates_open;
  logic seq_tp_load;
  logic seq_tp_clear;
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

  logic [NUM_DOMAINS-1:0] cut_se;
  logic [NUM_DOMAINS-1:0] cut_clk;
  logic [NUM_TP_CTRL-1:0] cut_tp_ctrl_en;
  logic [NUM_TP_OBS-1:0] cut_tp_obs_en;
  logic shift_pulse_early;
  logic shift_capture_valid;
  logic [3:0] shift_capture_slot;
  logic shift_load_start;
  logic shift_done;
  logic shift_cut;
  logic shift_raw_end;

  bdf_seq #(
      .MAX_CHAIN_LEN (MAX_CHAIN_LEN),
      .NUM_CHANNELS  (NUM_CHANNELS),
      .NUM_DOMAINS   (NUM_DOMAINS),
      .PRPG_WIDTH    (PRPG_WIDTH),
      .NUM_SESSIONS  (NUM_SESSIONS),
      .NUM_SEEDS     (NUM_SEEDS),
      .GOLDEN_DEPTH  (GOLDEN_DEPTH),
      .NUM_TP_CTRL   (NUM_TP_CTRL),
      .NUM_TP_OBS    (NUM_TP_OBS),
      .TP_CTRL_DOMAIN(TP_CTRL_DOMAIN),
      .TP_OBS_DOMAIN (TP_OBS_DOMAIN)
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
      .rf_run_scope(cfg_run_scope),
      .rf_run_domain(cfg_run_domain),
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
      .rf_sess_fill(3'd0),
      .rf_sess_dyn_mask(1'b0),
      .rf_sess_init(cfg_init[select]),
      .rf_sess_patterns({22'd0, cfg_patterns[select]}),
      .rf_sess_reseed({22'd0, cfg_reseed[select]}),
      .rf_sess_checkpoint({22'd0, cfg_checkpoint[select]}),
      .rf_sess_seed_base(6'd0),
      .rf_sess_golden_base(10'd0),
      .rf_sess_pulse_count(cfg_pulse_count[select]),
      .rf_sess_pulse_start(cfg_pulse_start[select]),
      .rf_sess_mask_seed('0),
      .rf_sess_xslice(128'd0),
      .rf_sess_diag_session(3'd0),
      .rf_sess_diag_interval(16'd0),
      .rf_sess_mem_mode(2'd0),
      .rf_sess_mem_algorithm(4'd0),
      .rf_sess_mem_backgrounds(4'd0),
      .rf_sess_mem_set(16'd0),
      .rf_tp_ctrl(rf_tp_ctrl),
      .rf_tp_obs(rf_tp_obs),
      .shift_load_start(shift_load_start),
      .shift_raw_end(shift_raw_end),
      .shift_done(shift_done),
      .shift_cut(shift_cut),
      .mb_done(1'b0),
      .mb_res_fail(1'b0),
      .mb_res_repaired(1'b0),
      .seq_busy(seq_busy),
      .seq_test_mode(),
      .seq_tap_started(),
      .seq_rst_req(seq_rst_req),
      .seq_state(seq_state),
      .seq_session(seq_session),
      .seq_pattern(),
      .seq_sess_sel(seq_sess_sel),
      .seq_seed_index(),
      .seq_scope(seq_scope),
      .seq_scope_domain(seq_scope_domain),
      .seq_domain_run(seq_domain_run),
      .seq_domain_test(seq_domain_test),
      .seq_iso(seq_iso),
      .seq_rst_domains(seq_rst_domains),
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
      .seq_mb_start(),
      .seq_mb_abort(),
      .seq_stop(seq_stop),
      .seq_abort(seq_abort),
      .seq_lead_extra(seq_lead_extra),
      .seq_scan_on(seq_scan_on),
      .seq_gates_open(seq_gates_open),
      .seq_tp_load(seq_tp_load),
      .seq_tp_clear(seq_tp_clear),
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

  bdf_shift_ctrl #(
      .NUM_DOMAINS     (NUM_DOMAINS),
      .MAX_CHAIN_LEN   (MAX_CHAIN_LEN),
      .NUM_CHAINS      (NUM_CHAINS),
      .NUM_CHANNELS    (NUM_CHANNELS),
      .DOMAIN_CHAIN_LEN(DOMAIN_CHAIN_LEN)
  ) u_shift_ctrl (
      .clk(clk),
      .rst_n(rst_n),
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
      .chan_strobe(),
      .shift_rx_take(),
      .shift_tx_push(),
      .shift_pulse_early(shift_pulse_early),
      .shift_capture_valid(shift_capture_valid),
      .shift_capture_slot(shift_capture_slot),
      .shift_slice(),
      .shift_slice_first(),
      .shift_slice_index(),
      .shift_lead_w0(),
      .shift_window_w0(),
      .shift_tail_w0(),
      .shift_load_start(shift_load_start),
      .shift_done(shift_done),
      .shift_cut(shift_cut),
      .shift_topup_clear(),
      .shift_topup_inject(),
      .shift_raw_slice(),
      .shift_raw_first(),
      .shift_raw_end(shift_raw_end)
  );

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
      .mb_domains_run({NUM_DOMAINS{1'b0}}),
      .cut_clk(cut_clk)
  );

  bdf_tp_ctrl #(
      .TP_CTRL_BITS(NUM_TP_CTRL),
      .TP_OBS_BITS (NUM_TP_OBS)
  ) u_tp_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .seq_tp_load(seq_tp_load),
      .seq_tp_clear(seq_tp_clear),
      .rf_tp_ctrl(rf_tp_ctrl),
      .rf_tp_obs(rf_tp_obs),
      .cut_tp_ctrl_en(cut_tp_ctrl_en),
      .cut_tp_obs_en(cut_tp_obs_en)
  );

  wire [NUM_DOMAINS-1:0] occ_enable = u_occ.occ_enable_q;
  wire [NUM_DOMAINS-1:0] occ_capture_hit = u_occ.occ_capture_hit;

  // Steps of the sequencer's SETUP state
  localparam [2:0] SETUP_SELECT = 3'd0;
  localparam [2:0] SETUP_LATCH = 3'd2;
  localparam [2:0] SETUP_START = 3'd6;
  localparam [2:0] SETUP_RERUN = 3'd7;

  wire [2:0] seq_step = u_seq.step_q;
  wire [3:0] seq_run_sessions = u_seq.run_sessions_q;
  wire [2:0] shift_state = u_shift_ctrl.shift_state_q;
  wire [NUM_DOMAINS-1:0] scope_set = NUM_DOMAINS'(1) << seq_scope_domain;

  // Test points of the run's domain
  logic [NUM_TP_CTRL-1:0] tp_ctrl_inside;
  logic [NUM_TP_OBS-1:0] tp_obs_inside;

  always_comb begin
    for (int point = 0; point < NUM_TP_CTRL; point++) begin
      tp_ctrl_inside[point] = TP_CTRL_DOMAIN[3*point+:3] == seq_scope_domain;
    end
    for (int point = 0; point < NUM_TP_OBS; point++) begin
      tp_obs_inside[point] = TP_OBS_DOMAIN[3*point+:3] == seq_scope_domain;
    end
  end

  // Sessions that the configuration check passes in a run of one domain
  logic [NUM_SESSIONS-1:0] session_fits;
  logic [NUM_SESSIONS-1:0] session_in_run;

  always_comb begin
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      session_fits[session] = (cfg_mode[session] == MODE_BIST) &&
          (cfg_domains[session] == (8'd1 << seq_scope_domain)) &&
          ((cfg_tp_ctrl[session] & ~tp_ctrl_inside) == '0) &&
          ((cfg_tp_obs[session] & ~tp_obs_inside) == '0);
      session_in_run[session] = 4'(session) < seq_run_sessions;
    end
  end

  wire seq_checked = seq_busy && (seq_state != SEQ_CHECK);
  wire seq_in_session = (seq_state == SEQ_RUN) || (seq_state == SEQ_DRAIN);
  wire seq_latched = seq_in_session ||
      ((seq_state == SEQ_SETUP) && (seq_step > SETUP_LATCH) && (seq_step <= SETUP_START));

  // Keep the runs short
  // Patterns, reseed and checkpoint intervals are 0 to 3 and the X slice list, the mask seed
  // and the timeout are zero, because their counters only slow the proof down and the
  // timeout takes the same abort path as the free ABORT key.
  always @(posedge clk) begin
    assume (cfg_div_sel == DIV_SEL_2 && cfg_run_sessions <= 4'd2);
    assume (cfg_se_pre <= 4'd1 && cfg_se_post <= 4'd1);
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      assume (cfg_mode[session] <= MODE_TOPUP);
      assume (cfg_domains[session][7:NUM_DOMAINS] == '0);
      assume (cfg_pulse_count[session][15:4] == '0 && cfg_pulse_start[session][31:8] == '0);
      assume (cfg_init[session] <= 7'd2);
      assume (cfg_pulse_start[session][3:0] <= 4'd1 && cfg_pulse_start[session][7:4] <= 4'd1);
    end
  end

  // Fourth invariant
  always @(posedge clk) begin
    if (rst_n) begin
`ifdef SCOPE
      // The scope covers the whole run, from the START edge to idle
      if (seq_busy && cfg_run_scope) begin
        assert (seq_scope && seq_scope_domain == cfg_run_domain);
      end

      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        if (seq_scope && seq_scope_domain != 3'(domain)) begin
          assert (!seq_domain_test[domain]);
          assert (!seq_iso[domain]);
          assert (!seq_rst_domains[domain]);
        end
      end
`endif

`ifdef CLOCK
      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        if (seq_scope && seq_scope_domain != 3'(domain)) begin
          assert (occ_enable[domain]);
          assert (!occ_capture_hit[domain]);
        end
      end
`endif

`ifdef SCAN
      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        if (seq_scope && seq_scope_domain != 3'(domain)) begin
          assert (!cut_se[domain]);
        end
      end
`endif

`ifdef POINTS
      for (int point = 0; point < NUM_TP_CTRL; point++) begin
        if (seq_scope && TP_CTRL_DOMAIN[3*point+:3] != seq_scope_domain) begin
          assert (!cut_tp_ctrl_en[point]);
        end
      end

      for (int point = 0; point < NUM_TP_OBS; point++) begin
        if (seq_scope && TP_OBS_DOMAIN[3*point+:3] != seq_scope_domain) begin
          assert (!cut_tp_obs_en[point]);
        end
      end
`endif
    end
  end

  // Session invariants
  // These are proved along with the properties that need them, and they let abc pdr close
  // the induction without learning the configuration check clause by clause.
`ifdef SESSION_INVARIANTS
  always @(posedge clk) begin
    if (rst_n) begin
      // Every session of a checked run of one domain passed the check
      if (seq_scope && seq_checked) begin
        assert ((session_fits | ~session_in_run) == '1);
      end

      // Set-up reads the session it counts, and never a re-run target
      if (seq_scope && (seq_state == SEQ_SETUP || seq_in_session)) begin
        assert (seq_sess_sel == seq_session);
        assert (seq_step != SETUP_RERUN);
        if (seq_state == SEQ_SETUP && seq_step == SETUP_SELECT) begin
          assert (4'(seq_session) + 4'd1 < seq_run_sessions);
        end else begin
          assert (4'(seq_session) < seq_run_sessions);
        end
      end
    end
  end
`endif

`ifdef SHIFT_INVARIANTS
  always @(posedge clk) begin
    if (rst_n) begin
      // The shift controller runs only inside a session
      if (!seq_in_session) begin
        assert (shift_state == SHIFT_IDLE);
        assert (!shift_capture_valid);
      end

      // A latched session holds the run's domain only
      if (seq_scope && seq_latched) begin
        assert (seq_domains == scope_set);
      end
    end
  end
`endif

endmodule
