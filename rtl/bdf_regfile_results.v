// Result records

module bdf_regfile_results #(
    parameter integer NUM_SESSIONS = 4,
    parameter integer MISR_WIDTH   = 32
) (
    input wire clk,
    input wire rst_n,

    input  wire [ 5:0] read_address,
    output wire [31:0] read_data,

    input wire [           2:0] seq_session,
    input wire                  seq_res_clear,
    input wire                  seq_res_ran,
    input wire                  seq_res_aborted,
    input wire                  seq_res_mem_fail,
    input wire                  seq_res_mem_repaired,
    input wire                  diag_res_update,
    input wire                  diag_res_fail_first,
    input wire [          15:0] diag_res_interval,
    input wire [          23:0] diag_res_pattern,
    input wire [MISR_WIDTH-1:0] diag_res_signature
);

  `include "bdf_regmap.vh"

  localparam integer MAX_SESSIONS = 8;
  localparam integer WORDS = 8;
  localparam [2:0] W_STATUS = RM_RES_STATUS[4:2];
  localparam [2:0] W_FAIL_INTERVAL = RM_RES_FAIL_INTERVAL[4:2];
  localparam [2:0] W_FAIL_PATTERN = RM_RES_FAIL_PATTERN[4:2];
  localparam [2:0] W_FAIL_SIG_LO = RM_RES_FAIL_SIG_LO[4:2];
  localparam [2:0] W_FAIL_SIG_HI = RM_RES_FAIL_SIG_HI[4:2];
  localparam [2:0] W_LAST_SIG_LO = RM_RES_LAST_SIG_LO[4:2];
  localparam [2:0] W_LAST_SIG_HI = RM_RES_LAST_SIG_HI[4:2];
  localparam [2:0] W_INTERVALS = RM_RES_INTERVALS[4:2];

  // Records, padded to eight sessions
  wire [MAX_SESSIONS*WORDS*32-1:0] record_bus;

  genvar session;
  generate
    for (session = 0; session < MAX_SESSIONS; session = session + 1) begin : g_record
      localparam integer BASE = session * WORDS * 32;

      if (session < NUM_SESSIONS) begin : g_stored
        wire                         selected = seq_session == session;
        reg  [                  3:0] status_q;
        reg  [RM_INTERVAL_WIDTH-1:0] fail_interval_q;
        reg  [   RM_COUNT_WIDTH-1:0] fail_pattern_q;
        reg  [       MISR_WIDTH-1:0] fail_signature_q;
        reg  [       MISR_WIDTH-1:0] last_signature_q;
        reg  [RM_INTERVAL_WIDTH-1:0] intervals_q;
        wire [                 63:0] fail_signature;
        wire [                 63:0] last_signature;

        // Record session events
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            status_q         <= 4'd0;
            fail_interval_q  <= {RM_INTERVAL_WIDTH{1'b0}};
            fail_pattern_q   <= {RM_COUNT_WIDTH{1'b0}};
            fail_signature_q <= {MISR_WIDTH{1'b0}};
            last_signature_q <= {MISR_WIDTH{1'b0}};
            intervals_q      <= {RM_INTERVAL_WIDTH{1'b0}};
          end else if (seq_res_clear) begin
            status_q         <= 4'd0;
            fail_interval_q  <= {RM_INTERVAL_WIDTH{1'b0}};
            fail_pattern_q   <= {RM_COUNT_WIDTH{1'b0}};
            fail_signature_q <= {MISR_WIDTH{1'b0}};
            last_signature_q <= {MISR_WIDTH{1'b0}};
            intervals_q      <= {RM_INTERVAL_WIDTH{1'b0}};
          end else if (selected) begin
            if (seq_res_ran) begin
              status_q[RM_RES_RAN_BIT] <= 1'b1;
            end
            if (seq_res_aborted) begin
              status_q[RM_RES_ABORTED_BIT] <= 1'b1;
            end
            if (seq_res_mem_fail) begin
              status_q[RM_RES_FAIL_BIT] <= 1'b1;
            end
            if (seq_res_mem_repaired) begin
              status_q[RM_RES_REPAIRED_BIT] <= 1'b1;
            end
            if (diag_res_update) begin
              last_signature_q <= diag_res_signature;
              intervals_q      <= diag_res_interval + 16'd1;
            end
            if (diag_res_update && diag_res_fail_first) begin
              status_q[RM_RES_FAIL_BIT] <= 1'b1;
              fail_interval_q           <= diag_res_interval;
              fail_pattern_q            <= diag_res_pattern;
              fail_signature_q          <= diag_res_signature;
            end
          end
        end

        // Place the signatures in two words
        assign fail_signature[MISR_WIDTH-1:0] = fail_signature_q;
        assign last_signature[MISR_WIDTH-1:0] = last_signature_q;
        if (MISR_WIDTH < 64) begin : g_pad
          assign fail_signature[63:MISR_WIDTH] = {(64 - MISR_WIDTH) {1'b0}};
          assign last_signature[63:MISR_WIDTH] = {(64 - MISR_WIDTH) {1'b0}};
        end

        assign record_bus[BASE+W_STATUS*32+:32] = {28'd0, status_q};
        assign record_bus[BASE+W_FAIL_INTERVAL*32+:32] = {16'd0, fail_interval_q};
        assign record_bus[BASE+W_FAIL_PATTERN*32+:32] = {8'd0, fail_pattern_q};
        assign record_bus[BASE+W_FAIL_SIG_LO*32+:32] = fail_signature[31:0];
        assign record_bus[BASE+W_FAIL_SIG_HI*32+:32] = fail_signature[63:32];
        assign record_bus[BASE+W_LAST_SIG_LO*32+:32] = last_signature[31:0];
        assign record_bus[BASE+W_LAST_SIG_HI*32+:32] = last_signature[63:32];
        assign record_bus[BASE+W_INTERVALS*32+:32] = {16'd0, intervals_q};
      end else begin : g_empty
        assign record_bus[BASE+:WORDS*32] = {(WORDS * 32) {1'b0}};
      end
    end
  endgenerate

  // Read port
  assign read_data = record_bus[{read_address, 5'd0}+:32];

endmodule
