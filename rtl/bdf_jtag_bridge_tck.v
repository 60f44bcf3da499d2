// Bridge, TCK half

module bdf_jtag_bridge_tck (
    input  wire         tck,
    input  wire         trst_n,
    input  wire         bridge_link_rst_n,
    input  wire         tap_reset_tck,
    input  wire [  9:0] ijtag_busy,
    input  wire [  9:0] ijtag_write,
    input  wire [139:0] ijtag_offset,
    input  wire [319:0] ijtag_wdata,
    input  wire         bridge_clk_ack,
    input  wire [ 31:0] bridge_clk_rdata,
    input  wire         bridge_clk_error,
    output wire         bridge_tck_req,
    output wire         bridge_tck_write,
    output wire [ 15:0] bridge_tck_addr,
    output wire [ 31:0] bridge_tck_wdata,
    output wire [  9:0] bridge_tck_done,
    output wire [ 31:0] bridge_tck_rdata,
    output wire         bridge_tck_error
);

  `include "bdf_defs.vh"
  `include "bdf_regmap.vh"

  localparam integer INDEX_BITS = TAP_SIB_INDEX_WIDTH;
  localparam integer OFFSET_BITS = TAP_SEG_OFFSET_WIDTH;
  localparam integer DATA_BITS = TAP_SEG_DATA_WIDTH;

  // List the window bases in SIB order, the global window starting at ID
  localparam [16*TAP_SIB_COUNT-1:0] WINDOW_BASES = {
    RM_THR_BASE,
    RM_STREAM_BASE,
    RM_MEM_BASE,
    RM_GOLDEN_BASE,
    RM_TP_BASE,
    RM_STATIC_MASK_BASE,
    RM_SEED_BASE,
    RM_RESULT_BASE,
    RM_SESSION_BASE,
    RM_ID
  };

  reg                   bridge_req_q;
  reg                   bridge_drop_q;
  reg                   bridge_write_q;
  reg  [          15:0] bridge_addr_q;
  reg  [ DATA_BITS-1:0] bridge_wdata_q;
  reg  [INDEX_BITS-1:0] bridge_segment_q;

  // Hold off the first request after a reset until two edges have seen the acknowledge low
  wire                  bridge_ack_sync;

  bdf_sync #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_ack_sync (
      .clk(tck),
      .rst_n(bridge_link_rst_n),
      .data_in(bridge_clk_ack),
      .data_out(bridge_ack_sync)
  );

  // Pick the lowest busy segment and select its fields. Every part-select has a constant
  // index, so an index past the last segment never reads outside the fields.
  reg [INDEX_BITS-1:0] bridge_pick;
  reg [15:0] bridge_pick_base;
  reg [OFFSET_BITS-1:0] bridge_pick_offset;
  reg bridge_pick_write;
  reg [DATA_BITS-1:0] bridge_pick_wdata;
  integer index;

  always @(*) begin
    bridge_pick = {INDEX_BITS{1'b0}};
    bridge_pick_base = 16'd0;
    bridge_pick_offset = {OFFSET_BITS{1'b0}};
    bridge_pick_write = 1'b0;
    bridge_pick_wdata = {DATA_BITS{1'b0}};
    for (index = TAP_SIB_COUNT - 1; index >= 0; index = index - 1) begin
      if (ijtag_busy[index]) begin
        bridge_pick = index[INDEX_BITS-1:0];
        bridge_pick_base = WINDOW_BASES[16*index+:16];
        bridge_pick_offset = ijtag_offset[OFFSET_BITS*index+:OFFSET_BITS];
        bridge_pick_write = ijtag_write[index];
        bridge_pick_wdata = ijtag_wdata[DATA_BITS*index+:DATA_BITS];
      end
    end
  end

  wire [15:0] bridge_pick_addr = bridge_pick_base + {bridge_pick_offset, 2'b00};

  // Segments take requests on the falling edge in Update-DR, so a free bridge raises the
  // first request at the rising edge that leaves Update-DR
  wire bridge_start = !bridge_req_q && !bridge_ack_sync && !tap_reset_tck && |ijtag_busy;
  wire bridge_finish = bridge_req_q && bridge_ack_sync;

  // Hold the request until the acknowledge arrives. A TAP reset must not drop it, because
  // the clk half may already have seen it and cannot be told. The request runs to its
  // acknowledge instead, and its answer is dropped.
  always @(posedge tck or negedge bridge_link_rst_n) begin
    if (!bridge_link_rst_n) begin
      bridge_req_q <= 1'b0;
    end else if (bridge_start) begin
      bridge_req_q <= 1'b1;
    end else if (bridge_finish) begin
      bridge_req_q <= 1'b0;
    end
  end

  // Mark the request in flight as dropped on a TAP reset
  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      bridge_drop_q    <= 1'b1;
      bridge_segment_q <= {INDEX_BITS{1'b0}};
    end else if (tap_reset_tck) begin
      bridge_drop_q <= 1'b1;
    end else if (bridge_start) begin
      bridge_drop_q    <= 1'b0;
      bridge_segment_q <= bridge_pick;
    end
  end

  // Load the request data with a new request only. It has no reset, so that it stays
  // stable through a TAP reset while the clk half may still sample it.
  always @(posedge tck) begin
    if (bridge_start) begin
      bridge_write_q <= bridge_pick_write;
      bridge_addr_q  <= bridge_pick_addr;
      bridge_wdata_q <= bridge_pick_wdata;
    end
  end

  // Return the answer to the segment, the clk half holds it while acknowledging
  genvar sib;
  generate
    for (sib = 0; sib < TAP_SIB_COUNT; sib = sib + 1) begin : g_done
      localparam [INDEX_BITS-1:0] SIB_INDEX = sib;
      assign bridge_tck_done[sib] = bridge_finish && !bridge_drop_q && !tap_reset_tck &&
          bridge_segment_q == SIB_INDEX;
    end
  endgenerate

  assign bridge_tck_req   = bridge_req_q;
  assign bridge_tck_write = bridge_write_q;
  assign bridge_tck_addr  = bridge_addr_q;
  assign bridge_tck_wdata = bridge_wdata_q;
  assign bridge_tck_rdata = bridge_clk_rdata;
  assign bridge_tck_error = bridge_clk_error;

endmodule
