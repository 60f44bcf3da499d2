// Bridge answer checker

module bdf_bridge_checker (
    input wire        tck,
    input wire        trst_n,
    input wire [ 9:0] ijtag_busy,
    input wire [ 9:0] bridge_tck_done,
    input wire        bridge_tck_req,
    input wire        bridge_tck_write,
    input wire [15:0] bridge_tck_addr,
    input wire [31:0] bridge_tck_wdata,
    input wire [31:0] bridge_tck_rdata,
    input wire        bridge_tck_error,
    input wire        clk,
    input wire        rst_n,
    input wire        bridge_req_valid,
    input wire        bridge_req_write,
    input wire [15:0] bridge_req_addr,
    input wire [31:0] bridge_req_wdata,
    input wire        bridge_rsp_valid,
    input wire [31:0] bridge_rsp_rdata,
    input wire        bridge_rsp_error
);

  // Arm the checks at the first real reset of each side. Every port copy starts from a
  // random value in Verilator, so a falling clock edge can come at time zero, before any
  // reset, and the state it samples is random.
  logic clk_armed;
  logic tck_armed;

  initial begin
    clk_armed = 1'b0;
    tck_armed = 1'b0;
  end

  always @(negedge rst_n) clk_armed <= 1'b1;
  always @(negedge trst_n) tck_armed <= 1'b1;

  // Check the answer on the falling edge, where the segments take it
  // The done strobe changes only at rising edges and the segment status only at falling
  // edges, so the status is taken from the rising edge before. A check on the rising edge
  // would depend on whether the simulator samples the strobe before or after it falls.
  logic [9:0] busy_at_rise_q;

  always @(posedge tck) busy_at_rise_q <= ijtag_busy;

  // An answer goes only to a segment that waits for one, one segment at a time
  bridge_done_to_waiting :
  assert property (@(negedge tck) disable iff (!trst_n || !tck_armed)
      (bridge_tck_done & ~busy_at_rise_q) == 10'd0);

  bridge_done_single :
  assert property (@(negedge tck) disable iff (!trst_n || !tck_armed)
      (bridge_tck_done & (bridge_tck_done - 10'd1)) == 10'd0);

  // Number the requests as the TCK half raises them
  // Count at the rise itself, not at the next tck edge. A reset of both sides can drop
  // the request before that edge, after the clk half has taken its number as accessed.
  int unsigned request_number;

  initial request_number = 0;

  always @(posedge bridge_tck_req) request_number <= request_number + 1;

  // Note an rst_n reset, or the three clk edges after one, in each request
  int unsigned       clk_resets;
  int unsigned       resets_at_request;
  logic        [1:0] clk_edges_q;
  logic              settling_at_request;

  initial begin
    clk_resets = 0;
    resets_at_request = 0;
    settling_at_request = 1'b0;
  end

  always @(negedge rst_n) clk_resets <= clk_resets + 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clk_edges_q <= 2'd0;
    end else if (clk_edges_q != 2'd3) begin
      clk_edges_q <= clk_edges_q + 2'd1;
    end
  end

  always @(posedge bridge_tck_req) begin
    resets_at_request   <= clk_resets;
    settling_at_request <= !rst_n || clk_edges_q != 2'd3;
  end

  // Record the request of each access and the register file's answer to it
  int unsigned        accessed_number;
  int unsigned        answered_number;
  logic        [31:0] answer_rdata;
  logic               answer_error;
  logic               access_prev_q;

  initial begin
    accessed_number = 0;
    answered_number = 0;
    access_prev_q   = 1'b0;
  end

  always @(posedge clk) begin
    access_prev_q <= bridge_req_valid;
    if (bridge_req_valid && !access_prev_q) begin
      accessed_number <= request_number;
    end
    if (bridge_rsp_valid) begin
      answered_number <= accessed_number;
      answer_rdata    <= bridge_rsp_rdata;
      answer_error    <= bridge_rsp_error;
    end
  end

  // The register file takes each request at most once, with the fields of that request.
  // Checked on the falling edge of clk, between the updates of the flops it reads.
  bridge_access_once :
  assert property (@(negedge clk) disable iff (!rst_n || !clk_armed || !tck_armed)
      bridge_req_valid && !access_prev_q |-> accessed_number != request_number &&
          {bridge_req_write, bridge_req_addr, bridge_req_wdata} ==
          {bridge_tck_write, bridge_tck_addr, bridge_tck_wdata});

  // The answer that completes a request is the register file's answer to it, or the error
  // answer after an rst_n reset during the request
  bridge_answer_own :
  assert property (@(negedge tck) disable iff (!trst_n || !tck_armed || !clk_armed)
      bridge_tck_done != 10'd0 |-> answered_number == request_number &&
          {bridge_tck_rdata, bridge_tck_error} == {answer_rdata, answer_error} ||
          bridge_tck_error && bridge_tck_rdata == 32'd0 &&
          (resets_at_request != clk_resets || settling_at_request));

endmodule
