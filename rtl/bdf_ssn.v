// Streaming scan access

module bdf_ssn #(
    parameter integer SSN_WIDTH    = 8,
    parameter integer NUM_CHANNELS = 2
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    rst_n_async,
    input  wire                    ssn_clk,
    input  wire [   SSN_WIDTH-1:0] ssn_data_in,
    output wire [   SSN_WIDTH-1:0] ssn_data_out,
    input  wire                    rf_ssn_source,
    input  wire                    rf_ssn_node_en,
    input  wire                    rf_ssn_rx_en,
    input  wire                    rf_ssn_tx_en,
    input  wire [             7:0] rf_ssn_packet_m1,
    input  wire [            12:0] rf_ssn_offset,
    input  wire                    seq_run_start,
    input  wire                    shift_rx_take,
    input  wire                    shift_tx_push,
    input  wire [NUM_CHANNELS-1:0] bypass_chan_out,
    output wire                    ssn_stream,
    output wire                    ssn_rx_ok,
    output wire                    ssn_tx_ok,
    output wire [NUM_CHANNELS-1:0] ssn_rx_word,
    output wire                    ssn_overrun,
    output wire                    ssn_in_step,
    output wire                    ssn_node_on,
    output wire [            23:0] ssn_rx_count,
    output wire [            23:0] ssn_tx_count
);

  `include "bdf_defs.vh"

  // Reset the node side from the raw reset
  wire ssn_rst_n;

  bdf_reset_sync u_ssn_reset_sync (
      .clk(ssn_clk),
      .rst_n_in(rst_n_async),
      .rst_n_out(ssn_rst_n)
  );

  // Node
  wire                    node_rx_valid;
  wire [NUM_CHANNELS-1:0] node_rx_word;
  wire                    node_tx_take;
  wire                    node_tx_empty_start;
  wire                    node_overrun;
  wire                    node_in_step;
  wire                    node_on;
  wire                    rx_drop;
  wire                    rx_emptying;
  wire                    tx_valid;
  wire [NUM_CHANNELS-1:0] tx_word;

  bdf_ssn_node #(
      .SSN_WIDTH   (SSN_WIDTH),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_node (
      .ssn_clk(ssn_clk),
      .ssn_rst_n(ssn_rst_n),
      .ssn_data_in(ssn_data_in),
      .ssn_data_out(ssn_data_out),
      .cfg_node_en(rf_ssn_node_en),
      .cfg_rx_en(rf_ssn_rx_en),
      .cfg_tx_en(rf_ssn_tx_en),
      .cfg_packet_m1(rf_ssn_packet_m1),
      .cfg_offset(rf_ssn_offset),
      .node_rx_valid(node_rx_valid),
      .node_rx_word(node_rx_word),
      .rx_drop(rx_drop),
      .rx_emptying(rx_emptying),
      .tx_valid(tx_valid),
      .tx_word(tx_word),
      .node_tx_take(node_tx_take),
      .node_tx_empty_start(node_tx_empty_start),
      .node_overrun(node_overrun),
      .node_in_step(node_in_step),
      .node_on(node_on)
  );

  // Receive FIFO, ssn_clk to clk
  wire                       rx_full;
  wire [SSN_RX_DEPTH_LOG2:0] rx_free;
  wire                       rx_valid;
  wire [   NUM_CHANNELS-1:0] rx_data;
  wire [SSN_RX_DEPTH_LOG2:0] rx_count;
  wire                       rx_read_emptying;
  wire                       link_rx_take;
  wire                       link_rx_empty_start;

  bdf_async_fifo #(
      .WIDTH     (NUM_CHANNELS),
      .DEPTH_LOG2(SSN_RX_DEPTH_LOG2)
  ) u_rx_fifo (
      .wr_clk(ssn_clk),
      .wr_rst_n(ssn_rst_n),
      .wr_valid(node_rx_valid),
      .wr_data(node_rx_word),
      .wr_full(rx_full),
      .wr_drop(rx_drop),
      .wr_emptying(rx_emptying),
      .wr_free(rx_free),
      .rd_clk(clk),
      .rd_rst_n(rst_n),
      .rd_take(link_rx_take),
      .rd_empty_start(link_rx_empty_start),
      .rd_valid(rx_valid),
      .rd_data(rx_data),
      .rd_count(rx_count),
      .rd_emptying(rx_read_emptying)
  );

  // Transmit FIFO, clk to ssn_clk
  wire                       tx_full;
  wire                       tx_drop;
  wire                       tx_write_emptying;
  wire [SSN_TX_DEPTH_LOG2:0] tx_free;
  wire [SSN_TX_DEPTH_LOG2:0] tx_count;
  wire                       tx_read_emptying;
  wire                       link_tx_valid;
  wire [   NUM_CHANNELS-1:0] link_tx_data;

  bdf_async_fifo #(
      .WIDTH     (NUM_CHANNELS),
      .DEPTH_LOG2(SSN_TX_DEPTH_LOG2)
  ) u_tx_fifo (
      .wr_clk(clk),
      .wr_rst_n(rst_n),
      .wr_valid(link_tx_valid),
      .wr_data(link_tx_data),
      .wr_full(tx_full),
      .wr_drop(tx_drop),
      .wr_emptying(tx_write_emptying),
      .wr_free(tx_free),
      .rd_clk(ssn_clk),
      .rd_rst_n(ssn_rst_n),
      .rd_take(node_tx_take),
      .rd_empty_start(node_tx_empty_start),
      .rd_valid(tx_valid),
      .rd_data(tx_word),
      .rd_count(tx_count),
      .rd_emptying(tx_read_emptying)
  );

  // Link to the shift controller and the register file
  bdf_ssn_link #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_link (
      .clk(clk),
      .rst_n(rst_n),
      .rf_ssn_source(rf_ssn_source),
      .rf_ssn_node_en(rf_ssn_node_en),
      .seq_run_start(seq_run_start),
      .rx_valid(rx_valid),
      .rx_data(rx_data),
      .rx_count(rx_count),
      .link_rx_take(link_rx_take),
      .link_rx_empty_start(link_rx_empty_start),
      .tx_free(tx_free),
      .link_tx_valid(link_tx_valid),
      .link_tx_data(link_tx_data),
      .shift_rx_take(shift_rx_take),
      .shift_tx_push(shift_tx_push),
      .bypass_chan_out(bypass_chan_out),
      .ssn_stream(ssn_stream),
      .ssn_rx_ok(ssn_rx_ok),
      .ssn_tx_ok(ssn_tx_ok),
      .ssn_rx_word(ssn_rx_word),
      .node_overrun(node_overrun),
      .node_in_step(node_in_step),
      .node_on(node_on),
      .ssn_overrun(ssn_overrun),
      .ssn_in_step(ssn_in_step),
      .ssn_node_on(ssn_node_on),
      .ssn_rx_count(ssn_rx_count),
      .ssn_tx_count(ssn_tx_count)
  );

  // Keep the FIFO status that only the checkers read
  wire unused_fifo_status = ^{
    rx_full,
    rx_free,
    rx_read_emptying,
    tx_full,
    tx_drop,
    tx_write_emptying,
    tx_count,
    tx_read_emptying
  };

endmodule
