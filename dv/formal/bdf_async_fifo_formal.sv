// Asynchronous FIFO proof wrapper

module bdf_async_fifo_formal (
    input logic       wr_clk,
    input logic       rd_clk,
    input logic       wr_rst_n,
    input logic       rd_rst_n,
    input logic       wr_valid,
    input logic [1:0] wr_data,
    input logic       rd_take_wish,
    input logic       rd_empty_start,
    input logic       track_pick
);

  localparam integer WIDTH = 2;
  localparam integer DEPTH_LOG2 = 2;
  localparam integer DEPTH = 1 << DEPTH_LOG2;
  localparam integer COUNT_WIDTH = DEPTH_LOG2 + 2;

  // Hold each side in reset until its first edge, then keep it out of reset
  logic wr_started_q = 1'b0;
  logic rd_started_q = 1'b0;

  always_ff @(posedge wr_clk) wr_started_q <= 1'b1;
  always_ff @(posedge rd_clk) rd_started_q <= 1'b1;

  always @* begin
    assume (wr_rst_n == wr_started_q);
    assume (rd_rst_n == rd_started_q);
  end

  // Design under proof, taking only a presented word
  logic                wr_full;
  logic                wr_drop;
  logic                wr_emptying;
  logic [DEPTH_LOG2:0] wr_free;
  logic                rd_valid;
  logic [   WIDTH-1:0] rd_data;
  logic [DEPTH_LOG2:0] rd_count;
  logic                rd_emptying;

  wire                 rd_take = rd_take_wish && rd_valid;

  bdf_async_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_fifo (
      .wr_clk        (wr_clk),
      .wr_rst_n      (wr_rst_n),
      .wr_valid      (wr_valid),
      .wr_data       (wr_data),
      .wr_full       (wr_full),
      .wr_drop       (wr_drop),
      .wr_emptying   (wr_emptying),
      .wr_free       (wr_free),
      .rd_clk        (rd_clk),
      .rd_rst_n      (rd_rst_n),
      .rd_take       (rd_take),
      .rd_empty_start(rd_empty_start),
      .rd_valid      (rd_valid),
      .rd_data       (rd_data),
      .rd_count      (rd_count),
      .rd_emptying   (rd_emptying)
  );

  // Number the accepted words on the write side, and note the number reached when the
  // write side sees an emptying request. Every word numbered below it must be gone after
  // the emptying, and every word from it on must come out.
  wire wr_accept = wr_valid && !wr_full && !wr_emptying;

  logic [COUNT_WIDTH-1:0] written_q;
  logic [COUNT_WIDTH-1:0] emptied_q;

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      written_q <= '0;
      emptied_q <= '0;
    end else begin
      if (wr_accept) begin
        written_q <= written_q + 1'b1;
      end
      if (wr_emptying) begin
        emptied_q <= written_q;
      end
    end
  end

  wire  [COUNT_WIDTH-1:0] emptied_now = wr_emptying ? written_q : emptied_q;

  // Track one word of the solver's choice, which may be any accepted word
  logic                   track_valid_q;
  logic                   track_discarded_q;
  logic [COUNT_WIDTH-1:0] track_index_q;
  logic [      WIDTH-1:0] track_data_q;

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      track_valid_q     <= 1'b0;
      track_discarded_q <= 1'b0;
      track_index_q     <= '0;
      track_data_q      <= '0;
    end else begin
      if (wr_accept && track_pick && !track_valid_q) begin
        track_valid_q <= 1'b1;
        track_index_q <= written_q;
        track_data_q  <= wr_data;
      end
      if (wr_emptying && track_valid_q) begin
        track_discarded_q <= 1'b1;
      end
    end
  end

  // Follow the number of the head word on the read side. It moves with each take and
  // jumps to the emptied number while the read side empties.
  logic [COUNT_WIDTH-1:0] head_index_q;
  logic                   track_taken_q;

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      head_index_q  <= '0;
      track_taken_q <= 1'b0;
    end else begin
      if (rd_emptying) begin
        head_index_q <= emptied_now;
      end else if (rd_take) begin
        head_index_q <= head_index_q + 1'b1;
      end
      if (rd_take && track_valid_q && head_index_q == track_index_q) begin
        track_taken_q <= 1'b1;
      end
    end
  end

  // Pointer distances through the synchronizers
  localparam integer PTR_WIDTH = DEPTH_LOG2 + 1;

  function automatic [PTR_WIDTH-1:0] gray(input [PTR_WIDTH-1:0] value);
    gray = value ^ (value >> 1);
  endfunction

  function automatic [PTR_WIDTH-1:0] binary(input [PTR_WIDTH-1:0] value);
    binary[PTR_WIDTH-1] = value[PTR_WIDTH-1];
    for (int index = PTR_WIDTH - 2; index >= 0; index--) begin
      binary[index] = binary[index+1] ^ value[index];
    end
  endfunction

  wire [PTR_WIDTH-1:0] wr_ptr = u_fifo.wr_ptr_q;
  wire [PTR_WIDTH-1:0] rd_ptr = u_fifo.rd_ptr_q;
  wire [PTR_WIDTH-1:0] rd_meta_lag = wr_ptr - binary(u_fifo.u_wr_ptr_sync.sync_meta_q);
  wire [PTR_WIDTH-1:0] rd_data_lag = wr_ptr - binary(u_fifo.u_wr_ptr_sync.sync_data_q);
  wire [PTR_WIDTH-1:0] rd_write_lag = wr_ptr - rd_ptr;
  wire [PTR_WIDTH-1:0] wr_meta_lag = rd_ptr - binary(u_fifo.u_rd_ptr_sync.sync_meta_q);
  wire [PTR_WIDTH-1:0] wr_data_lag = rd_ptr - binary(u_fifo.u_rd_ptr_sync.sync_data_q);
  wire [PTR_WIDTH-1:0] wr_rd_lag = wr_ptr - binary(u_fifo.u_rd_ptr_sync.sync_data_q);

  wire [COUNT_WIDTH-1:0] held = written_q - head_index_q;
  wire [COUNT_WIDTH-1:0] track_ahead = track_index_q - head_index_q;
  wire track_live = track_valid_q && !track_discarded_q && !track_taken_q;
  wire both_running = wr_rst_n && rd_rst_n;

  always @* begin
    if (both_running) begin
      // Match the pointers to the numbers and order the synchronizer stages behind the
      // pointers they copy, which guides the proof
      assert (u_fifo.wr_ptr_q == written_q[DEPTH_LOG2:0]);
      assert (u_fifo.wr_gray_q == gray(u_fifo.wr_ptr_q));
      assert (u_fifo.rd_gray_q == gray(u_fifo.rd_ptr_q));
      if (!rd_emptying) begin
        assert (u_fifo.rd_ptr_q == head_index_q[DEPTH_LOG2:0]);
      end
      assert (wr_meta_lag <= wr_data_lag);
      assert (wr_data_lag <= wr_rd_lag);
      assert (wr_rd_lag <= DEPTH);
      assert (rd_meta_lag <= rd_data_lag);
      assert (rd_data_lag <= rd_write_lag);

      // Hold at most DEPTH words, so no word goes into a full FIFO
      if (!rd_emptying) begin
        assert (held <= DEPTH);
      end

      // Keep the head pointer one ahead of the read pointer while a word is presented, and
      // level with it after an emptying, which drops a loaded head word untaken
      if (!rd_emptying) begin
        assert (u_fifo.rd_head_ptr_q == PTR_WIDTH'(rd_ptr + PTR_WIDTH'(rd_valid)));
      end

      // Present a head word only when one is held, and show no word while emptying
      if (rd_valid) begin
        assert (!rd_emptying);
        assert (held != 0);
      end
      if (rd_emptying) begin
        assert (rd_count == 0);
      end

      // Count no word that the read side cannot take, nor free a held entry
      if (!rd_emptying) begin
        assert (rd_count <= held);
        assert (wr_free <= DEPTH - held);
      end

      // Keep a live tracked word ahead of the head until it is taken
      if (track_live && !rd_emptying) begin
        assert (track_ahead < held);
      end

      // Present the tracked word in its turn with its data, so no word is lost,
      // duplicated or moved
      if (rd_valid && track_live && head_index_q == track_index_q) begin
        assert (rd_data == track_data_q);
      end
    end
  end

