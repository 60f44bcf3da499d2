// Stream registers

module bdf_regfile_stream (
    input wire clk,
    input wire rst_n,

    input  wire        ctrl_write,
    input  wire        node_write,
    input  wire [31:0] write_data,
    input  wire [31:0] write_mask,
    input  wire [ 2:0] read_address,
    output reg  [31:0] read_data,

    input wire        ssn_overrun,
    input wire        ssn_in_step,
    input wire        ssn_node_on,
    input wire [23:0] ssn_rx_count,
    input wire [23:0] ssn_tx_count,

    output wire        rf_ssn_source,
    output wire        rf_ssn_node_en,
    output wire        rf_ssn_rx_en,
    output wire        rf_ssn_tx_en,
    output wire [ 7:0] rf_ssn_packet_m1,
    output wire [12:0] rf_ssn_offset
);

  `include "bdf_regmap.vh"

  // Register fields
  localparam [31:0] CTRL_MASK = (32'd1 << RM_STREAM_SOURCE_BIT) | (32'd1 << RM_STREAM_NODE_EN_BIT);
  localparam [31:0] NODE_MASK =
      (32'd1 << RM_STREAM_RX_EN_BIT) | (32'd1 << RM_STREAM_TX_EN_BIT) |
      (((32'd1 << RM_STREAM_PACKET_WIDTH) - 1) << RM_STREAM_PACKET_LSB) |
      (((32'd1 << RM_STREAM_OFFSET_WIDTH) - 1) << RM_STREAM_OFFSET_LSB);

  // Window words
  localparam [2:0] WORD_CTRL = RM_STREAM_CTRL[4:2];
  localparam [2:0] WORD_NODE = RM_STREAM_NODE[4:2];
  localparam [2:0] WORD_STATUS = RM_STREAM_STATUS[4:2];
  localparam [2:0] WORD_RX_COUNT = RM_STREAM_RX_COUNT[4:2];
  localparam [2:0] WORD_TX_COUNT = RM_STREAM_TX_COUNT[4:2];

  reg [31:0] stream_ctrl_q;
  reg [31:0] stream_node_q;

  // Write the control and node words. The register file refuses a node write while the
  // node is enabled, so the node fields are quasi-static on the ssn_clk side.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_ctrl_q <= 32'd0;
      stream_node_q <= 32'd0;
    end else begin
      if (ctrl_write) begin
        stream_ctrl_q <= ((stream_ctrl_q & ~write_mask) | (write_data & write_mask)) & CTRL_MASK;
      end
      if (node_write) begin
        stream_node_q <= ((stream_node_q & ~write_mask) | (write_data & write_mask)) & NODE_MASK;
      end
    end
  end

  assign rf_ssn_source = stream_ctrl_q[RM_STREAM_SOURCE_BIT];
  assign rf_ssn_node_en = stream_ctrl_q[RM_STREAM_NODE_EN_BIT];
  assign rf_ssn_rx_en = stream_node_q[RM_STREAM_RX_EN_BIT];
  assign rf_ssn_tx_en = stream_node_q[RM_STREAM_TX_EN_BIT];
  assign rf_ssn_packet_m1 = stream_node_q[RM_STREAM_PACKET_LSB+:RM_STREAM_PACKET_WIDTH];
  assign rf_ssn_offset = stream_node_q[RM_STREAM_OFFSET_LSB+:RM_STREAM_OFFSET_WIDTH];

  // Build the status word
  reg [31:0] status_word;
  always @* begin
    status_word = 32'd0;
    status_word[RM_STREAM_OVERRUN_BIT] = ssn_overrun;
    status_word[RM_STREAM_IN_STEP_BIT] = ssn_in_step;
    status_word[RM_STREAM_NODE_ON_BIT] = ssn_node_on;
  end

  // Select a word of the window
  always @* begin
    case (read_address)
      WORD_CTRL: read_data = stream_ctrl_q;
      WORD_NODE: read_data = stream_node_q;
      WORD_STATUS: read_data = status_word;
      WORD_RX_COUNT: read_data = {8'd0, ssn_rx_count};
      WORD_TX_COUNT: read_data = {8'd0, ssn_tx_count};
      default: read_data = 32'd0;
    endcase
  end

endmodule
