// Port-level invariants

module bdf_top_checker #(
    parameter integer NUM_DOMAINS      = 2,
    parameter integer NUM_CHANNELS     = 2,
    parameter integer NUM_MEMS         = 4,
    parameter integer MBIST_ADDR_WIDTH = 12,
    parameter integer TP_CTRL_BITS     = 16,
    parameter integer TP_OBS_BITS      = 16
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    cut_test_mode,
    input wire [ NUM_DOMAINS-1:0] cut_se,
    input wire [NUM_CHANNELS-1:0] chan_out,
    input wire                    chan_strobe,
    input wire                    rst_req,
    input wire                    rst_ack,

    input wire [    TP_CTRL_BITS-1:0] cut_tp_ctrl_en,
    input wire [     TP_OBS_BITS-1:0] cut_tp_obs_en,
    input wire                        mb_active,
    input wire [                 2:0] mbist_cmd_op,
    input wire [MBIST_ADDR_WIDTH-1:0] mbist_cmd_addr,
    input wire                        mbist_cmd_data,
    input wire [                 1:0] mbist_cmd_background,
    input wire [                 2:0] mbist_cmd_element,
    input wire                        mbist_cmd_pass,
    input wire                        mbist_cmd_repair,
    input wire [        NUM_MEMS-1:0] mbist_mem_sel,
    input wire                        mbist_chain_si,

    input wire        ssn_stream,
    input wire        rf_ssn_node_en,
    input wire        rf_ssn_rx_en,
    input wire        rf_ssn_tx_en,
    input wire [ 7:0] rf_ssn_packet_m1,
    input wire [12:0] rf_ssn_offset,

    input wire [NUM_DOMAINS-1:0] cut_domain_test,
    input wire                   seq_busy,
    input wire                   seq_evt_hs_timeout
);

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

  // Test mode of either scope
  // A run of one domain leaves cut_test_mode low and raises only the bit of its domain.
  wire test_any = |cut_domain_test;

  // Remember a handshake timeout of this run, after which an ABORT retries the request
  reg  hs_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hs_seen_q <= 1'b0;
    end else if (!seq_busy) begin
      hs_seen_q <= 1'b0;
    end else if (seq_evt_hs_timeout) begin
      hs_seen_q <= 1'b1;
    end
  end

  // Mission mode only through reset, with scan enable low
  a_mission_through_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) $fell(
      cut_test_mode
  ) |-> rst_ack && (cut_se == {NUM_DOMAINS{1'b0}}));

  // Scan enable stays low outside test mode
  a_no_scan_in_mission :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      (cut_se & ~cut_domain_test) == {NUM_DOMAINS{1'b0}});

  // The tester channels are quiet in mission mode
  a_channels_quiet_in_mission :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      !test_any |-> chan_out == '0 && !chan_strobe);

  // Reset request only from test state with scan off
  a_request_from_test :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) $rose(
      rst_req
  ) |-> test_any && (cut_se == {NUM_DOMAINS{1'b0}}));

  // The memory BIST ports are quiet in mission mode, so no collar sees a selection or an
  // operation while its memory belongs to the CUT logic
  a_memory_bist_quiet_in_mission :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      !test_any |-> mbist_mem_sel == '0 && mbist_cmd_op == '0 && mbist_cmd_addr == '0 &&
      !mbist_cmd_data && mbist_cmd_background == '0 && mbist_cmd_element == '0 &&
      !mbist_cmd_pass && !mbist_cmd_repair && !mbist_chain_si);

  // A memory session runs with scan enable low and no test point
  a_memory_session_scan_off :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      mb_active |-> cut_test_mode && cut_se == '0 && cut_tp_ctrl_en == '0 && cut_tp_obs_en == '0);

  // Request released only after the CUT left test mode, or by a retry
  a_release_after_mission :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) $fell(
      rst_req
  ) |-> !test_any || hs_seen_q);

  // The tester channels are quiet in stream mode
  a_channels_quiet_in_stream :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ssn_stream |-> chan_out == '0 && !chan_strobe);

  // The node fields hold while the node is enabled, because they cross to ssn_clk without
  // a synchronizer
  a_node_fields_hold_while_enabled :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) rf_ssn_node_en && $past(
      rf_ssn_node_en
  ) |-> $stable(
      {rf_ssn_rx_en, rf_ssn_tx_en, rf_ssn_packet_m1, rf_ssn_offset}
  ));

endmodule
