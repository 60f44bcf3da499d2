// Scan access testbench for CUT fixtures

`timescale 1ns / 1ps

module tb_cut_scan;

  parameter integer REF = 0;
  parameter integer NUM_CHAINS = 4;
  parameter integer MAX_CHAIN_LEN = 8;
  parameter integer NUM_DOMAINS = 2;
  parameter integer NUM_TP_CTRL = 1;
  parameter integer NUM_TP_OBS = 1;
  parameter integer UNEQUAL = 0;
  parameter integer X_CELL = 0;
  parameter integer FAULT_CELL = -1;
  parameter integer FAULT_VALUE = 0;

  localparam integer TP_CTRL_WIDTH = (NUM_TP_CTRL > 0) ? NUM_TP_CTRL : 1;
  localparam integer TP_OBS_WIDTH = (NUM_TP_OBS > 0) ? NUM_TP_OBS : 1;

  reg  [  NUM_DOMAINS-1:0] clk;
  reg  [  NUM_DOMAINS-1:0] se;
  reg  [   NUM_CHAINS-1:0] si;
  wire [   NUM_CHAINS-1:0] so;
  reg  [  NUM_DOMAINS-1:0] domain_test;
  reg  [  NUM_DOMAINS-1:0] iso;
  reg  [TP_CTRL_WIDTH-1:0] tp_ctrl_en;
  reg  [ TP_OBS_WIDTH-1:0] tp_obs_en;
  reg  [  NUM_DOMAINS-1:0] func_rst_n;
  reg  [              7:0] x_src;

  generate
    if (REF != 0) begin : g_ref
      bdf_ref_cut u_cut (
          .clk        (clk),
          .se         (se),
          .si         (si),
          .so         (so),
          .domain_test(domain_test),
          .iso        (iso),
          .tp_ctrl_en (tp_ctrl_en),
          .tp_obs_en  (tp_obs_en),
          .func_rst_n (func_rst_n),
          .x_src      (x_src)
      );
    end else begin : g_sweep
      bdf_sweep_cut #(
          .NUM_CHAINS(NUM_CHAINS),
          .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
          .NUM_DOMAINS(NUM_DOMAINS),
          .NUM_TP_CTRL(NUM_TP_CTRL),
          .NUM_TP_OBS(NUM_TP_OBS),
          .UNEQUAL(UNEQUAL),
          .X_CELL(X_CELL),
          .FAULT_CELL(FAULT_CELL),
          .FAULT_VALUE(FAULT_VALUE)
      ) u_cut (
          .clk        (clk),
          .se         (se),
          .si         (si),
          .so         (so),
          .domain_test(domain_test),
          .iso        (iso),
          .tp_ctrl_en (tp_ctrl_en),
          .tp_obs_en  (tp_obs_en),
          .func_rst_n (func_rst_n),
          .x_src      (x_src)
      );
    end
  endgenerate

  reg     [            8-1:0] opcode;
  reg     [   NUM_CHAINS-1:0] si_word;
  reg     [  NUM_DOMAINS-1:0] pulse_mask;
  reg     [TP_CTRL_WIDTH-1:0] ctrl_word;
  reg     [ TP_OBS_WIDTH-1:0] obs_word;
  reg     [              7:0] x_word;
  reg                         bit_word;
  reg     [        8*256-1:0] cmd_path;
  reg     [        8*256-1:0] out_path;
  integer                     cmd_fd;
  integer                     out_fd;
  integer                     status;
  integer                     shifts;
  integer                     captures;
  reg                         running;

  // Run the command file
  initial begin
    clk         = {NUM_DOMAINS{1'b0}};
    se          = {NUM_DOMAINS{1'b1}};
    si          = {NUM_CHAINS{1'b0}};
    domain_test = {NUM_DOMAINS{1'b1}};
    iso         = {NUM_DOMAINS{1'b0}};
    tp_ctrl_en  = {TP_CTRL_WIDTH{1'b0}};
    tp_obs_en   = {TP_OBS_WIDTH{1'b0}};
    func_rst_n  = {NUM_DOMAINS{1'b0}};
    x_src       = 8'bx;
    shifts      = 0;
    captures    = 0;

    if (!$value$plusargs("cmd=%s", cmd_path) || !$value$plusargs("out=%s", out_path)) begin
      $display("tb_cut_scan: ERROR +cmd= and +out= are required");
      $finish;
    end
    cmd_fd = $fopen(cmd_path, "r");
    out_fd = $fopen(out_path, "w");
    if (cmd_fd == 0 || out_fd == 0) begin
      $display("tb_cut_scan: ERROR cannot open the command or output file");
      $finish;
    end

    running = 1'b1;
    while (running) begin
      status = $fscanf(cmd_fd, " %c", opcode);
      if (status != 1) begin
        $display("tb_cut_scan: ERROR command file ended without Q");
        running = 1'b0;
      end else begin
        case (opcode)
          "S": begin
            status = $fscanf(cmd_fd, "%h", si_word);
            se = {NUM_DOMAINS{1'b1}};
            si = si_word;
            #4;
            $fdisplay(out_fd, "%b", so);
            #1 clk = {NUM_DOMAINS{1'b1}};
            #5 clk = {NUM_DOMAINS{1'b0}};
            shifts = shifts + 1;
          end
          "C": begin
            status = $fscanf(cmd_fd, "%h", pulse_mask);
            se = {NUM_DOMAINS{1'b0}};
            #5 clk = pulse_mask;
            #5 clk = {NUM_DOMAINS{1'b0}};
            captures = captures + 1;
          end
          "T": begin
            status = $fscanf(cmd_fd, "%h %h", ctrl_word, obs_word);
            tp_ctrl_en = ctrl_word;
            tp_obs_en = obs_word;
          end
          "X": begin
            status = $fscanf(cmd_fd, "%h", x_word);
            x_src  = x_word;
          end
          "U": x_src = 8'bx;
          "M": begin
            status = $fscanf(cmd_fd, "%b", bit_word);
            domain_test = {NUM_DOMAINS{bit_word}};
          end
          "I": begin
            status = $fscanf(cmd_fd, "%h", pulse_mask);
            iso = pulse_mask;
          end
          "R": begin
            status = $fscanf(cmd_fd, "%b", bit_word);
            func_rst_n = {NUM_DOMAINS{bit_word}};
          end
          "Q": running = 1'b0;
          default: begin
            $display("tb_cut_scan: ERROR unknown command %c", opcode);
            running = 1'b0;
          end
        endcase
      end
    end

    $fdisplay(out_fd, "END %0d %0d", shifts, captures);
    $fclose(out_fd);
    $fclose(cmd_fd);
    $display("tb_cut_scan: %0d shift and %0d capture pulses", shifts, captures);
    $finish;
  end

endmodule
