// Asynchronous FIFO

module bdf_async_fifo #(
    parameter integer WIDTH      = 8,
    parameter integer DEPTH_LOG2 = 3
) (
    input  wire                wr_clk,
    input  wire                wr_rst_n,
    input  wire                wr_valid,
    input  wire [   WIDTH-1:0] wr_data,
    output wire                wr_full,
    output wire                wr_drop,
    output wire                wr_emptying,
    output wire [DEPTH_LOG2:0] wr_free,
    input  wire                rd_clk,
    input  wire                rd_rst_n,
    input  wire                rd_take,
    input  wire                rd_empty_start,
    output wire                rd_valid,
    output wire [   WIDTH-1:0] rd_data,
    output wire [DEPTH_LOG2:0] rd_count,
    output wire                rd_emptying
);

  localparam integer DEPTH = 1 << DEPTH_LOG2;
  localparam integer PTR_WIDTH = DEPTH_LOG2 + 1;
  localparam [PTR_WIDTH-1:0] PTR_ONE = 1;
  localparam [PTR_WIDTH-1:0] PTR_DEPTH = DEPTH[PTR_WIDTH-1:0];

  // Write side registers
  reg  [  PTR_WIDTH-1:0] wr_ptr_q;
  reg  [  PTR_WIDTH-1:0] wr_gray_q;
  reg                    wr_answer_q;
  reg  [WIDTH*DEPTH-1:0] fifo_words_q;

  // Read side registers
  reg  [  PTR_WIDTH-1:0] rd_ptr_q;
  reg  [  PTR_WIDTH-1:0] rd_head_ptr_q;
  reg  [  PTR_WIDTH-1:0] rd_gray_q;
  reg                    rd_valid_q;
  reg  [      WIDTH-1:0] rd_data_q;
  reg                    rd_request_q;
  reg                    rd_copied_q;
  reg                    rd_restart_q;

  // Cross the pointers and the emptying handshake
  wire [  PTR_WIDTH-1:0] wr_rd_gray_sync;
  wire [  PTR_WIDTH-1:0] rd_wr_gray_sync;
  wire                   wr_request_sync;
  wire                   rd_answer_sync;

  bdf_sync #(
      .WIDTH(PTR_WIDTH)
  ) u_rd_ptr_sync (
      .clk(wr_clk),
      .rst_n(wr_rst_n),
      .data_in(rd_gray_q),
      .data_out(wr_rd_gray_sync)
  );

  bdf_sync #(
      .WIDTH(PTR_WIDTH)
  ) u_wr_ptr_sync (
      .clk(rd_clk),
      .rst_n(rd_rst_n),
      .data_in(wr_gray_q),
      .data_out(rd_wr_gray_sync)
  );

  bdf_sync #(
      .WIDTH(1)
  ) u_request_sync (
      .clk(wr_clk),
      .rst_n(wr_rst_n),
      .data_in(rd_request_q),
      .data_out(wr_request_sync)
  );

  bdf_sync #(
      .WIDTH(1)
  ) u_answer_sync (
      .clk(rd_clk),
      .rst_n(rd_rst_n),
      .data_in(wr_answer_q),
      .data_out(rd_answer_sync)
  );

  // Decode the received gray pointers
  reg [PTR_WIDTH-1:0] wr_rd_ptr;
  reg [PTR_WIDTH-1:0] rd_wr_ptr;
  integer bit_index;

  always @(*) begin
    wr_rd_ptr[PTR_WIDTH-1] = wr_rd_gray_sync[PTR_WIDTH-1];
    rd_wr_ptr[PTR_WIDTH-1] = rd_wr_gray_sync[PTR_WIDTH-1];
    for (bit_index = PTR_WIDTH - 2; bit_index >= 0; bit_index = bit_index - 1) begin
      wr_rd_ptr[bit_index] = wr_rd_ptr[bit_index+1] ^ wr_rd_gray_sync[bit_index];
      rd_wr_ptr[bit_index] = rd_wr_ptr[bit_index+1] ^ rd_wr_gray_sync[bit_index];
    end
  end

  // Write side
  wire [PTR_WIDTH-1:0] wr_used = wr_ptr_q - wr_rd_ptr;
  wire [PTR_WIDTH-1:0] wr_ptr_next = wr_ptr_q + PTR_ONE;
  wire wr_full_now = wr_used == PTR_DEPTH;
  wire wr_accept = wr_valid && !wr_full_now && !wr_request_sync;

  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_ptr_q    <= {PTR_WIDTH{1'b0}};
      wr_gray_q   <= {PTR_WIDTH{1'b0}};
      wr_answer_q <= 1'b0;
    end else begin
      if (wr_accept) begin
        wr_ptr_q  <= wr_ptr_next;
        wr_gray_q <= wr_ptr_next ^ (wr_ptr_next >> 1);
      end
      wr_answer_q <= wr_request_sync;
    end
  end

  // Store words in plain data flops
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      localparam [DEPTH_LOG2-1:0] ENTRY_INDEX = entry;

      always @(posedge wr_clk) begin
        if (wr_accept && wr_ptr_q[DEPTH_LOG2-1:0] == ENTRY_INDEX) begin
          fifo_words_q[WIDTH*entry+:WIDTH] <= wr_data;
        end
      end
    end
  endgenerate

  assign wr_full     = wr_full_now;
  assign wr_drop     = wr_valid && wr_full_now && !wr_request_sync;
  assign wr_emptying = wr_request_sync;
  assign wr_free     = PTR_DEPTH - wr_used;

  // Read side emptying handshake
  // A start while the last answer is still high waits for it to fall. Raising the request
  // at once would meet the old answer and copy a write pointer that can miss words written
  // since the write side resumed.
  // The request falls one cycle after the copy, because the copied read pointer may change
  // several gray bits at once. The write side then samples it settled when it resumes.
  wire rd_start_now = (rd_empty_start || rd_restart_q) && !rd_request_q && !rd_answer_sync;
  wire rd_copy = rd_request_q && rd_answer_sync && !rd_copied_q;
  wire rd_emptying_now = rd_request_q || rd_restart_q || rd_answer_sync;

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_request_q <= 1'b0;
      rd_copied_q  <= 1'b0;
      rd_restart_q <= 1'b0;
    end else begin
      if (rd_start_now) begin
        rd_request_q <= 1'b1;
      end else if (rd_copied_q) begin
        rd_request_q <= 1'b0;
      end
      rd_copied_q  <= rd_copy;
      rd_restart_q <= (rd_empty_start || rd_restart_q) && !rd_request_q && rd_answer_sync;
    end
  end

  // Read side pointers and head word
  wire rd_hold = rd_empty_start || rd_emptying_now;
  wire [PTR_WIDTH-1:0] rd_ptr_next = rd_ptr_q + PTR_ONE;
  wire [PTR_WIDTH-1:0] rd_head_next = rd_head_ptr_q + PTR_ONE;
  wire rd_load = !rd_hold && (rd_head_ptr_q != rd_wr_ptr) && (!rd_valid_q || rd_take);

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_ptr_q      <= {PTR_WIDTH{1'b0}};
      rd_head_ptr_q <= {PTR_WIDTH{1'b0}};
      rd_gray_q     <= {PTR_WIDTH{1'b0}};
      rd_valid_q    <= 1'b0;
      rd_data_q     <= {WIDTH{1'b0}};
    end else begin
      if (rd_copy) begin
        rd_ptr_q      <= rd_wr_ptr;
        rd_head_ptr_q <= rd_wr_ptr;
        rd_gray_q     <= rd_wr_gray_sync;
      end else begin
        if (rd_take) begin
          rd_ptr_q  <= rd_ptr_next;
          rd_gray_q <= rd_ptr_next ^ (rd_ptr_next >> 1);
        end
        if (rd_load) begin
          rd_head_ptr_q <= rd_head_next;
        end
      end

      if (rd_hold) begin
        rd_valid_q <= 1'b0;
      end else if (rd_load) begin
        rd_valid_q <= 1'b1;
      end else if (rd_take) begin
        rd_valid_q <= 1'b0;
      end

      if (rd_load) begin
        rd_data_q <= fifo_words_q[WIDTH*rd_head_ptr_q[DEPTH_LOG2-1:0]+:WIDTH];
      end
    end
  end

  assign rd_valid    = rd_valid_q;
  assign rd_data     = rd_data_q;
  assign rd_count    = rd_hold ? {PTR_WIDTH{1'b0}} : rd_wr_ptr - rd_ptr_q;
  assign rd_emptying = rd_emptying_now;

endmodule
