// Bridge proof wrapper

module bdf_bridge_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        tck,
    input logic        trst_n,
    input logic [ 1:0] segment_issue,
    input logic        segment_write,
    input logic [ 1:0] segment_offset,
    input logic [27:0] segment_data,
    input logic        tap_reset_next,
    input logic        regfile_grant,
    input logic        regfile_error
);

  `include "bdf_defs.vh"

  localparam integer SEGMENTS = 2;

  // Start with both sides in reset
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @* begin
    if (!started) begin
      assume (!rst_n && !trst_n);
    end
  end

  // TAP reset level from Test-Logic-Reset, registered on tck as the TAP does
  logic tap_reset_tck;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tap_reset_tck <= 1'b1;
    end else begin
      tap_reset_tck <= tap_reset_next;
    end
  end

  // Segments that take one request at a time and hold it until its answer, every request
  // tagged with a running number in its low data bits. The answer proof gives each request
  // four free data bits instead and zeros above them, because abc pdr does not finish with
  // full words. The bridge moves words without looking at their bits, and the register
  // file below inverts them, so four free bits still tell a wrong answer and never read
  // as the error answer.
  logic [SEGMENTS-1:0] segment_busy_q;
  logic [SEGMENTS-1:0] segment_write_q;
  logic [1:0] segment_offset_q[SEGMENTS];
  logic [31:0] segment_data_q[SEGMENTS];
  logic [3:0] tag_q = 4'd0;
  logic [3:0] tag_pick;
  logic bridge_req_valid;
  logic bridge_req_write;
  logic [15:0] bridge_req_addr;
  logic [31:0] bridge_req_wdata;
  logic taken_valid_q = 1'b0;
  logic [3:0] taken_tag_q;
  logic [SEGMENTS-1:0] segment_clk_reset_q;

  logic [9:0] bridge_tck_done;
  logic [31:0] bridge_tck_rdata;
  logic bridge_tck_error;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      segment_busy_q  <= '0;
      segment_write_q <= '0;
      for (int segment = 0; segment < SEGMENTS; segment++) begin
        segment_offset_q[segment] <= 2'd0;
        segment_data_q[segment]   <= 32'd0;
      end
    end else if (tap_reset_tck) begin
      segment_busy_q <= '0;
    end else begin
      for (int segment = 0; segment < SEGMENTS; segment++) begin
        if (!segment_busy_q[segment] && segment_issue[segment]) begin
          segment_busy_q[segment]   <= 1'b1;
          segment_write_q[segment]  <= segment_write;
          segment_offset_q[segment] <= segment_offset;
`ifdef ANSWER
          segment_data_q[segment] <= {28'd0, segment_data[3:0]};
`else
          segment_data_q[segment] <= {segment_data, tag_pick + 4'(segment)};
`endif
        end else if (bridge_tck_done[segment]) begin
          segment_busy_q[segment] <= 1'b0;
        end
      end
    end
  end

  // Keep numbering across TAP resets, and skip the pairs of the last access taken and of
  // the requests in the bridge, so that a repeated number always means a repeated access
  always_comb begin
    tag_pick = tag_q;
    for (int step = 0; step < 3; step++) begin
      if ((taken_valid_q && tag_pick[3:1] == taken_tag_q[3:1]) ||
          (u_bridge.bridge_tck_req && tag_pick[3:1] == u_bridge.bridge_tck_wdata[3:1]) ||
          (bridge_req_valid && tag_pick[3:1] == bridge_req_wdata[3:1])) begin
        tag_pick = tag_pick + 4'd2;
      end
    end
  end

  always_ff @(posedge tck) begin
    if (trst_n && !tap_reset_tck && |(~segment_busy_q & segment_issue)) begin
      tag_q <= tag_pick + 4'd2;
    end
  end

  // Count clk edges after the release of rst_n, up to three
  logic [1:0] clk_edges_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clk_edges_q <= 2'd0;
    end else if (clk_edges_q != 2'd3) begin
      clk_edges_q <= clk_edges_q + 2'd1;
    end
  end

  wire clk_settling = clk_edges_q != 2'd3;

  // Note a clk-side reset during each request, or a request that the bridge may start
  // within three clk edges of the release
  for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_segment
    always_ff @(posedge tck or negedge rst_n) begin
      if (!rst_n) begin
        segment_clk_reset_q[segment] <= 1'b1;
      end else if (!segment_busy_q[segment] && segment_issue[segment]) begin
        segment_clk_reset_q[segment] <= clk_settling;
      end else if (segment_busy_q[segment] && clk_settling) begin
        segment_clk_reset_q[segment] <= 1'b1;
      end
    end
  end

  // Register file that answers each taken access once, one cycle later, with the
  // inverted write data
  logic bridge_rsp_valid;
  logic [31:0] bridge_rsp_rdata;
  logic bridge_rsp_error;
  logic tap_reset_level;

  wire regfile_take = bridge_req_valid && !bridge_rsp_valid && regfile_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bridge_rsp_valid <= 1'b0;
      bridge_rsp_rdata <= 32'd0;
      bridge_rsp_error <= 1'b0;
    end else begin
      bridge_rsp_valid <= regfile_take;
      if (regfile_take) begin
        bridge_rsp_rdata <= ~bridge_req_wdata;
        bridge_rsp_error <= regfile_error;
      end
    end
  end

  // Design under proof
  logic [  9:0] ijtag_busy;
  logic [  9:0] ijtag_write;
  logic [139:0] ijtag_offset;
  logic [319:0] ijtag_wdata;

  always_comb begin
    ijtag_busy   = {8'd0, segment_busy_q};
    ijtag_write  = {8'd0, segment_write_q};
    ijtag_offset = '0;
    ijtag_wdata  = '0;
    for (int segment = 0; segment < SEGMENTS; segment++) begin
      ijtag_offset[14*segment+:14] = 14'(segment_offset_q[segment]);
      ijtag_wdata[32*segment+:32]  = segment_data_q[segment];
    end
  end

  bdf_jtag_bridge u_bridge (
      .tck(tck),
      .trst_n(trst_n),
      .tap_reset_tck(tap_reset_tck),
      .tap_reset_async(!trst_n || tap_reset_tck),
      .ijtag_busy(ijtag_busy),
      .ijtag_write(ijtag_write),
      .ijtag_offset(ijtag_offset),
      .ijtag_wdata(ijtag_wdata),
      .bridge_tck_done(bridge_tck_done),
      .bridge_tck_rdata(bridge_tck_rdata),
      .bridge_tck_error(bridge_tck_error),
      .clk(clk),
      .rst_n(rst_n),
      .bridge_req_valid(bridge_req_valid),
      .bridge_req_write(bridge_req_write),
      .bridge_req_addr(bridge_req_addr),
      .bridge_req_wdata(bridge_req_wdata),
      .bridge_rsp_valid(bridge_rsp_valid),
      .bridge_rsp_rdata(bridge_rsp_rdata),
      .bridge_rsp_error(bridge_rsp_error),
      .tap_reset_level(tap_reset_level)
  );

  // Remember the tag of the last access the register file took, across resets

  always_ff @(posedge clk) begin
    if (regfile_take) begin
      taken_valid_q <= 1'b1;
      taken_tag_q   <= bridge_req_wdata[3:0];
    end
  end

`ifdef ACCESS
  // Every access is taken once
  always @(posedge clk) begin
    if (started && regfile_take && taken_valid_q) begin
      assert (bridge_req_wdata[3:0] != taken_tag_q);
    end
  end
`endif

  // Every answer goes to a waiting request and belongs to it
  always @(posedge tck) begin
    if (started && trst_n) begin
      assert ((bridge_tck_done & ~ijtag_busy) == '0);
      assert ((bridge_tck_done & (bridge_tck_done - 10'd1)) == '0);
`ifdef ANSWER
      for (int segment = 0; segment < SEGMENTS; segment++) begin
        if (bridge_tck_done[segment]) begin
          assert (bridge_tck_rdata == ~segment_data_q[segment] ||
                  bridge_tck_error && bridge_tck_rdata == 32'd0 && segment_clk_reset_q[segment]);
        end
      end
`endif
    end
  end

endmodule
