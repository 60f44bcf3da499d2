// Reference CUT ALU

module bdf_cut_alu (
    input  wire [31:0] alu_a,
    input  wire [31:0] alu_b,
    input  wire [ 3:0] alu_op,
    input  wire        alu_carry_force,
    output reg  [31:0] alu_result,
    output wire        alu_carry,
    output wire        alu_overflow,
    output wire        alu_observe
);

  `include "bdf_ref_cut_map.vh"

  // Add or subtract
  wire        subtract = (alu_op == ALU_SUB) | (alu_op == ALU_SLT) | (alu_op == ALU_SLTU);
  wire [31:0] addend = subtract ? ~alu_b : alu_b;
  wire [32:0] sum = {1'b0, alu_a} + {1'b0, addend} + {32'd0, subtract | alu_carry_force};
  wire        signed_less = (alu_a[31] ^ alu_b[31]) ? alu_a[31] : sum[31];
  wire        unsigned_less = ~sum[32];

  // Shift
  wire [ 4:0] shift_amount = alu_b[4:0];
  wire [31:0] shift_left = alu_a << shift_amount;
  wire [31:0] shift_right = alu_a >> shift_amount;
  wire [31:0] shift_arith = $signed(alu_a) >>> shift_amount;

  // Multiply the low halves
  wire [31:0] product = alu_a[15:0] * alu_b[15:0];

  always @(*) begin
    case (alu_op)
      ALU_ADD:  alu_result = sum[31:0];
      ALU_SUB:  alu_result = sum[31:0];
      ALU_AND:  alu_result = alu_a & alu_b;
      ALU_OR:   alu_result = alu_a | alu_b;
      ALU_XOR:  alu_result = alu_a ^ alu_b;
      ALU_SLL:  alu_result = shift_left;
      ALU_SRL:  alu_result = shift_right;
      ALU_SRA:  alu_result = shift_arith;
      ALU_SLT:  alu_result = {31'd0, signed_less};
      ALU_SLTU: alu_result = {31'd0, unsigned_less};
      ALU_MUL:  alu_result = product;
      ALU_NOR:  alu_result = ~(alu_a | alu_b);
      ALU_PASS: alu_result = alu_b;
      default:  alu_result = sum[31:0];
    endcase
  end

  assign alu_carry = sum[32];
  assign alu_overflow = (alu_a[31] ^ sum[31]) & ~(alu_a[31] ^ addend[31]);
  assign alu_observe = ^product[31:16];

endmodule
