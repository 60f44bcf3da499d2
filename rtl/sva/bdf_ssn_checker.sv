// Streaming scan checker

module bdf_ssn_checker #(
    parameter integer SSN_WIDTH    = 8,
    parameter integer NUM_CHANNELS = 2
) (
    input wire                 ssn_clk,
    input wire                 ssn_rst_n,
    input wire [SSN_WIDTH-1:0] ssn_data_in,
    input wire [SSN_WIDTH-1:0] ssn_data_out,
    input wire                 cfg_rx_en,
    input wire                 cfg_tx_en,
    input wire [          7:0] cfg_packet_m1,
    input wire [         12:0] cfg_offset,
    input wire [SSN_WIDTH-1:0] out_here,
    input wire                 node_packet_next,
    input wire                 node_rx_valid,
    input wire                 rx_drop,
    input wire                 rx_emptying,
    input wire                 tx_valid,
    input wire                 node_tx_take,
    input wire                 node_tx_empty_start,
    input wire                 node_overrun,
    input wire                 node_in_step,
    input wire                 node_on,
    input wire                 clk,
    input wire                 rst_n,
    input wire                 rf_ssn_node_en,
    input wire                 seq_run_start,
    input wire                 rx_valid,
    input wire                 link_rx_take,
    input wire                 link_rx_empty_start,
    input wire                 tx_full,
    input wire                 link_tx_valid,
    input wire                 shift_rx_take,
    input wire                 shift_tx_push,
    input wire                 ssn_rx_ok,
    input wire                 ssn_tx_ok,
    input wire [         23:0] ssn_rx_count,
    input wire [         23:0] ssn_tx_count
);

  localparam integer PART_BITS = NUM_CHANNELS + 1;

  // Arm each side once it has been seen in reset, sampled at each clock edge as well
  // because a reset that is low from time zero gives no falling edge. The bus registers
  // have no reset and carry the bus from the third ssn_clk edge on.
  logic ssn_armed;
  logic clk_armed;
  int unsigned ssn_edges;

  initial begin
    ssn_armed = 1'b0;
    clk_armed = 1'b0;
    ssn_edges = 0;
  end

  always @(posedge ssn_clk or negedge ssn_rst_n) begin
    if (!ssn_rst_n) begin
      ssn_armed <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clk_armed <= 1'b1;
    end
  end

  always @(posedge ssn_clk) begin
    if (ssn_edges < 3) begin
      ssn_edges <= ssn_edges + 1;
    end
  end

  // Forward every lane outside the out part with a delay of two cycles
  ssn_pass_through :
  assert property (@(posedge ssn_clk) disable iff (ssn_edges < 3) ((ssn_data_out ^ $past(
      ssn_data_in, 2
  )) & ~$past(
      out_here
  )) == '0);

  // Replace exactly the bits of the out part in each packet when the field fits
  int unsigned out_bits_seen;
  int unsigned field_bits;
  logic field_fits;

  always_comb begin
    field_bits = (cfg_rx_en ? PART_BITS : 0) + (cfg_tx_en ? PART_BITS : 0);
    field_fits = int'(cfg_offset) + field_bits <= (int'(cfg_packet_m1) + 1) * SSN_WIDTH;
  end

  always @(posedge ssn_clk or negedge ssn_rst_n) begin
    if (!ssn_rst_n) begin
      out_bits_seen <= 0;
    end else if (node_packet_next) begin
      out_bits_seen <= 0;
    end else begin
      out_bits_seen <= out_bits_seen + $countones(out_here);
    end
  end

  ssn_out_part_size :
  assert property (@(posedge ssn_clk) disable iff (!ssn_rst_n || !ssn_armed)
      node_packet_next && node_in_step && node_on && field_fits |->
      out_bits_seen + $countones(
      out_here
  ) == (cfg_tx_en ? PART_BITS : 0));

  // Offer at most one received word per packet
  int unsigned words_seen;

  always @(posedge ssn_clk or negedge ssn_rst_n) begin
    if (!ssn_rst_n) begin
      words_seen <= 0;
    end else if (node_packet_next) begin
      words_seen <= 0;
    end else if (node_rx_valid) begin
      words_seen <= words_seen + 1;
    end
  end

  ssn_one_word_per_packet :
  assert property (@(posedge ssn_clk) disable iff (!ssn_rst_n || !ssn_armed)
      node_rx_valid |-> words_seen == 0);

  // Exchange words only in step and with the part enabled. A received word may still be
  // offered at the first edge that sees the enable low, for the last cycle sampled before.
  ssn_rx_in_step :
  assert property (@(posedge ssn_clk) disable iff (!ssn_rst_n || !ssn_armed)
      node_rx_valid |-> node_in_step && cfg_rx_en && (node_on || $past(
      node_on
  )));

  ssn_tx_take_valid :
  assert property (@(posedge ssn_clk) disable iff (!ssn_rst_n || !ssn_armed)
      node_tx_take |-> tx_valid && cfg_tx_en && node_on);

  ssn_tx_take_start :
  assert property (@(posedge ssn_clk) disable iff (!ssn_rst_n || !ssn_armed)
      node_tx_take |=> node_in_step);

  // Leave step, clear the overrun flag and empty the transmit FIFO when the enable falls
  ssn_disable_start :
  assert property (@(posedge ssn_clk) disable iff (!ssn_rst_n || !ssn_armed)
      node_tx_empty_start == ($past(
      node_on
  ) && !node_on));

  ssn_disable_clears :
  assert property (@(posedge ssn_clk) disable iff (!ssn_rst_n || !ssn_armed)
      !node_on |=> !node_in_step && !node_overrun);

  ssn_overrun_cause :
  assert property (@(posedge ssn_clk) disable iff (!ssn_rst_n || !ssn_armed)
      !node_overrun ##1 node_overrun |-> $past(
      rx_drop && !rx_emptying
  ));

  // Take a receive word only when the shift controller was promised one
  ssn_rx_take_promised :
  assert property (@(posedge clk) disable iff (!rst_n || !clk_armed) shift_rx_take |-> rx_valid);

  ssn_rx_ok_keeps :
  assert property (@(posedge clk) disable iff (!rst_n || !clk_armed) ssn_rx_ok |=> rx_valid);

  ssn_tx_ok_keeps :
  assert property (@(posedge clk) disable iff (!rst_n || !clk_armed) ssn_tx_ok |=> !tx_full);

  ssn_tx_push_free :
  assert property (@(posedge clk) disable iff (!rst_n || !clk_armed) shift_tx_push |-> !tx_full);

  // Empty the receive FIFO on START and when the node enable falls
  ssn_rx_empty_start :
  assert property (@(posedge clk) disable iff (!rst_n || !clk_armed) (seq_run_start || ($past(
      rf_ssn_node_en
  ) && !rf_ssn_node_en)) |-> link_rx_empty_start);

  // Count from zero after START
  ssn_counts_cleared :
  assert property (@(posedge clk) disable iff (!rst_n || !clk_armed)
      seq_run_start |=> ssn_rx_count == 24'd0 && ssn_tx_count == 24'd0);

  ssn_rx_count_step :
  assert property (@(posedge clk) disable iff (!rst_n || !clk_armed)
      !seq_run_start |=> ssn_rx_count == $past(
      ssn_rx_count
  ) + (($past(
      link_rx_take
  )) ? 24'd1 : 24'd0));

  ssn_tx_count_step :
  assert property (@(posedge clk) disable iff (!rst_n || !clk_armed)
      !seq_run_start |=> ssn_tx_count == $past(
      ssn_tx_count
  ) + (($past(
      link_tx_valid
  )) ? 24'd1 : 24'd0));

endmodule
