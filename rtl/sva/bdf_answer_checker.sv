// Register file answer checker

module bdf_answer_checker #(
    parameter integer ANSWER_EDGES = 8,
    parameter integer PREFETCH_GAP = 5
) (
    input wire clk,
    input wire rst_n,
    input wire bridge_req_valid,
    input wire bridge_rsp_valid,
    input wire diag_golden_req
);

  wire bridge_waiting = bridge_req_valid && !bridge_rsp_valid;

  // Count the edges since the last prefetch and those that a bridge request has waited
  reg [2:0] prefetch_gap_q;
  reg [3:0] answer_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_gap_q <= 3'(PREFETCH_GAP);
      answer_wait_q  <= 4'd0;
    end else begin
      if (diag_golden_req) begin
        prefetch_gap_q <= 3'd1;
      end else if (prefetch_gap_q != 3'(PREFETCH_GAP)) begin
        prefetch_gap_q <= prefetch_gap_q + 3'd1;
      end

      if (!bridge_waiting) begin
        answer_wait_q <= 4'd0;
      end else if (answer_wait_q != 4'(ANSWER_EDGES)) begin
        answer_wait_q <= answer_wait_q + 4'd1;
      end
    end
  end

  // The bridge is answered by the ANSWER_EDGES-th edge of its request
  bridge_answer_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      bridge_waiting |-> answer_wait_q < 4'(ANSWER_EDGES));

  // Prefetches are as far apart as the answer bound assumes
  prefetch_spaced :
  assert property (@(posedge clk) disable iff (!rst_n)
      diag_golden_req |-> prefetch_gap_q == 3'(PREFETCH_GAP));

endmodule
