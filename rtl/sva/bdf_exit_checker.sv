// Exit and run length checker

module bdf_exit_checker #(
    parameter integer NUM_CHAINS    = 32,
    parameter integer NUM_CHANNELS  = 2,
    parameter integer NUM_DOMAINS   = 2,
    parameter integer MAX_CHAIN_LEN = 256
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   cut_test_mode,
    input wire                   rst_req,
    input wire [NUM_DOMAINS-1:0] occ_enable,
    input wire                   rf_abort,
    input wire [            1:0] seq_mode,
    input wire [            3:0] seq_state,
    input wire                   seq_busy,
    input wire                   seq_evt_done,
    input wire                   seq_evt_cfg_error
);

  `include "bdf_defs.vh"

  // One pattern period at DIV = 8 with the longest window, the stop point and the exit steps
  localparam integer ABORT_LIMIT = (MAX_CHAIN_LEN + 4) * 8 + 2 * 128 + 16;

  // A re-run pattern also finishes its raw unload at DIV = 8 before the abort takes effect
  localparam integer RAW_LIMIT = ((NUM_CHAINS + NUM_CHANNELS - 1) / NUM_CHANNELS) *
      (MAX_CHAIN_LEN + 1) * 8;
  localparam integer WAIT_LAST = ABORT_LIMIT + RAW_LIMIT + 1;
  localparam integer WAIT_BITS = $clog2(WAIT_LAST + 1);

  logic [WAIT_BITS-1:0] abort_wait_q;
  logic abort_before_exit;

  // Count the cycles from an ABORT in test mode until the reset request
  // A key in the exit handshake is ignored or is a handshake retry, which waits with
  // rst_req low for as long as rst_ack stays high, so it starts no count.
  assign abort_before_exit = rf_abort && (seq_state < SEQ_EXIT_STOP);

  always_ff @(posedge clk) begin
    if (!rst_n || !seq_busy || !cut_test_mode || rst_req) begin
      abort_wait_q <= '0;
    end else if (abort_before_exit || abort_wait_q != '0) begin
      if (abort_wait_q != WAIT_BITS'(WAIT_LAST)) begin
        abort_wait_q <= abort_wait_q + 1'b1;
      end
    end
  end

  // Clocks stay stopped while the reset request waits in test mode
  exit_clocks_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_req && cut_test_mode |-> occ_enable == '0);

  // An ABORT reaches the reset request within one pattern period
  exit_abort_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_wait_q <= ((seq_mode == MODE_RERUN) ? WAIT_BITS'(ABORT_LIMIT + RAW_LIMIT) :
      WAIT_BITS'(ABORT_LIMIT)));

  // Every run ends with done or a configuration error
  exit_run_reports :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      seq_busy
  ) |-> seq_evt_done || seq_evt_cfg_error);

endmodule
