// Memory BIST command bus order proof wrapper

module bdf_mbist_bus_formal (
    input logic        clk,
    input logic        seq_mb_start,
    input logic        seq_mb_abort,
    input logic [ 1:0] rf_sess_mem_mode,
    input logic [ 3:0] rf_sess_mem_algorithm,
    input logic [ 3:0] rf_sess_mem_backgrounds,
    input logic [15:0] rf_sess_mem_set,
    input logic [31:0] rf_win_rdata,
    input logic        mbist_chain_so
);

  `include "bdf_mbist_defs.vh"

  // One memory of 16 words behind two bus stages, so a whole session stays short
  localparam integer NUM_MEMS = 1;
  localparam integer NUM_DOMAINS = 1;
  localparam integer MBIST_ADDR_WIDTH = 4;
  localparam integer MBIST_PIPE = 2;

  // Hold reset for the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Design under proof, every input free in every cycle
  logic                        mb_active;
  logic [     NUM_DOMAINS-1:0] mb_domains_run;
  logic                        mb_done;
  logic                        mb_res_fail;
  logic                        mb_res_repaired;
  logic [                 3:0] mb_win_rd_index;
  logic [                 2:0] mb_win_rd_word;
  logic                        mb_win_we;
  logic [                 3:0] mb_win_wr_index;
  logic [                 2:0] mb_win_wr_word;
  logic [                31:0] mb_win_wdata;
  logic [                 2:0] mbist_cmd_op;
  logic [MBIST_ADDR_WIDTH-1:0] mbist_cmd_addr;
  logic                        mbist_cmd_data;
  logic [                 1:0] mbist_cmd_background;
  logic [                 2:0] mbist_cmd_element;
  logic                        mbist_cmd_pass;
  logic                        mbist_cmd_repair;
  logic [        NUM_MEMS-1:0] mbist_mem_sel;
  logic                        mbist_chain_si;

  bdf_mbist_ctrl #(
      .NUM_MEMS        (NUM_MEMS),
      .NUM_DOMAINS     (NUM_DOMAINS),
      .MBIST_ADDR_WIDTH(MBIST_ADDR_WIDTH),
      .MEM_ADDR_WIDTH  (80'd4),
      .MEM_DOMAIN      (48'd0),
      .MBIST_PIPE      (MBIST_PIPE)
  ) u_mbist_ctrl (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .seq_mb_start           (seq_mb_start),
      .seq_mb_abort           (seq_mb_abort),
      .rf_sess_mem_mode       (rf_sess_mem_mode),
      .rf_sess_mem_algorithm  (rf_sess_mem_algorithm),
      .rf_sess_mem_backgrounds(rf_sess_mem_backgrounds),
      .rf_sess_mem_set        (rf_sess_mem_set),
      .mb_active              (mb_active),
      .mb_domains_run         (mb_domains_run),
      .mb_done                (mb_done),
      .mb_res_fail            (mb_res_fail),
      .mb_res_repaired        (mb_res_repaired),
      .mb_win_rd_index        (mb_win_rd_index),
      .mb_win_rd_word         (mb_win_rd_word),
      .rf_win_rdata           (rf_win_rdata),
      .mb_win_we              (mb_win_we),
      .mb_win_wr_index        (mb_win_wr_index),
      .mb_win_wr_word         (mb_win_wr_word),
      .mb_win_wdata           (mb_win_wdata),
      .mbist_cmd_op           (mbist_cmd_op),
      .mbist_cmd_addr         (mbist_cmd_addr),
      .mbist_cmd_data         (mbist_cmd_data),
      .mbist_cmd_background   (mbist_cmd_background),
      .mbist_cmd_element      (mbist_cmd_element),
      .mbist_cmd_pass         (mbist_cmd_pass),
      .mbist_cmd_repair       (mbist_cmd_repair),
      .mbist_mem_sel          (mbist_mem_sel),
      .mbist_chain_si         (mbist_chain_si),
      .mbist_chain_so         (mbist_chain_so)
  );

  // Classify the operation on the ports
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

  always @(posedge clk) begin
    if (rst_n) begin
      // Every field is zero on a NOP
      if (op_nop) begin
        assert (fields_zero);
      end

      // Nothing on the bus and no memory set outside a session
      if (!mb_active) begin
        assert (op_nop && mbist_mem_sel == '0);
      end

      // Reads and writes only inside a pass, with the fields of its PASS_START
      if (op_access) begin
        assert (pass_open_q && !chain_phase_q);
        assert (mbist_cmd_pass == pass_verify_q && mbist_cmd_repair == pass_repair_q);
      end

      // Passes neither nest nor end twice, and none starts after the chain phase
      if (mbist_cmd_op == MB_OP_PASS_START) begin
        assert (!pass_open_q && !chain_phase_q);
      end
      if (mbist_cmd_op == MB_OP_PASS_END) begin
        assert (pass_open_q);
      end

      // Repair is set in test passes only
      if (mbist_cmd_repair) begin
        assert (!mbist_cmd_pass);
      end

      // CAPTURE, SHIFT and UPDATE only outside a pass
      if (op_chain) begin
        assert (!pass_open_q);
      end

      // Chain data only in the cycle after a SHIFT
      if (mbist_chain_si) begin
        assert (shift_past_q);
      end
    end
  end

endmodule
