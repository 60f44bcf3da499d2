// Memory BIST command bus checker

module bdf_mbist_bus_checker #(
    parameter integer NUM_MEMS         = 4,
    parameter integer MBIST_ADDR_WIDTH = 12
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        mb_active,
    input wire [                 2:0] mbist_cmd_op,
    input wire [MBIST_ADDR_WIDTH-1:0] mbist_cmd_addr,
    input wire                        mbist_cmd_data,
    input wire [                 1:0] mbist_cmd_background,
    input wire [                 2:0] mbist_cmd_element,
    input wire                        mbist_cmd_pass,
    input wire                        mbist_cmd_repair,
    input wire [        NUM_MEMS-1:0] mbist_mem_sel,
    input wire                        mbist_chain_si
);

  `include "bdf_mbist_defs.vh"

  logic op_nop;
  logic op_access;
  logic op_chain;
  logic fields_zero;

  assign op_nop = (mbist_cmd_op == MB_OP_NOP);
  assign op_access = (mbist_cmd_op == MB_OP_READ) || (mbist_cmd_op == MB_OP_WRITE);
  assign op_chain = (mbist_cmd_op == MB_OP_CAPTURE) || (mbist_cmd_op == MB_OP_SHIFT) ||
      (mbist_cmd_op == MB_OP_UPDATE);
  assign fields_zero = (mbist_cmd_addr == '0) && !mbist_cmd_data &&
      (mbist_cmd_background == '0) && (mbist_cmd_element == '0) && !mbist_cmd_pass &&
      !mbist_cmd_repair;

  // Track the open pass and the chain phase of the session on the ports
  logic pass_open_q;
  logic pass_verify_q;
  logic pass_repair_q;
  logic chain_phase_q;
  logic shift_past_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_open_q   <= 1'b0;
      pass_verify_q <= 1'b0;
      pass_repair_q <= 1'b0;
      chain_phase_q <= 1'b0;
      shift_past_q  <= 1'b0;
    end else begin
      shift_past_q <= (mbist_cmd_op == MB_OP_SHIFT);
      if (!mb_active) begin
        pass_open_q   <= 1'b0;
        chain_phase_q <= 1'b0;
      end else if (mbist_cmd_op == MB_OP_PASS_START) begin
        pass_open_q   <= 1'b1;
        pass_verify_q <= mbist_cmd_pass;
        pass_repair_q <= mbist_cmd_repair;
      end else if (mbist_cmd_op == MB_OP_PASS_END) begin
        pass_open_q <= 1'b0;
      end else if (op_chain) begin
        chain_phase_q <= 1'b1;
      end
    end
  end

  // Every field is zero on a NOP
  mb_nop_fields_zero :
  assert property (@(posedge clk) disable iff (!rst_n) op_nop |-> fields_zero);

  // Nothing on the bus and no memory set outside a session
  mb_quiet_when_inactive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mb_active |-> op_nop && (mbist_mem_sel == '0));

  // Reads and writes only inside a pass, with the fields of its PASS_START
  mb_access_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) op_access |-> pass_open_q);

  mb_access_pass_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_access |-> mbist_cmd_pass == pass_verify_q && mbist_cmd_repair == pass_repair_q);

  // Passes neither nest nor end twice
  mb_pass_start_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbist_cmd_op == MB_OP_PASS_START |-> !pass_open_q && !chain_phase_q);

  mb_pass_end_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbist_cmd_op == MB_OP_PASS_END |-> pass_open_q && mbist_cmd_pass == pass_verify_q &&
      mbist_cmd_repair == pass_repair_q);

  // Repair is set in test passes only
  mb_repair_in_test_pass :
  assert property (@(posedge clk) disable iff (!rst_n) mbist_cmd_repair |-> !mbist_cmd_pass);

  // CAPTURE, SHIFT and UPDATE only in the chain phase, after every pass
  mb_chain_outside_pass :
  assert property (@(posedge clk) disable iff (!rst_n) op_chain |-> !pass_open_q);

  mb_no_access_after_chain :
  assert property (@(posedge clk) disable iff (!rst_n) op_access |-> !chain_phase_q);

  // Chain data only in the cycle after a SHIFT
  mb_chain_si_after_shift :
  assert property (@(posedge clk) disable iff (!rst_n) mbist_chain_si |-> shift_past_q);

endmodule
