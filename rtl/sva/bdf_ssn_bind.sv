// Streaming scan checker and cover bindings

bind bdf_async_fifo bdf_async_fifo_checker #(
    .WIDTH     (WIDTH),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_fifo_checker (
    .wr_clk        (wr_clk),
    .wr_rst_n      (wr_rst_n),
    .wr_valid      (wr_valid),
    .wr_data       (wr_data),
    .wr_full       (wr_full),
    .wr_drop       (wr_drop),
    .wr_emptying   (wr_emptying),
    .wr_free       (wr_free),
    .wr_gray_q     (wr_gray_q),
    .rd_clk        (rd_clk),
    .rd_rst_n      (rd_rst_n),
    .rd_take       (rd_take),
    .rd_empty_start(rd_empty_start),
    .rd_valid      (rd_valid),
    .rd_data       (rd_data),
    .rd_count      (rd_count),
    .rd_emptying   (rd_emptying),
    .rd_gray_q     (rd_gray_q),
    .rd_ptr_q      (rd_ptr_q),
    .rd_head_ptr_q (rd_head_ptr_q),
    .rd_request_q  (rd_request_q),
    .rd_copy       (rd_copy)
);

bind bdf_ssn bdf_ssn_checker #(
    .SSN_WIDTH   (SSN_WIDTH),
    .NUM_CHANNELS(NUM_CHANNELS)
) u_ssn_checker (
    .ssn_clk            (ssn_clk),
    .ssn_rst_n          (ssn_rst_n),
    .ssn_data_in        (ssn_data_in),
    .ssn_data_out       (ssn_data_out),
    .cfg_rx_en          (rf_ssn_rx_en),
    .cfg_tx_en          (rf_ssn_tx_en),
    .cfg_packet_m1      (rf_ssn_packet_m1),
    .cfg_offset         (rf_ssn_offset),
    .out_here           (u_node.out_here),
    .node_packet_next   (u_node.node_packet_next),
    .node_rx_valid      (node_rx_valid),
    .rx_drop            (rx_drop),
    .rx_emptying        (rx_emptying),
    .tx_valid           (tx_valid),
    .node_tx_take       (node_tx_take),
    .node_tx_empty_start(node_tx_empty_start),
    .node_overrun       (node_overrun),
    .node_in_step       (node_in_step),
    .node_on            (node_on),
    .clk                (clk),
    .rst_n              (rst_n),
    .rf_ssn_node_en     (rf_ssn_node_en),
    .seq_run_start      (seq_run_start),
    .rx_valid           (rx_valid),
    .link_rx_take       (link_rx_take),
    .link_rx_empty_start(link_rx_empty_start),
    .tx_full            (tx_full),
    .link_tx_valid      (link_tx_valid),
    .shift_rx_take      (shift_rx_take),
    .shift_tx_push      (shift_tx_push),
    .ssn_rx_ok          (ssn_rx_ok),
    .ssn_tx_ok          (ssn_tx_ok),
    .ssn_rx_count       (ssn_rx_count),
    .ssn_tx_count       (ssn_tx_count)
);

bind bdf_ssn bdf_ssn_cover u_ssn_cover (
    .ssn_clk          (ssn_clk),
    .ssn_rst_n        (ssn_rst_n),
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_packet_m1    (rf_ssn_packet_m1),
    .node_in_step     (node_in_step),
    .node_overrun     (node_overrun),
    .node_rx_valid    (node_rx_valid),
    .node_tx_take     (node_tx_take),
    .rx_full          (rx_full),
    .rx_write_emptying(rx_emptying),
    .rx_read_emptying (rx_read_emptying),
    .rx_restart       (u_rx_fifo.rd_restart_q),
    .tx_full          (tx_full),
    .tx_read_emptying (tx_read_emptying)
);
