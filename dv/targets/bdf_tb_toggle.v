// Shift toggle harness

module bdf_tb_toggle #(
    parameter integer NUM_CHAINS    = 64,
    parameter integer MAX_CHAIN_LEN = 128,
    parameter integer NUM_CHANNELS  = 4,
    parameter integer NUM_DOMAINS   = 4,
    parameter integer PRPG_WIDTH    = 32,
    parameter integer MISR_WIDTH    = 32,
    parameter integer NUM_SESSIONS  = 4,
    parameter integer NUM_SEEDS     = 8,
    parameter integer GOLDEN_DEPTH  = 32,
    parameter integer NUM_TP_CTRL   = 16,
    parameter integer NUM_TP_OBS    = 16,
    parameter integer NUM_CELLS     = 4870
) (
    input wire clk,
    input wire rst_n,

    input  wire        PSEL,
    input  wire        PENABLE,
    input  wire        PWRITE,
    input  wire [15:0] PADDR,
    input  wire [31:0] PWDATA,
    input  wire [ 3:0] PSTRB,
    input  wire [ 2:0] PPROT,
    output wire        PREADY,
    output wire [31:0] PRDATA,
    output wire        PSLVERR,

    input wire [7:0] x_src,

    output wire        cut_test_mode,
    output wire        rst_req,
    output wire        irq,
    output wire [31:0] tgl_pulses,
    output wire [31:0] tgl_bad_pulses,
    output wire [47:0] tgl_toggles
);

  wire [  NUM_CHAINS-1:0] cut_si;
  wire [  NUM_CHAINS-1:0] cut_so;
  wire [ NUM_DOMAINS-1:0] cut_se;
  wire [ NUM_DOMAINS-1:0] cut_clk;
  wire [ NUM_TP_CTRL-1:0] cut_tp_ctrl_en;
  wire [  NUM_TP_OBS-1:0] cut_tp_obs_en;
  wire                    rst_ack;

  // Outputs that play no part in a BIST session
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_CHANNELS-1:0] chan_out;
  wire                    chan_strobe;
  wire                    tdo;
  wire                    tdo_en;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [             3:0] tb_ack_q;

  reg  [   NUM_CELLS-1:0] tgl_prev_q;
  reg  [            31:0] tgl_edges_q;
  reg  [            31:0] tgl_seen_q;
  reg  [            31:0] tgl_bad_q;
  reg  [            47:0] tgl_toggles_q;

  // Block under test with the TAP held in reset
  bdf_lbist_top #(
      .NUM_CHAINS   (NUM_CHAINS),
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
      .NUM_CHANNELS (NUM_CHANNELS),
      .NUM_DOMAINS  (NUM_DOMAINS),
      .PRPG_WIDTH   (PRPG_WIDTH),
      .MISR_WIDTH   (MISR_WIDTH),
      .NUM_SESSIONS (NUM_SESSIONS),
      .NUM_SEEDS    (NUM_SEEDS),
      .GOLDEN_DEPTH (GOLDEN_DEPTH),
      .NUM_TP_CTRL  (NUM_TP_CTRL),
      .NUM_TP_OBS   (NUM_TP_OBS),
      .CPU_IN_CUT   (0)
  ) u_lbist (
      .clk           (clk),
      .rst_n         (rst_n),
      .PSEL          (PSEL),
      .PENABLE       (PENABLE),
      .PWRITE        (PWRITE),
      .PADDR         (PADDR),
      .PWDATA        (PWDATA),
      .PSTRB         (PSTRB),
      .PPROT         (PPROT),
      .PREADY        (PREADY),
      .PRDATA        (PRDATA),
      .PSLVERR       (PSLVERR),
      .tck           (1'b0),
      .tms           (1'b0),
      .tdi           (1'b0),
      .trst_n        (1'b0),
      .tdo           (tdo),
      .tdo_en        (tdo_en),
      .chan_in       ({NUM_CHANNELS{1'b0}}),
      .chan_out      (chan_out),
      .chan_strobe   (chan_strobe),
      .cut_si        (cut_si),
      .cut_so        (cut_so),
      .cut_se        (cut_se),
      .cut_clk       (cut_clk),
      .cut_test_mode (cut_test_mode),
      .cut_tp_ctrl_en(cut_tp_ctrl_en),
      .cut_tp_obs_en (cut_tp_obs_en),
      .rst_req       (rst_req),
      .rst_ack       (rst_ack),
      .irq           (irq)
  );

  // Reference CUT, held in functional reset outside test mode so that
  // every session starts from an all-zero state
  bdf_ref_cut u_cut (
      .clk       (cut_clk),
      .se        (cut_se),
      .si        (cut_si),
      .so        (cut_so),
      .test_mode (cut_test_mode),
      .tp_ctrl_en(cut_tp_ctrl_en),
      .tp_obs_en (cut_tp_obs_en),
      .func_rst_n(1'b0),
      .x_src     (x_src)
  );

  // Acknowledge rst_req four cycles later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_ack_q <= 4'd0;
    end else begin
      tb_ack_q <= {tb_ack_q[2:0], rst_req};
    end
  end

  assign rst_ack = tb_ack_q[3];

  // Count shift pulses as the CUT sees them
  // Every domain shifts on the same edges, so domain 0 stands for all. A
  // pulse on which the scan enables of the three loaded domains disagree
  // is counted apart.
  always @(posedge cut_clk[0] or negedge rst_n) begin
    if (!rst_n) begin
      tgl_edges_q <= 32'd0;
      tgl_bad_q   <= 32'd0;
    end else if (cut_se[0]) begin
      tgl_edges_q <= tgl_edges_q + 32'd1;
      if (cut_se[2:1] != 2'b11) begin
        tgl_bad_q <= tgl_bad_q + 32'd1;
      end
    end
  end

  function [31:0] count_ones;
    input [NUM_CELLS-1:0] bits;
    integer index;
    begin
      count_ones = 32'd0;
      for (index = 0; index < NUM_CELLS; index = index + 1) begin
        count_ones = count_ones + {31'd0, bits[index]};
      end
    end
  endfunction

  // Add the cells that changed on the last shift pulse
  // The CUT state is stable at the falling edge, because every cell
  // changes only on a rising edge of its domain clock.
  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgl_prev_q    <= {NUM_CELLS{1'b0}};
      tgl_seen_q    <= 32'd0;
      tgl_toggles_q <= 48'd0;
    end else begin
      tgl_prev_q <= u_cut.cut_cell_q;
      tgl_seen_q <= tgl_edges_q;
      if (tgl_edges_q != tgl_seen_q) begin
        tgl_toggles_q <= tgl_toggles_q + {16'd0, count_ones(u_cut.cut_cell_q ^ tgl_prev_q)};
      end
    end
  end

  assign tgl_pulses     = tgl_edges_q;
  assign tgl_bad_pulses = tgl_bad_q;
  assign tgl_toggles    = tgl_toggles_q;

endmodule
