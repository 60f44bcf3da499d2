// Session sequencer

module bdf_seq #(
    parameter integer MAX_CHAIN_LEN = 256,
    parameter integer NUM_CHANNELS  = 2,
    parameter integer NUM_DOMAINS   = 2,
    parameter integer PRPG_WIDTH    = 32,
    parameter integer NUM_SESSIONS  = 4,
    parameter integer NUM_SEEDS     = 8,
    parameter integer GOLDEN_DEPTH  = 32,
    parameter integer NUM_MEMS      = 4,
    parameter integer SSN_WIDTH     = 8,
    parameter integer NUM_TP_CTRL   = 16,
    parameter integer NUM_TP_OBS    = 16,

    parameter [767:0] TP_CTRL_DOMAIN = 768'd0,
    parameter [767:0] TP_OBS_DOMAIN  = 768'd0
) (
    input wire clk,
    input wire rst_n,

    input wire rf_start,
    input wire rf_start_tap,
    input wire rf_abort,
    input wire rf_abort_tap,
    input wire tap_reset_level,
    input wire rst_ack,

    input wire [ 3:0] rf_run_sessions,
    input wire [ 1:0] rf_div_sel,
    input wire [ 3:0] rf_se_pre,
    input wire [ 3:0] rf_se_post,
    input wire [23:0] rf_timeout,
    input wire        rf_run_scope,
    input wire [ 2:0] rf_run_domain,

    input wire        rf_ssn_source,
    input wire        rf_ssn_node_en,
    input wire        rf_ssn_rx_en,
    input wire        rf_ssn_tx_en,
    input wire [ 7:0] rf_ssn_packet_m1,
    input wire [12:0] rf_ssn_offset,
    input wire        ssn_overrun,

    input wire rf_thr_enable,
    input wire thr_critical,
    input wire thr_stale,
    input wire thr_valid,
    input wire thr_crit_req,

    input wire [           1:0] rf_sess_mode,
    input wire [           7:0] rf_sess_domains,
    input wire [           2:0] rf_sess_fill,
    input wire                  rf_sess_dyn_mask,
    input wire [           6:0] rf_sess_init,
    input wire [          23:0] rf_sess_patterns,
    input wire [          23:0] rf_sess_reseed,
    input wire [          23:0] rf_sess_checkpoint,
    input wire [           5:0] rf_sess_seed_base,
    input wire [           9:0] rf_sess_golden_base,
    input wire [          15:0] rf_sess_pulse_count,
    input wire [          31:0] rf_sess_pulse_start,
    input wire [PRPG_WIDTH-1:0] rf_sess_mask_seed,
    input wire [         127:0] rf_sess_xslice,
    input wire [           2:0] rf_sess_diag_session,
    input wire [          15:0] rf_sess_diag_interval,
    input wire [           1:0] rf_sess_mem_mode,
    input wire [           3:0] rf_sess_mem_algorithm,
    input wire [           3:0] rf_sess_mem_backgrounds,
    input wire [          15:0] rf_sess_mem_set,

    input wire [((NUM_TP_CTRL > 0) ? NUM_TP_CTRL : 1)-1:0] rf_tp_ctrl,
    input wire [  ((NUM_TP_OBS > 0) ? NUM_TP_OBS : 1)-1:0] rf_tp_obs,

    input wire shift_load_start,
    input wire shift_raw_end,
    input wire shift_done,
    input wire shift_cut,

    input wire mb_done,
    input wire mb_res_fail,
    input wire mb_res_repaired,

    output wire        seq_busy,
    output wire        seq_test_mode,
    output wire        seq_tap_started,
    output wire        seq_rst_req,
    output wire [ 3:0] seq_state,
    output wire [ 2:0] seq_session,
    output wire [23:0] seq_pattern,
    output wire [ 2:0] seq_sess_sel,
    output wire [ 5:0] seq_seed_index,

    output wire                   seq_scope,
    output wire [            2:0] seq_scope_domain,
    output wire [NUM_DOMAINS-1:0] seq_domain_run,
    output wire [NUM_DOMAINS-1:0] seq_domain_test,
    output wire [NUM_DOMAINS-1:0] seq_iso,
    output wire [NUM_DOMAINS-1:0] seq_rst_domains,

    output wire       seq_evt_done,
    output wire       seq_evt_aborted,
    output wire       seq_evt_timeout,
    output wire       seq_evt_cfg_error,
    output wire [7:0] seq_cfg_code,
    output wire [2:0] seq_cfg_session,
    output wire       seq_evt_hs_timeout,
    output wire       seq_evt_thermal,
    output wire [2:0] seq_abort_source,
    output wire       seq_res_clear,
    output wire       seq_res_ran,
    output wire       seq_res_aborted,
    output wire       seq_res_mem_fail,
    output wire       seq_res_mem_repaired,

    output wire seq_run_start,
    output wire seq_throttle,
    output wire seq_thr_run,
    output wire seq_sess_start,
    output wire seq_mb_start,
    output wire seq_mb_abort,
    output wire seq_stop,
    output wire seq_abort,
    output wire [13:0] seq_lead_extra,
    output wire seq_scan_on,
    output wire seq_gates_open,
    output wire seq_tp_load,
    output wire seq_tp_clear,
    output wire seq_ff_load,
    output wire seq_ff_step,
    output wire seq_load_last,

    output wire [            1:0] seq_div_sel,
    output wire [            3:0] seq_se_pre,
    output wire [            3:0] seq_se_post,
    output wire [            4:0] seq_nslot,
    output wire [            6:0] seq_window,
    output wire [NUM_DOMAINS-1:0] seq_domains,
    output wire [           15:0] seq_pulse_count,
    output wire [           31:0] seq_pulse_start,
    output wire [            1:0] seq_mode,
    output wire [            6:0] seq_init,
    output wire [            2:0] seq_fill,
    output wire                   seq_dyn_mask,
    output wire [ PRPG_WIDTH-1:0] seq_mask_seed,
    output wire [          127:0] seq_xslice,
    output wire                   seq_load_first,
    output wire                   seq_interval_end,
    output wire                   seq_reseed_next,
    output wire [           15:0] seq_interval,
    output wire [            9:0] seq_golden_base
);

  `include "bdf_defs.vh"
  `include "bdf_regmap.vh"

  localparam integer HS_COUNT_BITS = $clog2(HANDSHAKE_TIMEOUT_CYCLES);
  localparam integer PRESCALE_BITS = $clog2(TIMEOUT_UNIT_CYCLES);
  localparam integer HS_COUNT_LAST_VALUE = HANDSHAKE_TIMEOUT_CYCLES - 1;
  localparam integer PRESCALE_LAST_VALUE = TIMEOUT_UNIT_CYCLES - 1;
  localparam [HS_COUNT_BITS-1:0] HS_COUNT_LAST = HS_COUNT_LAST_VALUE[HS_COUNT_BITS-1:0];
  localparam [PRESCALE_BITS-1:0] PRESCALE_LAST = PRESCALE_LAST_VALUE[PRESCALE_BITS-1:0];
  localparam integer ENTRY_CYCLES = SSN_ENTRY_UNIT * (NUM_SESSIONS + 1);
  localparam integer ENTRY_BITS = $clog2(ENTRY_CYCLES + 1);
  localparam integer ENTRY_LAST_VALUE = ENTRY_CYCLES - 1;
  localparam [ENTRY_BITS-1:0] ENTRY_LAST = ENTRY_LAST_VALUE[ENTRY_BITS-1:0];
  localparam [NUM_DOMAINS-1:0] ALL_DOMAINS = {NUM_DOMAINS{1'b1}};
  localparam integer SETTLE_LAST_VALUE = ISO_SETTLE_CYCLES - 2;
  localparam integer RELEASE_LAST_VALUE = ISO_RELEASE_CYCLES - 1;
  localparam [2:0] SETTLE_LAST = SETTLE_LAST_VALUE[2:0];
  localparam [2:0] RELEASE_LAST = RELEASE_LAST_VALUE[2:0];

  // Name the steps inside a state
  localparam [2:0] ENTER_CLOSE = 3'd0;
  localparam [2:0] ENTER_TEST_MODE = 3'd1;
  localparam [2:0] ENTER_ISOLATE = 3'd2;
  localparam [2:0] ENTER_SETTLE = 3'd3;
  localparam [2:0] SETUP_SELECT = 3'd0;
  localparam [2:0] SETUP_FETCH = 3'd1;
  localparam [2:0] SETUP_LATCH = 3'd2;

  // Leave four cycles between the seed index and the start strobe, because the lead-in
  // reseeds soon after the strobe and rf_seed follows the index one cycle late.
  localparam [2:0] SETUP_LAUNCH = 3'd5;
  localparam [2:0] SETUP_START = 3'd6;
  localparam [2:0] SETUP_RERUN = 3'd7;
  localparam [2:0] STOP_SCAN_OFF = 3'd0;
  localparam [2:0] STOP_SE_LOW = 3'd1;

  // Report the ABORT key as one source from either master
  wire unused_abort_tap = rf_abort_tap;

  // Synchronize the reset acknowledge and the TAP reset level
  wire rst_ack_sync;
  wire tap_reset_sync;

  bdf_sync #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_rst_ack_sync (
      .clk(clk),
      .rst_n(rst_n),
      .data_in(rst_ack),
      .data_out(rst_ack_sync)
  );

  bdf_sync #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_tap_reset_sync (
      .clk(clk),
      .rst_n(rst_n),
      .data_in(tap_reset_level),
      .data_out(tap_reset_sync)
  );

  // Hold the control state
  reg [3:0] state_q;
  reg [2:0] step_q;
  reg busy_q;
  reg test_mode_q;
  reg scan_on_q;
  reg gates_open_q;
  reg rst_req_q;
  reg tp_load_q;
  reg sess_start_q;
  reg mb_start_q;
  reg res_clear_q;
  reg res_ran_q;
  reg res_aborted_q;
  reg res_mem_fail_q;
  reg res_mem_repaired_q;
  reg [2:0] session_q;
  reg [2:0] sess_sel_q;
  reg [3:0] run_sessions_q;
  reg tap_started_q;
  reg stream_q;
  reg run_start_q;
  reg throttle_q;

  // Hold the scope of the run and the domain outputs
  reg scope_q;
  reg [2:0] scope_domain_q;
  reg [NUM_DOMAINS-1:0] domain_run_q;
  reg [NUM_DOMAINS-1:0] domain_test_q;
  reg [NUM_DOMAINS-1:0] iso_q;
  reg [2:0] iso_count_q;
  reg retry_q;

  // Hold the abort and the timeout
  reg abort_pending_q;
  reg [2:0] abort_source_q;
  reg timeout_armed_q;
  reg [PRESCALE_BITS-1:0] timeout_prescale_q;
  reg [RM_TIMEOUT_WIDTH-1:0] timeout_units_q;

  // Count the handshake waits
  reg [HS_COUNT_BITS-1:0] hs_count_q;
  reg hs_expired_q;
  reg hs_retry_ok_q;

  // Hold the events
  reg evt_done_q;
  reg evt_aborted_q;
  reg evt_timeout_q;
  reg evt_cfg_error_q;
  reg evt_hs_timeout_q;
  reg evt_thermal_q;
  reg [7:0] cfg_code_q;
  reg [2:0] cfg_session_q;

  // Hold a passed stream run until its fixed entry edge
  reg check_passed_q;
  reg [ENTRY_BITS-1:0] entry_count_q;
  wire entry_due = !stream_q || (entry_count_q == ENTRY_LAST);

  // Check the configuration
  wire check_run = (state_q == SEQ_CHECK) && !check_passed_q;
  wire [2:0] check_sess_sel;
  wire [2:0] check_session;
  wire check_first_rerun;
  wire [2:0] check_first_target;
  wire check_done;
  wire [7:0] check_code;
  wire check_throttle;

  bdf_seq_check #(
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
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .check_run(check_run),
      .check_scope(scope_q),
      .check_domain(scope_domain_q),
      .rf_run_sessions(rf_run_sessions),
      .rf_div_sel(rf_div_sel),
      .rf_se_pre(rf_se_pre),
      .rf_se_post(rf_se_post),
      .rf_timeout(rf_timeout),
      .check_stream(stream_q),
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
      .rf_sess_xslice(rf_sess_xslice),
      .rf_sess_diag_session(rf_sess_diag_session),
      .rf_sess_diag_interval(rf_sess_diag_interval),
      .rf_sess_mem_mode(rf_sess_mem_mode),
      .rf_sess_mem_algorithm(rf_sess_mem_algorithm),
      .rf_sess_mem_backgrounds(rf_sess_mem_backgrounds),
      .rf_sess_mem_set(rf_sess_mem_set),
      .rf_tp_ctrl(rf_tp_ctrl),
      .rf_tp_obs(rf_tp_obs),
      .check_sess_sel(check_sess_sel),
      .check_session(check_session),
      .check_first_rerun(check_first_rerun),
      .check_first_target(check_first_target),
      .check_done(check_done),
      .check_code(check_code),
      .check_throttle(check_throttle)
  );

  // Latch the session fields and count loads
  wire in_session = (state_q == SEQ_RUN) || (state_q == SEQ_DRAIN);
  wire rerun_start = (state_q == SEQ_SETUP) && (step_q == SETUP_LATCH) &&
      (rf_sess_mode == MODE_RERUN);
  wire rerun_run = (state_q == SEQ_SETUP) && (step_q == SETUP_RERUN) && !abort_pending_q;
  wire rerun_latch;
  wire sess_latch = ((state_q == SEQ_SETUP) && (step_q == SETUP_LATCH) && !rerun_start) ||
      rerun_latch;
  wire load_start = in_session && shift_load_start;
  wire load_last;
  wire [23:0] rerun_first_pattern;
  wire [23:0] rerun_loads_left;
  wire [23:0] rerun_reseed_left;
  wire [5:0] rerun_seed_index;
  wire rerun_done;

  bdf_seq_rerun #(
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN)
  ) u_rerun (
      .clk(clk),
      .rst_n(rst_n),
      .rerun_start(rerun_start),
      .rerun_run(rerun_run),
      .rf_sess_diag_interval(rf_sess_diag_interval),
      .rf_sess_patterns(rf_sess_patterns),
      .rf_sess_reseed(rf_sess_reseed),
      .rf_sess_checkpoint(rf_sess_checkpoint),
      .rf_sess_seed_base(rf_sess_seed_base),
      .rerun_latch(rerun_latch),
      .rerun_first_pattern(rerun_first_pattern),
      .rerun_loads_left(rerun_loads_left),
      .rerun_reseed_left(rerun_reseed_left),
      .rerun_seed_index(rerun_seed_index),
      .rerun_ff_load(seq_ff_load),
      .rerun_ff_step(seq_ff_step),
      .rerun_done(rerun_done)
  );

  bdf_seq_session #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_DOMAINS (NUM_DOMAINS),
      .PRPG_WIDTH  (PRPG_WIDTH)
  ) u_session (
      .clk(clk),
      .rst_n(rst_n),
      .sess_latch(sess_latch),
      .sess_rerun(rerun_latch),
      .rerun_first_pattern(rerun_first_pattern),
      .rerun_loads_left(rerun_loads_left),
      .rerun_reseed_left(rerun_reseed_left),
      .rerun_seed_index(rerun_seed_index),
      .load_start(load_start),
      .rf_div_sel(rf_div_sel),
      .rf_se_pre(rf_se_pre),
      .rf_se_post(rf_se_post),
      .rf_sess_mode(rf_sess_mode),
      .rf_sess_domains(rf_sess_domains[NUM_DOMAINS-1:0]),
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
      .seq_golden_base(seq_golden_base),
      .seq_pattern(seq_pattern),
      .seq_load_first(seq_load_first),
      .seq_interval_end(seq_interval_end),
      .seq_reseed_next(seq_reseed_next),
      .seq_interval(seq_interval),
      .seq_seed_index(seq_seed_index),
      .load_last(load_last)
  );

  // Note a session that has applied its last load, or in a re-run unloaded its last
  // pattern, because an abort after that point leaves the session run to its end.
  reg rerun_complete_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rerun_complete_q <= 1'b0;
    end else if (sess_latch) begin
      rerun_complete_q <= 1'b0;
    end else if (in_session && shift_raw_end && load_last) begin
      rerun_complete_q <= 1'b1;
    end
  end

  // A session cut at a stream wait has not finished its last load
  wire sess_complete = !shift_cut && ((seq_mode == MODE_RERUN) ? rerun_complete_q : load_last);

  // End a memory session on the controller's done strobe
  wire memory = (seq_mode == MODE_MEMORY);
  wire sess_end = memory ? mb_done : shift_done;

  // Decode the abort requests
  wire abortable = (state_q == SEQ_CHECK) || (state_q == SEQ_ENTER) ||
      (state_q == SEQ_SETUP) || in_session;
  wire timeout_fire = timeout_armed_q && (timeout_prescale_q == PRESCALE_LAST) &&
      (timeout_units_q == {{(RM_TIMEOUT_WIDTH - 1) {1'b0}}, 1'b1});
  wire abort_tap = tap_started_q && tap_reset_sync;

  // Take the rising edge of the overrun flag as a stream error
  reg overrun_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overrun_q <= 1'b0;
    end else begin
      overrun_q <= ssn_overrun;
    end
  end

  wire abort_stream = stream_q && ssn_overrun && !overrun_q;

  // Take the rising edge of the critical request as a thermal abort
  reg  crit_req_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crit_req_q <= 1'b0;
    end else begin
      crit_req_q <= thr_crit_req;
    end
  end

  wire abort_thermal = thr_crit_req && !crit_req_q;
  wire abort_request = abortable && !abort_pending_q &&
      (rf_abort || abort_tap || timeout_fire || abort_stream || abort_thermal);

  reg [2:0] abort_request_source;

  always @* begin
    if (rf_abort) begin
      abort_request_source = RM_ABORT_SRC_KEY;
    end else if (abort_tap) begin
      abort_request_source = RM_ABORT_SRC_TAP_RESET;
    end else if (timeout_fire) begin
      abort_request_source = RM_ABORT_SRC_TIMEOUT;
    end else if (abort_stream) begin
      abort_request_source = RM_ABORT_SRC_STREAM;
    end else begin
      abort_request_source = RM_ABORT_SRC_THERMAL;
    end
  end

  // Report a timeout and a thermal abort each by its own sticky bit
  wire source_timeout = (abort_source_q == RM_ABORT_SRC_TIMEOUT);
  wire source_thermal = (abort_source_q == RM_ABORT_SRC_THERMAL);
  wire source_aborted = !source_timeout && !source_thermal;

  // Count the cycles from START to the entry edge of a stream run
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_count_q <= {ENTRY_BITS{1'b0}};
    end else if (state_q == SEQ_IDLE) begin
      entry_count_q <= {{(ENTRY_BITS - 1) {1'b0}}, 1'b1};
    end else if ((state_q == SEQ_CHECK) && !entry_due) begin
      entry_count_q <= entry_count_q + 1'b1;
    end
  end

  // Lengthen the lead-in of a streamed top-up session by 32 packets
  reg [13:0] lead_extra_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_extra_q <= 14'd0;
    end else if (stream_q && (seq_mode == MODE_TOPUP)) begin
      lead_extra_q <= {1'b0, rf_ssn_packet_m1, 5'd0} + 14'd32;
    end else begin
      lead_extra_q <= 14'd0;
    end
  end

  // Count the run timeout
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_armed_q    <= 1'b0;
      timeout_prescale_q <= {PRESCALE_BITS{1'b0}};
      timeout_units_q    <= {RM_TIMEOUT_WIDTH{1'b0}};
    end else if ((state_q == SEQ_IDLE) && rf_start) begin
      timeout_armed_q    <= (rf_timeout != {RM_TIMEOUT_WIDTH{1'b0}});
      timeout_prescale_q <= {PRESCALE_BITS{1'b0}};
      timeout_units_q    <= rf_timeout;
    end else if (!abortable || timeout_fire) begin
      timeout_armed_q <= 1'b0;
    end else if (timeout_armed_q) begin
      timeout_prescale_q <= timeout_prescale_q + 1'b1;
      if (timeout_prescale_q == PRESCALE_LAST) begin
        timeout_units_q <= timeout_units_q - 1'b1;
      end
    end
  end

  // Watch each handshake wait, one event per wait
  wire retry_rise = (state_q == SEQ_EXIT_REQ) && retry_q && !rst_ack_sync;
  wire hs_waiting = ((state_q == SEQ_EXIT_REQ) && !retry_q && !rst_ack_sync) ||
      ((state_q == SEQ_EXIT_WAIT) && rst_ack_sync);
  wire hs_restart = ((state_q == SEQ_EXIT_STOP) && (step_q == STOP_SE_LOW)) ||
      (state_q == SEQ_EXIT_RELEASE) || retry_rise;

  // Take an ABORT key as a retry only after STICKY has shown the timeout of this wait. The
  // release wins when rst_ack arrives in the same cycle as the key.
  wire retry_take = (state_q == SEQ_EXIT_REQ) && !retry_q && !rst_ack_sync &&
      hs_retry_ok_q && rf_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hs_count_q       <= {HS_COUNT_BITS{1'b0}};
      hs_expired_q     <= 1'b0;
      hs_retry_ok_q    <= 1'b0;
      evt_hs_timeout_q <= 1'b0;
    end else begin
      evt_hs_timeout_q <= 1'b0;
      hs_retry_ok_q    <= hs_expired_q && !hs_restart && (state_q == SEQ_EXIT_REQ);
      if (hs_restart) begin
        hs_count_q   <= {HS_COUNT_BITS{1'b0}};
        hs_expired_q <= 1'b0;
      end else if (hs_waiting && !hs_expired_q) begin
        hs_count_q <= hs_count_q + 1'b1;
        if (hs_count_q == HS_COUNT_LAST) begin
          hs_expired_q     <= 1'b1;
          evt_hs_timeout_q <= 1'b1;
        end
      end
    end
  end

  // Decode the domain of a run of one domain
  reg [NUM_DOMAINS-1:0] run_domain_select;
  integer domain;

  always @* begin
    for (domain = 0; domain < NUM_DOMAINS; domain = domain + 1) begin
      run_domain_select[domain] = ({29'd0, rf_run_domain} == domain);
    end
  end

  // Sequence the run
  wire last_session = ({1'b0, session_q} + 4'd1) >= run_sessions_q;
  wire [2:0] next_session = session_q + 3'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q            <= SEQ_IDLE;
      step_q             <= 3'd0;
      busy_q             <= 1'b0;
      test_mode_q        <= 1'b0;
      scan_on_q          <= 1'b0;
      gates_open_q       <= 1'b1;
      rst_req_q          <= 1'b0;
      tp_load_q          <= 1'b0;
      sess_start_q       <= 1'b0;
      mb_start_q         <= 1'b0;
      res_clear_q        <= 1'b0;
      res_ran_q          <= 1'b0;
      res_aborted_q      <= 1'b0;
      res_mem_fail_q     <= 1'b0;
      res_mem_repaired_q <= 1'b0;
      session_q          <= 3'd0;
      sess_sel_q         <= 3'd0;
      run_sessions_q     <= 4'd0;
      tap_started_q      <= 1'b0;
      stream_q           <= 1'b0;
      run_start_q        <= 1'b0;
      throttle_q         <= 1'b0;
      scope_q            <= 1'b0;
      scope_domain_q     <= 3'd0;
      domain_run_q       <= ALL_DOMAINS;
      domain_test_q      <= {NUM_DOMAINS{1'b0}};
      iso_q              <= {NUM_DOMAINS{1'b0}};
      iso_count_q        <= 3'd0;
      retry_q            <= 1'b0;
      check_passed_q     <= 1'b0;
      abort_pending_q    <= 1'b0;
      abort_source_q     <= RM_ABORT_SRC_NONE;
      evt_done_q         <= 1'b0;
      evt_aborted_q      <= 1'b0;
      evt_timeout_q      <= 1'b0;
      evt_cfg_error_q    <= 1'b0;
      evt_thermal_q      <= 1'b0;
      cfg_code_q         <= CFG_OK;
      cfg_session_q      <= 3'd0;
    end else begin
      // Clear the one-cycle pulses
      tp_load_q          <= 1'b0;
      sess_start_q       <= 1'b0;
      mb_start_q         <= 1'b0;
      res_clear_q        <= 1'b0;
      res_ran_q          <= 1'b0;
      res_aborted_q      <= 1'b0;
      res_mem_fail_q     <= 1'b0;
      res_mem_repaired_q <= 1'b0;
      evt_done_q         <= 1'b0;
      evt_aborted_q      <= 1'b0;
      evt_timeout_q      <= 1'b0;
      evt_cfg_error_q    <= 1'b0;
      evt_thermal_q      <= 1'b0;
      run_start_q        <= 1'b0;

      // Keep the first abort and its source
      if (abort_request) begin
        abort_pending_q <= 1'b1;
        abort_source_q  <= abort_request_source;
      end

      case (state_q)
        SEQ_IDLE: begin
          if (rf_start) begin
            state_q         <= SEQ_CHECK;
            busy_q          <= 1'b1;
            tap_started_q   <= rf_start_tap;
            stream_q        <= rf_ssn_source;
            run_start_q     <= 1'b1;
            scope_q         <= rf_run_scope;
            scope_domain_q  <= rf_run_scope ? rf_run_domain : 3'd0;
            domain_run_q    <= rf_run_scope ? run_domain_select : ALL_DOMAINS;
            check_passed_q  <= 1'b0;
            run_sessions_q  <= rf_run_sessions;
            session_q       <= 3'd0;
            sess_sel_q      <= 3'd0;
            abort_pending_q <= 1'b0;
            abort_source_q  <= RM_ABORT_SRC_NONE;
            cfg_code_q      <= CFG_OK;
            cfg_session_q   <= 3'd0;
          end
        end

        SEQ_CHECK: begin
          if (abort_pending_q) begin
            // Leave without touching the CUT
            state_q         <= SEQ_IDLE;
            check_passed_q  <= 1'b0;
            busy_q          <= 1'b0;
            scope_q         <= 1'b0;
            scope_domain_q  <= 3'd0;
            domain_run_q    <= ALL_DOMAINS;
            abort_pending_q <= 1'b0;
            evt_done_q      <= 1'b1;
            evt_aborted_q   <= source_aborted;
            evt_timeout_q   <= source_timeout;
            evt_thermal_q   <= source_thermal;
          end else if (check_done && (check_code != CFG_OK)) begin
            state_q         <= SEQ_IDLE;
            check_passed_q  <= 1'b0;
            busy_q          <= 1'b0;
            scope_q         <= 1'b0;
            scope_domain_q  <= 3'd0;
            domain_run_q    <= ALL_DOMAINS;
            abort_pending_q <= 1'b0;
            abort_source_q  <= RM_ABORT_SRC_NONE;
            evt_cfg_error_q <= 1'b1;
            cfg_code_q      <= check_code;
            cfg_session_q   <= check_session;
          end else if ((check_done || check_passed_q) && entry_due) begin
            // A run of one domain isolates it before its gate closes
            state_q        <= SEQ_ENTER;
            step_q         <= scope_q ? ENTER_ISOLATE : ENTER_CLOSE;
            throttle_q     <= check_throttle;
            check_passed_q <= 1'b0;
            gates_open_q   <= scope_q;
            res_clear_q    <= 1'b1;
            sess_sel_q     <= check_first_rerun ? check_first_target : 3'd0;
          end else if (check_done) begin
            check_passed_q <= 1'b1;
          end
        end

        // Finish the entry even on an abort, so that every exit runs the handshake
        SEQ_ENTER: begin
          if (step_q == ENTER_ISOLATE) begin
            step_q      <= ENTER_SETTLE;
            iso_q       <= domain_run_q;
            iso_count_q <= SETTLE_LAST;
          end else if (step_q == ENTER_SETTLE) begin
            if (iso_count_q == 3'd0) begin
              step_q       <= ENTER_CLOSE;
              gates_open_q <= 1'b0;
            end else begin
              iso_count_q <= iso_count_q - 3'd1;
            end
          end else if (step_q == ENTER_CLOSE) begin
            step_q     <= ENTER_TEST_MODE;
            tp_load_q  <= 1'b1;
            sess_sel_q <= 3'd0;
          end else begin
            state_q       <= SEQ_SETUP;
            step_q        <= SETUP_FETCH;
            test_mode_q   <= !scope_q;
            domain_test_q <= scope_q ? domain_run_q : ALL_DOMAINS;
            scan_on_q     <= 1'b1;
          end
        end

        SEQ_SETUP: begin
          if (step_q == SETUP_SELECT) begin
            session_q  <= next_session;
            sess_sel_q <= next_session;
          end

          if (step_q == SETUP_START) begin
            state_q <= SEQ_RUN;
          end else if (rerun_start && !abort_pending_q) begin
            // Read the target session from here on
            step_q     <= SETUP_RERUN;
            sess_sel_q <= rf_sess_diag_session;
          end else if (abort_pending_q) begin
            // Report the session being set up as aborted
            state_q       <= SEQ_EXIT_STOP;
            step_q        <= STOP_SCAN_OFF;
            scan_on_q     <= 1'b0;
            res_aborted_q <= 1'b1;
          end else if (step_q == SETUP_RERUN) begin
            if (rerun_done) begin
              step_q <= SETUP_LATCH + 3'd1;
            end
          end else begin
            step_q       <= step_q + 3'd1;
            sess_start_q <= (step_q == SETUP_LAUNCH) && !memory;
            mb_start_q   <= (step_q == SETUP_LAUNCH) && memory;
            tp_load_q    <= (step_q == SETUP_LAUNCH) && (session_q != 3'd0);
          end
        end

        SEQ_RUN, SEQ_DRAIN: begin
          if (sess_end) begin
            res_ran_q          <= (sess_complete && !memory) || !abort_pending_q;
            res_aborted_q      <= (!sess_complete || memory) && abort_pending_q;
            res_mem_fail_q     <= memory && mb_res_fail;
            res_mem_repaired_q <= memory && mb_res_repaired;
            if (abort_pending_q || last_session) begin
              state_q   <= SEQ_EXIT_STOP;
              step_q    <= STOP_SCAN_OFF;
              scan_on_q <= 1'b0;
            end else begin
              state_q <= SEQ_SETUP;
              step_q  <= SETUP_SELECT;
            end
          end else if (abort_pending_q || (load_last && !memory)) begin
            state_q <= SEQ_DRAIN;
          end
        end

        SEQ_EXIT_STOP: begin
          if (step_q == STOP_SCAN_OFF) begin
            step_q <= STOP_SE_LOW;
          end else begin
            state_q   <= SEQ_EXIT_REQ;
            rst_req_q <= 1'b1;
          end
        end

        // Drop the request for a retry and raise it again once the old answer has gone
        SEQ_EXIT_REQ: begin
          if (retry_q) begin
            if (!rst_ack_sync) begin
              retry_q   <= 1'b0;
              rst_req_q <= 1'b1;
            end
          end else if (rst_ack_sync) begin
            state_q       <= SEQ_EXIT_RELEASE;
            test_mode_q   <= 1'b0;
            domain_test_q <= {NUM_DOMAINS{1'b0}};
            gates_open_q  <= 1'b1;
            iso_count_q   <= RELEASE_LAST;
          end else if (retry_take) begin
            retry_q   <= 1'b1;
            rst_req_q <= 1'b0;
          end
        end

        // Keep D isolated while its reset values reach its outputs
        SEQ_EXIT_RELEASE, SEQ_EXIT_WAIT: begin
          if (iso_q != {NUM_DOMAINS{1'b0}}) begin
            if (iso_count_q == 3'd0) begin
              iso_q <= {NUM_DOMAINS{1'b0}};
            end else begin
              iso_count_q <= iso_count_q - 3'd1;
            end
          end else if (!rst_ack_sync) begin
            state_q         <= SEQ_IDLE;
            rst_req_q       <= 1'b0;
            busy_q          <= 1'b0;
            scope_q         <= 1'b0;
            scope_domain_q  <= 3'd0;
            domain_run_q    <= ALL_DOMAINS;
            abort_pending_q <= 1'b0;
            throttle_q      <= 1'b0;
            evt_done_q      <= 1'b1;
            evt_aborted_q   <= abort_pending_q && source_aborted;
            evt_timeout_q   <= abort_pending_q && source_timeout;
            evt_thermal_q   <= abort_pending_q && source_thermal;
          end else begin
            state_q   <= SEQ_EXIT_WAIT;
            rst_req_q <= 1'b0;
          end
        end

        default: begin
          state_q <= SEQ_IDLE;
        end
      endcase
    end
  end

  // Open the gates and clear the test points in the cycle before the release edge, so that
  // both take effect at the same edge as cut_test_mode falls.
  wire release_now = (state_q == SEQ_EXIT_REQ) && !retry_q && rst_ack_sync;

  // Clear the test points instead of loading them for a memory session. rf_sess_mode shows
  // the session being entered or launched in every cycle in which tp_load_q is high.
  wire tp_memory = (rf_sess_mode == MODE_MEMORY);

  assign seq_gates_open = gates_open_q || release_now;
  assign seq_tp_load = tp_load_q && !tp_memory;
  assign seq_tp_clear = release_now || (tp_load_q && tp_memory);
  // A re-run session ends after the raw unload of its last load, not at its load decision
  assign seq_stop = abort_pending_q || (load_last && (seq_mode != MODE_RERUN));
  assign seq_abort = abort_pending_q;
  assign seq_lead_extra = lead_extra_q;
  assign seq_run_start = run_start_q;
  assign seq_throttle = throttle_q;
  assign seq_thr_run = throttle_q;
  assign seq_load_last = load_last;
  assign seq_sess_sel = check_run ? check_sess_sel : sess_sel_q;

  assign seq_scope = scope_q;
  assign seq_scope_domain = scope_domain_q;
  assign seq_domain_run = domain_run_q;
  assign seq_domain_test = domain_test_q;
  assign seq_iso = iso_q;
  assign seq_rst_domains = domain_run_q;

  assign seq_busy = busy_q;
  assign seq_test_mode = test_mode_q;
  assign seq_tap_started = tap_started_q;
  assign seq_rst_req = rst_req_q;
  assign seq_state = state_q;
  assign seq_session = session_q;
  assign seq_scan_on = scan_on_q;
  assign seq_sess_start = sess_start_q;
  assign seq_mb_start = mb_start_q;
  assign seq_mb_abort = abort_pending_q;
  assign seq_res_mem_fail = res_mem_fail_q;
  assign seq_res_mem_repaired = res_mem_repaired_q;
  assign seq_res_clear = res_clear_q;
  assign seq_res_ran = res_ran_q;
  assign seq_res_aborted = res_aborted_q;
  assign seq_abort_source = abort_source_q;
  assign seq_evt_done = evt_done_q;
  assign seq_evt_aborted = evt_aborted_q;
  assign seq_evt_timeout = evt_timeout_q;
  assign seq_evt_cfg_error = evt_cfg_error_q;
  assign seq_evt_hs_timeout = evt_hs_timeout_q;
  assign seq_evt_thermal = evt_thermal_q;
  assign seq_cfg_code = cfg_code_q;
  assign seq_cfg_session = cfg_session_q;

endmodule
