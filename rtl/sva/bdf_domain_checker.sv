// Domain scope checker

module bdf_domain_checker #(
    parameter integer         NUM_DOMAINS    = 2,
    parameter integer         NUM_TP_CTRL    = 16,
    parameter integer         NUM_TP_OBS     = 16,
    parameter integer         TP_CTRL_BITS   = 16,
    parameter integer         TP_OBS_BITS    = 16,
    parameter         [767:0] TP_CTRL_DOMAIN = 768'd0,
    parameter         [767:0] TP_OBS_DOMAIN  = 768'd0
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    rst_req,
    input wire                    rst_ack,
    input wire                    cut_test_mode,
    input wire [ NUM_DOMAINS-1:0] cut_se,
    input wire [ NUM_DOMAINS-1:0] cut_domain_test,
    input wire [ NUM_DOMAINS-1:0] cut_iso,
    input wire [ NUM_DOMAINS-1:0] rst_domains,
    input wire [TP_CTRL_BITS-1:0] cut_tp_ctrl_en,
    input wire [ TP_OBS_BITS-1:0] cut_tp_obs_en,
    input wire [ NUM_DOMAINS-1:0] occ_enable,
    input wire [ NUM_DOMAINS-1:0] occ_capture_hit,
    input wire [ NUM_DOMAINS-1:0] mb_domains_run,
    input wire                    rf_run_scope,
    input wire [             2:0] rf_run_domain,
    input wire                    seq_busy,
    input wire                    seq_scope,
    input wire [             2:0] seq_scope_domain
);

  `include "bdf_defs.vh"

  localparam [NUM_DOMAINS-1:0] ALL_DOMAINS = {NUM_DOMAINS{1'b1}};

  // Arm the checks once reset has been seen
  // Simulators may start every register at a random value, and a clock edge can come
  // before the first reset, so nothing is checked until rst_n has been low once.
  reg armed_q;

  initial armed_q = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b1;
    end
  end

  // Scope taken from RUN_CFG at the edge that accepts START
  a_scope_from_start :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) $rose(
      seq_busy
  ) |-> seq_scope == rf_run_scope && (!rf_run_scope || seq_scope_domain == rf_run_domain));

  a_scope_held_in_run :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) seq_busy && $past(
      seq_busy
  ) |-> $stable(
      seq_scope
  ) && $stable(
      seq_scope_domain
  ));

  a_scope_clear_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      !seq_busy |-> !seq_scope && seq_scope_domain == 3'd0);

  // Whole-chip runs and idle
  a_whole_chip_domain_test :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      !seq_scope |-> cut_domain_test == {NUM_DOMAINS{cut_test_mode}});

  a_whole_chip_no_isolation :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) !seq_scope |-> cut_iso == '0);

  a_whole_chip_reset_all :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      !seq_scope |-> rst_domains == ALL_DOMAINS);

  // Chip test mode stays low in a run of one domain
  a_scope_no_chip_test :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) seq_scope |-> !cut_test_mode);

  // Reset set held across the handshake
  a_reset_set_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) rst_req || rst_ack |-> $stable(
      rst_domains
  ));

  genvar domain;
  genvar point;
  generate
    for (domain = 0; domain < NUM_DOMAINS; domain = domain + 1) begin : g_domain
      wire other = seq_scope && (seq_scope_domain != 3'(domain));
      wire own = seq_scope && (seq_scope_domain == 3'(domain));

      // Mission mode of each domain only through its own reset, with scan enable low
      a_domain_mission_through_reset :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q) $fell(
          cut_domain_test[domain]
      ) |-> rst_ack && rst_domains[domain] && !cut_se[domain]);

      a_domain_scan_in_test :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
          cut_se[domain] |-> cut_domain_test[domain]);

      // Every other domain keeps running untouched in a run of one domain
      a_other_gate_open :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
          other |-> occ_enable[domain]);

      a_other_outputs_low :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
          other |-> !cut_se[domain] && !cut_domain_test[domain] && !cut_iso[domain] &&
          !rst_domains[domain]);

      a_other_no_pulse :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
          other |-> !occ_capture_hit[domain] && !mb_domains_run[domain]);

      // The domain under test resets alone
      a_own_reset_alone :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q) own |-> rst_domains[domain]);

      // Entry order: isolate, settle, close, then test mode
      a_own_test_isolated :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
          own && cut_domain_test[domain] |-> cut_iso[domain]);

      a_own_close_after_settle :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
          own && !cut_domain_test[domain] && $fell(
          occ_enable[domain]
      ) |-> $past(
          cut_iso[domain], ISO_SETTLE_CYCLES
      ));

      a_own_test_gate_closed :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q) own && $rose(
          cut_domain_test[domain]
      ) |-> !$past(
          occ_enable[domain]
      ));

      // Clock stopped while the request waits with the domain in test
      a_own_clock_stopped_in_request :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
          own && rst_req && cut_domain_test[domain] |-> !occ_enable[domain]);

      // Exit order: release in reset, clock it, unisolate, then end the request
      // The isolation must fall while the domain is held in reset and clocked, so the
      // running domains see its reset values.
      a_own_unisolate_in_reset :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q) $fell(
          cut_iso[domain]
      ) |-> rst_req && rst_ack && rst_domains[domain] && !cut_domain_test[domain] && !$past(
          cut_domain_test[domain], ISO_RELEASE_CYCLES
      ) && occ_enable[domain] && $past(
          occ_enable[domain], ISO_RELEASE_CYCLES
      ));

      a_own_request_after_unisolate :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q) own && $fell(
          rst_req
      ) && !cut_domain_test[domain] |-> !cut_iso[domain]);
    end

    // Test points of every other domain stay off
    for (point = 0; point < NUM_TP_CTRL; point = point + 1) begin : g_tp_ctrl
      wire [2:0] point_domain = TP_CTRL_DOMAIN[DOMAIN_FIELD*point+:DOMAIN_FIELD];

      a_other_tp_ctrl_off :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
          seq_scope && (point_domain != seq_scope_domain) |-> !cut_tp_ctrl_en[point]);
    end

    for (point = 0; point < NUM_TP_OBS; point = point + 1) begin : g_tp_obs
      wire [2:0] point_domain = TP_OBS_DOMAIN[DOMAIN_FIELD*point+:DOMAIN_FIELD];

      a_other_tp_obs_off :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
          seq_scope && (point_domain != seq_scope_domain) |-> !cut_tp_obs_en[point]);
    end
  endgenerate

endmodule
