// APB4 slave port

module bdf_apb_slave #(
    parameter integer CPU_IN_CUT = 0
) (
    input wire clk,
    input wire rst_n,

    input  wire        PSEL,
    input  wire        PENABLE,
    input  wire        PWRITE,
    input  wire [15:0] PADDR,
    input  wire [31:0] PWDATA,
    input  wire [ 3:0] PSTRB,
    input  wire [ 2:0] PPROT,
    output wire        PREADY,
    output wire [31:0] PRDATA,
    output wire        PSLVERR,

    input wire seq_test_mode,

    output wire        apb_req_valid,
    output wire        apb_req_write,
    output wire [15:0] apb_req_addr,
    output wire [31:0] apb_req_wdata,
    output wire [ 3:0] apb_req_strb,
    input  wire        apb_rsp_valid,
    input  wire [31:0] apb_rsp_rdata,
    input  wire        apb_rsp_error
);

  // A CPU scanned with the CUT sees a fixed answer in test mode, so its flops never
  // capture block state. The access is then completed here and never reaches the
  // register file.
  wire hidden = (CPU_IN_CUT != 0) && seq_test_mode;
  wire access = PSEL && PENABLE;

  // Refuse an access phase in the first cycle after the reset, because it began before
  // the release. It ends with an error and never reaches the register file, so the master
  // does not hang and no write lands in registers that software believes were reset.
  reg  apb_first_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_first_q <= 1'b1;
    end else begin
      apb_first_q <= 1'b0;
    end
  end

  wire refused = apb_first_q && access;

  // Present the access phase as a request
  assign apb_req_valid = access && !hidden && !apb_first_q;
  assign apb_req_write = PWRITE;
  assign apb_req_addr = PADDR;
  assign apb_req_wdata = PWDATA;
  assign apb_req_strb = PSTRB;

  // Drive the response, held low in reset
  assign PREADY = rst_n && (refused || (hidden ? access : apb_rsp_valid));
  assign PSLVERR = rst_n && (refused || (!hidden && apb_rsp_valid && apb_rsp_error));
  assign PRDATA = (rst_n && !hidden && apb_rsp_valid && !PWRITE) ? apb_rsp_rdata : 32'd0;

endmodule
