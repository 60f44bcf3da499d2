// Streaming scan cover points

module bdf_ssn_cover (
    input wire       ssn_clk,
    input wire       ssn_rst_n,
    input wire       clk,
    input wire       rst_n,
    input wire [7:0] cfg_packet_m1,
    input wire       node_in_step,
    input wire       node_overrun,
    input wire       node_rx_valid,
    input wire       node_tx_take,
    input wire       rx_full,
    input wire       rx_write_emptying,
    input wire       rx_read_emptying,
    input wire       rx_restart,
    input wire       tx_full,
    input wire       tx_read_emptying
);

  // Sync and overrun
  cover_sync :
  cover property (@(posedge ssn_clk) disable iff (!ssn_rst_n) !node_in_step ##1 node_in_step);
  cover_overrun :
  cover property (@(posedge ssn_clk) disable iff (!ssn_rst_n) !node_overrun ##1 node_overrun);

  // Words in both directions with packets of one bus cycle
  cover_rx_word_every_cycle :
  cover property (@(posedge ssn_clk) disable iff (!ssn_rst_n)
      cfg_packet_m1 == 8'd0 && node_rx_valid ##1 node_rx_valid);
  cover_tx_word_every_cycle :
  cover property (@(posedge ssn_clk) disable iff (!ssn_rst_n)
      cfg_packet_m1 == 8'd0 && node_tx_take ##1 node_tx_take);

  // Full FIFOs
  cover_rx_full :
  cover property (@(posedge ssn_clk) disable iff (!ssn_rst_n) rx_full);
  cover_tx_full :
  cover property (@(posedge clk) disable iff (!rst_n) tx_full);

  // Emptyings run to their end, with a word dropped or a second start meanwhile
  cover_rx_emptied :
  cover property (@(posedge clk) disable iff (!rst_n) rx_read_emptying ##1 !rx_read_emptying);
  cover_tx_emptied :
  cover property (@(posedge ssn_clk) disable iff (!ssn_rst_n)
      tx_read_emptying ##1 !tx_read_emptying);
  cover_rx_word_while_emptying :
  cover property (@(posedge ssn_clk) disable iff (!ssn_rst_n) node_rx_valid && rx_write_emptying);
  cover_rx_emptying_restart :
  cover property (@(posedge clk) disable iff (!rst_n) rx_restart);

endmodule
