// Streaming scan link

module bdf_ssn_link #(
    parameter integer NUM_CHANNELS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire rf_ssn_source,
    input wire rf_ssn_node_en,
    input wire seq_run_start,

    input  wire                    rx_valid,
    input  wire [NUM_CHANNELS-1:0] rx_data,
    input  wire [             5:0] rx_count,
    output wire                    link_rx_take,
    output wire                    link_rx_empty_start,

    input  wire [             3:0] tx_free,
    output wire                    link_tx_valid,
    output wire [NUM_CHANNELS-1:0] link_tx_data,

    input wire                    shift_rx_take,
    input wire                    shift_tx_push,
    input wire [NUM_CHANNELS-1:0] bypass_chan_out,

    output wire                    ssn_stream,
    output wire                    ssn_rx_ok,
    output wire                    ssn_tx_ok,
    output wire [NUM_CHANNELS-1:0] ssn_rx_word,

    input wire node_overrun,
    input wire node_in_step,
    input wire node_on,

    output wire        ssn_overrun,
    output wire        ssn_in_step,
    output wire        ssn_node_on,
    output wire [23:0] ssn_rx_count,
    output wire [23:0] ssn_tx_count
);

  `include "bdf_defs.vh"
  `include "bdf_regmap.vh"

  localparam integer STATUS_BITS = 3;

  reg                             link_node_en_q;
  reg [RM_STREAM_COUNT_WIDTH-1:0] link_rx_count_q;
  reg [RM_STREAM_COUNT_WIDTH-1:0] link_tx_count_q;

  // Empty the receive FIFO on START and when the node enable falls
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_node_en_q <= 1'b0;
    end else begin
      link_node_en_q <= rf_ssn_node_en;
    end
  end

  assign link_rx_empty_start = seq_run_start || (link_node_en_q && !rf_ssn_node_en);

  // Pass words between the FIFOs and the shift controller
  // The receive word is zero while the FIFO head holds no word, so that the shift
  // controller never sees the stale or reset contents of the head register.
  assign link_rx_take        = shift_rx_take && rx_valid;
  assign link_tx_valid       = shift_tx_push;
  assign link_tx_data        = bypass_chan_out;
  assign ssn_rx_word         = rx_data & {NUM_CHANNELS{rx_valid}};
  assign ssn_stream          = rf_ssn_source;

  // Promise a word or an entry for the next cycle
  assign ssn_rx_ok           = rx_count > {{SSN_RX_DEPTH_LOG2{1'b0}}, shift_rx_take};
  assign ssn_tx_ok           = tx_free > {{SSN_TX_DEPTH_LOG2{1'b0}}, shift_tx_push};

  // Count words since START
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_rx_count_q <= {RM_STREAM_COUNT_WIDTH{1'b0}};
      link_tx_count_q <= {RM_STREAM_COUNT_WIDTH{1'b0}};
    end else if (seq_run_start) begin
      link_rx_count_q <= {RM_STREAM_COUNT_WIDTH{1'b0}};
      link_tx_count_q <= {RM_STREAM_COUNT_WIDTH{1'b0}};
    end else begin
      if (link_rx_take) begin
        link_rx_count_q <= link_rx_count_q + 1'b1;
      end
      if (link_tx_valid) begin
        link_tx_count_q <= link_tx_count_q + 1'b1;
      end
    end
  end

  assign ssn_rx_count = link_rx_count_q;
  assign ssn_tx_count = link_tx_count_q;

  // Bring the node status to clk
  wire [STATUS_BITS-1:0] link_status_sync;

  bdf_sync #(
      .WIDTH(STATUS_BITS)
  ) u_status_sync (
      .clk(clk),
      .rst_n(rst_n),
      .data_in({node_on, node_in_step, node_overrun}),
      .data_out(link_status_sync)
  );

  assign ssn_overrun = link_status_sync[0];
  assign ssn_in_step = link_status_sync[1];
  assign ssn_node_on = link_status_sync[2];

endmodule
