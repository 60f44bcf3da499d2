// Sequencer checker

module bdf_seq_checker #(
    parameter integer NUM_DOMAINS = 2
) (
    input wire       clk,
    input wire       rst_n,
    input wire       rst_ack_sync,
    input wire [3:0] seq_state,
    input wire       seq_busy,
    input wire       seq_test_mode,
    input wire       seq_scan_on,
    input wire       seq_gates_open,
    input wire       seq_rst_req,
    input wire       seq_sess_start,
    input wire       seq_mb_start,
    input wire       seq_tp_load,
    input wire       seq_evt_done,
    input wire       seq_evt_aborted,
    input wire       seq_evt_timeout,
    input wire       seq_evt_cfg_error,
    input wire       seq_evt_hs_timeout,
    input wire       seq_evt_thermal,
    input wire       stream_q,
    input wire       entry_due,
    input wire       check_passed_q,
    input wire       abort_pending_q,
    input wire [2:0] seq_abort_source,

    input wire                   seq_scope,
    input wire [NUM_DOMAINS-1:0] seq_domain_run,
    input wire [NUM_DOMAINS-1:0] seq_domain_test,
    input wire [NUM_DOMAINS-1:0] seq_iso,
    input wire [NUM_DOMAINS-1:0] seq_rst_domains,
    input wire                   retry_q
);

  `include "bdf_defs.vh"

  localparam [NUM_DOMAINS-1:0] ALL_DOMAINS = {NUM_DOMAINS{1'b1}};
  localparam [NUM_DOMAINS-1:0] NO_DOMAINS = {NUM_DOMAINS{1'b0}};

  wire any_test = (seq_domain_test != NO_DOMAINS);

  // Entry order
  seq_test_mode_after_gates :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      seq_test_mode
  ) |-> !seq_gates_open && !$past(
      seq_gates_open
  ));

  seq_scan_needs_test_mode :
  assert property (@(posedge clk) disable iff (!rst_n) seq_scan_on |-> any_test);

  seq_tp_load_gates_closed :
  assert property (@(posedge clk) disable iff (!rst_n) seq_tp_load |-> !seq_gates_open);

  // No session start while the gates are open
  seq_start_gates_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_sess_start |-> !seq_gates_open && seq_scan_on && any_test);

  seq_mb_start_gates_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_mb_start |-> !seq_gates_open && seq_scan_on && any_test && !seq_sess_start);

  // Exit order
  seq_rst_req_after_scan_off :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      seq_rst_req
  ) |-> !seq_scan_on && !$past(
      seq_scan_on
  ));

  seq_rst_req_without_scan :
  assert property (@(posedge clk) disable iff (!rst_n) seq_rst_req |-> !seq_scan_on);

  seq_test_mode_falls_on_ack :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      seq_test_mode
  ) |-> $past(
      rst_ack_sync
  ) && $past(
      seq_rst_req
  ) && !$past(
      seq_scan_on
  ));

  seq_gates_open_with_release :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      seq_test_mode
  ) |-> seq_gates_open && $past(
      seq_gates_open
  ));

  // A retry drops the request with the CUT still in test
  seq_rst_req_falls_after_test_mode :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      seq_rst_req
  ) && !retry_q |-> !any_test && !$past(
      any_test
  ) && (seq_iso == NO_DOMAINS));

  seq_retry_in_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      retry_q |-> (seq_state == SEQ_EXIT_REQ) && !seq_rst_req && any_test && !seq_gates_open);

  // Domain outputs of each scope
  seq_chip_domains :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_scope |->
      (seq_domain_test == {NUM_DOMAINS{seq_test_mode}}) && (seq_iso == NO_DOMAINS) &&
      (seq_domain_run == ALL_DOMAINS) && (seq_rst_domains == ALL_DOMAINS));

  seq_scope_domains :
  assert property (@(posedge clk) disable iff (!rst_n) seq_scope |-> !seq_test_mode &&
      ((seq_domain_test & ~seq_domain_run) == NO_DOMAINS) &&
      ((seq_iso & ~seq_domain_run) == NO_DOMAINS) && (seq_rst_domains == seq_domain_run));

  seq_scope_busy :
  assert property (@(posedge clk) disable iff (!rst_n) seq_scope |-> seq_busy);

  seq_rst_domains_stable :
  assert property (@(posedge clk) disable iff (!rst_n) seq_rst_req |-> $stable(seq_rst_domains));

  // Isolation spans the test mode of the domain
  seq_test_under_iso :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_scope && any_test |-> ((seq_domain_test & ~seq_iso) == NO_DOMAINS));

  seq_iso_falls_in_release :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      seq_iso != NO_DOMAINS
  ) |-> !any_test && seq_gates_open && seq_rst_req && (seq_state == SEQ_EXIT_RELEASE));

  seq_domain_test_falls_on_ack :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      any_test
  ) |-> $past(
      rst_ack_sync
  ) && $past(
      seq_rst_req
  ) && !$past(
      seq_scan_on
  ) && seq_gates_open);

  // Busy covers the whole run
  seq_busy_in_state :
  assert property (@(posedge clk) disable iff (!rst_n) (seq_state != SEQ_IDLE) |-> seq_busy);

  seq_idle_is_mission :
  assert property (@(posedge clk) disable iff (!rst_n)
      !seq_busy |-> seq_gates_open && !seq_test_mode && !seq_scan_on && !seq_rst_req &&
      !any_test && (seq_iso == NO_DOMAINS) && (seq_rst_domains == ALL_DOMAINS) && !seq_scope);

  seq_busy_ends_with_event :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      seq_busy
  ) |-> seq_evt_done || seq_evt_cfg_error);

  seq_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) seq_state <= SEQ_EXIT_WAIT);

  // Events
  seq_done_single :
  assert property (@(posedge clk) disable iff (!rst_n) seq_evt_done |=> !seq_evt_done);

  seq_done_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_evt_done || seq_evt_cfg_error) |-> !seq_busy && !(seq_evt_done && seq_evt_cfg_error));

  seq_cause_with_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_evt_aborted || seq_evt_timeout || seq_evt_thermal) |-> seq_evt_done &&
      $onehot(
      {seq_evt_aborted, seq_evt_timeout, seq_evt_thermal}
  ));

  seq_hs_timeout_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_evt_hs_timeout |-> seq_busy && (seq_rst_req || !seq_test_mode));

  // A stream run has passed its check before its entry edge
  seq_stream_check_before_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_q && (seq_state == SEQ_CHECK) && entry_due && !abort_pending_q
      |-> check_passed_q);

  seq_abort_source_legal :
  assert property (@(posedge clk) disable iff (!rst_n) seq_abort_source <= 3'd5);

  seq_hs_timeout_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seq_evt_hs_timeout |=> !seq_evt_hs_timeout);

endmodule
