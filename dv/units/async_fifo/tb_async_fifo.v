// Stream FIFO harness

module tb_async_fifo #(
    parameter integer WIDTH         = 4,
    parameter integer RX_DEPTH_LOG2 = 5,
    parameter integer TX_DEPTH_LOG2 = 3
) (
    input  wire                   rx_wr_clk,
    input  wire                   rx_wr_rst_n,
    input  wire                   rx_wr_valid,
    input  wire [      WIDTH-1:0] rx_wr_data,
    output wire                   rx_wr_full,
    output wire                   rx_wr_drop,
    output wire                   rx_wr_emptying,
    output wire [RX_DEPTH_LOG2:0] rx_wr_free,
    input  wire                   rx_rd_clk,
    input  wire                   rx_rd_rst_n,
    input  wire                   rx_rd_take,
    input  wire                   rx_rd_empty_start,
    output wire                   rx_rd_valid,
    output wire [      WIDTH-1:0] rx_rd_data,
    output wire [RX_DEPTH_LOG2:0] rx_rd_count,
    output wire                   rx_rd_emptying,
    input  wire                   tx_wr_clk,
    input  wire                   tx_wr_rst_n,
    input  wire                   tx_wr_valid,
    input  wire [      WIDTH-1:0] tx_wr_data,
    output wire                   tx_wr_full,
    output wire                   tx_wr_drop,
    output wire                   tx_wr_emptying,
    output wire [TX_DEPTH_LOG2:0] tx_wr_free,
    input  wire                   tx_rd_clk,
    input  wire                   tx_rd_rst_n,
    input  wire                   tx_rd_take,
    input  wire                   tx_rd_empty_start,
    output wire                   tx_rd_valid,
    output wire [      WIDTH-1:0] tx_rd_data,
    output wire [TX_DEPTH_LOG2:0] tx_rd_count,
    output wire                   tx_rd_emptying
);

  // Hold every clock low until the testbench turns it on
  // Each module's copy of a port starts from its own random value in Verilator, so a clock
  // that is high at time zero gives a rising edge before the reset.
  reg tb_clocks_on;

  initial tb_clocks_on = 1'b0;

  wire tb_rx_wr_clk = rx_wr_clk & tb_clocks_on;
  wire tb_rx_rd_clk = rx_rd_clk & tb_clocks_on;
  wire tb_tx_wr_clk = tx_wr_clk & tb_clocks_on;
  wire tb_tx_rd_clk = tx_rd_clk & tb_clocks_on;

  // Receive FIFO depth
  bdf_async_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(RX_DEPTH_LOG2)
  ) u_rx_fifo (
      .wr_clk        (tb_rx_wr_clk),
      .wr_rst_n      (rx_wr_rst_n),
      .wr_valid      (rx_wr_valid),
      .wr_data       (rx_wr_data),
      .wr_full       (rx_wr_full),
      .wr_drop       (rx_wr_drop),
      .wr_emptying   (rx_wr_emptying),
      .wr_free       (rx_wr_free),
      .rd_clk        (tb_rx_rd_clk),
      .rd_rst_n      (rx_rd_rst_n),
      .rd_take       (rx_rd_take),
      .rd_empty_start(rx_rd_empty_start),
      .rd_valid      (rx_rd_valid),
      .rd_data       (rx_rd_data),
      .rd_count      (rx_rd_count),
      .rd_emptying   (rx_rd_emptying)
  );

  // Transmit FIFO depth
  bdf_async_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(TX_DEPTH_LOG2)
  ) u_tx_fifo (
      .wr_clk        (tb_tx_wr_clk),
      .wr_rst_n      (tx_wr_rst_n),
      .wr_valid      (tx_wr_valid),
      .wr_data       (tx_wr_data),
      .wr_full       (tx_wr_full),
      .wr_drop       (tx_wr_drop),
      .wr_emptying   (tx_wr_emptying),
      .wr_free       (tx_wr_free),
      .rd_clk        (tb_tx_rd_clk),
      .rd_rst_n      (tx_rd_rst_n),
      .rd_take       (tx_rd_take),
      .rd_empty_start(tx_rd_empty_start),
      .rd_valid      (tx_rd_valid),
      .rd_data       (tx_rd_data),
      .rd_count      (tx_rd_count),
      .rd_emptying   (tx_rd_emptying)
  );

endmodule
