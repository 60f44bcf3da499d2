// Shift and capture timing engine

module bdf_shift_ctrl #(
    parameter integer NUM_DOMAINS   = 2,
    parameter integer MAX_CHAIN_LEN = 256,
    parameter integer NUM_CHAINS    = 32,
    parameter integer NUM_CHANNELS  = 2,

    parameter [103:0] DOMAIN_CHAIN_LEN = 104'd0
) (
    input  wire                                                         clk,
    input  wire                                                         rst_n,
    input  wire                                                         seq_sess_start,
    input  wire                                                         seq_stop,
    input  wire                                                         seq_load_last,
    input  wire                                                         seq_scan_on,
    input  wire                                                         seq_scope,
    input  wire [                                                  2:0] seq_scope_domain,
    input  wire [                                                  1:0] seq_div_sel,
    input  wire [                                                  3:0] seq_se_pre,
    input  wire [                                                  3:0] seq_se_post,
    input  wire [                                                  4:0] seq_nslot,
    input  wire [                                                  6:0] seq_window,
    input  wire [                                      NUM_DOMAINS-1:0] seq_domains,
    input  wire [                                                  1:0] seq_mode,
    input  wire [                                                  6:0] seq_init,
    input  wire                                                         mb_active,
    input  wire                                                         seq_abort,
    input  wire [                                                 13:0] seq_lead_extra,
    input  wire                                                         ssn_stream,
    input  wire                                                         ssn_rx_ok,
    input  wire                                                         ssn_tx_ok,
    input  wire                                                         seq_throttle,
    input  wire [                                                  1:0] thr_level_next,
    input  wire [                                                  7:0] rf_thr_gap_1,
    input  wire [                                                  7:0] rf_thr_gap_2,
    output wire [                                      NUM_DOMAINS-1:0] cut_se,
    output reg                                                          chan_strobe,
    output reg                                                          shift_rx_take,
    output reg                                                          shift_tx_push,
    output reg                                                          shift_pulse_early,
    output reg                                                          shift_capture_valid,
    output reg  [                                                  3:0] shift_capture_slot,
    output reg                                                          shift_slice,
    output reg                                                          shift_slice_first,
    output reg  [((MAX_CHAIN_LEN > 2) ? $clog2(MAX_CHAIN_LEN) : 1)-1:0] shift_slice_index,
    output reg                                                          shift_lead_w0,
    output reg                                                          shift_window_w0,
    output reg                                                          shift_tail_w0,
    output reg                                                          shift_load_start,
    output reg                                                          shift_done,
    output reg                                                          shift_cut,
    output reg                                                          shift_topup_clear,
    output reg                                                          shift_topup_inject,
    output reg                                                          shift_raw_slice,
    output reg                                                          shift_raw_first,
    output reg                                                          shift_raw_end,
    output reg                                                          shift_thr_wait
);

  `include "bdf_defs.vh"

  localparam integer SLICE_BITS = (MAX_CHAIN_LEN > 2) ? $clog2(MAX_CHAIN_LEN) : 1;
  localparam integer GAP_BITS = 8;
  localparam integer MAX_DOMAINS = 8;
  localparam integer LOAD_LAST_PERIOD = MAX_CHAIN_LEN - 2;
  localparam [SLICE_BITS-1:0] SLICE_BEFORE_LAST = LOAD_LAST_PERIOD[SLICE_BITS-1:0];
  localparam [GAP_BITS-1:0] TAIL_LENGTH = TAIL_CYCLES[GAP_BITS-1:0];

  // Raw unload length U, one group of chains per channel
  localparam integer GROUP_CHAINS = (NUM_CHAINS + NUM_CHANNELS - 1) / NUM_CHANNELS;
  localparam integer RAW_PERIODS = GROUP_CHAINS * (MAX_CHAIN_LEN + 1);
  localparam integer RAW_BITS = $clog2(RAW_PERIODS + 1);
  localparam [RAW_BITS-1:0] RAW_LAST = RAW_PERIODS[RAW_BITS-1:0];

  // Shift period
  reg [3:0] shift_div;

  always @* begin
    case (seq_div_sel)
      DIV_SEL_2: shift_div = 4'd2;
      DIV_SEL_4: shift_div = 4'd4;
      default:   shift_div = 4'd8;
    endcase
  end

  wire [3:0] shift_half = {1'b0, shift_div[3:1]};
  wire [GAP_BITS-1:0] shift_div_wide = {{(GAP_BITS - 4) {1'b0}}, shift_div};
  wire [GAP_BITS-1:0] shift_half_wide = {{(GAP_BITS - 4) {1'b0}}, shift_half};
  wire [GAP_BITS-1:0] shift_window_wide = {1'b0, seq_window};
  wire [GAP_BITS-1:0] shift_init_wide = {1'b0, seq_init};
  wire [GAP_BITS-1:0] shift_se_pre_wide = {{(GAP_BITS - 4) {1'b0}}, seq_se_pre};
  wire [GAP_BITS-1:0] shift_nslot_wide = {{(GAP_BITS - 5) {1'b0}}, seq_nslot};
  wire [GAP_BITS-1:0] shift_se_post_wide = {{(GAP_BITS - 4) {1'b0}}, seq_se_post};
  wire [GAP_BITS-1:0] shift_w0_at = shift_div_wide + shift_half_wide;
  wire [GAP_BITS-1:0] shift_cap_first = shift_w0_at + shift_se_pre_wide - 8'd2;
  wire [GAP_BITS-1:0] shift_slice0_at = shift_div_wide + shift_window_wide - 8'd1;
  wire [GAP_BITS-1:0] shift_post_end_at = shift_w0_at + shift_se_pre_wide + shift_nslot_wide +
      shift_se_post_wide;

  // Register the event positions of the session
  reg [2:0] shift_div_last_q;
  reg [2:0] shift_early_phase_q;
  reg [2:0] shift_slice_phase_q;
  reg shift_early_last_en_q;
  reg [GAP_BITS-1:0] shift_early_last_q;
  reg [GAP_BITS-1:0] shift_w0_strobe_q;
  reg [GAP_BITS-1:0] shift_se_fall_q;
  reg [GAP_BITS-1:0] shift_se_rise_q;
  reg [GAP_BITS-1:0] shift_cap_first_q;
  reg [GAP_BITS-1:0] shift_cap_end_q;
  reg [GAP_BITS-1:0] shift_post_end_q;
  reg [GAP_BITS-1:0] shift_init_first_q;
  reg [GAP_BITS-1:0] shift_init_last_q;
  reg [GAP_BITS-1:0] shift_slice0_q;
  reg [GAP_BITS-1:0] shift_tail_end_q;
  reg shift_topup_q;
  reg shift_rerun_q;
  reg shift_thr_on_q;
  reg shift_gap_1_on_q;
  reg shift_gap_2_on_q;
  reg [GAP_BITS-1:0] shift_gap_1_rest_q;
  reg [GAP_BITS-1:0] shift_gap_2_rest_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_div_last_q      <= 3'd0;
      shift_early_phase_q   <= 3'd0;
      shift_slice_phase_q   <= 3'd0;
      shift_early_last_en_q <= 1'b0;
      shift_early_last_q    <= {GAP_BITS{1'b0}};
      shift_w0_strobe_q     <= {GAP_BITS{1'b0}};
      shift_se_fall_q       <= {GAP_BITS{1'b0}};
      shift_se_rise_q       <= {GAP_BITS{1'b0}};
      shift_cap_first_q     <= {GAP_BITS{1'b0}};
      shift_cap_end_q       <= {GAP_BITS{1'b0}};
      shift_post_end_q      <= {GAP_BITS{1'b0}};
      shift_init_first_q    <= {GAP_BITS{1'b0}};
      shift_init_last_q     <= {GAP_BITS{1'b0}};
      shift_slice0_q        <= {GAP_BITS{1'b0}};
      shift_tail_end_q      <= {GAP_BITS{1'b0}};
      shift_topup_q         <= 1'b0;
      shift_rerun_q         <= 1'b0;
      shift_thr_on_q        <= 1'b0;
      shift_gap_1_on_q      <= 1'b0;
      shift_gap_2_on_q      <= 1'b0;
      shift_gap_1_rest_q    <= {GAP_BITS{1'b0}};
      shift_gap_2_rest_q    <= {GAP_BITS{1'b0}};
    end else begin
      shift_div_last_q      <= shift_div[2:0] - 3'd1;
      shift_early_phase_q   <= shift_div[2:0] - 3'd2;
      shift_slice_phase_q   <= shift_half[2:0] - 3'd1;
      shift_early_last_en_q <= (shift_half > 4'd1);
      shift_early_last_q    <= shift_half_wide - 8'd2;
      shift_w0_strobe_q     <= shift_w0_at - 8'd1;
      shift_se_fall_q       <= shift_w0_at;
      shift_se_rise_q       <= shift_w0_at + shift_se_pre_wide + shift_nslot_wide;
      shift_cap_first_q     <= shift_cap_first;
      shift_cap_end_q       <= shift_cap_first + shift_nslot_wide;
      shift_post_end_q      <= shift_post_end_at;
      shift_init_first_q    <= shift_slice0_at - 8'd1 - shift_init_wide;
      shift_init_last_q     <= shift_slice0_at - 8'd2;
      shift_slice0_q        <= shift_slice0_at;
      shift_tail_end_q      <= shift_w0_at + TAIL_LENGTH;
      shift_topup_q         <= (seq_mode == MODE_TOPUP);
      shift_rerun_q         <= (seq_mode == MODE_RERUN);
      shift_thr_on_q        <= seq_throttle && (seq_mode == MODE_BIST);
      shift_gap_1_on_q      <= (rf_thr_gap_1 != 8'd0);
      shift_gap_2_on_q      <= (rf_thr_gap_2 != 8'd0);
      shift_gap_1_rest_q    <= rf_thr_gap_1 - 8'd1;
      shift_gap_2_rest_q    <= rf_thr_gap_2 - 8'd1;
    end
  end

  // Timeline counters
  //
  // The counters run one cycle ahead of the registered outputs, so every output is a plain
  // decode of the counter state, registered. The gap counter starts at the last slice edge
  // of a load (two cycles after seq_sess_start for the lead-in) and runs until slice 0 of the
  // next load is presented, because the INIT edges and the last shift pulse can fall before
  // W0. It keeps running while a stream wait holds slice 0, so scan enable and the capture
  // slots keep their edges, and it stops at its top value.
  reg [2:0] shift_state_q;
  reg [2:0] shift_phase_q;
  reg [GAP_BITS-1:0] shift_gap_q;
  reg [RAW_BITS-1:0] shift_raw_count_q;
  reg [13:0] shift_lead_extra_q;
  reg [GAP_BITS-1:0] shift_init_lag_q;

  reg [2:0] shift_state_next;
  reg [2:0] shift_phase_next;
  reg [GAP_BITS-1:0] shift_gap_next;

  // Stop the gap counter at its top value, which only a stream wait reaches
  wire shift_gap_top = ssn_stream && (shift_gap_q == {GAP_BITS{1'b1}});

  wire shift_in_load = (shift_state_q == SHIFT_LOAD);
  wire shift_in_window = (shift_state_q == SHIFT_WINDOW);
  wire shift_in_tail = (shift_state_q == SHIFT_TAIL);
  wire shift_in_unload = (shift_state_q == SHIFT_UNLOAD);
  wire shift_after_load = shift_in_window || shift_in_tail;

  // The lead-in of a streamed top-up session first waits for the receive FIFO to fill
  wire shift_lead_hold = (shift_state_q == SHIFT_LEAD) && (shift_lead_extra_q != 14'd0);
  wire shift_in_lead = (shift_state_q == SHIFT_LEAD) && !shift_lead_hold;

  // Load length of each domain
  // A domain that is not built, or a field outside 2 to MAX_CHAIN_LEN, gives the full length.
  // Only the top level checks the table, so a unit bench can leave it at zero.
  wire [SLICE_BITS*MAX_DOMAINS-1:0] shift_domain_last;

  genvar domain;
  generate
    for (domain = 0; domain < MAX_DOMAINS; domain = domain + 1) begin : g_domain_length
      localparam integer LENGTH = {
        19'd0, DOMAIN_CHAIN_LEN[DOMAIN_LEN_FIELD*domain+:DOMAIN_LEN_FIELD]
      };
      localparam integer LAST = ((domain < NUM_DOMAINS) && (LENGTH >= 2) &&
          (LENGTH <= MAX_CHAIN_LEN)) ? LENGTH - 2 : LOAD_LAST_PERIOD;
      localparam [SLICE_BITS-1:0] LAST_SLICE = LAST[SLICE_BITS-1:0];

      assign shift_domain_last[SLICE_BITS*domain+:SLICE_BITS] = LAST_SLICE;
    end
  endgenerate

  // Take the load length at session start
  reg [SLICE_BITS-1:0] shift_load_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_load_last_q <= SLICE_BEFORE_LAST;
    end else if ((shift_state_q == SHIFT_IDLE) && seq_sess_start) begin
      shift_load_last_q <= seq_scope ?
          shift_domain_last[SLICE_BITS*seq_scope_domain+:SLICE_BITS] : SLICE_BEFORE_LAST;
    end
  end

  // Ask the stream for a word or a free entry only in stream mode
  wire shift_stream_topup = ssn_stream && shift_topup_q;
  wire shift_stream_rerun = ssn_stream && shift_rerun_q;
  wire shift_rx_short = shift_stream_topup && !ssn_rx_ok;
  wire shift_tx_short = shift_stream_rerun && !ssn_tx_ok;

  // A re-run window is followed by its raw unload, and the next load only after that
  wire shift_rerun_window = shift_rerun_q && shift_in_window;
  wire shift_at_phase = shift_phase_q == shift_slice_phase_q;
  wire shift_slice_phase = shift_in_load && shift_at_phase;
  wire shift_unload_phase = shift_in_unload && shift_at_phase;
  wire shift_raw_done = shift_unload_phase && (shift_raw_count_q == RAW_LAST);
  wire shift_period_end = shift_phase_q == shift_div_last_q;

  // Throttle the slice edges of a BIST load
  //
  // A period waits at its slice decision, in the load or, for the last period of a load, at
  // the window or tail cycle where that decision would stand. A hold depends on the level in
  // the cycle after the decision, so it reads the throttle's next level. The gap comes from
  // the level in the cycle that begins at the pulse, taken one cycle ahead in the same way,
  // because at DIV = 2 the first decision falls in the cycle before that pulse.
  reg shift_pulse_late_q;
  reg [1:0] shift_thr_level_q;
  reg [GAP_BITS-1:0] shift_thr_count_q;

  wire shift_last_point = shift_after_load && (shift_gap_q == {5'd0, shift_div_last_q});
  wire shift_thr_point = shift_thr_on_q && (shift_slice_phase || shift_last_point);
  wire [1:0] shift_thr_level = shift_pulse_late_q ? thr_level_next : shift_thr_level_q;
  wire shift_gap_first = ((shift_thr_level == 2'd1) && shift_gap_1_on_q) ||
      ((shift_thr_level == 2'd2) && shift_gap_2_on_q);
  wire shift_gap_hold = shift_thr_wait ? (shift_thr_count_q != 8'd0) : shift_gap_first;
  wire shift_thr_hold = shift_thr_point && (shift_gap_hold || (thr_level_next == THR_LEVEL_HOLD));

  // Stop at once in a wait cycle, as in a stream wait
  wire shift_thr_stop = seq_abort && shift_thr_wait;

  // Hold a load or a raw unload before its slice edge while the stream is short
  wire shift_load_wait = shift_slice_phase && shift_rx_short;
  wire shift_raw_wait = shift_unload_phase && !shift_raw_done && shift_tx_short;
  wire shift_period_wait = shift_load_wait || shift_raw_wait;
  wire shift_slice_go = shift_slice_phase && !shift_load_wait && !shift_thr_hold && !shift_thr_stop;
  wire shift_unload_go = shift_unload_phase && !shift_raw_wait;
  wire shift_load_end = shift_slice_go && (shift_slice_index == shift_load_last_q);

  // Step INIT in order, each step no earlier than its pin-mode edge and later by the cycles
  // that the steps before it waited
  wire shift_stop_load = shift_in_window && (shift_gap_q == 8'd0) && seq_stop;
  wire shift_capture_gap = shift_in_window && !shift_stop_load;
  wire shift_load_gap = shift_in_lead || shift_capture_gap;
  wire shift_tail_gap = shift_in_tail || shift_stop_load;
  wire [GAP_BITS-1:0] shift_init_gap = shift_gap_q - shift_init_lag_q;
  wire shift_init_due = shift_topup_q && shift_load_gap && (shift_init_gap >= shift_init_first_q) &&
      (shift_init_gap <= shift_init_last_q);
  wire shift_init_wait = shift_init_due && shift_rx_short;

  // Slice 0 comes at its pin-mode edge at the earliest, and as long after the last INIT step
  // as in pin mode
  wire shift_at_slice0 = (shift_in_lead || shift_in_window) && (shift_init_gap >= shift_slice0_q);
  wire shift_slice0_short = shift_rerun_window ? shift_tx_short : shift_rx_short;
  wire shift_slice0_wait = shift_at_slice0 && shift_slice0_short;
  wire shift_slice0_ready = shift_at_slice0 && !shift_slice0_short;

  // Sample seq_stop at the two points of a pattern
  wire shift_rerun_end = shift_raw_done && seq_load_last;
  wire shift_init_late = shift_in_lead || (shift_gap_q >= shift_post_end_q);
  wire shift_init_early = shift_init_wait && !shift_init_late;
  wire shift_stop_gap = ((shift_at_slice0 && !shift_rerun_window && !shift_init_early) ||
      (shift_raw_done && !seq_load_last)) && seq_stop;

  // Stop at once in a stream wait that no capture pulse follows
  wire shift_stop_wait = shift_thr_stop || (seq_abort && (shift_period_wait ||
      (shift_slice0_wait && shift_rerun_window) || (shift_init_wait && shift_init_late)));
  wire shift_stop_now = shift_stop_gap || shift_stop_wait;

  always @* begin
    shift_state_next = shift_state_q;
    shift_phase_next = shift_phase_q;
    shift_gap_next   = shift_gap_top ? shift_gap_q : shift_gap_q + 8'd1;

    case (shift_state_q)
      SHIFT_IDLE: begin
        shift_gap_next = {GAP_BITS{1'b0}};
        if (seq_sess_start) begin
          shift_state_next = SHIFT_LEAD;
        end
      end

      SHIFT_LEAD, SHIFT_WINDOW: begin
        if (shift_lead_hold) begin
          shift_gap_next = shift_gap_q;
        end else if (shift_stop_now) begin
          shift_state_next = SHIFT_IDLE;
        end else if (shift_thr_hold) begin
          shift_gap_next = shift_gap_q;
        end else if (shift_stop_load) begin
          shift_state_next = SHIFT_TAIL;
        end else if (shift_slice0_ready) begin
          shift_state_next = shift_rerun_window ? SHIFT_UNLOAD : SHIFT_LOAD;
          shift_phase_next = shift_half[2:0];
        end
      end

      // Start the tail where a load's tail would stand after its last slice edge
      SHIFT_UNLOAD: begin
        shift_gap_next = {GAP_BITS{1'b0}};
        if (!shift_raw_wait) begin
          shift_phase_next = shift_period_end ? 3'd0 : shift_phase_q + 3'd1;
        end
        if (shift_stop_now) begin
          shift_state_next = SHIFT_IDLE;
        end else if (shift_rerun_end) begin
          shift_state_next = SHIFT_TAIL;
          shift_gap_next   = shift_div_wide;
        end else if (shift_raw_done) begin
          shift_state_next = SHIFT_LOAD;
        end
      end

      SHIFT_LOAD: begin
        shift_gap_next = {GAP_BITS{1'b0}};
        if (!shift_load_wait && !shift_thr_hold) begin
          shift_phase_next = shift_period_end ? 3'd0 : shift_phase_q + 3'd1;
        end
        if (shift_stop_now) begin
          shift_state_next = SHIFT_IDLE;
        end else if (shift_load_end) begin
          shift_state_next = SHIFT_WINDOW;
        end
      end

      SHIFT_TAIL: begin
        if (shift_stop_now) begin
          shift_state_next = SHIFT_IDLE;
        end else if (shift_thr_hold) begin
          shift_gap_next = shift_gap_q;
        end else if (shift_gap_q == shift_tail_end_q) begin
          shift_state_next = SHIFT_IDLE;
        end
      end

      default: begin
        shift_state_next = SHIFT_IDLE;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_state_q <= SHIFT_IDLE;
      shift_phase_q <= 3'd0;
      shift_gap_q   <= {GAP_BITS{1'b0}};
    end else begin
      shift_state_q <= shift_state_next;
      shift_phase_q <= shift_phase_next;
      shift_gap_q   <= shift_gap_next;
    end
  end

  // Count down the lead-in extension
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_lead_extra_q <= 14'd0;
    end else if ((shift_state_q == SHIFT_IDLE) && seq_sess_start) begin
      shift_lead_extra_q <= seq_lead_extra;
    end else if (shift_lead_hold) begin
      shift_lead_extra_q <= shift_lead_extra_q - 14'd1;
    end
  end

  // Decode the events of the next cycle
  wire shift_slice0_next = (shift_slice0_ready && !shift_rerun_window && !seq_stop) ||
      (shift_raw_done && !seq_load_last && !seq_stop);
  wire shift_slice_next = shift_slice_go || shift_slice0_next;
  wire shift_init_next = shift_init_due && !shift_rx_short && !shift_stop_now;
  wire shift_init_first = shift_init_gap == shift_init_first_q;

  // Count the cycles that the INIT steps of a window have waited
  // A long wait can run the gap counter to its top, past every fixed edge of the window.
  // From there the lag counts down in each cycle that does not wait, so the INIT steps and
  // slice 0 still move on by one per cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_init_lag_q <= {GAP_BITS{1'b0}};
    end else if (!shift_in_lead && !shift_in_window) begin
      shift_init_lag_q <= {GAP_BITS{1'b0}};
    end else if (shift_init_wait && !shift_gap_top) begin
      shift_init_lag_q <= shift_init_lag_q + 8'd1;
    end else if (!shift_init_wait && shift_gap_top && (shift_init_lag_q != 8'd0)) begin
      shift_init_lag_q <= shift_init_lag_q - 8'd1;
    end
  end

  // Count the raw slices of an unload
  wire shift_raw_first_next = shift_slice0_ready && shift_rerun_window;
  wire shift_raw_next = shift_raw_first_next || (shift_unload_go && !shift_raw_done);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_raw_count_q <= {RAW_BITS{1'b0}};
    end else if (shift_raw_first_next) begin
      shift_raw_count_q <= {{(RAW_BITS - 1) {1'b0}}, 1'b1};
    end else if (shift_raw_next) begin
      shift_raw_count_q <= shift_raw_count_q + 1'b1;
    end
  end

  // At DIV = 2 the pulse of the period after the unload falls on its decision cycle
  wire shift_unload_stops = shift_raw_done && (seq_stop || seq_load_last);
  wire shift_shifting = (shift_in_load || (shift_in_unload && !shift_unload_stops)) &&
      !shift_period_wait && !shift_thr_hold && !shift_stop_now;

  wire shift_early_next = (shift_shifting && (shift_phase_q == shift_early_phase_q)) ||
      (shift_after_load && shift_early_last_en_q && (shift_gap_q == shift_early_last_q)) ||
      (shift_slice0_ready && (shift_half == 4'd1) && !shift_stop_now);

  wire shift_capture_next = shift_capture_gap && (shift_gap_q >= shift_cap_first_q) &&
      (shift_gap_q < shift_cap_end_q);

  wire shift_se_low_next = shift_capture_gap && (shift_gap_q >= shift_se_fall_q) &&
      (shift_gap_q < shift_se_rise_q);

  wire [3:0] shift_slot_next = (shift_capture_next && shift_capture_valid) ?
      shift_capture_slot + 4'd1 : 4'd0;

  wire shift_at_w0 = shift_gap_q == shift_w0_strobe_q;

  wire shift_done_next = shift_stop_now || (shift_in_tail && (shift_gap_q == shift_tail_end_q));

  // Register the strobes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_pulse_early   <= 1'b0;
      shift_capture_valid <= 1'b0;
      shift_capture_slot  <= 4'd0;
      shift_slice         <= 1'b0;
      shift_slice_first   <= 1'b0;
      shift_slice_index   <= {SLICE_BITS{1'b0}};
      shift_lead_w0       <= 1'b0;
      shift_window_w0     <= 1'b0;
      shift_tail_w0       <= 1'b0;
      shift_load_start    <= 1'b0;
      shift_done          <= 1'b0;
      shift_cut           <= 1'b0;
      shift_topup_clear   <= 1'b0;
      shift_topup_inject  <= 1'b0;
      shift_raw_slice     <= 1'b0;
      shift_raw_first     <= 1'b0;
      shift_raw_end       <= 1'b0;
      chan_strobe         <= 1'b0;
      shift_rx_take       <= 1'b0;
      shift_tx_push       <= 1'b0;
    end else begin
      shift_pulse_early <= shift_early_next;
      shift_capture_valid <= shift_capture_next;
      shift_capture_slot <= shift_slot_next;
      shift_slice <= shift_slice_next;
      shift_slice_first <= shift_slice0_next;
      shift_lead_w0 <= shift_in_lead && shift_at_w0;
      shift_window_w0 <= shift_in_window && shift_at_w0;
      shift_tail_w0 <= shift_tail_gap && shift_at_w0;
      shift_load_start <= shift_slice0_next;
      shift_done <= shift_done_next;
      shift_cut <= shift_stop_wait;
      shift_topup_clear <= shift_init_next && shift_init_first;
      shift_topup_inject <= shift_init_next && !shift_init_first;
      shift_raw_slice <= shift_raw_next;
      shift_raw_first <= shift_raw_first_next;
      shift_raw_end <= shift_raw_done;

      // A raw bit is valid in the cycle after its slice edge, and chan_in is taken at its end
      chan_strobe <= (shift_topup_q && (shift_init_next || shift_slice_next)) || shift_raw_slice;

      // Take a receive word and push a raw word at the same edges as chan_in is sampled
      shift_rx_take <= shift_stream_topup && (shift_init_next || shift_slice_next);
      shift_tx_push <= shift_stream_rerun && shift_raw_slice;

      if (shift_slice0_next) begin
        shift_slice_index <= {SLICE_BITS{1'b0}};
      end else if (shift_slice_go) begin
        shift_slice_index <= shift_slice_index + 1'b1;
      end
    end
  end

  // Count the gap of a throttled period and mark its wait cycles
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_pulse_late_q <= 1'b0;
      shift_thr_level_q  <= 2'd0;
      shift_thr_count_q  <= {GAP_BITS{1'b0}};
      shift_thr_wait     <= 1'b0;
    end else begin
      shift_pulse_late_q <= shift_pulse_early;
      if (shift_pulse_late_q) begin
        shift_thr_level_q <= thr_level_next;
      end

      if (!shift_thr_point) begin
        shift_thr_count_q <= {GAP_BITS{1'b0}};
      end else if (!shift_thr_wait) begin
        if (!shift_gap_first) begin
          shift_thr_count_q <= {GAP_BITS{1'b0}};
        end else if (shift_thr_level == 2'd1) begin
          shift_thr_count_q <= shift_gap_1_rest_q;
        end else begin
          shift_thr_count_q <= shift_gap_2_rest_q;
        end
      end else if (shift_thr_count_q != 8'd0) begin
        shift_thr_count_q <= shift_thr_count_q - 8'd1;
      end

      shift_thr_wait <= shift_thr_hold && !shift_stop_now;
    end
  end

  // Keep scan enable of the running domains low in a run of one domain
  wire [NUM_DOMAINS-1:0] shift_scope_run;

  generate
    for (domain = 0; domain < NUM_DOMAINS; domain = domain + 1) begin : g_scope_run
      assign shift_scope_run[domain] = !seq_scope || (seq_scope_domain == domain);
    end
  endgenerate

  // Drop scan enable for the capture slots of the domains in the set
  reg [NUM_DOMAINS-1:0] shift_se_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_se_q <= {NUM_DOMAINS{1'b0}};
    end else begin
      shift_se_q <= {NUM_DOMAINS{seq_scan_on}} & shift_scope_run &
          ~({NUM_DOMAINS{shift_se_low_next}} & seq_domains);
    end
  end

  // Hold every scan enable low for a memory session. mb_active is a register that rises and
  // falls at the edges where cut_se must change, so the gate adds no other edge.
  assign cut_se = shift_se_q & ~{NUM_DOMAINS{mb_active}};

endmodule
