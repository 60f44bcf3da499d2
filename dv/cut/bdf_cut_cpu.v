// Reference CUT safety CPU

module bdf_cut_cpu #(
    parameter integer STATE_WIDTH = 1281
) (
    input  wire [STATE_WIDTH-1:0] cpu_state_q,
    output wire [STATE_WIDTH-1:0] cpu_state_d,
    input  wire                   test_mode,
    input  wire [            3:0] cpu_ram_x,
    input  wire [           31:0] chirp_status,
    input  wire                   chirp_irq,
    input  wire [           63:0] decim_out,
    input  wire [           31:0] decim_status,
    input  wire                   decim_irq,
    input  wire [            7:0] tp_ctrl_en,
    input  wire [            8:0] tp_obs_en,
    output wire                   cfg_wr_en,
    output wire [            7:0] cfg_wr_addr,
    output wire [           31:0] cfg_wr_data,
    output wire                   cpu_rd_en,
    output wire [            3:0] cpu_rd_addr
);

  `include "bdf_ref_cut_map.vh"

  localparam [1:0] STAGE_FETCH = 2'd0;
  localparam [1:0] STAGE_EXEC = 2'd1;
  localparam [1:0] STAGE_MEM = 2'd2;
  localparam [1:0] STAGE_HALT = 2'd3;

  localparam [5:0] OP_NOP = 6'h00;
  localparam [5:0] OP_ALU = 6'h01;
  localparam [5:0] OP_ADDI = 6'h02;
  localparam [5:0] OP_ANDI = 6'h03;
  localparam [5:0] OP_ORI = 6'h04;
  localparam [5:0] OP_XORI = 6'h05;
  localparam [5:0] OP_LUI = 6'h06;
  localparam [5:0] OP_SLTI = 6'h07;
  localparam [5:0] OP_LD = 6'h08;
  localparam [5:0] OP_ST = 6'h09;
  localparam [5:0] OP_BEQ = 6'h0a;
  localparam [5:0] OP_BNE = 6'h0b;
  localparam [5:0] OP_BLT = 6'h0c;
  localparam [5:0] OP_BGEU = 6'h0d;
  localparam [5:0] OP_JAL = 6'h0e;
  localparam [5:0] OP_JR = 6'h0f;
  localparam [5:0] OP_CRC = 6'h10;
  localparam [5:0] OP_KEY = 6'h11;
  localparam [5:0] OP_SAFE = 6'h12;
  localparam [5:0] OP_RETI = 6'h13;
  localparam [5:0] OP_HALT = 6'h3f;

  // Hold enable control points, register file groups first
  localparam integer REG_GROUPS = 8;
  localparam integer LOAD_FLAGS = 8;
  localparam integer LOAD_TIMER_CMP = 9;
  localparam integer LOAD_IRQ_EN = 10;
  localparam integer LOAD_SAFETY = 11;
  localparam integer LOAD_RDATA = 12;
  localparam integer LOAD_UNLOCK = 13;
  localparam integer LOAD_CRC = 14;

  localparam [11:0] IRQ_VECTOR = 12'h010;
  localparam [31:0] UNLOCK_KEY = 32'hC0DE5AFE;

  // State fields
  wire [               11:0] pc_q;
  wire [               31:0] ir_q;
  wire [                1:0] stage_q;
  wire [          32*32-1:0] regs_q;
  wire [                3:0] flags_q;
  wire [               31:0] timer_q;
  wire [               31:0] timer_cmp_q;
  wire [                7:0] irq_pend_q;
  wire [                7:0] irq_en_q;
  wire [               11:0] epc_q;
  wire                       irq_active_q;
  wire [               31:0] crc_q;
  wire                       unlock_q;
  wire [               15:0] safety_q;
  wire [               31:0] rdata_q;
  wire [                7:0] cp_q;
  wire [CPU_LOAD_POINTS-1:0] load_cp_q;
  // Observe cells are read only through the scan chains
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                4:0] obs_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                3:0] ram_q;
  wire                       ram_par_q;

  reg  [               11:0] pc_d;
  reg  [               31:0] ir_d;
  reg  [                1:0] stage_d;
  reg  [          32*32-1:0] regs_d;
  reg  [                3:0] flags_d;
  reg  [               31:0] timer_d;
  reg  [               31:0] timer_cmp_d;
  reg  [                7:0] irq_pend_d;
  reg  [                7:0] irq_en_d;
  reg  [               11:0] epc_d;
  reg                        irq_active_d;
  reg  [               31:0] crc_d;
  reg                        unlock_d;
  reg  [               15:0] safety_d;
  reg  [               31:0] rdata_d;
  wire [                7:0] cp_d;
  wire [CPU_LOAD_POINTS-1:0] load_cp_d;
  wire [                4:0] obs_d;
  wire [                3:0] ram_d;
  wire                       ram_par_d;

  // The RAM read register is the last part of the domain, so its X lands
  // at the tail of a chain.
  assign {ram_par_q, ram_q, obs_q, cp_q, load_cp_q, rdata_q, safety_q, unlock_q, crc_q,
          irq_active_q, epc_q, irq_en_q, irq_pend_q, timer_cmp_q, timer_q, flags_q, regs_q,
          stage_q, ir_q, pc_q} = cpu_state_q;

  assign cpu_state_d = {
    ram_par_d,
    ram_d,
    obs_d,
    cp_d,
    load_cp_d,
    rdata_d,
    safety_d,
    unlock_d,
    crc_d,
    irq_active_d,
    epc_d,
    irq_en_d,
    irq_pend_d,
    timer_cmp_d,
    timer_d,
    flags_d,
    regs_d,
    stage_d,
    ir_d,
    pc_d
  };

  // Read the program ROM
  function [31:0] rom_word;
    input [4:0] address;
    begin
      case (address)
        5'd0: rom_word = 32'h18200010;  // r1 = profile 0 start
        5'd1: rom_word = 32'h24200000;  // profile 0 start
        5'd2: rom_word = 32'h08400400;  // r2 = step
        5'd3: rom_word = 32'h24400001;  // profile 0 step
        5'd4: rom_word = 32'h086000ff;  // r3 = ramp length
        5'd5: rom_word = 32'h24600002;  // profile 0 length
        5'd6: rom_word = 32'h08800020;  // r4 = idle
        5'd7: rom_word = 32'h24800003;  // profile 0 idle
        5'd8: rom_word = 32'h08a0003f;  // r5 = channels on
        5'd9: rom_word = 32'h24a00080;  // decimation control
        5'd10: rom_word = 32'h08c00001;  // r6 = enable
        5'd11: rom_word = 32'h24c00020;  // chirp control
        5'd12: rom_word = 32'h08e000ff;  // r7 = irq mask
        5'd13: rom_word = 32'h24e000c2;  // irq enable
        5'd14: rom_word = 32'hfc000000;  // wait for irq
        5'd16: rom_word = 32'h21000001;  // irq: channel 0 sample
        5'd17: rom_word = 32'h40080000;  // fold into crc
        5'd18: rom_word = 32'h21200005;  // decimation status
        5'd19: rom_word = 32'h19405a5a;  // watchdog key
        5'd20: rom_word = 32'h114ac3c3;
        5'd21: rom_word = 32'h25400026;  // kick watchdog
        5'd22: rom_word = 32'h096b0001;  // irq count
        5'd23: rom_word = 32'h2d6c0001;  // skip unless frame end
        5'd24: rom_word = 32'h24000020;  // stop chirps
        5'd25: rom_word = 32'h24e000c0;  // ack irqs
        5'd26: rom_word = 32'h4c000000;  // return
        5'd31: rom_word = 32'hfc000000;
        default: rom_word = 32'h00000000;
      endcase
    end
  endfunction

  // Fold one word into the CRC-32
  function [31:0] crc32_word;
    input [31:0] crc;
    input [31:0] data;
    integer index;
    reg feedback;
    begin
      crc32_word = crc;
      for (index = 31; index >= 0; index = index - 1) begin
        feedback   = crc32_word[31] ^ data[index];
        crc32_word = {crc32_word[30:0], 1'b0} ^ (feedback ? 32'h04C11DB7 : 32'h00000000);
      end
    end
  endfunction

  // Decode the instruction
  wire [                5:0] opcode = ir_q[31:26];
  wire [                4:0] rd = ir_q[25:21];
  wire [                4:0] rs1 = ir_q[20:16];
  wire [                4:0] rs2 = ir_q[15:11];
  wire [               15:0] imm = ir_q[15:0];
  wire [               31:0] imm_sext = {{16{imm[15]}}, imm};
  wire                       exec = (stage_q == STAGE_EXEC);
  wire [                7:0] cp_force = tp_ctrl_en & cp_q;

  // Share the enables among the hold enable points, point k on enable k mod 8
  wire [CPU_LOAD_POINTS-1:0] load_force = load_cp_q & {tp_ctrl_en[6:0], tp_ctrl_en};

  // Read the register file
  wire [               31:0] rd_val = regs_q[rd*32+:32];
  wire [               31:0] rs1_val = regs_q[rs1*32+:32];
  wire [               31:0] rs2_val = regs_q[rs2*32+:32];

  // Select ALU operands
  reg  [               31:0] alu_b;
  reg  [                3:0] alu_op;
  reg                        alu_write;
  always @(*) begin
    alu_b     = imm_sext;
    alu_op    = ALU_ADD;
    alu_write = 1'b1;
    case (opcode)
      OP_ALU: begin
        alu_b  = rs2_val;
        alu_op = ir_q[3:0];
      end
      OP_ADDI: alu_op = ALU_ADD;
      OP_ANDI: begin
        alu_b  = {16'd0, imm};
        alu_op = ALU_AND;
      end
      OP_ORI: begin
        alu_b  = {16'd0, imm};
        alu_op = ALU_OR;
      end
      OP_XORI: begin
        alu_b  = {16'd0, imm};
        alu_op = ALU_XOR;
      end
      OP_LUI: begin
        alu_b  = {imm, 16'd0};
        alu_op = ALU_PASS;
      end
      OP_SLTI: alu_op = ALU_SLT;
      default: alu_write = 1'b0;
    endcase
  end

  wire [31:0] alu_result;
  wire        alu_carry;
  wire        alu_overflow;
  wire        alu_observe;

  bdf_cut_alu u_alu (
      .alu_a          (rs1_val),
      .alu_b          (alu_b),
      .alu_op         (alu_op),
      .alu_carry_force(cp_force[5]),
      .alu_result     (alu_result),
      .alu_carry      (alu_carry),
      .alu_overflow   (alu_overflow),
      .alu_observe    (alu_observe)
  );

  // Compare, add the address and read peripherals
  wire        branch_equal = (rd_val == rs1_val) | cp_force[0];
  wire        branch_less = $signed(rd_val) < $signed(rs1_val);
  wire        branch_less_u = rd_val < rs1_val;
  // The peripheral address space is eight bits wide
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] mem_addr = rs1_val + imm_sext;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        timer_hit = (timer_q == timer_cmp_q) | cp_force[1];
  wire        key_match = (rs1_val == UNLOCK_KEY) | cp_force[2];
  wire        crc_zero = (crc_q == 32'd0) | cp_force[4];
  wire        irq_take = ((|(irq_pend_q & irq_en_q)) & ~irq_active_q) | cp_force[3];
  wire        is_store = (exec & (opcode == OP_ST)) | cp_force[7];
  wire        own_store = is_store & (mem_addr[7:6] == CFG_PAGE_CPU);
  wire [11:0] branch_target = pc_q + imm[11:0];
  wire [31:0] crc_next = crc32_word(crc_q, rs1_val);

  // RAM read data is unknown in test, so it is blocked before any use.
  wire [ 3:0] ram_safe = ram_q & {4{~test_mode}};
  wire        ram_par_safe = ram_par_q & ~test_mode;

  reg  [31:0] periph_read;
  always @(*) begin
    case (mem_addr[3:0])
      4'd0: periph_read = chirp_status;
      4'd1: periph_read = {16'd0, decim_out[15:0]};
      4'd2: periph_read = {16'd0, decim_out[31:16]};
      4'd3: periph_read = {16'd0, decim_out[47:32]};
      4'd4: periph_read = {16'd0, decim_out[63:48]};
      4'd5: periph_read = decim_status;
      4'd6: periph_read = timer_q;
      4'd7: periph_read = crc_q;
      4'd8: periph_read = {28'd0, ram_safe};
      4'd9:
      periph_read = {1'b0, ram_par_safe, safety_q, flags_q, unlock_q, irq_active_q, irq_pend_q};
      default: periph_read = 32'd0;
    endcase
  end

  // Step fetch, execute and write back
  reg        reg_write;
  reg [ 4:0] reg_addr;
  reg [31:0] reg_data;
  always @(*) begin
    pc_d         = pc_q;
    ir_d         = ir_q;
    stage_d      = stage_q;
    flags_d      = flags_q;
    epc_d        = epc_q;
    irq_active_d = irq_active_q;
    crc_d        = crc_q;
    unlock_d     = unlock_q;
    safety_d     = safety_q;
    rdata_d      = rdata_q;
    reg_write    = 1'b0;
    reg_addr     = rd;
    reg_data     = alu_result;

    case (stage_q)
      STAGE_FETCH, STAGE_HALT: begin
        if (irq_take) begin
          epc_d        = pc_q;
          pc_d         = IRQ_VECTOR;
          irq_active_d = 1'b1;
          stage_d      = STAGE_FETCH;
        end else if (stage_q == STAGE_FETCH) begin
          ir_d    = rom_word(pc_q[4:0]);
          pc_d    = pc_q + 12'd1;
          stage_d = STAGE_EXEC;
        end
      end
      STAGE_EXEC: begin
        stage_d = STAGE_FETCH;
        if (alu_write) begin
          reg_write = 1'b1;
          flags_d   = {alu_result == 32'd0, alu_result[31], alu_carry, alu_overflow};
        end
        case (opcode)
          OP_NOP, OP_ALU, OP_ADDI, OP_ANDI, OP_ORI, OP_XORI, OP_LUI, OP_SLTI, OP_ST: ;
          OP_LD: begin
            rdata_d = periph_read;
            stage_d = STAGE_MEM;
          end
          OP_BEQ: if (branch_equal) pc_d = branch_target;
          OP_BNE: if (!branch_equal) pc_d = branch_target;
          OP_BLT: if (branch_less) pc_d = branch_target;
          OP_BGEU: if (!branch_less_u) pc_d = branch_target;
          OP_JAL: begin
            reg_write = 1'b1;
            reg_data  = {20'd0, pc_q};
            pc_d      = imm[11:0];
          end
          OP_JR: pc_d = rs1_val[11:0];
          OP_CRC: crc_d = crc_next;
          OP_KEY: unlock_d = key_match;
          OP_SAFE: begin
            if (unlock_q) begin
              safety_d = rs1_val[15:0];
            end
            unlock_d = 1'b0;
          end
          OP_RETI: begin
            pc_d         = epc_q;
            irq_active_d = 1'b0;
          end
          OP_HALT: stage_d = STAGE_HALT;
          default: ;
        endcase
      end
      default: begin
        reg_write = 1'b1;
        reg_data  = rdata_q;
        stage_d   = STAGE_FETCH;
      end
    endcase

    // Force the hold enables
    if (load_force[LOAD_FLAGS]) begin
      flags_d = {alu_result == 32'd0, alu_result[31], alu_carry, alu_overflow};
    end
    if (load_force[LOAD_SAFETY]) begin
      safety_d = rs1_val[15:0];
    end
    if (load_force[LOAD_RDATA]) begin
      rdata_d = periph_read;
    end
    if (load_force[LOAD_UNLOCK]) begin
      unlock_d = key_match;
    end
    if (load_force[LOAD_CRC]) begin
      crc_d = crc_next;
    end

    // Fold in the XOR observe points
    pc_d[0]    = pc_d[0] ^ (tp_obs_en[7] & (^(irq_pend_q & irq_en_q)));
    flags_d[0] = flags_d[0] ^ (tp_obs_en[6] & (^periph_read));
    crc_d[0]   = crc_d[0] ^ (tp_obs_en[8] & (^mem_addr[7:0]));
  end

  // Write the register file, or force writes
  integer reg_index;
  always @(*) begin
    regs_d = regs_q;
    if (reg_write || cp_force[6]) begin
      regs_d[reg_addr*32+:32] = reg_data;
    end
    for (reg_index = 0; reg_index < 32; reg_index = reg_index + 1) begin
      if (load_force[reg_index%REG_GROUPS]) begin
        regs_d[reg_index*32+:32] = reg_data;
      end
    end
  end

  // Update timer, interrupts and own registers
  wire illegal = exec & ~(opcode <= OP_RETI || opcode == OP_HALT);
  always @(*) begin
    timer_d     = timer_q + 32'd1;
    timer_d[0]  = timer_d[0] ^ (tp_obs_en[5] & (^alu_result));
    timer_cmp_d = timer_cmp_q;
    irq_en_d    = irq_en_q;
    irq_pend_d  = irq_pend_q | {illegal, 3'd0, crc_zero, decim_irq, chirp_irq, timer_hit};
    if (own_store) begin
      case (mem_addr[5:0])
        CFG_CPU_IRQ_ACK: irq_pend_d = irq_pend_q & ~rd_val[7:0];
        CFG_CPU_TIMER_CMP: timer_cmp_d = rd_val;
        CFG_CPU_IRQ_EN: irq_en_d = rd_val[7:0];
        default: ;
      endcase
    end
    if (load_force[LOAD_TIMER_CMP]) begin
      timer_cmp_d = rd_val;
    end
    if (load_force[LOAD_IRQ_EN]) begin
      irq_en_d = rd_val[7:0];
    end
  end

  // Load test point cells and RAM read data
  assign cp_d = cp_q;
  assign load_cp_d = load_cp_q;
  assign obs_d = tp_obs_en[4:0] & {
    ^crc_next,
    alu_observe,
    rs1_val[7:0] == UNLOCK_KEY[7:0],
    ^(timer_q ^ timer_cmp_q),
    ^(rd_val ^ rs1_val)
  };
  assign ram_d = cpu_ram_x;
  assign ram_par_d = ^cpu_ram_x;

  // Drive the other domains
  assign cfg_wr_en = is_store;
  assign cfg_wr_addr = mem_addr[7:0];
  assign cfg_wr_data = rd_val;
  assign cpu_rd_en = exec & (opcode == OP_LD);
  assign cpu_rd_addr = mem_addr[3:0];

endmodule
