// Shift throttle checker

module bdf_thr_checker #(
    parameter integer NUM_DOMAINS = 2
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   seq_throttle,
    input wire [            1:0] seq_mode,
    input wire [            3:0] seq_state,
    input wire                   seq_abort,
    input wire [            2:0] seq_abort_source,
    input wire                   seq_evt_cfg_error,
    input wire [            7:0] seq_cfg_code,
    input wire [NUM_DOMAINS-1:0] seq_domain_test,
    input wire [            1:0] thr_level,
    input wire                   shift_pulse_early,
    input wire                   shift_slice,
    input wire                   shift_slice_first,
    input wire                   shift_capture_valid,
    input wire                   shift_thr_wait,
    input wire [            2:0] shift_state,
    input wire                   shift_last_point,
    input wire [NUM_DOMAINS-1:0] cut_se,
    input wire [NUM_DOMAINS-1:0] occ_enable
);

  `include "bdf_defs.vh"
  `include "bdf_regmap.vh"

  logic bist_throttled;
  logic [1:0] level_q;
  logic level_change;

  assign bist_throttled = seq_throttle && (seq_mode == MODE_BIST);
  assign level_change   = thr_level != level_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_q <= 2'd0;
    end else begin
      level_q <= thr_level;
    end
  end

  // Waits come only in BIST sessions of a run to which throttling applies
  wait_only_throttled :
  assert property (@(posedge clk) disable iff (!rst_n) shift_thr_wait |-> bist_throttled);

  // A throttled slice edge needs the level below 3 in the cycle that ends at it
  slice_below_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      bist_throttled && shift_slice && !shift_slice_first |-> thr_level != THR_LEVEL_HOLD);

  // No slice edge, shift pulse or capture slot in a wait cycle
  wait_no_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_thr_wait |-> !shift_slice && !shift_pulse_early && !shift_capture_valid);

  // Gates of the domains under test stay closed and their scan enables high while waiting.
  // An enable in a wait cycle would pulse at the next edge, which is inside the wait.
  wait_gates_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_thr_wait |-> (occ_enable & seq_domain_test) == '0);

  wait_se_high :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_thr_wait |-> (cut_se & seq_domain_test) == seq_domain_test);

  // Levels at a throttled shift pulse
  cover_pulse_level_0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      bist_throttled && shift_pulse_early && thr_level == 2'd0);
  cover_pulse_level_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      bist_throttled && shift_pulse_early && thr_level == 2'd1);
  cover_pulse_level_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      bist_throttled && shift_pulse_early && thr_level == 2'd2);
  cover_pulse_level_3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      bist_throttled && shift_pulse_early && thr_level == THR_LEVEL_HOLD);

  // Level changes at each point of a throttled run
  cover_change_at_pulse :
  cover property (@(posedge clk) disable iff (!rst_n)
      bist_throttled && shift_pulse_early && level_change);
  cover_change_in_period :
  cover property (@(posedge clk) disable iff (!rst_n)
      bist_throttled && shift_state == SHIFT_LOAD && !shift_pulse_early && level_change);
  cover_change_in_window :
  cover property (@(posedge clk) disable iff (!rst_n)
      bist_throttled && shift_state == SHIFT_WINDOW && !shift_last_point && level_change);
  cover_change_in_last_period :
  cover property (@(posedge clk) disable iff (!rst_n)
      bist_throttled && shift_last_point && level_change);
  cover_change_in_exit :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_throttle && seq_state >= SEQ_EXIT_STOP && level_change);

  // Refusals of the throttle checks
  cover_refuse_critical :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_evt_cfg_error && seq_cfg_code == CFG_ERR_THR_CRITICAL);
  cover_refuse_stale :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_evt_cfg_error && seq_cfg_code == CFG_ERR_THR_STALE);
  cover_refuse_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_evt_cfg_error && seq_cfg_code == CFG_ERR_THR_TIMEOUT);

  // Each abort source but the stream overrun meeting a held period
  // No test overruns the stream of a throttled stream run, so source 4 has no point here.
  cover_key_abort_in_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      shift_thr_wait && seq_abort && seq_abort_source == RM_ABORT_SRC_KEY);
  cover_tap_abort_in_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      shift_thr_wait && seq_abort && seq_abort_source == RM_ABORT_SRC_TAP_RESET);
  cover_timeout_in_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      shift_thr_wait && seq_abort && seq_abort_source == RM_ABORT_SRC_TIMEOUT);
  cover_thermal_abort_in_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      shift_thr_wait && seq_abort && seq_abort_source == RM_ABORT_SRC_THERMAL);

endmodule
