// Golden table port

module bdf_regfile_golden #(
    parameter integer MISR_WIDTH   = 32,
    parameter integer GOLDEN_DEPTH = 32,
    parameter integer GOLDEN_BITS  = (GOLDEN_DEPTH > 1) ? $clog2(GOLDEN_DEPTH) : 1
) (
    input wire clk,
    input wire rst_n,

    input  wire                   op_start,
    input  wire                   op_write,
    input  wire [GOLDEN_BITS-1:0] op_index,
    input  wire                   op_high,
    input  wire [           31:0] op_data,
    input  wire [           31:0] op_mask,
    output wire                   op_busy,
    output wire                   op_done,
    output wire                   op_done_read,
    output wire [           31:0] read_data,

    input  wire                   diag_golden_req,
    input  wire [GOLDEN_BITS-1:0] diag_golden_index,
    output wire [ MISR_WIDTH-1:0] rf_golden_rdata,
    output reg                    rf_golden_valid
);

  localparam [1:0] OP_IDLE = 2'd0;
  localparam [1:0] OP_READ = 2'd1;
  localparam [1:0] OP_WRITE = 2'd2;
  localparam integer LOW_BITS = (MISR_WIDTH < 32) ? MISR_WIDTH : 32;

  reg  [            1:0] state_q;
  reg                    write_q;
  reg  [GOLDEN_BITS-1:0] index_q;
  reg                    high_q;
  reg                    read_high_q;
  reg  [           31:0] data_q;
  reg  [           31:0] mask_q;

  wire [ MISR_WIDTH-1:0] ram_read_data;
  wire [           63:0] entry;
  wire [ MISR_WIDTH-1:0] placed_data;
  wire [ MISR_WIDTH-1:0] placed_mask;

  // The prefetch owns the RAM in its cycle, and the access waits
  wire                   ram_read = (state_q == OP_READ) && !diag_golden_req;
  wire                   ram_write = (state_q == OP_WRITE) && !diag_golden_req;

  assign op_busy      = state_q != OP_IDLE;
  assign op_done      = (ram_read && !write_q) || ram_write;
  assign op_done_read = ram_read && !write_q;

  // Track the access
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= OP_IDLE;
      read_high_q <= 1'b0;
      write_q     <= 1'b0;
      index_q     <= {GOLDEN_BITS{1'b0}};
      high_q      <= 1'b0;
      data_q      <= 32'd0;
      mask_q      <= 32'd0;
    end else begin
      // Keep the half of a finished read, because the next access can start at once
      if (op_done_read) begin
        read_high_q <= high_q;
      end

      if (op_start) begin
        state_q <= OP_READ;
        write_q <= op_write;
        index_q <= op_index;
        high_q  <= op_high;
        data_q  <= op_data;
        mask_q  <= op_mask;
      end else if (ram_read) begin
        state_q <= write_q ? OP_WRITE : OP_IDLE;
      end else if (ram_write) begin
        state_q <= OP_IDLE;
      end else if (state_q == OP_WRITE) begin
        // A prefetch replaced the read data, so read the entry again
        state_q <= OP_READ;
      end
    end
  end

  // Answer the prefetch one cycle after its read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rf_golden_valid <= 1'b0;
    end else begin
      rf_golden_valid <= diag_golden_req;
    end
  end

  assign rf_golden_rdata = ram_read_data;

  // Widen the entry to two words
  assign entry[MISR_WIDTH-1:0] = ram_read_data;
  generate
    if (MISR_WIDTH < 64) begin : g_entry_pad
      assign entry[63:MISR_WIDTH] = {(64 - MISR_WIDTH) {1'b0}};
    end
  endgenerate

  assign read_data = read_high_q ? entry[63:32] : entry[31:0];

  // Place the written word in its half of the entry
  assign placed_data[LOW_BITS-1:0] = high_q ? {LOW_BITS{1'b0}} : data_q[LOW_BITS-1:0];
  assign placed_mask[LOW_BITS-1:0] = high_q ? {LOW_BITS{1'b0}} : mask_q[LOW_BITS-1:0];
  generate
    if (MISR_WIDTH > 32) begin : g_high_half
      assign placed_data[MISR_WIDTH-1:32] = high_q ? data_q[MISR_WIDTH-33:0] : {(MISR_WIDTH - 32) {1'b0}};
      assign placed_mask[MISR_WIDTH-1:32] = high_q ? mask_q[MISR_WIDTH-33:0] : {(MISR_WIDTH - 32) {1'b0}};
    end
  endgenerate

  bdf_ram_1p #(
      .DEPTH(GOLDEN_DEPTH),
      .WIDTH(MISR_WIDTH),
      .ADDR_WIDTH(GOLDEN_BITS)
  ) u_golden_ram (
      .clk(clk),
      .enable(diag_golden_req || ram_read || ram_write),
      .write_enable(ram_write),
      .address(diag_golden_req ? diag_golden_index : index_q),
      .write_data((ram_read_data & ~placed_mask) | (placed_data & placed_mask)),
      .read_data(ram_read_data)
  );

endmodule
