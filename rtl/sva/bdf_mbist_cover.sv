// Memory BIST controller cover points

module bdf_mbist_cover (
    input wire       clk,
    input wire       rst_n,
    input wire       seq_mb_start,
    input wire       seq_mb_abort,
    input wire       mb_active,
    input wire       mb_done,
    input wire       sess_repair_q,
    input wire       sess_load_q,
    input wire [1:0] sess_algorithm_q,
    input wire       engine_abort,
    input wire       phase_pass,
    input wire       phase_shift,
    input wire       load_first_q,
    input wire [2:0] mbist_cmd_op,
    input wire [1:0] mbist_cmd_background,
    input wire       mbist_cmd_pass
);

  `include "bdf_mbist_defs.vh"

  // Remember an abort of the session in progress
  reg aborted_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_q <= 1'b0;
    end else if (seq_mb_start && !mb_active) begin
      aborted_q <= 1'b0;
    end else if (seq_mb_abort && mb_active) begin
      aborted_q <= 1'b1;
    end
  end

  wire completed = mb_done && !aborted_q;
  wire bus_access = (mbist_cmd_op == MB_OP_READ) || (mbist_cmd_op == MB_OP_WRITE);

  // Session kinds run to their end
  cover_session_test :
  cover property (@(posedge clk) disable iff (!rst_n) completed && !sess_repair_q && !sess_load_q);
  cover_session_repair :
  cover property (@(posedge clk) disable iff (!rst_n) completed && sess_repair_q);
  cover_session_load :
  cover property (@(posedge clk) disable iff (!rst_n) completed && sess_load_q);

  // Test passes by algorithm
  cover_algorithm_mats_plus :
  cover property (@(posedge clk) disable iff (!rst_n)
      (mbist_cmd_op == MB_OP_PASS_END) && (mbist_cmd_pass == MB_PASS_TEST) &&
      (sess_algorithm_q == MB_ALG_MATS_PLUS[1:0]));
  cover_algorithm_march_c_minus :
  cover property (@(posedge clk) disable iff (!rst_n)
      (mbist_cmd_op == MB_OP_PASS_END) && (mbist_cmd_pass == MB_PASS_TEST) &&
      (sess_algorithm_q == MB_ALG_MARCH_C_MINUS[1:0]));
  cover_algorithm_march_ss :
  cover property (@(posedge clk) disable iff (!rst_n)
      (mbist_cmd_op == MB_OP_PASS_END) && (mbist_cmd_pass == MB_PASS_TEST) &&
      (sess_algorithm_q == MB_ALG_MARCH_SS[1:0]));

  // Operations by background
  cover_background_solid :
  cover property (@(posedge clk) disable iff (!rst_n)
      bus_access && (mbist_cmd_background == MB_BG_SOLID));
  cover_background_checker :
  cover property (@(posedge clk) disable iff (!rst_n)
      bus_access && (mbist_cmd_background == MB_BG_CHECKER));
  cover_background_row_stripe :
  cover property (@(posedge clk) disable iff (!rst_n)
      bus_access && (mbist_cmd_background == MB_BG_ROW_STRIPE));
  cover_background_column_stripe :
  cover property (@(posedge clk) disable iff (!rst_n)
      bus_access && (mbist_cmd_background == MB_BG_COL_STRIPE));

  // Repair load
  cover_repair_load_update :
  cover property (@(posedge clk) disable iff (!rst_n) mbist_cmd_op == MB_OP_UPDATE);

  // Abort by phase
  cover_abort_in_pass :
  cover property (@(posedge clk) disable iff (!rst_n) engine_abort && phase_pass);
  cover_abort_in_chain_shift :
  cover property (@(posedge clk) disable iff (!rst_n) engine_abort && phase_shift && !load_first_q);
  cover_abort_in_load_shift :
  cover property (@(posedge clk) disable iff (!rst_n) engine_abort && phase_shift && load_first_q);

endmodule
