// Bridge settling proof wrapper

module bdf_bridge_settle_formal #(
    parameter integer ANSWER_EDGES  = 8,
    // A raised request with the rest idle is the slowest start, and a clk change can take
    // two rounds to reach a tck flop
    parameter integer SETTLE_ROUNDS = ANSWER_EDGES + 13
) (
    input logic       clk,
    input logic       tck,
    input logic [9:0] segment_busy,
    input logic       tap_reset_tck,
    input logic       regfile_grant,
    input logic       regfile_error
);

  // Hold both resets high from the first step. Every bridge flop starts from any value,
  // which covers whatever a runt on bridge_link_rst_n leaves behind.
  wire rst_n = 1'b1;
  wire trst_n = 1'b1;

  // Register file that answers an access within ANSWER_EDGES clk edges. Its answer flop
  // also starts from any value, so a stray answer can arrive in the first cycle.
  logic bridge_req_valid;
  logic bridge_req_write;
  logic [15:0] bridge_req_addr;
  logic [31:0] bridge_req_wdata;
  logic bridge_rsp_valid;
  logic bridge_rsp_error;
  logic [3:0] answer_wait_q = 4'd0;

  wire regfile_take = bridge_req_valid && !bridge_rsp_valid &&
      (regfile_grant || answer_wait_q == 4'(ANSWER_EDGES - 1));

  always_ff @(posedge clk) begin
    bridge_rsp_valid <= regfile_take;
    bridge_rsp_error <= regfile_error;
    if (bridge_req_valid && !bridge_rsp_valid && !regfile_take) begin
      answer_wait_q <= answer_wait_q + 4'd1;
    end else begin
      answer_wait_q <= 4'd0;
    end
  end

  // Design under proof
  logic [9:0] bridge_tck_done;
  logic [31:0] bridge_tck_rdata;
  logic bridge_tck_error;
  logic tap_reset_level;

  bdf_jtag_bridge u_bridge (
      .tck(tck),
      .trst_n(trst_n),
      .tap_reset_tck(tap_reset_tck),
      .tap_reset_async(tap_reset_tck),
      .ijtag_busy(segment_busy),
      .ijtag_write(10'd0),
      .ijtag_offset(140'd0),
      .ijtag_wdata(320'd0),
      .bridge_tck_done(bridge_tck_done),
      .bridge_tck_rdata(bridge_tck_rdata),
      .bridge_tck_error(bridge_tck_error),
      .clk(clk),
      .rst_n(rst_n),
      .bridge_req_valid(bridge_req_valid),
      .bridge_req_write(bridge_req_write),
      .bridge_req_addr(bridge_req_addr),
      .bridge_req_wdata(bridge_req_wdata),
      .bridge_rsp_valid(bridge_rsp_valid),
      .bridge_rsp_rdata(32'd0),
      .bridge_rsp_error(bridge_rsp_error),
      .tap_reset_level(tap_reset_level)
  );

  // Start no new request. The segments and the TAP reset level stay free otherwise.
  always @* begin
    assume (!u_bridge.u_bridge_tck.bridge_start);
  end

  // Count rounds at clk edges. A round ends at a rising edge of clk after at least one
  // rising edge of tck, so it holds at least one edge of each clock in any ratio.
  logic tck_toggle_q = 1'b0;
  logic tck_mark_q = 1'b0;
  logic [4:0] rounds_q = 5'd0;

  always_ff @(posedge tck) begin
    tck_toggle_q <= !tck_toggle_q;
  end

  always_ff @(posedge clk) begin
    tck_mark_q <= tck_toggle_q;
    if (tck_toggle_q != tck_mark_q && rounds_q != 5'(SETTLE_ROUNDS)) begin
      rounds_q <= rounds_q + 5'd1;
    end
  end

  // Every handshake flop is back at its reset value and stays there
  wire handshake_idle =
      !u_bridge.u_bridge_tck.bridge_req_q &&
      !u_bridge.u_bridge_tck.u_ack_sync.sync_meta_q &&
      !u_bridge.u_bridge_tck.u_ack_sync.sync_data_q &&
      !u_bridge.u_bridge_clk.u_req_sync.sync_meta_q &&
      !u_bridge.u_bridge_clk.u_req_sync.sync_data_q &&
      u_bridge.u_bridge_clk.bridge_state_q == 2'd0 &&
      !u_bridge.u_bridge_clk.bridge_ack_q &&
      !bridge_req_valid;

  always @* begin
    if (rounds_q == 5'(SETTLE_ROUNDS)) begin
      assert (handshake_idle);
    end
  end

endmodule
