// Sequencer cover points

module bdf_seq_cover (
    input wire        clk,
    input wire        rst_n,
    input wire [ 3:0] state_q,
    input wire        rst_ack_sync,
    input wire        tap_reset_sync,
    input wire        tap_started_q,
    input wire        hs_expired_q,
    input wire        rf_abort,
    input wire        abort_request,
    input wire [ 2:0] abort_request_source,
    input wire        seq_evt_cfg_error,
    input wire [ 7:0] seq_cfg_code,
    input wire        seq_evt_hs_timeout,
    input wire        seq_ff_step,
    input wire        rerun_latch,
    input wire [23:0] rerun_first_pattern,
    input wire [23:0] rerun_reseed_left,
    input wire [23:0] rf_sess_reseed,
    input wire        stream_q,
    input wire        check_passed_q,
    input wire        seq_scope
);

  `include "bdf_defs.vh"
  `include "bdf_regmap.vh"

  wire in_session = (state_q == SEQ_RUN) || (state_q == SEQ_DRAIN);
  wire in_exit = (state_q == SEQ_EXIT_REQ) || (state_q == SEQ_EXIT_RELEASE) ||
      (state_q == SEQ_EXIT_WAIT);

  // Remember a handshake in progress across rst_n
  // The flag has no reset, because it must still be set at the first edge inside rst_n. It
  // is armed by the first reset, so a random start state never counts as a handshake.
  reg armed_q;
  reg handshake_q;

  initial begin
    armed_q = 1'b0;
    handshake_q = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    handshake_q <= armed_q && in_exit;
  end

  // Configuration error codes
  cover_cfg_session_count :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_SESSION_COUNT));
  cover_cfg_div :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_DIV));
  cover_cfg_se_pre :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_SE_PRE));
  cover_cfg_se_post :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_SE_POST));
  cover_cfg_mem_mode :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_MEM_MODE));
  cover_cfg_patterns :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_PATTERNS));
  cover_cfg_domains :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_DOMAINS));
  cover_cfg_pulses :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_PULSES));
  cover_cfg_seeds :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_SEEDS));
  cover_cfg_goldens :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_GOLDENS));
  cover_cfg_fill :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_FILL));
  cover_cfg_init :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_INIT));
  cover_cfg_xslice :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_XSLICE));
  cover_cfg_target :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_TARGET));
  cover_cfg_interval :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_INTERVAL));
  cover_cfg_mem_set :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_MEM_SET));
  cover_cfg_algorithm :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_ALGORITHM));
  cover_cfg_backgrounds :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_BACKGROUNDS));

  cover_cfg_stream_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_STREAM_TIMEOUT));
  cover_cfg_stream_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_STREAM_OVERRUN));
  cover_cfg_stream_field :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_STREAM_FIELD));
  cover_cfg_stream_rx_off :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_STREAM_RX_OFF));
  cover_cfg_stream_tx_off :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_STREAM_TX_OFF));
  cover_cfg_stream_bandwidth :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_STREAM_BANDWIDTH));

  cover_cfg_scope_domain :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_SCOPE_DOMAIN));
  cover_cfg_scope_mode :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_SCOPE_MODE));
  cover_cfg_scope_set :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_SCOPE_SET));
  cover_cfg_scope_test_point :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_cfg_error && (seq_cfg_code == CFG_ERR_SCOPE_TEST_POINT));

  // Abort arrival by sequencer state
  cover_abort_in_check :
  cover property (@(posedge clk) disable iff (!rst_n) abort_request && (state_q == SEQ_CHECK));
  cover_abort_in_entry :
  cover property (@(posedge clk) disable iff (!rst_n) abort_request && (state_q == SEQ_ENTER));
  cover_abort_in_setup :
  cover property (@(posedge clk) disable iff (!rst_n) abort_request && (state_q == SEQ_SETUP));
  cover_abort_in_run :
  cover property (@(posedge clk) disable iff (!rst_n) abort_request && (state_q == SEQ_RUN));
  cover_abort_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n) abort_request && (state_q == SEQ_DRAIN));
  cover_abort_in_fast_forward :
  cover property (@(posedge clk) disable iff (!rst_n) abort_request && seq_ff_step);
  cover_scope_abort_in_check :
  cover property (@(posedge clk) disable iff (!rst_n) abort_request && seq_scope && (state_q == SEQ_CHECK));
  cover_scope_abort_in_entry :
  cover property (@(posedge clk) disable iff (!rst_n) abort_request && seq_scope && (state_q == SEQ_ENTER));
  cover_abort_in_entry_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_request && (state_q == SEQ_CHECK) && stream_q && check_passed_q);
  cover_abort_in_exit_ignored :
  cover property (@(posedge clk) disable iff (!rst_n) rf_abort && in_exit);

  // Abort sources
  cover_abort_by_key :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_request && (abort_request_source == RM_ABORT_SRC_KEY));
  cover_abort_by_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_request && (abort_request_source == RM_ABORT_SRC_TIMEOUT));
  cover_abort_by_stream_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_request && (abort_request_source == RM_ABORT_SRC_STREAM) && in_session);
  cover_tap_reset_mid_session :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_request && (abort_request_source == RM_ABORT_SRC_TAP_RESET) && in_session);
  cover_tap_reset_ignored :
  cover property (@(posedge clk) disable iff (!rst_n)
      tap_reset_sync && !tap_started_q && in_session);

  // Abort sources in a run of one domain
  cover_scope_abort_by_key :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_request && (abort_request_source == RM_ABORT_SRC_KEY) && seq_scope);
  cover_scope_abort_by_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_request && (abort_request_source == RM_ABORT_SRC_TIMEOUT) && seq_scope);
  cover_scope_tap_reset :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_request && (abort_request_source == RM_ABORT_SRC_TAP_RESET) && seq_scope);

  // Re-run of an interval that starts on a reseed other than the first
  // The target's fields are selected while the re-run latches, so rf_sess_reseed is its R.
  cover_rerun_from_reseed :
  cover property (@(posedge clk) disable iff (!rst_n)
      rerun_latch && (rerun_first_pattern != 24'd0) && (rf_sess_reseed != 24'd0) &&
      (rerun_reseed_left == rf_sess_reseed));

  // Exit handshake outcomes
  cover_exit_normal :
  cover property (@(posedge clk) disable iff (!rst_n)
      (state_q == SEQ_EXIT_REQ) && rst_ack_sync && !hs_expired_q);
  cover_exit_handshake_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_hs_timeout);
  cover_exit_late_release :
  cover property (@(posedge clk) disable iff (!rst_n)
      (state_q == SEQ_EXIT_REQ) && rst_ack_sync && hs_expired_q);
  cover_exit_reset :
  cover property (@(posedge clk) handshake_q && !rst_n);

endmodule
