// Domain isolation and reset testbench

`timescale 1ns / 1ps

module tb_cut_domains;

  `include "bdf_ref_cut_map.vh"

  localparam integer ND = REF_NUM_DOMAINS;
  localparam integer NC = REF_NUM_CHAINS;
  localparam integer MISSION_CYCLES = 300;
  localparam integer ISOLATED_CYCLES = 400;

  // Two instances with their own clocks, modes and resets
  reg  [ND-1:0] first_clk;
  reg  [ND-1:0] first_se;
  reg  [NC-1:0] first_si;
  reg  [ND-1:0] first_domain_test;
  reg  [ND-1:0] first_iso;
  reg  [ND-1:0] first_rst_n;
  wire [NC-1:0] first_so;
  reg  [ND-1:0] second_clk;
  reg  [ND-1:0] second_se;
  reg  [NC-1:0] second_si;
  reg  [ND-1:0] second_domain_test;
  reg  [ND-1:0] second_iso;
  reg  [ND-1:0] second_rst_n;
  wire [NC-1:0] second_so;
  reg  [   7:0] x_src;
  reg  [  31:0] x_state;

  bdf_ref_cut u_first (
      .clk        (first_clk),
      .se         (first_se),
      .si         (first_si),
      .so         (first_so),
      .domain_test(first_domain_test),
      .iso        (first_iso),
      .tp_ctrl_en (16'd0),
      .tp_obs_en  (16'd0),
      .func_rst_n (first_rst_n),
      .x_src      (x_src)
  );

  bdf_ref_cut u_second (
      .clk        (second_clk),
      .se         (second_se),
      .si         (second_si),
      .so         (second_so),
      .domain_test(second_domain_test),
      .iso        (second_iso),
      .tp_ctrl_en (16'd0),
      .tp_obs_en  (16'd0),
      .func_rst_n (second_rst_n),
      .x_src      (x_src)
  );

  // Cells of each domain
  wire [CHIRP_STATE_WIDTH-1:0] first_cells0 = u_first.cut_cell_q[REF_DOMAIN0_BASE+:CHIRP_STATE_WIDTH];
  wire [DECIM_STATE_WIDTH-1:0] first_cells1 = u_first.cut_cell_q[REF_DOMAIN1_BASE+:DECIM_STATE_WIDTH];
  wire [CPU_STATE_WIDTH-1:0] first_cells2 = u_first.cut_cell_q[REF_DOMAIN2_BASE+:CPU_STATE_WIDTH];
  wire [CHIRP_STATE_WIDTH-1:0] second_cells0 = u_second.cut_cell_q[REF_DOMAIN0_BASE+:CHIRP_STATE_WIDTH];
  wire [DECIM_STATE_WIDTH-1:0] second_cells1 = u_second.cut_cell_q[REF_DOMAIN1_BASE+:DECIM_STATE_WIDTH];
  wire [CPU_STATE_WIDTH-1:0] second_cells2 = u_second.cut_cell_q[REF_DOMAIN2_BASE+:CPU_STATE_WIDTH];

  wire [ND-1:0] domain_equal = {
    1'b1,
    first_cells2 === second_cells2,
    first_cells1 === second_cells1,
    first_cells0 === second_cells0
  };
  wire [ND-1:0] first_zero = {
    1'b1,
    first_cells2 === {CPU_STATE_WIDTH{1'b0}},
    first_cells1 === {DECIM_STATE_WIDTH{1'b0}},
    first_cells0 === {CHIRP_STATE_WIDTH{1'b0}}
  };

  // Outputs of each domain before the isolation cells
  wire [50:0] first_raw0 = {
    u_first.chirp_phase,
    u_first.chirp_active,
    u_first.chirp_sample_en,
    u_first.chirp_irq,
    u_first.chirp_status
  };
  wire [96:0] first_raw1 = {u_first.decim_out, u_first.decim_status, u_first.decim_irq};
  wire [45:0] first_raw2 = {
    u_first.cfg_wr_en,
    u_first.cfg_wr_addr,
    u_first.cfg_wr_data,
    u_first.cpu_rd_en,
    u_first.cpu_rd_addr
  };
  wire [ND-1:0] first_raw_zero = {
    1'b1, first_raw2 === 46'd0, first_raw1 === 97'd0, first_raw0 === 51'd0
  };

  // Isolation cell outputs between each pair of domains
  wire [17:0] first_pair01 = {
    u_first.decim_chirp_phase, u_first.decim_chirp_active, u_first.decim_chirp_sample_en
  };
  wire [73:0] first_pair02 = {
    u_first.cpu_chirp_irq,
    u_first.cpu_chirp_status,
    u_first.chirp_cfg_wr_en,
    u_first.chirp_cfg_wr_addr,
    u_first.chirp_cfg_wr_data
  };
  wire [142:0] first_pair12 = {
    u_first.cpu_decim_out,
    u_first.cpu_decim_status,
    u_first.cpu_decim_irq,
    u_first.decim_cfg_wr_en,
    u_first.decim_cfg_wr_addr,
    u_first.decim_cfg_wr_data,
    u_first.decim_cpu_rd_en,
    u_first.decim_cpu_rd_addr
  };
  wire first_pair01_zero = first_pair01 === 18'd0;
  wire first_pair02_zero = first_pair02 === 74'd0;
  wire first_pair12_zero = first_pair12 === 143'd0;
  wire [ND-1:0] first_clamped = {
    1'b1,
    first_pair02_zero && first_pair12_zero,
    first_pair01_zero && first_pair12_zero,
    first_pair01_zero && first_pair02_zero
  };

  // Domains whose cells are equal in two cell vectors
  function [ND-1:0] same_domains;
    input [REF_NUM_CELLS-1:0] left;
    input [REF_NUM_CELLS-1:0] right;
    begin
      same_domains = {
        1'b1,
        left[REF_DOMAIN2_BASE+:CPU_STATE_WIDTH] === right[REF_DOMAIN2_BASE+:CPU_STATE_WIDTH],
        left[REF_DOMAIN1_BASE+:DECIM_STATE_WIDTH] === right[REF_DOMAIN1_BASE+:DECIM_STATE_WIDTH],
        left[REF_DOMAIN0_BASE+:CHIRP_STATE_WIDTH] === right[REF_DOMAIN0_BASE+:CHIRP_STATE_WIDTH]
      };
    end
  endfunction

  integer failures;
  integer checks;
  integer domain;
  integer other;
  integer cycle;
  integer bad_cycles;
  reg [REF_NUM_CELLS-1:0] previous_cells;
  reg [ND-1:0] domain_changed;
  reg [REF_NUM_CELLS-1:0] held_cells;

  task check;
    input condition;
    input [8*64-1:0] name;
    begin
      checks = checks + 1;
      if (condition) begin
        $display("tb_cut_domains: PASS %0s", name);
      end else begin
        $display("tb_cut_domains: FAIL %0s", name);
        failures = failures + 1;
      end
    end
  endtask

  // Pulse the clocks of both instances, x_src new on every edge
  task pulse;
    input [ND-1:0] first_mask;
    input [ND-1:0] second_mask;
    begin
      x_state = x_state ^ (x_state << 13);
      x_state = x_state ^ (x_state >> 17);
      x_state = x_state ^ (x_state << 5);
      x_src   = x_state[7:0];
      #5;
      first_clk  = first_mask;
      second_clk = second_mask;
      #5;
      first_clk  = {ND{1'b0}};
      second_clk = {ND{1'b0}};
    end
  endtask

  // Shift random bits into the chains of some domains of one instance
  task scramble;
    input integer which;
    input [ND-1:0] mask;
    integer shift;
    begin
      for (shift = 0; shift < 128; shift = shift + 1) begin
        if (which == 0) begin
          first_se = mask;
          first_si = {$random, $random};
          pulse(mask, {ND{1'b0}});
        end else begin
          second_se = mask;
          second_si = {$random, $random};
          pulse({ND{1'b0}}, mask);
        end
      end
      first_se  = {ND{1'b0}};
      second_se = {ND{1'b0}};
    end
  endtask

  // Reset both instances and release them together
  task reset_both;
    begin
      first_iso          = {ND{1'b0}};
      second_iso         = {ND{1'b0}};
      first_domain_test  = {ND{1'b0}};
      second_domain_test = {ND{1'b0}};
      first_se           = {ND{1'b0}};
      second_se          = {ND{1'b0}};
      first_rst_n        = {ND{1'b0}};
      second_rst_n       = {ND{1'b0}};
      pulse({ND{1'b1}}, {ND{1'b1}});
      first_rst_n  = {ND{1'b1}};
      second_rst_n = {ND{1'b1}};
    end
  endtask

  initial begin
    failures = 0;
    checks = 0;
    x_state = 32'h1bdf_5eed;
    x_src = 8'd0;
    first_clk = {ND{1'b0}};
    second_clk = {ND{1'b0}};
    first_si = {NC{1'b0}};
    second_si = {NC{1'b0}};

    // Check that a reset clears both instances
    $display("tb_cut_domains: reset and mission workload");
    reset_both;
    check(first_zero === {ND{1'b1}} && domain_equal === {ND{1'b1}}, "reset clears every cell");

    // Run the mission workload
    bad_cycles = 0;
    for (cycle = 0; cycle < MISSION_CYCLES; cycle = cycle + 1) begin
      previous_cells = u_first.cut_cell_q;
      pulse({ND{1'b1}}, {ND{1'b1}});
      domain_changed = {
        1'b1,
        previous_cells[REF_DOMAIN2_BASE+:CPU_STATE_WIDTH] !== first_cells2,
        previous_cells[REF_DOMAIN1_BASE+:DECIM_STATE_WIDTH] !== first_cells1,
        previous_cells[REF_DOMAIN0_BASE+:CHIRP_STATE_WIDTH] !== first_cells0
      };
      if (domain_changed !== {ND{1'b1}} || domain_equal !== {ND{1'b1}}) begin
        if (bad_cycles < 4) begin
          $display("tb_cut_domains: cycle %0d changed %b equal %b", cycle, domain_changed,
                   domain_equal);
        end
        bad_cycles = bad_cycles + 1;
      end
    end
    check(bad_cycles == 0, "every domain changes in every mission cycle and both agree");

    for (domain = 0; domain < 3; domain = domain + 1) begin
      $display("tb_cut_domains: isolation of domain %0d", domain);

      // Check the clamp value against the value under reset
      reset_both;
      for (cycle = 0; cycle < 40; cycle = cycle + 1) begin
        pulse({ND{1'b1}}, {ND{1'b1}});
      end
      scramble(0, {ND{1'b1}});
      first_rst_n[domain] = 1'b0;
      #1;
      pulse({ND{1'b1}}, {ND{1'b1}});
      check(first_raw_zero[domain] === 1'b1, "outputs are 0 while the domain is in reset");
      first_rst_n[domain] = 1'b1;
      scramble(0, {ND{1'b1}});
      first_iso[domain] = 1'b1;
      #1;
      check(first_raw_zero[domain] === 1'b0, "scrambled outputs are not 0");
      check(first_clamped[domain] === 1'b1, "every signal to and from the domain is clamped to 0");
      first_iso[domain] = 1'b0;

      // Isolate the domain and give it unrelated state in one instance
      // The other domains must not see the difference.
      reset_both;
      first_iso[domain]  = 1'b1;
      second_iso[domain] = 1'b1;
      scramble(1, 4'b0001 << domain);
      bad_cycles = 0;
      for (cycle = 0; cycle < ISOLATED_CYCLES; cycle = cycle + 1) begin
        pulse({ND{1'b1}}, {ND{1'b1}});
        for (other = 0; other < 3; other = other + 1) begin
          if (other != domain && domain_equal[other] !== 1'b1) begin
            bad_cycles = bad_cycles + 1;
          end
        end
      end
      check(bad_cycles == 0 && domain_equal[domain] === 1'b0, "nothing leaves an isolated domain");

      // Give every other domain unrelated state in one instance
      // The isolated domain must not see the difference.
      reset_both;
      first_iso[domain]  = 1'b1;
      second_iso[domain] = 1'b1;
      scramble(1, 4'b0111 & ~(4'b0001 << domain));
      bad_cycles = 0;
      for (cycle = 0; cycle < ISOLATED_CYCLES; cycle = cycle + 1) begin
        pulse({ND{1'b1}}, {ND{1'b1}});
        if (domain_equal[domain] !== 1'b1) begin
          bad_cycles = bad_cycles + 1;
        end
      end
      check(bad_cycles == 0, "nothing enters an isolated domain");

      // Reset one domain with every clock stopped
      $display("tb_cut_domains: reset of domain %0d alone", domain);
      reset_both;
      scramble(0, 4'b0111);
      held_cells = u_first.cut_cell_q;
      first_rst_n[domain] = 1'b0;
      #1;
      if (domain == 1) begin
        check(u_first.cut_cell_q === held_cells, "domain 1 waits for its clock to reset");
        pulse(4'b0010, {ND{1'b0}});
      end else begin
        check(first_zero[domain] === 1'b1, "asynchronous domain resets without a clock");
      end
      check(first_zero[domain] === 1'b1, "the domain is reset");
      check((same_domains(u_first.cut_cell_q, held_cells) | (4'b0001 << domain)) === {ND{1'b1}},
            "the other domains keep their state");

      // Hold the reset off with the domain's test mode
      first_rst_n[domain] = 1'b1;
      scramble(0, 4'b0111);
      held_cells = u_first.cut_cell_q;
      first_domain_test[domain] = 1'b1;
      first_rst_n[domain] = 1'b0;
      #1;
      check(u_first.cut_cell_q === held_cells, "test mode holds the reset off");
      first_se[domain] = 1'b1;
      first_si = {NC{1'b1}};
      pulse(4'b0001 << domain, {ND{1'b0}});
      first_se[domain] = 1'b0;
      check(first_zero[domain] === 1'b0, "test mode holds the reset off at a clock edge");
      first_domain_test[domain] = 1'b0;
      #1;
      if (domain != 1) begin
        check(first_zero[domain] === 1'b1, "the reset acts once test mode falls");
      end else begin
        pulse(4'b0010, {ND{1'b0}});
        check(first_zero[domain] === 1'b1, "the reset acts at the edge after test mode falls");
      end
      first_rst_n[domain] = 1'b1;
    end

    $display("tb_cut_domains: DONE %0d checks, %0d failures", checks, failures);
    $finish;
  end

endmodule
