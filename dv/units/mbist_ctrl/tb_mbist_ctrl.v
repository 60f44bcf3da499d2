// Memory BIST controller harness

module tb_mbist_ctrl #(
    parameter integer NUM_MEMS = 4,
    parameter integer NUM_DOMAINS = 2,
    parameter integer MBIST_ADDR_WIDTH = 12,
    parameter [79:0] MEM_ADDR_WIDTH = 80'h0000000000000003214C,
    parameter [47:0] MEM_DOMAIN = 48'h000000000208,
    parameter integer MBIST_PIPE = 1,
    parameter integer OBSERVE_BITS = 4 + NUM_DOMAINS + NUM_MEMS + 12 + MBIST_ADDR_WIDTH + 40
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        seq_mb_start,
    input  wire                        seq_mb_abort,
    input  wire [                 1:0] rf_sess_mem_mode,
    input  wire [                 3:0] rf_sess_mem_algorithm,
    input  wire [                 3:0] rf_sess_mem_backgrounds,
    input  wire [                15:0] rf_sess_mem_set,
    output wire                        mb_active,
    output wire [     NUM_DOMAINS-1:0] mb_domains_run,
    output wire                        mb_done,
    output wire                        mb_res_fail,
    output wire                        mb_res_repaired,
    output wire [                 2:0] mbist_cmd_op,
    output wire [MBIST_ADDR_WIDTH-1:0] mbist_cmd_addr,
    output wire                        mbist_cmd_data,
    output wire [                 1:0] mbist_cmd_background,
    output wire [                 2:0] mbist_cmd_element,
    output wire                        mbist_cmd_pass,
    output wire                        mbist_cmd_repair,
    output wire [        NUM_MEMS-1:0] mbist_mem_sel,
    output wire                        mbist_chain_si,
    output wire                        mbist_chain_so,
    output wire                        mb_win_we,
    output wire [                 3:0] mb_win_wr_index,
    output wire [                 2:0] mb_win_wr_word,
    output wire [                31:0] mb_win_wdata,
    output wire [                 3:0] mb_win_rd_index,
    output wire [                 2:0] mb_win_rd_word,

    // Bench access to the windows, the collar registers and the collar segments
    input  wire                    tb_win_load,
    input  wire                    tb_image_load,
    input  wire [             3:0] tb_index,
    input  wire [             2:0] tb_word,
    input  wire [            31:0] tb_data,
    output wire [            31:0] tb_win_peek,
    output wire [            31:0] tb_segment_peek,
    output wire [            31:0] tb_repair_peek,
    output wire [OBSERVE_BITS-1:0] tb_observe
);

  `include "bdf_mbist_defs.vh"

  localparam integer MAX_MEMS = 16;

  // Every output the bench samples each cycle, in one vector
  assign tb_observe = {
    mb_win_wdata,
    mb_win_wr_word,
    mb_win_wr_index,
    mb_win_we,
    mbist_chain_si,
    mbist_cmd_repair,
    mbist_cmd_pass,
    mbist_cmd_element,
    mbist_cmd_background,
    mbist_cmd_data,
    mbist_cmd_addr,
    mbist_cmd_op,
    mbist_mem_sel,
    mb_domains_run,
    mb_res_repaired,
    mb_res_fail,
    mb_done,
    mb_active
  };

  // Hold clk low until the testbench turns it on
  // Each module's copy of a port starts from its own random value in Verilator, so a clock
  // that is high at time zero gives a rising edge before any reset, on which the bound
  // checkers sample random state. cocotb sets tb_clocks_on once rst_n is asserted.
  reg  tb_clocks_on;
  wire tb_clk;

  initial tb_clocks_on = 1'b0;

  assign tb_clk = clk & tb_clocks_on;

  // Result windows with a registered read port, as the register file has
  reg [31:0] window       [0:MAX_MEMS*8-1];
  reg [31:0] rf_win_rdata;

  always @(posedge tb_clk) begin
    rf_win_rdata <= window[{mb_win_rd_index, mb_win_rd_word}];
    if (tb_win_load) begin
      window[{tb_index, tb_word}] <= tb_data;
    end else if (mb_win_we) begin
      window[{mb_win_wr_index, mb_win_wr_word}] <= mb_win_wdata;
    end
  end

  assign tb_win_peek = window[{tb_index, tb_word}];

  // Gate enables of the domain clocks, a run bit high after edge E gives a pulse at E + 2
  reg [7:0] gate_q;

  always @(posedge tb_clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_q <= 8'd0;
    end else begin
      gate_q[NUM_DOMAINS-1:0] <= mb_domains_run;
    end
  end

  // Collars reduced to their command register, chain segment, repair word and the register
  // image that CAPTURE loads. Every collar samples on clk with its domain's gate enable, and
  // the flops update after the edge, so chain_so needs no lockup latch here.
  wire [      NUM_MEMS:0] chain;
  wire [256*MAX_MEMS-1:0] segments;
  wire [256*MAX_MEMS-1:0] repairs;

  assign chain[0] = mbist_chain_si;
  assign mbist_chain_so = chain[NUM_MEMS];
  assign tb_segment_peek = segments[256*tb_index+32*tb_word+:32];
  assign tb_repair_peek = repairs[256*tb_index+32*tb_word+:32];

  genvar memory;
  generate
    for (memory = 0; memory < MAX_MEMS; memory = memory + 1) begin : g_collar
      localparam [2:0] DOMAIN = MEM_DOMAIN[3*memory+:3];

      if (memory < NUM_MEMS) begin : g_built
        reg  [  2:0] op_q;
        reg          sel_q;
        reg  [255:0] segment_q;
        reg  [255:0] image_q;
        reg  [ 95:0] repair_q;
        wire [ 95:0] loaded = segment_q[255:160];

        always @(posedge tb_clk or negedge rst_n) begin
          if (!rst_n) begin
            op_q      <= MB_OP_NOP;
            sel_q     <= 1'b0;
            segment_q <= 256'd0;
            repair_q  <= 96'd0;
          end else if (gate_q[DOMAIN]) begin
            op_q  <= mbist_cmd_op;
            sel_q <= mbist_mem_sel[memory];
            case (op_q)
              MB_OP_SHIFT: segment_q <= {chain[memory], segment_q[255:1]};
              MB_OP_CAPTURE: begin
                if (sel_q) segment_q <= image_q;
              end
              MB_OP_UPDATE: begin
                if (sel_q) repair_q <= loaded;
              end
              default: ;
            endcase
          end
        end

        // Load the image from the bench, and after an UPDATE give status 0 and the loaded
        // repair in both repair words
        always @(posedge tb_clk) begin
          if (tb_image_load && tb_index == memory) begin
            image_q[32*tb_word+:32] <= tb_data;
          end else if (rst_n && gate_q[DOMAIN] && op_q == MB_OP_UPDATE && sel_q) begin
            image_q <= {loaded, loaded, 64'd0};
          end
        end

        assign chain[memory+1] = segment_q[0];
        assign segments[256*memory+:256] = segment_q;
        assign repairs[256*memory+:256] = {repair_q, 160'd0};
      end else begin : g_absent
        assign segments[256*memory+:256] = 256'd0;
        assign repairs[256*memory+:256]  = 256'd0;
      end
    end
  endgenerate

  bdf_mbist_ctrl #(
      .NUM_MEMS        (NUM_MEMS),
      .NUM_DOMAINS     (NUM_DOMAINS),
      .MBIST_ADDR_WIDTH(MBIST_ADDR_WIDTH),
      .MEM_ADDR_WIDTH  (MEM_ADDR_WIDTH),
      .MEM_DOMAIN      (MEM_DOMAIN),
      .MBIST_PIPE      (MBIST_PIPE)
  ) u_mbist_ctrl (
      .clk                    (tb_clk),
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

endmodule
