// Stream node harness

module tb_ssn_node #(
    parameter integer SSN_WIDTH    = 8,
    parameter integer NUM_CHANNELS = 2
) (
    input  wire                    ssn_clk,
    input  wire                    ssn_rst_n,
    input  wire [   SSN_WIDTH-1:0] ssn_data_in,
    output wire [   SSN_WIDTH-1:0] ssn_data_out,
    input  wire                    cfg_node_en,
    input  wire                    cfg_rx_en,
    input  wire                    cfg_tx_en,
    input  wire [             7:0] cfg_packet_m1,
    input  wire [            12:0] cfg_offset,
    output wire                    node_rx_valid,
    output wire [NUM_CHANNELS-1:0] node_rx_word,
    input  wire                    tb_rx_full,
    input  wire                    tb_drop_while_emptying,
    input  wire                    rx_emptying,
    output wire                    rx_drop,
    input  wire                    tx_valid,
    input  wire [NUM_CHANNELS-1:0] tx_word,
    output wire                    node_tx_take,
    output wire                    node_tx_empty_start,
    output wire                    node_overrun,
    output wire                    node_in_step,
    output wire                    node_on
);

  // Hold ssn_clk low until the testbench turns it on
  // Each module's copy of a port starts from its own random value in Verilator, so a clock
  // that is high at time zero gives a rising edge before the reset. cocotb sets
  // tb_clocks_on once ssn_rst_n is asserted.
  reg  tb_clocks_on;
  wire tb_ssn_clk;

  initial tb_clocks_on = 1'b0;

  assign tb_ssn_clk = ssn_clk & tb_clocks_on;

  // Drop an offered word while the model FIFO is full
  // With tb_drop_while_emptying set, rx_drop also rises while the FIFO is emptied, and
  // the node must tell those drops apart by rx_emptying.
  assign rx_drop = node_rx_valid & tb_rx_full & (~rx_emptying | tb_drop_while_emptying);

  bdf_ssn_node #(
      .SSN_WIDTH   (SSN_WIDTH),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_node (
      .ssn_clk            (tb_ssn_clk),
      .ssn_rst_n          (ssn_rst_n),
      .ssn_data_in        (ssn_data_in),
      .ssn_data_out       (ssn_data_out),
      .cfg_node_en        (cfg_node_en),
      .cfg_rx_en          (cfg_rx_en),
      .cfg_tx_en          (cfg_tx_en),
      .cfg_packet_m1      (cfg_packet_m1),
      .cfg_offset         (cfg_offset),
      .node_rx_valid      (node_rx_valid),
      .node_rx_word       (node_rx_word),
      .rx_drop            (rx_drop),
      .rx_emptying        (rx_emptying),
      .tx_valid           (tx_valid),
      .tx_word            (tx_word),
      .node_tx_take       (node_tx_take),
      .node_tx_empty_start(node_tx_empty_start),
      .node_overrun       (node_overrun),
      .node_in_step       (node_in_step),
      .node_on            (node_on)
  );

endmodule
