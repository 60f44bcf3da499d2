// Timing engine checker

module bdf_shift_checker #(
    parameter integer NUM_DOMAINS   = 2,
    parameter integer MAX_CHAIN_LEN = 256,
    parameter integer NUM_CHAINS    = 32,
    parameter integer NUM_CHANNELS  = 2,

    parameter [103:0] DOMAIN_CHAIN_LEN = 104'd0
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   seq_sess_start,
    input wire                   seq_scan_on,
    input wire                   seq_scope,
    input wire [            2:0] seq_scope_domain,
    input wire [            1:0] seq_div_sel,
    input wire [            3:0] seq_se_pre,
    input wire [            3:0] seq_se_post,
    input wire [            4:0] seq_nslot,
    input wire [            6:0] seq_window,
    input wire [NUM_DOMAINS-1:0] seq_domains,
    input wire [            1:0] seq_mode,
    input wire [            6:0] seq_init,
    input wire                   mb_active,
    input wire [NUM_DOMAINS-1:0] cut_se,
    input wire                   chan_strobe,
    input wire                   shift_pulse_early,
    input wire                   shift_capture_valid,
    input wire                   shift_slice,
    input wire                   shift_lead_w0,
    input wire                   shift_window_w0,
    input wire                   shift_tail_w0,
    input wire                   shift_load_start,
    input wire                   shift_done,
    input wire                   shift_topup_clear,
    input wire                   shift_topup_inject,
    input wire                   shift_raw_slice,
    input wire                   shift_raw_first,
    input wire                   shift_raw_end,
    input wire                   seq_abort,
    input wire                   ssn_stream,
    input wire                   ssn_rx_ok,
    input wire                   ssn_tx_ok,
    input wire                   shift_rx_take,
    input wire                   shift_tx_push,
    input wire                   shift_cut,
    input wire                   shift_load_wait,
    input wire                   shift_init_wait,
    input wire                   shift_raw_wait,
    input wire                   shift_thr_wait
);

  `include "bdf_defs.vh"

  localparam integer AGE_MAX = 255;
  localparam [31:0] LOAD_AGE_MAX = 32'hFFFF_FFFF;
  localparam integer RAW_PERIODS = ((NUM_CHAINS + NUM_CHANNELS - 1) / NUM_CHANNELS) *
      (MAX_CHAIN_LEN + 1);

  // Load length and scanned domains of the run
  // A table field of zero stands for the full length, so a unit bench can leave it empty.
  logic [31:0] load_length;
  logic [12:0] domain_length;
  logic [NUM_DOMAINS-1:0] scan_domains;

  always_comb begin
    domain_length = DOMAIN_CHAIN_LEN[13*seq_scope_domain+:13];
    load_length   = (seq_scope && domain_length != 13'd0) ? 32'(domain_length) : 32'(MAX_CHAIN_LEN);
    for (int index = 0; index < NUM_DOMAINS; index++) begin
      scan_domains[index] = !seq_scope || (seq_scope_domain == 3'(index));
    end
  end

  // Session constants
  logic [3:0] div;
  logic [3:0] half;
  logic [5:0] capture_span;
  logic [5:0] settle;
  logic [6:0] window_min;
  logic [6:0] window_expected;
  logic [31:0] period;
  logic topup;
  logic rerun;

  always_comb begin
    case (seq_div_sel)
      DIV_SEL_2: div = 4'd2;
      DIV_SEL_4: div = 4'd4;
      default:   div = 4'd8;
    endcase
    half = div >> 1;
    capture_span = 6'(seq_se_pre) + 6'(seq_nslot);
    settle = (seq_se_post > half) ? 6'(seq_se_post) : 6'(half);
    window_min = 7'(capture_span) + 7'(settle);
    topup = (seq_mode == MODE_TOPUP);
    rerun = (seq_mode == MODE_RERUN);
    window_expected = (topup && seq_init > window_min) ? seq_init : window_min;
    period = load_length * 32'(div) + 32'(seq_window) +
        (rerun ? 32'(RAW_PERIODS) * 32'(div) : 32'd0);
  end

  // Track the session, the window start and the pattern period
  logic busy_q;
  logic [7:0] window_age_q;
  logic [5:0] capture_span_q;
  logic [3:0] se_post_q;
  logic [NUM_DOMAINS-1:0] domains_q;
  logic [7:0] since_w0_q;
  logic since_w0_valid_q;
  logic [31:0] since_load_q;
  logic since_load_valid_q;
  logic [2:0] slice_history_q;
  logic [8:0] early_history_q;
  logic [1:0] init_history_q;
  logic capture_window_q;
  logic [7:0] capture_age_q;
  logic [31:0] shift_count_q;
  logic [6:0] init_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      window_age_q <= 8'(AGE_MAX);
      capture_span_q <= 6'd0;
      se_post_q <= 4'd0;
      domains_q <= '0;
      since_w0_q <= 8'd0;
      since_w0_valid_q <= 1'b0;
      since_load_q <= 32'd0;
      since_load_valid_q <= 1'b0;
      slice_history_q <= '0;
      early_history_q <= '0;
      init_history_q <= '0;
      capture_window_q <= 1'b0;
      capture_age_q <= 8'd0;
      shift_count_q <= 32'd0;
      init_count_q <= 7'd0;
    end else begin
      if (seq_sess_start) begin
        busy_q <= 1'b1;
      end else if (shift_done) begin
        busy_q <= 1'b0;
      end

      if (seq_sess_start) begin
        window_age_q <= 8'(AGE_MAX);
      end else if (shift_window_w0) begin
        window_age_q <= 8'd0;
        capture_span_q <= capture_span;
        se_post_q <= seq_se_post;
        domains_q <= seq_domains;
      end else if (window_age_q != 8'(AGE_MAX)) begin
        window_age_q <= window_age_q + 8'd1;
      end

      // Saturate both counts, because only the timeout bounds a stream wait
      if (shift_lead_w0 || shift_window_w0) begin
        since_w0_q <= 8'd1;
        since_w0_valid_q <= 1'b1;
      end else if (shift_load_start || shift_raw_first || shift_done) begin
        since_w0_valid_q <= 1'b0;
      end else if (since_w0_q != 8'(AGE_MAX)) begin
        since_w0_q <= since_w0_q + 8'd1;
      end

      if (shift_load_start) begin
        since_load_q <= 32'd1;
        since_load_valid_q <= 1'b1;
      end else if (seq_sess_start || shift_done) begin
        since_load_valid_q <= 1'b0;
      end else if (!shift_thr_wait && since_load_q != LOAD_AGE_MAX) begin
        since_load_q <= since_load_q + 32'd1;
      end

      slice_history_q <= {slice_history_q[1:0], shift_slice || shift_raw_slice};
      // Leave out the wait cycles of a throttled period, which come before its slice edge
      if (!shift_thr_wait) begin
        early_history_q <= {early_history_q[7:0], shift_pulse_early};
      end
      init_history_q <= {init_history_q[0], shift_topup_clear || shift_topup_inject};

      // Age of the capture window, 0 in the cycle of the W0 strobe
      if (shift_window_w0) begin
        capture_window_q <= 1'b1;
        capture_age_q <= 8'd1;
      end else begin
        if (shift_load_start || shift_raw_first || shift_done) begin
          capture_window_q <= 1'b0;
        end
        if (capture_age_q != 8'(AGE_MAX)) begin
          capture_age_q <= capture_age_q + 8'd1;
        end
      end

      // Shift pulses of a load and INIT steps before a load
      if (shift_load_start) begin
        shift_count_q <= {31'd0, shift_pulse_early};
      end else if (shift_pulse_early && shift_count_q != 32'hFFFF_FFFF) begin
        shift_count_q <= shift_count_q + 32'd1;
      end
      if (shift_topup_clear) begin
        init_count_q <= 7'd1;
      end else if (shift_topup_inject && init_count_q != 7'h7F) begin
        init_count_q <= init_count_q + 7'd1;
      end
    end
  end

  logic [7:0] capture_age;
  logic capture_expected;
  logic capture_pending;

  assign capture_age = shift_window_w0 ? 8'd0 : capture_age_q;
  assign capture_expected = (shift_window_w0 || capture_window_q) &&
      (10'(capture_age) + 10'd1 >= 10'(seq_se_pre)) &&
      (10'(capture_age) + 10'd2 <= 10'(seq_se_pre) + 10'(seq_nslot));
  assign capture_pending = (shift_window_w0 || capture_window_q) &&
      (10'(capture_age) + 10'd2 <= 10'(seq_se_pre) + 10'(seq_nslot));

  // Saturated counts of the window and the pattern period
  // A held count stands for a wait at least that long. It never equals the pin-mode
  // value, which is below it, and it passes every lower bound of stream mode.
  logic since_w0_full;
  logic since_load_full;
  logic [7:0] slice0_offset;

  assign since_w0_full   = since_w0_q == 8'(AGE_MAX);
  assign since_load_full = since_load_q == LOAD_AGE_MAX;
  assign slice0_offset   = 8'(seq_window) - 8'(half);

  logic capture_low;
  logic slice_before_early;
  logic early_before_w0;

  assign capture_low = window_age_q < 8'(capture_span_q);
  assign slice_before_early = (half == 4'd1) ? (shift_slice || shift_raw_slice) :
      (half == 4'd2) ? slice_history_q[0] : slice_history_q[2];
  assign early_before_w0 = early_history_q[div];

  // Sequencer contract
  sess_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_sess_start |-> !busy_q);

  window_matches_program :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_sess_start |-> seq_window == window_expected && seq_nslot != 5'd0 &&
      (!topup || seq_init != 7'd0));

  // Scan enable falls only at W0 or at the start of a memory session
  se_falls_at_w0 :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      seq_scan_on
  ) && ($past(
      cut_se
  ) & ~cut_se) != '0 |-> $past(
      shift_window_w0
  ) || mb_active);

  // Scan enable stays low for SE_PRE + NSLOT cycles in the set
  se_low_in_capture :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      seq_scan_on
  ) && capture_low |-> (cut_se & domains_q) == '0);

  // Scan enable is high in every other cycle of a running scan
  se_high_otherwise :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      seq_scan_on
  ) && !mb_active |-> (cut_se | ~scan_domains | (domains_q & {NUM_DOMAINS{capture_low}})) == '1);

  // Domains that keep running in a run of one domain never see scan enable
  se_low_outside_run :
  assert property (@(posedge clk) disable iff (!rst_n) (cut_se & ~scan_domains) == '0);

  se_low_without_scan :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(seq_scan_on) |-> cut_se == '0);

  // Scan enable settles SE_POST cycles before the next shift pulse
  se_post_settling :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_pulse_early && window_age_q != 8'(AGE_MAX) |->
      10'(window_age_q) + 10'd2 >= 10'(capture_span_q) + 10'(se_post_q));

  // Slice edges stay off every pulse edge
  slice_off_shift_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) shift_slice || shift_raw_slice |-> !$past(
      shift_pulse_early
  ));

  slice_off_capture_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) shift_slice || shift_raw_slice |-> !$past(
      shift_capture_valid
  ));

  // Each slice edge is half a period before its shift pulse
  slice_half_period_before_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) shift_pulse_early == slice_before_early);

  // W0 follows the last shift pulse by one period and its throttle waits
  w0_after_last_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_window_w0 || shift_tail_w0 |-> early_before_w0);

  // Slice 0 of a load or a raw unload follows W0 by the window length
  slice0_after_w0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((shift_load_start && (!rerun || since_w0_valid_q)) || shift_raw_first) && !ssn_stream |->
      since_w0_valid_q && !since_w0_full && since_w0_q == slice0_offset);

  // A stream wait only ever moves slice 0 later
  slice0_after_w0_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((shift_load_start && (!rerun || since_w0_valid_q)) || shift_raw_first) && ssn_stream |->
      since_w0_valid_q && (since_w0_full || since_w0_q >= slice0_offset));

  // Pattern period is L * DIV + WN, or longer by the stream waits, not counting throttle waits
  pattern_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_load_start && since_load_valid_q && !ssn_stream |->
      !since_load_full && since_load_q == period);

  pattern_period_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_load_start && since_load_valid_q && ssn_stream |->
      since_load_full || since_load_q >= period);

  // Channel words in top-up sessions, raw bits one cycle after their slice edge in a re-run
  chan_strobe_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_strobe && topup |-> shift_slice || shift_topup_clear || shift_topup_inject);

  topup_events_give_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      topup && (shift_slice || shift_topup_clear || shift_topup_inject) |-> chan_strobe);

  chan_strobe_after_raw_slice :
  assert property (@(posedge clk) disable iff (!rst_n) chan_strobe && !topup |-> rerun && $past(
      shift_raw_slice
  ));

  raw_slice_gives_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) shift_raw_slice |=> chan_strobe);

  topup_events_only_in_topup :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_topup_clear || shift_topup_inject |-> topup);

  raw_events_only_in_rerun :
  assert property (@(posedge clk) disable iff (!rst_n) shift_raw_slice || shift_raw_end |-> rerun);

  raw_never_with_load_slice :
  assert property (@(posedge clk) disable iff (!rst_n) shift_raw_slice |-> !shift_slice);

  // A window has INIT steps, never more
  init_steps_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_topup_inject |-> init_count_q < seq_init);

  // The last INIT edge is two cycles before slice 0, or earlier after a stream wait
  init_before_slice0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_load_start && topup && !ssn_stream |-> init_history_q[1] && !init_history_q[0]);

  init_before_slice0_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_load_start && topup && ssn_stream |-> !init_history_q[0] &&
      (init_count_q == seq_init));

  // Capture slots keep their edges from W0, also while an INIT step waits
  capture_slots_from_w0 :
  assert property (@(posedge clk) disable iff (!rst_n) shift_capture_valid == capture_expected);

  // Every load has L shift pulses
  shift_pulses_per_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_window_w0 || (shift_tail_w0 && !rerun) |-> shift_count_q == load_length);

  // Words are taken and raw words pushed only where the stream has them
  rx_take_with_word :
  assert property (@(posedge clk) disable iff (!rst_n) shift_rx_take |-> $past(ssn_rx_ok));

  tx_push_with_entry :
  assert property (@(posedge clk) disable iff (!rst_n) shift_tx_push |-> $past(ssn_tx_ok));

  rx_take_at_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_rx_take == (ssn_stream && topup && chan_strobe));

  tx_push_at_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_tx_push == (ssn_stream && rerun && chan_strobe));

  waits_only_in_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_load_wait || shift_init_wait || shift_raw_wait |-> ssn_stream);

  // An abort ends a load or raw-unload wait at once
  abort_in_period_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_abort && (shift_load_wait || shift_raw_wait) |=> shift_done && shift_cut);

  // An abort at an INIT wait waits for the capture slots and SE_POST
  abort_after_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_cut && topup && capture_window_q |->
      10'(capture_age) > 10'(seq_se_pre) + 10'(seq_nslot) + 10'(seq_se_post));

  cut_only_by_abort :
  assert property (@(posedge clk) disable iff (!rst_n) shift_cut |-> shift_done && $past(
      seq_abort
  ));

  // Stream waits and the aborts that meet them
  cover_load_wait :
  cover property (@(posedge clk) disable iff (!rst_n) shift_load_wait && !seq_abort);
  cover_init_wait :
  cover property (@(posedge clk) disable iff (!rst_n) shift_init_wait && !seq_abort);
  cover_raw_wait :
  cover property (@(posedge clk) disable iff (!rst_n) shift_raw_wait && !seq_abort);
  cover_abort_load_wait :
  cover property (@(posedge clk) disable iff (!rst_n) shift_load_wait && seq_abort);
  cover_abort_init_wait_in_capture :
  cover property (@(posedge clk) disable iff (!rst_n)
      shift_init_wait && seq_abort && capture_pending);
  cover_abort_raw_wait :
  cover property (@(posedge clk) disable iff (!rst_n) shift_raw_wait && seq_abort);

  // Strobes only inside a session
  strobes_in_session :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_slice || shift_raw_slice || shift_lead_w0 || shift_window_w0 || shift_tail_w0 ||
      shift_done |-> busy_q);

endmodule
