// Reference CUT

module bdf_ref_cut (
    input  wire [ 3:0] clk,
    input  wire [ 3:0] se,
    input  wire [63:0] si,
    output wire [63:0] so,
    input  wire        test_mode,
    input  wire [15:0] tp_ctrl_en,
    input  wire [15:0] tp_obs_en,
    input  wire        func_rst_n,
    input  wire [ 7:0] x_src
);

  `include "bdf_ref_cut_map.vh"

  wire [REF_NUM_CELLS-1:0] cut_cell_q;
  wire [REF_NUM_CELLS-1:0] cut_cell_d;

  // Test mode holds the functional reset off
  wire                     cut_rst_n = func_rst_n | test_mode;

  // Signals between domains
  wire [             15:0] chirp_phase;
  wire                     chirp_active;
  wire                     chirp_sample_en;
  wire                     chirp_irq;
  wire [             31:0] chirp_status;
  wire [             63:0] decim_out;
  wire [             31:0] decim_status;
  wire                     decim_irq;
  wire                     cfg_wr_en;
  wire [              7:0] cfg_wr_addr;
  wire [             31:0] cfg_wr_data;
  wire                     cpu_rd_en;
  wire [              3:0] cpu_rd_addr;

  // Build domain 0
  bdf_cut_chirp_seq #(
      .STATE_WIDTH(CHIRP_STATE_WIDTH)
  ) u_chirp (
      .chirp_state_q  (cut_cell_q[REF_DOMAIN0_BASE+:CHIRP_STATE_WIDTH]),
      .chirp_state_d  (cut_cell_d[REF_DOMAIN0_BASE+:CHIRP_STATE_WIDTH]),
      .test_mode      (test_mode),
      .chirp_analog_x (x_src[1:0]),
      .cfg_wr_en      (cfg_wr_en),
      .cfg_wr_addr    (cfg_wr_addr),
      .cfg_wr_data    (cfg_wr_data),
      .tp_ctrl_en     (tp_ctrl_en[3:0]),
      .tp_obs_en      (tp_obs_en[2:0]),
      .chirp_phase    (chirp_phase),
      .chirp_active   (chirp_active),
      .chirp_sample_en(chirp_sample_en),
      .chirp_irq      (chirp_irq),
      .chirp_status   (chirp_status)
  );

  // Build domain 1
  bdf_cut_decim #(
      .STATE_WIDTH(DECIM_STATE_WIDTH)
  ) u_decim (
      .decim_state_q  (cut_cell_q[REF_DOMAIN1_BASE+:DECIM_STATE_WIDTH]),
      .decim_state_d  (cut_cell_d[REF_DOMAIN1_BASE+:DECIM_STATE_WIDTH]),
      .test_mode      (test_mode),
      .decim_analog_x (x_src),
      .chirp_phase    (chirp_phase),
      .chirp_active   (chirp_active),
      .chirp_sample_en(chirp_sample_en),
      .cfg_wr_en      (cfg_wr_en),
      .cfg_wr_addr    (cfg_wr_addr),
      .cfg_wr_data    (cfg_wr_data),
      .cpu_rd_en      (cpu_rd_en),
      .cpu_rd_addr    (cpu_rd_addr),
      .tp_ctrl_en     (tp_ctrl_en[7:4]),
      .tp_obs_en      (tp_obs_en[6:3]),
      .decim_out      (decim_out),
      .decim_status   (decim_status),
      .decim_irq      (decim_irq)
  );

  // Build domain 2
  bdf_cut_cpu #(
      .STATE_WIDTH(CPU_STATE_WIDTH)
  ) u_cpu (
      .cpu_state_q (cut_cell_q[REF_DOMAIN2_BASE+:CPU_STATE_WIDTH]),
      .cpu_state_d (cut_cell_d[REF_DOMAIN2_BASE+:CPU_STATE_WIDTH]),
      .test_mode   (test_mode),
      .cpu_ram_x   (x_src[7:4]),
      .chirp_status(chirp_status),
      .chirp_irq   (chirp_irq),
      .decim_out   (decim_out),
      .decim_status(decim_status),
      .decim_irq   (decim_irq),
      .tp_ctrl_en  (tp_ctrl_en[15:8]),
      .tp_obs_en   (tp_obs_en[15:7]),
      .cfg_wr_en   (cfg_wr_en),
      .cfg_wr_addr (cfg_wr_addr),
      .cfg_wr_data (cfg_wr_data),
      .cpu_rd_en   (cpu_rd_en),
      .cpu_rd_addr (cpu_rd_addr)
  );

  // Scan chains. Domain 3 has no cells, so its clock and scan enable are
  // left unread.
  bdf_cut_scan_chains #(
      .NUM_CHAINS(REF_NUM_CHAINS),
      .NUM_DOMAINS(REF_NUM_DOMAINS),
      .NUM_CELLS(REF_NUM_CELLS),
      .LEN_WIDTH(REF_LEN_WIDTH),
      .DOMAIN_WIDTH(REF_DOMAIN_WIDTH),
      .CHAIN_LEN(REF_CHAIN_LEN),
      .CHAIN_DOMAIN(REF_CHAIN_DOMAIN)
  ) u_scan (
      .clk   (clk),
      .rst_n (cut_rst_n),
      .se    (se),
      .si    (si),
      .so    (so),
      .cell_d(cut_cell_d),
      .cell_q(cut_cell_q)
  );

endmodule
