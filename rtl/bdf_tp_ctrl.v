// Test point enables

module bdf_tp_ctrl #(
    parameter integer TP_CTRL_BITS = 1,
    parameter integer TP_OBS_BITS  = 1
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    seq_tp_load,
    input  wire                    seq_tp_clear,
    input  wire [TP_CTRL_BITS-1:0] rf_tp_ctrl,
    input  wire [ TP_OBS_BITS-1:0] rf_tp_obs,
    output reg  [TP_CTRL_BITS-1:0] cut_tp_ctrl_en,
    output reg  [ TP_OBS_BITS-1:0] cut_tp_obs_en
);

  // Clear wins over load, so the exit never leaves a point enabled
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_tp_ctrl_en <= {TP_CTRL_BITS{1'b0}};
      cut_tp_obs_en  <= {TP_OBS_BITS{1'b0}};
    end else if (seq_tp_clear) begin
      cut_tp_ctrl_en <= {TP_CTRL_BITS{1'b0}};
      cut_tp_obs_en  <= {TP_OBS_BITS{1'b0}};
    end else if (seq_tp_load) begin
      cut_tp_ctrl_en <= rf_tp_ctrl;
      cut_tp_obs_en  <= rf_tp_obs;
    end
  end

endmodule
