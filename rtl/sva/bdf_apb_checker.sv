// APB slave checks

module bdf_apb_checker #(
    parameter integer CPU_IN_CUT = 0
) (
    input wire        clk,
    input wire        rst_n,
    input wire        PSEL,
    input wire        PENABLE,
    input wire        PWRITE,
    input wire [15:0] PADDR,
    input wire [31:0] PWDATA,
    input wire [ 3:0] PSTRB,
    input wire        PREADY,
    input wire [31:0] PRDATA,
    input wire        PSLVERR,
    input wire        seq_test_mode
);

  `include "bdf_regmap.vh"

  localparam [2:0] MAX_WAIT_STATES = 3'd4;
  localparam integer MAX_GOLDEN_DEPTH = 1024;
  localparam [15:0] GOLDEN_LIMIT = RM_GOLDEN_BASE + MAX_GOLDEN_DEPTH[15:0] * RM_GOLDEN_STRIDE;

  wire setup = PSEL && !PENABLE;
  wire access = PSEL && PENABLE;
  wire hidden = (CPU_IN_CUT != 0) && seq_test_mode;
  wire golden = PADDR >= RM_GOLDEN_BASE && PADDR < GOLDEN_LIMIT;
  wire [52:0] request = {PWRITE, PADDR, PWDATA, PSTRB};
  wire request_unknown = $isunknown(PSEL) || (PSEL && $isunknown({PENABLE, PWRITE, PADDR}));
  wire response_unknown = $isunknown(PREADY) || (PREADY && $isunknown(PSLVERR));

  // Count the wait states of the access in progress, with a synchronous reset because
  // the reset check below samples rst_n on the clock
  reg [2:0] wait_states;
  always @(posedge clk) begin
    if (!rst_n) begin
      wait_states <= 3'd0;
    end else if (access && !PREADY) begin
      wait_states <= wait_states + 3'd1;
    end else begin
      wait_states <= 3'd0;
    end
  end

  // Response held low in reset
  reset_quiet :
  assert property (@(posedge clk) disable iff (rst_n) !PREADY && !PSLVERR && PRDATA == 32'd0);

  // Response rules
  error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) PSLVERR |-> PREADY);

  ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) PREADY |-> access);

  rdata_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(access && PREADY && !PWRITE) |-> PRDATA == 32'd0);

  response_known :
  assert property (@(posedge clk) disable iff (!rst_n) !response_unknown);

  // Wait states
  first_cycle_waits :
  assert property (@(posedge clk) disable iff (!rst_n) setup && !hidden ##1 !hidden |-> !PREADY);

  register_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      setup && !golden && !hidden ##1 !hidden |-> !PREADY ##1 PREADY);

  // An access phase that began in reset is refused in the first cycle after it
  reset_access_refused :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      rst_n
  ) && access |-> PREADY && PSLVERR && PRDATA == 32'd0);

  // Fixed answer to a CPU inside the CUT
  hidden_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && hidden |-> PREADY && !PSLVERR && PRDATA == 32'd0);

  wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !PREADY |-> wait_states < MAX_WAIT_STATES);

  // Master rules, checked rather than assumed
  enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) PENABLE |-> PSEL);

  setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access);

  request_known :
  assert property (@(posedge clk) disable iff (!rst_n) !request_unknown);

  stable_into_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> $stable(request));

  stable_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) access && !PREADY |=> access && $stable(
      request
  ));

  enable_drops_after_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) access && PREADY |=> !PENABLE);

endmodule
