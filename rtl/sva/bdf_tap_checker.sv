// Test access checker

module bdf_tap_checker (
    input wire        tck,
    input wire        trst_n,
    input wire        tms,
    input wire [ 3:0] tap_state,
    input wire        tap_reset_tck,
    input wire        tdo_en,
    input wire [ 3:0] tap_ir,
    input wire [ 3:0] tap_ir_shift,
    input wire [ 9:0] ijtag_open,
    input wire [ 9:0] ijtag_busy,
    input wire        bridge_tck_req,
    input wire        bridge_tck_write,
    input wire [15:0] bridge_tck_addr,
    input wire [31:0] bridge_tck_wdata,
    input wire        bridge_tck_ack_sync,
    input wire        clk,
    input wire        rst_n,
    input wire        bridge_clk_req_sync,
    input wire        bridge_clk_ack,
    input wire [31:0] bridge_clk_rdata,
    input wire        bridge_clk_error,
    input wire        bridge_req_valid,
    input wire        bridge_req_write,
    input wire [15:0] bridge_req_addr,
    input wire [31:0] bridge_req_wdata,
    input wire        bridge_rsp_valid
);

  `include "bdf_defs.vh"

  // Give the successor of a state for TMS low and high, from the 1149.1 state diagram
  function automatic logic [3:0] successor(input logic [3:0] state, input logic mode);
    logic [3:0] on_low;
    logic [3:0] on_high;
    case (state)
      TAP_TEST_LOGIC_RESET: {on_low, on_high} = {TAP_RUN_TEST_IDLE, TAP_TEST_LOGIC_RESET};
      TAP_RUN_TEST_IDLE:    {on_low, on_high} = {TAP_RUN_TEST_IDLE, TAP_SELECT_DR_SCAN};
      TAP_SELECT_DR_SCAN:   {on_low, on_high} = {TAP_CAPTURE_DR, TAP_SELECT_IR_SCAN};
      TAP_CAPTURE_DR:       {on_low, on_high} = {TAP_SHIFT_DR, TAP_EXIT1_DR};
      TAP_SHIFT_DR:         {on_low, on_high} = {TAP_SHIFT_DR, TAP_EXIT1_DR};
      TAP_EXIT1_DR:         {on_low, on_high} = {TAP_PAUSE_DR, TAP_UPDATE_DR};
      TAP_PAUSE_DR:         {on_low, on_high} = {TAP_PAUSE_DR, TAP_EXIT2_DR};
      TAP_EXIT2_DR:         {on_low, on_high} = {TAP_SHIFT_DR, TAP_UPDATE_DR};
      TAP_UPDATE_DR:        {on_low, on_high} = {TAP_RUN_TEST_IDLE, TAP_SELECT_DR_SCAN};
      TAP_SELECT_IR_SCAN:   {on_low, on_high} = {TAP_CAPTURE_IR, TAP_TEST_LOGIC_RESET};
      TAP_CAPTURE_IR:       {on_low, on_high} = {TAP_SHIFT_IR, TAP_EXIT1_IR};
      TAP_SHIFT_IR:         {on_low, on_high} = {TAP_SHIFT_IR, TAP_EXIT1_IR};
      TAP_EXIT1_IR:         {on_low, on_high} = {TAP_PAUSE_IR, TAP_UPDATE_IR};
      TAP_PAUSE_IR:         {on_low, on_high} = {TAP_PAUSE_IR, TAP_EXIT2_IR};
      TAP_EXIT2_IR:         {on_low, on_high} = {TAP_SHIFT_IR, TAP_UPDATE_IR};
      default:              {on_low, on_high} = {TAP_RUN_TEST_IDLE, TAP_SELECT_DR_SCAN};
    endcase
    return mode ? on_high : on_low;
  endfunction

  logic shift_state;

  assign shift_state = tap_state == TAP_SHIFT_IR || tap_state == TAP_SHIFT_DR;

  // Count reset pulses, so that a pulse between two sampling edges, which disable iff
  // does not see, still excuses the edge after it
  int unsigned tck_resets;
  int unsigned clk_resets;
  int unsigned tck_resets_q;
  int unsigned clk_resets_q;
  logic tck_reset_seen;
  logic clk_reset_seen;

  initial begin
    tck_resets = 0;
    clk_resets = 0;
  end

  always @(negedge trst_n) tck_resets <= tck_resets + 1;
  always @(negedge rst_n) clk_resets <= clk_resets + 1;
  always_ff @(posedge tck) tck_resets_q <= tck_resets;
  always_ff @(posedge clk) clk_resets_q <= clk_resets;

  assign tck_reset_seen = tck_resets != tck_resets_q;
  assign clk_reset_seen = clk_resets != clk_resets_q;

  // Count resets of the bridge handshake, which take both resets low together
  int unsigned link_resets;
  int unsigned link_resets_tck_q;
  int unsigned link_resets_clk_q;
  logic link_reset_tck_seen;
  logic link_reset_clk_seen;
  logic link_rst_n;

  initial link_resets = 0;

  assign link_rst_n = trst_n | rst_n;

  always @(negedge link_rst_n) link_resets <= link_resets + 1;
  always_ff @(posedge tck) link_resets_tck_q <= link_resets;
  always_ff @(posedge clk) link_resets_clk_q <= link_resets;

  assign link_reset_tck_seen = link_resets != link_resets_tck_q;
  assign link_reset_clk_seen = link_resets != link_resets_clk_q;

  // State machine
  tap_reset_state :
  assert property (@(posedge tck) !trst_n ##1 !trst_n |-> tap_state == TAP_TEST_LOGIC_RESET);

  tap_follows_tms :
  assert property (@(posedge tck) disable iff (!trst_n)
      1'b1 |=> tck_reset_seen || tap_state == $past(
      successor(tap_state, tms)
  ));

  tap_five_tms_reset :
  assert property (@(posedge tck) disable iff (!trst_n)
      tms [* 5] |=> tap_state == TAP_TEST_LOGIC_RESET);

  tap_reset_level_registered :
  assert property (@(posedge tck) disable iff (!trst_n)
      tap_reset_tck == (tap_state == TAP_TEST_LOGIC_RESET));

  // Output enable
  tdo_en_only_in_shift :
  assert property (@(posedge tck) disable iff (!trst_n) tdo_en |-> shift_state);

  tdo_en_low_in_reset :
  assert property (@(posedge tck) !trst_n ##1 !trst_n |-> !tdo_en);

  tdo_en_in_shift :
  assert property (@(posedge tck) disable iff (!trst_n) shift_state |-> tdo_en);

  // Updates on the falling edge in Update-IR, Update-DR and Test-Logic-Reset. Sampled at
  // the rising edge, a change shows in the state in which it happened.
  tap_ir_loaded_in_update :
  assert property (@(posedge tck) disable iff (!trst_n)
      tap_state == TAP_UPDATE_IR |-> tck_reset_seen || tap_ir == tap_ir_shift);

  tap_ir_idcode_in_reset :
  assert property (@(posedge tck) tap_state == TAP_TEST_LOGIC_RESET |-> tap_ir == TAP_IR_IDCODE);

  tap_ir_changes_in_update :
  assert property (@(posedge tck) disable iff (!trst_n) tap_ir != $past(
      tap_ir
  ) |-> tck_reset_seen || tap_state == TAP_UPDATE_IR || tap_state == TAP_TEST_LOGIC_RESET);

  ijtag_open_changes_in_update :
  assert property (@(posedge tck) disable iff (!trst_n) ijtag_open != $past(
      ijtag_open
  ) |-> tck_reset_seen || tap_state == TAP_UPDATE_DR || tap_state == TAP_TEST_LOGIC_RESET);

  ijtag_request_taken_in_update :
  assert property (@(posedge tck) disable iff (!trst_n) (ijtag_busy & ~$past(
      ijtag_busy
  )) != 10'd0 |-> tck_reset_seen || tap_state == TAP_UPDATE_DR);

  tck_request_leaving_update :
  assert property (@(posedge tck) disable iff (!trst_n)
      tap_state == TAP_UPDATE_DR && ijtag_busy != 10'd0 && !bridge_tck_req &&
          !bridge_tck_ack_sync |=> tck_reset_seen || bridge_tck_req);

  // Bridge request on the TCK side, held through a TAP reset
  tck_request_held_until_ack :
  assert property (@(posedge tck) disable iff (!trst_n)
      bridge_tck_req && !bridge_tck_ack_sync |=> link_reset_tck_seen || bridge_tck_req);

  tck_request_data_stable :
  assert property (@(posedge tck) disable iff (!trst_n)
      bridge_tck_req |=> !bridge_tck_req ||
          $stable(
      {bridge_tck_write, bridge_tck_addr, bridge_tck_wdata}
  ));

  tck_request_after_ack_low :
  assert property (@(posedge tck) disable iff (!trst_n)
      !bridge_tck_req ##1 bridge_tck_req |-> !$past(
      bridge_tck_ack_sync
  ));

  tck_no_request_in_reset :
  assert property (@(posedge tck) disable iff (!trst_n)
      tap_reset_tck && !bridge_tck_req |=> !bridge_tck_req);

  // Acknowledge on the clk side
  clk_ack_for_live_request :
  assert property (@(posedge clk) disable iff (!rst_n) !bridge_clk_ack ##1 bridge_clk_ack |-> $past(
      bridge_clk_req_sync
  ));

  clk_ack_held_until_request_falls :
  assert property (@(posedge clk) disable iff (!rst_n)
      bridge_clk_ack && bridge_clk_req_sync |=> link_reset_clk_seen || bridge_clk_ack);

  clk_ack_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      bridge_clk_ack && !bridge_clk_req_sync |=> !bridge_clk_ack);

  clk_answer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      bridge_clk_ack |=> !bridge_clk_ack || clk_reset_seen || $stable(
      {bridge_clk_rdata, bridge_clk_error}
  ));

  // Register file port
  clk_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      bridge_req_valid && !bridge_rsp_valid |=> clk_reset_seen || bridge_req_valid &&
          $stable(
      {bridge_req_write, bridge_req_addr, bridge_req_wdata}
  ));

  clk_access_ends_on_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      bridge_req_valid && bridge_rsp_valid |=> !bridge_req_valid);

  clk_access_for_live_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      !bridge_req_valid ##1 bridge_req_valid |-> $past(
      bridge_clk_req_sync
  ));

  clk_no_access_while_ack :
  assert property (@(posedge clk) disable iff (!rst_n) bridge_clk_ack |-> !bridge_req_valid);

endmodule
