// Reference CUT

module bdf_ref_cut (
    input  wire [ 3:0] clk,
    input  wire [ 3:0] se,
    input  wire [63:0] si,
    output wire [63:0] so,
    // Domain 3 has no cells, so its test mode, clamp and reset are unread.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 3:0] domain_test,
    input  wire [ 3:0] iso,
    input  wire [15:0] tp_ctrl_en,
    input  wire [15:0] tp_obs_en,
    input  wire [ 3:0] func_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 7:0] x_src
);

  `include "bdf_ref_cut_map.vh"

  wire [REF_NUM_CELLS-1:0] cut_cell_q;
  wire [REF_NUM_CELLS-1:0] cut_cell_d;

  // Test mode holds each domain's functional reset off
  // The lint sees one vector used both ways, but each bit feeds one kind
  // of flop only.
  /* verilator lint_off SYNCASYNCNET */
  wire [              3:0] cut_rst_n = func_rst_n | domain_test;
  /* verilator lint_on SYNCASYNCNET */

  // Outputs of each domain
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

  // Isolation cells
  // Every signal between two domains is forced to 0 while either end is
  // isolated. 0 is also its value while the sending domain is in reset, so
  // one clamp serves both directions.
  wire                     iso_chirp_decim = iso[0] | iso[1];
  wire                     iso_chirp_cpu = iso[0] | iso[2];
  wire                     iso_decim_cpu = iso[1] | iso[2];

  // Keep each clamp as a gate of its own, like a placed isolation cell.
  // Folded into a mux whose select comes from the other domain, a clamp lets
  // that domain's X through in the three-valued capture model.
  (* keep *)wire [             15:0] decim_chirp_phase = chirp_phase & {16{~iso_chirp_decim}};
  (* keep *)wire                     decim_chirp_active = chirp_active & ~iso_chirp_decim;
  (* keep *)wire                     decim_chirp_sample_en = chirp_sample_en & ~iso_chirp_decim;
  (* keep *)wire                     cpu_chirp_irq = chirp_irq & ~iso_chirp_cpu;
  (* keep *)wire [             31:0] cpu_chirp_status = chirp_status & {32{~iso_chirp_cpu}};
  (* keep *)wire [             63:0] cpu_decim_out = decim_out & {64{~iso_decim_cpu}};
  (* keep *)wire [             31:0] cpu_decim_status = decim_status & {32{~iso_decim_cpu}};
  (* keep *)wire                     cpu_decim_irq = decim_irq & ~iso_decim_cpu;
  (* keep *)wire                     chirp_cfg_wr_en = cfg_wr_en & ~iso_chirp_cpu;
  (* keep *)wire [              7:0] chirp_cfg_wr_addr = cfg_wr_addr & {8{~iso_chirp_cpu}};
  (* keep *)wire [             31:0] chirp_cfg_wr_data = cfg_wr_data & {32{~iso_chirp_cpu}};
  (* keep *)wire                     decim_cfg_wr_en = cfg_wr_en & ~iso_decim_cpu;
  (* keep *)wire [              7:0] decim_cfg_wr_addr = cfg_wr_addr & {8{~iso_decim_cpu}};
  (* keep *)wire [             31:0] decim_cfg_wr_data = cfg_wr_data & {32{~iso_decim_cpu}};
  (* keep *)wire                     decim_cpu_rd_en = cpu_rd_en & ~iso_decim_cpu;
  (* keep *)wire [              3:0] decim_cpu_rd_addr = cpu_rd_addr & {4{~iso_decim_cpu}};

  // Build domain 0
  bdf_cut_chirp_seq #(
      .STATE_WIDTH(CHIRP_STATE_WIDTH)
  ) u_chirp (
      .chirp_state_q  (cut_cell_q[REF_DOMAIN0_BASE+:CHIRP_STATE_WIDTH]),
      .chirp_state_d  (cut_cell_d[REF_DOMAIN0_BASE+:CHIRP_STATE_WIDTH]),
      .test_mode      (domain_test[0]),
      .chirp_analog_x (x_src[1:0]),
      .cfg_wr_en      (chirp_cfg_wr_en),
      .cfg_wr_addr    (chirp_cfg_wr_addr),
      .cfg_wr_data    (chirp_cfg_wr_data),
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
      .test_mode      (domain_test[1]),
      .decim_analog_x (x_src),
      .chirp_phase    (decim_chirp_phase),
      .chirp_active   (decim_chirp_active),
      .chirp_sample_en(decim_chirp_sample_en),
      .cfg_wr_en      (decim_cfg_wr_en),
      .cfg_wr_addr    (decim_cfg_wr_addr),
      .cfg_wr_data    (decim_cfg_wr_data),
      .cpu_rd_en      (decim_cpu_rd_en),
      .cpu_rd_addr    (decim_cpu_rd_addr),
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
      .test_mode   (domain_test[2]),
      .cpu_ram_x   (x_src[7:4]),
      .chirp_status(cpu_chirp_status),
      .chirp_irq   (cpu_chirp_irq),
      .decim_out   (cpu_decim_out),
      .decim_status(cpu_decim_status),
      .decim_irq   (cpu_decim_irq),
      .tp_ctrl_en  (tp_ctrl_en[15:8]),
      .tp_obs_en   (tp_obs_en[15:7]),
      .cfg_wr_en   (cfg_wr_en),
      .cfg_wr_addr (cfg_wr_addr),
      .cfg_wr_data (cfg_wr_data),
      .cpu_rd_en   (cpu_rd_en),
      .cpu_rd_addr (cpu_rd_addr)
  );

  // Scan chains. Domain 3 has no cells, so its clock and scan enable are
  // left unread. Domain 1 resets synchronously.
  bdf_cut_scan_chains #(
      .NUM_CHAINS(REF_NUM_CHAINS),
      .NUM_DOMAINS(REF_NUM_DOMAINS),
      .NUM_CELLS(REF_NUM_CELLS),
      .LEN_WIDTH(REF_LEN_WIDTH),
      .DOMAIN_WIDTH(REF_DOMAIN_WIDTH),
      .CHAIN_LEN(REF_CHAIN_LEN),
      .CHAIN_DOMAIN(REF_CHAIN_DOMAIN),
      .SYNC_RESET(REF_SYNC_RESET)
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
