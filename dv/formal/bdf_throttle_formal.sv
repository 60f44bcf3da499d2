// Throttle proof wrapper

module bdf_throttle_formal #(
    parameter integer TEMP_WIDTH = 6
) (
    input logic                  clk,
    input logic [TEMP_WIDTH-1:0] mon_temp_code,
    input logic                  mon_temp_toggle,
    input logic                  mon_vdd_warn,
    input logic                  rf_thr_enable,
    input logic [           1:0] rf_thr_supply_level,
    input logic [           7:0] rf_thr_max_age,
    input logic [TEMP_WIDTH-1:0] rf_thr_th_1,
    input logic [TEMP_WIDTH-1:0] rf_thr_th_2,
    input logic [TEMP_WIDTH-1:0] rf_thr_th_3,
    input logic [TEMP_WIDTH-1:0] rf_thr_th_crit,
    input logic [TEMP_WIDTH-1:0] rf_thr_hyst,
    input logic [          15:0] rf_thr_supply_hold,
    input logic                  seq_run_start,
    input logic                  seq_thr_run,
    input logic                  shift_thr_wait
);

  // Hold reset for the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic [TEMP_WIDTH-1:0] thr_code;
  logic [           2:0] thr_flags;
  logic                  thr_critical;
  logic                  thr_warn;
  logic                  thr_supply_on;
  logic                  thr_valid;
  logic                  thr_stale;
  logic [           1:0] thr_level;
  logic [           1:0] thr_level_next;
  logic                  thr_crit_req;
  logic [           1:0] thr_max_level;
  logic                  thr_throttled;
  logic [          31:0] thr_added;

  bdf_throttle #(.TEMP_WIDTH(TEMP_WIDTH)) u_throttle (.*);

  // Wait cycles come only in a throttled run, which needs the enable and never meets START
  always @(posedge clk) begin
    assume (!shift_thr_wait || seq_thr_run);
    assume (!seq_thr_run || rf_thr_enable);
    assume (!(seq_run_start && seq_thr_run));
  end

  // Values of the previous cycle
  logic        started_q = 1'b0;
  logic        run_start_q;
  logic        wait_q;
  logic        thr_run_q;
  logic [ 1:0] level_q;
  logic [ 1:0] level_next_q;
  logic [ 1:0] max_level_q;
  logic        throttled_q;
  logic [31:0] added_q;

  always_ff @(posedge clk) begin
    started_q    <= rst_n;
    run_start_q  <= seq_run_start;
    wait_q       <= shift_thr_wait;
    thr_run_q    <= seq_thr_run;
    level_q      <= thr_level;
    level_next_q <= thr_level_next;
    max_level_q  <= thr_max_level;
    throttled_q  <= thr_throttled;
    added_q      <= thr_added;
  end

`ifdef COUNTERS
  always @(posedge clk) begin
    if (!started_q) begin
      // Counters of the run start from zero after rst_n
      if (rst_n) begin
        assert (thr_added == 32'd0 && !thr_throttled && thr_max_level == 2'd0);
      end
    end else if (run_start_q) begin
      // START clears them
      assert (thr_added == 32'd0 && !thr_throttled && thr_max_level == 2'd0);
    end else begin
      // Each wait cycle adds one, and the count stays at all ones once it gets there
      if (wait_q) begin
        assert (thr_added == ((added_q == 32'hFFFFFFFF) ? added_q : added_q + 32'd1));
        assert (thr_throttled);
      end else begin
        assert (thr_added == added_q);
        assert (thr_throttled == throttled_q);
      end

      // The level in force is the level read ahead one cycle before
      assert (thr_level == level_next_q);

      // The highest level takes the level of every cycle of a throttled run
      assert (thr_max_level == ((thr_run_q && level_q > max_level_q) ? level_q : max_level_q));
    end
  end
`endif

`ifdef TAKE
  // Toggle levels taken at the last four edges, newest first, the code taken at the last
  // edge, and the edges taken since the release, saturating at 7
  logic [           3:0] toggle_history_q;
  logic [TEMP_WIDTH-1:0] code_in_q;
  logic [TEMP_WIDTH-1:0] code_q;
  logic                  valid_q;
  logic [           2:0] live_edges_q = 3'd0;
  logic                  checked_q = 1'b0;
  logic                  take_due;

  always_ff @(posedge clk) begin
    toggle_history_q <= {toggle_history_q[2:0], mon_temp_toggle};
    code_in_q        <= mon_temp_code;
    code_q           <= thr_code;
    valid_q          <= thr_valid;
    checked_q        <= 1'b1;
    if (!rst_n) begin
      live_edges_q <= 3'd0;
    end else if (live_edges_q != 3'd7) begin
      live_edges_q <= live_edges_q + 3'd1;
    end
  end

  // A code is due two edges after the first synchronizer flop took a new level, when the
  // level before it was taken after the release too. The level taken at the first edge
  // after the release is the starting copy and takes no code.
  assign take_due = (live_edges_q >= 3'd4) && (toggle_history_q[2] != toggle_history_q[3]);

  always @(posedge clk) begin
    if (checked_q) begin
      if (take_due) begin
        assert (thr_valid && thr_code == code_in_q);
      end else begin
        assert (thr_valid == valid_q && thr_code == code_q);
      end
    end
  end
`endif

endmodule
