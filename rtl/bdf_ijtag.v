// IJTAG network of segment insertion bits

module bdf_ijtag (
    input  wire         tck,
    input  wire         trst_n,
    input  wire         tdi,
    input  wire [  3:0] tap_state,
    input  wire         tap_ijtag_select,
    input  wire         tap_reset_tck,
    input  wire [  9:0] bridge_tck_done,
    input  wire [ 31:0] bridge_tck_rdata,
    input  wire         bridge_tck_error,
    output wire         ijtag_tdo,
    output wire [  9:0] ijtag_busy,
    output wire [  9:0] ijtag_write,
    output wire [139:0] ijtag_offset,
    output wire [319:0] ijtag_wdata
);

  `include "bdf_defs.vh"

  localparam integer SEG_BITS = TAP_SEGMENT_WIDTH;
  localparam integer OFFSET_BITS = TAP_SEG_OFFSET_WIDTH;
  localparam integer DATA_BITS = TAP_SEG_DATA_WIDTH;
  localparam integer STATUS_BITS = TAP_SEG_STATUS_WIDTH;
  localparam integer RESERVED_BITS = SEG_BITS - TAP_SEG_STATUS_LSB - STATUS_BITS;

  // Decode the scan operations of the network
  wire ijtag_capture = tap_ijtag_select && tap_state == TAP_CAPTURE_DR;
  wire ijtag_shift = tap_ijtag_select && tap_state == TAP_SHIFT_DR;
  wire ijtag_update = tap_ijtag_select && tap_state == TAP_UPDATE_DR;

  // Chain the sections from TDI at SIB 9 to TDO at SIB 0
  wire [TAP_SIB_COUNT:0] ijtag_chain;

  assign ijtag_chain[TAP_SIB_COUNT] = tdi;

  genvar sib;
  generate
    for (sib = 0; sib < TAP_SIB_COUNT; sib = sib + 1) begin : g_sib
      reg ijtag_open_q;
      reg ijtag_sib_shift_q;
      reg [SEG_BITS-1:0] ijtag_seg_shift_q;
      reg ijtag_write_q;
      reg [OFFSET_BITS-1:0] ijtag_offset_q;
      reg [DATA_BITS-1:0] ijtag_data_q;
      reg [STATUS_BITS-1:0] ijtag_status_q;

      wire ijtag_section_in = ijtag_chain[sib+1];
      wire ijtag_busy_now = ijtag_status_q == TAP_STATUS_BUSY;
      wire ijtag_take = ijtag_update && ijtag_open_q &&
          ijtag_seg_shift_q[TAP_SEG_REQUEST_BIT] && !ijtag_busy_now;
      wire [SEG_BITS-1:0] ijtag_capture_value = {
        {RESERVED_BITS{1'b0}}, ijtag_status_q, ijtag_data_q, ijtag_offset_q, ijtag_write_q, 1'b0
      };

      // Keep the SIB bit on the TDO side of its segment
      always @(posedge tck or negedge trst_n) begin
        if (!trst_n) begin
          ijtag_sib_shift_q <= 1'b0;
        end else if (tap_reset_tck) begin
          ijtag_sib_shift_q <= 1'b0;
        end else if (ijtag_capture) begin
          ijtag_sib_shift_q <= ijtag_open_q;
        end else if (ijtag_shift) begin
          ijtag_sib_shift_q <= ijtag_open_q ? ijtag_seg_shift_q[0] : ijtag_section_in;
        end
      end

      // Open or close the SIB on the falling edge
      always @(negedge tck or negedge trst_n) begin
        if (!trst_n) begin
          ijtag_open_q <= 1'b0;
        end else if (tap_reset_tck) begin
          ijtag_open_q <= 1'b0;
        end else if (ijtag_update) begin
          ijtag_open_q <= ijtag_sib_shift_q;
        end
      end

      // Shift the segment only while its SIB is open
      always @(posedge tck or negedge trst_n) begin
        if (!trst_n) begin
          ijtag_seg_shift_q <= {SEG_BITS{1'b0}};
        end else if (tap_reset_tck) begin
          ijtag_seg_shift_q <= {SEG_BITS{1'b0}};
        end else if (ijtag_capture) begin
          ijtag_seg_shift_q <= ijtag_capture_value;
        end else if (ijtag_shift && ijtag_open_q) begin
          ijtag_seg_shift_q <= {ijtag_section_in, ijtag_seg_shift_q[SEG_BITS-1:1]};
        end
      end

      // Take a request and record how its access ended, both on the falling edge. The
      // done strobe of the bridge is high for one whole tck period, so it is seen once.
      always @(negedge tck or negedge trst_n) begin
        if (!trst_n) begin
          ijtag_write_q  <= 1'b0;
          ijtag_offset_q <= {OFFSET_BITS{1'b0}};
          ijtag_data_q   <= {DATA_BITS{1'b0}};
          ijtag_status_q <= TAP_STATUS_IDLE;
        end else if (tap_reset_tck) begin
          ijtag_write_q  <= 1'b0;
          ijtag_offset_q <= {OFFSET_BITS{1'b0}};
          ijtag_data_q   <= {DATA_BITS{1'b0}};
          ijtag_status_q <= TAP_STATUS_IDLE;
        end else if (ijtag_take) begin
          ijtag_write_q  <= ijtag_seg_shift_q[TAP_SEG_WRITE_BIT];
          ijtag_offset_q <= ijtag_seg_shift_q[TAP_SEG_OFFSET_LSB+:OFFSET_BITS];
          ijtag_data_q   <= ijtag_seg_shift_q[TAP_SEG_DATA_LSB+:DATA_BITS];
          ijtag_status_q <= TAP_STATUS_BUSY;
        end else if (bridge_tck_done[sib]) begin
          ijtag_data_q   <= (bridge_tck_error || ijtag_write_q) ? {DATA_BITS{1'b0}} : bridge_tck_rdata;
          ijtag_status_q <= bridge_tck_error ? TAP_STATUS_ERROR : TAP_STATUS_DONE;
        end
      end

      assign ijtag_chain[sib] = ijtag_sib_shift_q;
      assign ijtag_busy[sib] = ijtag_busy_now;
      assign ijtag_write[sib] = ijtag_write_q;
      assign ijtag_offset[OFFSET_BITS*sib+:OFFSET_BITS] = ijtag_offset_q;
      assign ijtag_wdata[DATA_BITS*sib+:DATA_BITS] = ijtag_data_q;
    end
  endgenerate

  assign ijtag_tdo = ijtag_chain[0];

endmodule
