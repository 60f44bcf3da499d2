// Bridge from the IJTAG segments to the register file

module bdf_jtag_bridge (
    input  wire         tck,
    input  wire         trst_n,
    input  wire         tap_reset_tck,
    input  wire         tap_reset_async,
    input  wire [  9:0] ijtag_busy,
    input  wire [  9:0] ijtag_write,
    input  wire [139:0] ijtag_offset,
    input  wire [319:0] ijtag_wdata,
    output wire [  9:0] bridge_tck_done,
    output wire [ 31:0] bridge_tck_rdata,
    output wire         bridge_tck_error,
    input  wire         clk,
    input  wire         rst_n,
    output wire         bridge_req_valid,
    output wire         bridge_req_write,
    output wire [ 15:0] bridge_req_addr,
    output wire [ 31:0] bridge_req_wdata,
    input  wire         bridge_rsp_valid,
    input  wire [ 31:0] bridge_rsp_rdata,
    input  wire         bridge_rsp_error,
    output wire         tap_reset_level
);

  // Reset the handshake only when both resets are low, at power-up, so that either reset
  // alone lets a request in flight finish its four phases
  wire        bridge_link_rst_n = trst_n | rst_n;

  // Connect the halves through the request and acknowledge crossings
  wire        bridge_tck_req;
  wire        bridge_tck_write;
  wire [15:0] bridge_tck_addr;
  wire [31:0] bridge_tck_wdata;
  wire        bridge_clk_ack;
  wire [31:0] bridge_clk_rdata;
  wire        bridge_clk_error;

  bdf_jtag_bridge_tck u_bridge_tck (
      .tck(tck),
      .trst_n(trst_n),
      .bridge_link_rst_n(bridge_link_rst_n),
      .tap_reset_tck(tap_reset_tck),
      .ijtag_busy(ijtag_busy),
      .ijtag_write(ijtag_write),
      .ijtag_offset(ijtag_offset),
      .ijtag_wdata(ijtag_wdata),
      .bridge_clk_ack(bridge_clk_ack),
      .bridge_clk_rdata(bridge_clk_rdata),
      .bridge_clk_error(bridge_clk_error),
      .bridge_tck_req(bridge_tck_req),
      .bridge_tck_write(bridge_tck_write),
      .bridge_tck_addr(bridge_tck_addr),
      .bridge_tck_wdata(bridge_tck_wdata),
      .bridge_tck_done(bridge_tck_done),
      .bridge_tck_rdata(bridge_tck_rdata),
      .bridge_tck_error(bridge_tck_error)
  );

  bdf_jtag_bridge_clk u_bridge_clk (
      .clk(clk),
      .rst_n(rst_n),
      .bridge_link_rst_n(bridge_link_rst_n),
      .bridge_tck_req(bridge_tck_req),
      .bridge_tck_write(bridge_tck_write),
      .bridge_tck_addr(bridge_tck_addr),
      .bridge_tck_wdata(bridge_tck_wdata),
      .tap_reset_async(tap_reset_async),
      .bridge_rsp_valid(bridge_rsp_valid),
      .bridge_rsp_rdata(bridge_rsp_rdata),
      .bridge_rsp_error(bridge_rsp_error),
      .bridge_req_valid(bridge_req_valid),
      .bridge_req_write(bridge_req_write),
      .bridge_req_addr(bridge_req_addr),
      .bridge_req_wdata(bridge_req_wdata),
      .bridge_clk_ack(bridge_clk_ack),
      .bridge_clk_rdata(bridge_clk_rdata),
      .bridge_clk_error(bridge_clk_error),
      .tap_reset_level(tap_reset_level)
  );

endmodule
