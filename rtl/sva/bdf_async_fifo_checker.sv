// Asynchronous FIFO checker

module bdf_async_fifo_checker #(
    parameter integer WIDTH      = 8,
    parameter integer DEPTH_LOG2 = 3
) (
    input wire                wr_clk,
    input wire                wr_rst_n,
    input wire                wr_valid,
    input wire [   WIDTH-1:0] wr_data,
    input wire                wr_full,
    input wire                wr_drop,
    input wire                wr_emptying,
    input wire [DEPTH_LOG2:0] wr_free,
    input wire [DEPTH_LOG2:0] wr_gray_q,
    input wire                rd_clk,
    input wire                rd_rst_n,
    input wire                rd_take,
    input wire                rd_empty_start,
    input wire                rd_valid,
    input wire [   WIDTH-1:0] rd_data,
    input wire [DEPTH_LOG2:0] rd_count,
    input wire                rd_emptying,
    input wire [DEPTH_LOG2:0] rd_gray_q,
    input wire [DEPTH_LOG2:0] rd_ptr_q,
    input wire [DEPTH_LOG2:0] rd_head_ptr_q,
    input wire                rd_request_q,
    input wire                rd_copy
);

  localparam integer DEPTH = 1 << DEPTH_LOG2;
  localparam integer PTR_WIDTH = DEPTH_LOG2 + 1;

  // Keep four times the depth of accepted words, which fifo_no_overfill makes enough
  localparam integer RING_BITS = DEPTH_LOG2 + 2;

  // Arm each side once it has been seen in reset, before which its flops hold random
  // values. A reset that is low from time zero gives no falling edge, so the reset is
  // also sampled at each clock edge.
  logic wr_armed;
  logic rd_armed;

  initial begin
    wr_armed = 1'b0;
    rd_armed = 1'b0;
  end

  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_armed <= 1'b1;
    end
  end

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_armed <= 1'b1;
    end
  end

  wire both_running = wr_armed && rd_armed && wr_rst_n && rd_rst_n;

  // Number the accepted words, and note the number reached when the write side sees an
  // emptying request. Words below it are emptied, words from it on must come out in order.
  // Both sides are reset together in the block, so each side restarts its own numbers.
  longint unsigned written;
  longint unsigned emptied;
  longint unsigned head_index;
  logic [WIDTH-1:0] words[1 << RING_BITS];

  wire wr_accept = wr_valid && !wr_full && !wr_emptying;

  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      written <= 0;
      emptied <= 0;
    end else begin
      if (wr_accept) begin
        words[written[RING_BITS-1:0]] <= wr_data;
        written <= written + 1;
      end
      if (wr_emptying) begin
        emptied <= written;
      end
    end
  end

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      head_index <= 0;
    end else if (rd_emptying) begin
      head_index <= emptied;
    end else if (rd_take) begin
      head_index <= head_index + 1;
    end
  end

  logic [WIDTH-1:0] head_word;
  longint unsigned held;

  always_comb begin
    head_word = words[head_index[RING_BITS-1:0]];
    held      = written - head_index;
  end

  // Take only a presented word
  fifo_take_valid :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !rd_armed) rd_take |-> rd_valid);

  // Present each word in its turn, with its data
  fifo_head_held :
  assert property (@(posedge rd_clk) disable iff (!both_running) rd_valid |-> written > head_index);

  fifo_head_data :
  assert property (@(posedge rd_clk) disable iff (!both_running) rd_valid |-> rd_data == head_word);

  // Hold at most DEPTH words, and count none that is not held
  fifo_no_overfill :
  assert property (@(posedge wr_clk) disable iff (!both_running) !rd_emptying |-> held <= longint'(DEPTH));

  fifo_count_held :
  assert property (@(posedge rd_clk) disable iff (!both_running) !rd_emptying |-> longint'(rd_count) <= held);

  fifo_free_held :
  assert property (@(posedge wr_clk) disable iff (!both_running)
      !rd_emptying |-> longint'(wr_free) + held <= longint'(DEPTH));

  fifo_full_free :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || !wr_armed)
      wr_full == (wr_free == 0));

  fifo_drop :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || !wr_armed)
      wr_drop == (wr_valid && wr_full && !wr_emptying));

  // Read empty from the start of an emptying until its end
  fifo_emptying_start :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !rd_armed)
      rd_empty_start |=> rd_emptying && !rd_valid);

  fifo_emptying_empty :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !rd_armed)
      rd_emptying |-> rd_count == 0 && !rd_valid);

  // Count rounds from the edge that raises an emptying request. A round ends at a rising
  // edge of rd_clk after at least one rising edge of wr_clk, so it is no longer than a
  // cycle of the slower clock. A start during an emptying stops the count, because it
  // lengthens the emptying.
  localparam integer EMPTY_ROUNDS = 12;

  logic wr_toggle;
  logic wr_mark;
  logic emptying_timed;
  int unsigned emptying_rounds;

  initial begin
    wr_toggle = 1'b0;
  end

  always @(posedge wr_clk) begin
    wr_toggle <= !wr_toggle;
  end

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      wr_mark         <= 1'b0;
      emptying_timed  <= 1'b0;
      emptying_rounds <= 0;
    end else begin
      wr_mark <= wr_toggle;
      if (rd_empty_start) begin
        emptying_timed  <= !rd_emptying && wr_rst_n;
        emptying_rounds <= 0;
      end else if (wr_toggle != wr_mark) begin
        emptying_rounds <= emptying_rounds + 1;
      end
    end
  end

  fifo_emptying_rounds :
  assert property (@(posedge rd_clk) disable iff (!both_running)
      emptying_timed && rd_emptying |-> emptying_rounds < EMPTY_ROUNDS);

  // Keep the head pointer one ahead of the read pointer while a word is presented. An
  // emptying start drops a loaded head word untaken, and the copy realigns both pointers.
  fifo_head_pointer :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !rd_armed)
      !rd_emptying |-> rd_head_ptr_q == PTR_WIDTH'(rd_ptr_q + PTR_WIDTH'(rd_valid)));

  // Step each gray pointer by one bit, except the read pointer at an emptying copy,
  // which the request covers for one more cycle
  fifo_write_gray :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || !wr_armed) $countones(
      wr_gray_q ^ $past(wr_gray_q)
  ) <= 1);

  fifo_read_gray :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !rd_armed) $countones(
      rd_gray_q ^ $past(rd_gray_q)
  ) <= 1 || $past(
      rd_copy
  ));

  fifo_copy_request :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !rd_armed) rd_copy |=> rd_request_q);

endmodule
