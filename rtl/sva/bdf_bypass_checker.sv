// Raw unload checker

module bdf_bypass_checker #(
    parameter integer NUM_CHAINS    = 32,
    parameter integer MAX_CHAIN_LEN = 256,
    parameter integer NUM_CHANNELS  = 2,
    parameter integer PRPG_WIDTH    = 32,
    parameter integer MISR_WIDTH    = 32
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire [             1:0] seq_mode,
    input wire [             1:0] seq_div_sel,
    input wire                    shift_slice,
    input wire                    shift_raw_slice,
    input wire                    shift_raw_first,
    input wire                    shift_raw_end,
    input wire                    shift_done,
    input wire                    ssn_stream,
    input wire                    shift_raw_wait,
    input wire                    chan_strobe,
    input wire [NUM_CHANNELS-1:0] chan_out,
    input wire [  PRPG_WIDTH-1:0] prpg_ring,
    input wire [  PRPG_WIDTH-1:0] prpg_toggle,
    input wire                    cmp_misr_valid,
    input wire                    diag_misr_clear,
    input wire [  MISR_WIDTH-1:0] misr_state
);

  `include "bdf_defs.vh"

  localparam integer RAW_PERIODS = ((NUM_CHAINS + NUM_CHANNELS - 1) / NUM_CHANNELS) *
      (MAX_CHAIN_LEN + 1);

  localparam [31:0] PERIOD_MAX = 32'hFFFF_FFFF;

  logic [3:0] div;

  always_comb begin
    case (seq_div_sel)
      DIV_SEL_2: div = 4'd2;
      DIV_SEL_4: div = 4'd4;
      default:   div = 4'd8;
    endcase
  end

  // Track the raw unload from its first slice edge to its end edge, or to the end of the
  // session when a stream abort cuts it in a wait
  logic raw_active_q;
  logic [31:0] raw_count_q;
  logic [31:0] raw_period_q;
  logic raw_waited_q;
  logic raw_wait_cycle;

  assign raw_wait_cycle = ssn_stream && shift_raw_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raw_active_q <= 1'b0;
      raw_count_q  <= 32'd0;
      raw_period_q <= 32'd0;
      raw_waited_q <= 1'b0;
    end else begin
      if (shift_raw_slice) begin
        raw_active_q <= 1'b1;
      end else if (shift_raw_end || shift_done) begin
        raw_active_q <= 1'b0;
      end

      if (shift_raw_slice && shift_raw_first) begin
        raw_count_q <= 32'd1;
      end else if (shift_raw_slice) begin
        raw_count_q <= raw_count_q + 32'd1;
      end

      // Count the cycles since the last raw slice, leaving out those in which a streamed raw
      // unload waits for a free transmit entry. A wait is only flagged, because it lasts as
      // long as the tester keeps the FIFO full.
      if (shift_raw_slice) begin
        raw_period_q <= 32'd1;
        raw_waited_q <= 1'b0;
      end else begin
        if (!raw_wait_cycle && raw_period_q != PERIOD_MAX) begin
          raw_period_q <= raw_period_q + 32'd1;
        end
        if (raw_wait_cycle) begin
          raw_waited_q <= 1'b1;
        end
      end
    end
  end

  // chan_out is low outside raw unloads
  chan_out_low_outside_raw :
  assert property (@(posedge clk) disable iff (!rst_n) !raw_active_q |-> chan_out == '0);

  // Channels without a group stay low
  generate
    if (NUM_CHANNELS > NUM_CHAINS) begin : g_idle_channels
      chan_out_idle_low :
      assert property (@(posedge clk) disable iff (!rst_n)
          chan_out[NUM_CHANNELS-1:NUM_CHAINS] == '0);
    end
  endgenerate

  // A raw unload has U slices, one per shift period, and ends one period after the last
  raw_starts_with_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_raw_slice && !raw_active_q |-> shift_raw_first);

  // In stream mode a period stretches by the cycles that its raw unload waits
  raw_slice_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_raw_slice && !shift_raw_first |-> raw_period_q == 32'(div));

  raw_wait_in_stream :
  assert property (@(posedge clk) disable iff (!rst_n) shift_raw_wait |-> ssn_stream);

  raw_end_after_last_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_raw_end |-> raw_active_q && raw_count_q == 32'(RAW_PERIODS) &&
      raw_period_q == 32'(div) && !raw_waited_q);

  raw_not_past_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_raw_slice |-> shift_raw_first || raw_count_q < 32'(RAW_PERIODS));

  // One chan_strobe per raw slice, in the cycle after its edge
  chan_strobe_once_per_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_mode == MODE_RERUN && chan_strobe |-> $past(
      shift_raw_slice
  ) && !$past(
      chan_strobe
  ));

  // The ring and the toggle LFSR hold through the raw unload
  ring_holds_in_raw_unload :
  assert property (@(posedge clk) disable iff (!rst_n)
      raw_active_q && !shift_raw_end && !shift_slice |=> $stable(
      prpg_ring
  ) && $stable(
      prpg_toggle
  ));

  // The MISR never steps in a re-run session
  misr_idle_in_rerun :
  assert property (@(posedge clk) disable iff (!rst_n) seq_mode == MODE_RERUN |-> !cmp_misr_valid);

  misr_holds_in_rerun :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_mode == MODE_RERUN && !diag_misr_clear |=> $stable(
      misr_state
  ));

endmodule
