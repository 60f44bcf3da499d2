// Clock controller and timing engine harness

module tb_occ #(
    parameter integer NUM_DOMAINS   = 2,
    parameter integer MAX_CHAIN_LEN = 8,

    parameter [103:0] DOMAIN_CHAIN_LEN = 104'd0
) (
    input  wire                                                         clk,
    input  wire                                                         rst_n,
    input  wire                                                         seq_sess_start,
    input  wire                                                         seq_stop,
    input  wire                                                         seq_scan_on,
    input  wire                                                         seq_gates_open,
    input  wire                                                         seq_scope,
    input  wire [                                                  2:0] seq_scope_domain,
    input  wire [                                      NUM_DOMAINS-1:0] seq_domain_run,
    input  wire [                                                  1:0] seq_div_sel,
    input  wire [                                                  3:0] seq_se_pre,
    input  wire [                                                  3:0] seq_se_post,
    input  wire [                                                  4:0] seq_nslot,
    input  wire [                                                  6:0] seq_window,
    input  wire [                                      NUM_DOMAINS-1:0] seq_domains,
    input  wire [                                                 15:0] seq_pulse_count,
    input  wire [                                                 31:0] seq_pulse_start,
    input  wire [                                                  1:0] seq_mode,
    input  wire [                                                  6:0] seq_init,
    output wire [                                      NUM_DOMAINS-1:0] cut_se,
    output wire [                                      NUM_DOMAINS-1:0] cut_clk,
    output wire                                                         chan_strobe,
    output wire                                                         shift_pulse_early,
    output wire                                                         shift_capture_valid,
    output wire [                                                  3:0] shift_capture_slot,
    output wire                                                         shift_slice,
    output wire                                                         shift_slice_first,
    output wire [((MAX_CHAIN_LEN > 2) ? $clog2(MAX_CHAIN_LEN) : 1)-1:0] shift_slice_index,
    output wire                                                         shift_lead_w0,
    output wire                                                         shift_window_w0,
    output wire                                                         shift_tail_w0,
    output wire                                                         shift_load_start,
    output wire                                                         shift_done,
    output wire                                                         shift_topup_clear,
    output wire                                                         shift_topup_inject
);

  // Hold clk low until the testbench turns it on
  // Each module's copy of a port starts from its own random value in Verilator, so a clock
  // that is high at time zero gives a rising edge before any reset, on which the bound
  // checkers sample random state. cocotb sets tb_clocks_on once rst_n is asserted.
  reg  tb_clocks_on;
  wire tb_clk;

  initial tb_clocks_on = 1'b0;

  assign tb_clk = clk & tb_clocks_on;

  // This bench runs BIST and top-up sessions only, so no raw unload is ever started
  wire shift_raw_slice;
  wire shift_raw_first;
  wire shift_raw_end;

  // Stream strobes, idle in pin mode
  wire shift_rx_take;
  wire shift_tx_push;
  wire shift_cut;

  bdf_shift_ctrl #(
      .NUM_DOMAINS     (NUM_DOMAINS),
      .MAX_CHAIN_LEN   (MAX_CHAIN_LEN),
      .DOMAIN_CHAIN_LEN(DOMAIN_CHAIN_LEN)
  ) u_shift_ctrl (
      .clk                (tb_clk),
      .rst_n              (rst_n),
      .mb_active          (1'b0),
      .seq_abort          (1'b0),
      .seq_lead_extra     (14'd0),
      .ssn_stream         (1'b0),
      .ssn_rx_ok          (1'b0),
      .ssn_tx_ok          (1'b0),
      .seq_throttle       (1'b0),
      .thr_level_next     (2'd0),
      .rf_thr_gap_1       (8'd0),
      .rf_thr_gap_2       (8'd0),
      .shift_thr_wait     (),
      .seq_sess_start     (seq_sess_start),
      .seq_stop           (seq_stop),
      .seq_load_last      (1'b0),
      .seq_scan_on        (seq_scan_on),
      .seq_scope          (seq_scope),
      .seq_scope_domain   (seq_scope_domain),
      .seq_div_sel        (seq_div_sel),
      .seq_se_pre         (seq_se_pre),
      .seq_se_post        (seq_se_post),
      .seq_nslot          (seq_nslot),
      .seq_window         (seq_window),
      .seq_domains        (seq_domains),
      .seq_mode           (seq_mode),
      .seq_init           (seq_init),
      .cut_se             (cut_se),
      .chan_strobe        (chan_strobe),
      .shift_rx_take      (shift_rx_take),
      .shift_tx_push      (shift_tx_push),
      .shift_pulse_early  (shift_pulse_early),
      .shift_capture_valid(shift_capture_valid),
      .shift_capture_slot (shift_capture_slot),
      .shift_slice        (shift_slice),
      .shift_slice_first  (shift_slice_first),
      .shift_slice_index  (shift_slice_index),
      .shift_lead_w0      (shift_lead_w0),
      .shift_window_w0    (shift_window_w0),
      .shift_tail_w0      (shift_tail_w0),
      .shift_load_start   (shift_load_start),
      .shift_done         (shift_done),
      .shift_cut          (shift_cut),
      .shift_topup_clear  (shift_topup_clear),
      .shift_topup_inject (shift_topup_inject),
      .shift_raw_slice    (shift_raw_slice),
      .shift_raw_first    (shift_raw_first),
      .shift_raw_end      (shift_raw_end)
  );

  bdf_occ #(
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_occ (
      .clk                (tb_clk),
      .rst_n              (rst_n),
      .seq_gates_open     (seq_gates_open),
      .seq_domain_run     (seq_domain_run),
      .seq_domains        (seq_domains),
      .seq_pulse_count    (seq_pulse_count),
      .seq_pulse_start    (seq_pulse_start),
      .shift_pulse_early  (shift_pulse_early),
      .shift_capture_valid(shift_capture_valid),
      .shift_capture_slot (shift_capture_slot),
      .mb_domains_run     ({NUM_DOMAINS{1'b0}}),
      .cut_clk            (cut_clk)
  );

  bdf_shift_checker #(
      .NUM_DOMAINS     (NUM_DOMAINS),
      .MAX_CHAIN_LEN   (MAX_CHAIN_LEN),
      .DOMAIN_CHAIN_LEN(DOMAIN_CHAIN_LEN)
  ) u_shift_checker (
      .clk                (tb_clk),
      .rst_n              (rst_n),
      .mb_active          (1'b0),
      .seq_sess_start     (seq_sess_start),
      .seq_scan_on        (seq_scan_on),
      .seq_scope          (seq_scope),
      .seq_scope_domain   (seq_scope_domain),
      .seq_div_sel        (seq_div_sel),
      .seq_se_pre         (seq_se_pre),
      .seq_se_post        (seq_se_post),
      .seq_nslot          (seq_nslot),
      .seq_window         (seq_window),
      .seq_domains        (seq_domains),
      .seq_mode           (seq_mode),
      .seq_init           (seq_init),
      .cut_se             (cut_se),
      .chan_strobe        (chan_strobe),
      .shift_pulse_early  (shift_pulse_early),
      .shift_capture_valid(shift_capture_valid),
      .shift_slice        (shift_slice),
      .shift_lead_w0      (shift_lead_w0),
      .shift_window_w0    (shift_window_w0),
      .shift_tail_w0      (shift_tail_w0),
      .shift_load_start   (shift_load_start),
      .shift_done         (shift_done),
      .shift_topup_clear  (shift_topup_clear),
      .shift_topup_inject (shift_topup_inject),
      .shift_raw_slice    (shift_raw_slice),
      .shift_raw_first    (shift_raw_first),
      .shift_raw_end      (shift_raw_end),
      .seq_abort          (1'b0),
      .ssn_stream         (1'b0),
      .ssn_rx_ok          (1'b0),
      .ssn_tx_ok          (1'b0),
      .shift_rx_take      (shift_rx_take),
      .shift_tx_push      (shift_tx_push),
      .shift_cut          (shift_cut),
      .shift_load_wait    (u_shift_ctrl.shift_load_wait),
      .shift_init_wait    (u_shift_ctrl.shift_init_wait),
      .shift_raw_wait     (u_shift_ctrl.shift_raw_wait),
      .shift_thr_wait     (u_shift_ctrl.shift_thr_wait)
  );

  bdf_occ_checker #(
      .NUM_DOMAINS     (NUM_DOMAINS),
      .MAX_CHAIN_LEN   (MAX_CHAIN_LEN),
      .DOMAIN_CHAIN_LEN(DOMAIN_CHAIN_LEN)
  ) u_occ_checker (
      .clk             (tb_clk),
      .rst_n           (rst_n),
      .seq_gates_open  (seq_gates_open),
      .seq_scope       (seq_scope),
      .seq_scope_domain(seq_scope_domain),
      .seq_div_sel     (seq_div_sel),
      .seq_se_pre      (seq_se_pre),
      .seq_nslot       (seq_nslot),
      .seq_domains     (seq_domains),
      .seq_pulse_count (seq_pulse_count),
      .seq_pulse_start (seq_pulse_start),
      .shift_load_start(shift_load_start),
      .shift_raw_first (shift_raw_first),
      .shift_window_w0 (shift_window_w0),
      .shift_cut       (shift_cut),
      .ssn_stream      (1'b0),
      .shift_load_wait (u_shift_ctrl.shift_load_wait),
      .shift_raw_wait  (u_shift_ctrl.shift_raw_wait),
      .shift_thr_wait  (u_shift_ctrl.shift_thr_wait),
      .mb_domains_run  ({NUM_DOMAINS{1'b0}}),
      .occ_enable      (u_occ.occ_enable_q)
  );

endmodule
