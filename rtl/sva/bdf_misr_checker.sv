// MISR checker

module bdf_misr_checker #(
    parameter integer MISR_WIDTH = 32
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  seq_sess_start,
    input wire                  seq_interval_end,
    input wire                  shift_window_w0,
    input wire                  shift_tail_w0,
    input wire                  diag_misr_clear,
    input wire [MISR_WIDTH-1:0] cmp_misr_in,
    input wire                  cmp_misr_valid,
    input wire [MISR_WIDTH-1:0] misr_state
);

  logic                  clear_pending_q;
  logic [MISR_WIDTH-1:0] misr_state_past_q;

  // Track an interval start that has not seen its clear yet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_pending_q <= 1'b0;
    end else if (seq_sess_start || ((shift_window_w0 || shift_tail_w0) && seq_interval_end)) begin
      clear_pending_q <= 1'b1;
    end else if (diag_misr_clear) begin
      clear_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    misr_state_past_q <= misr_state;
  end

  // No X or Z reaches the MISR
  misr_input_known :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_misr_valid |-> !$isunknown(cmp_misr_in));

  // An update that meets a pending or simultaneous clear would be lost
  misr_cleared_before_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_misr_valid |-> !clear_pending_q && !diag_misr_clear);

  // A clear leaves zero behind
  misr_clear_to_zero :
  assert property (@(posedge clk) disable iff (!rst_n) diag_misr_clear |=> misr_state == '0);

  // The state moves only on an update or a clear
  misr_holds_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cmp_misr_valid && !diag_misr_clear |=> misr_state == misr_state_past_q);

endmodule
