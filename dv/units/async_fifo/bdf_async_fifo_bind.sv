// Stream FIFO checker binding for the unit test

// Gate the checker resets
// A reset of one side alone leaves the words held undefined until the read side has
// emptied the FIFO, and the checker counts words from a reset of both sides. The
// testbench therefore holds the checker in reset from a lone reset until the write side
// shows the emptying request.
module tb_async_fifo_check_gate (
    input  wire wr_rst_n,
    input  wire rd_rst_n,
    output wire wr_check_rst_n,
    output wire rd_check_rst_n
);

  reg check_on;

  initial check_on = 1'b1;

  assign wr_check_rst_n = wr_rst_n & check_on;
  assign rd_check_rst_n = rd_rst_n & check_on;

endmodule

bind bdf_async_fifo tb_async_fifo_check_gate u_check_gate (
    .wr_rst_n(wr_rst_n),
    .rd_rst_n(rd_rst_n),
    .wr_check_rst_n(),
    .rd_check_rst_n()
);

bind bdf_async_fifo bdf_async_fifo_checker #(
    .WIDTH     (WIDTH),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_fifo_checker (
    .wr_clk        (wr_clk),
    .wr_rst_n      (u_check_gate.wr_check_rst_n),
    .wr_valid      (wr_valid),
    .wr_data       (wr_data),
    .wr_full       (wr_full),
    .wr_drop       (wr_drop),
    .wr_emptying   (wr_emptying),
    .wr_free       (wr_free),
    .wr_gray_q     (wr_gray_q),
    .rd_clk        (rd_clk),
    .rd_rst_n      (u_check_gate.rd_check_rst_n),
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