`ifdef EMPTY_TIME
  // Count rounds from the edge that raises an emptying request. A round ends at a rising
  // edge of rd_clk after at least one rising edge of wr_clk, so it holds at least one edge
  // of each clock and is no longer than a cycle of the slower clock. Clocks that stop
  // end no round, so no fairness is needed.
  localparam integer EMPTY_ROUNDS = 12;

  logic wr_toggle_q = 1'b0;
  logic wr_mark_q = 1'b0;
  logic timing_q;
  logic [3:0] rounds_q;

  always_ff @(posedge wr_clk) begin
    wr_toggle_q <= !wr_toggle_q;
  end

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      wr_mark_q <= 1'b0;
      timing_q  <= 1'b0;
      rounds_q  <= 4'd0;
    end else begin
      wr_mark_q <= wr_toggle_q;
      if (rd_empty_start && !rd_emptying && wr_rst_n) begin
        timing_q <= 1'b1;
        rounds_q <= 4'd0;
      end else if (wr_toggle_q != wr_mark_q && rounds_q != 4'd15) begin
        rounds_q <= rounds_q + 4'd1;
      end
    end
  end

  // Start no emptying while one runs, which would lengthen it
  always @* begin
    if (rd_emptying) begin
      assume (!rd_empty_start);
    end
  end

  // End the emptying within EMPTY_ROUNDS rounds
  always @* begin
    if (both_running && timing_q && rd_emptying) begin
      assert (rounds_q < EMPTY_ROUNDS);
    end
  end
`endif

endmodule
