// Clock controller checker

module bdf_occ_checker #(
    parameter integer NUM_DOMAINS   = 2,
    parameter integer MAX_CHAIN_LEN = 256,
    parameter integer NUM_CHAINS    = 32,
    parameter integer NUM_CHANNELS  = 2,

    parameter [103:0] DOMAIN_CHAIN_LEN = 104'd0
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   seq_gates_open,
    input wire                   seq_scope,
    input wire [            2:0] seq_scope_domain,
    input wire [            1:0] seq_div_sel,
    input wire [            3:0] seq_se_pre,
    input wire [            4:0] seq_nslot,
    input wire [NUM_DOMAINS-1:0] seq_domains,
    input wire [           15:0] seq_pulse_count,
    input wire [           31:0] seq_pulse_start,
    input wire                   shift_load_start,
    input wire                   shift_raw_first,
    input wire                   shift_window_w0,
    input wire                   shift_cut,
    input wire                   ssn_stream,
    input wire                   shift_load_wait,
    input wire                   shift_raw_wait,
    input wire                   shift_thr_wait,
    input wire [NUM_DOMAINS-1:0] mb_domains_run,
    input wire [NUM_DOMAINS-1:0] occ_enable
);

  `include "bdf_defs.vh"

  localparam integer AGE_MAX = 63;
  localparam integer RAW_PERIODS = ((NUM_CHAINS + NUM_CHANNELS - 1) / NUM_CHANNELS) *
      (MAX_CHAIN_LEN + 1);
  localparam integer LOAD_BITS = $clog2(RAW_PERIODS + 1);

  // A gate enable that is high in cycle E - 1 gives a pulse at edge E, so every property
  // below reads the sampled enable as the pulse at the current edge.

  logic [3:0] div;
  logic [3:0] half;
  logic [12:0] domain_length;
  logic [LOAD_BITS-1:0] load_length;

  // A table field of zero stands for the full length, so a unit bench can leave it empty
  always_comb begin
    domain_length = DOMAIN_CHAIN_LEN[13*seq_scope_domain+:13];
    load_length = (seq_scope && domain_length != 13'd0) ? LOAD_BITS'(domain_length) :
        LOAD_BITS'(MAX_CHAIN_LEN);
  end

  always_comb begin
    case (seq_div_sel)
      DIV_SEL_2: div = 4'd2;
      DIV_SEL_4: div = 4'd4;
      default:   div = 4'd8;
    endcase
    half = div >> 1;
  end

  // Expected shift pulses, anchored on slice 0 of each load and each raw unload
  // In stream mode a load or raw unload can wait before a slice edge for a word or a free
  // entry, and each cycle waited moves every later pulse of it by one cycle. The count to the
  // next pulse is held one cycle after each waiting cycle, where it is never zero at any DIV,
  // so a due pulse is never excused and pin mode stays exact. A stream abort in a wait cuts
  // the load, so no pulse is expected after it.
  logic [3:0] shift_wait_q;
  logic [LOAD_BITS-1:0] shift_left_q;
  logic shift_stretch_q;
  logic shift_expected;

  assign shift_expected = (shift_left_q != '0) && (shift_wait_q == 4'd0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shift_wait_q    <= 4'd0;
      shift_left_q    <= '0;
      shift_stretch_q <= 1'b0;
    end else begin
      shift_stretch_q <= ssn_stream && (shift_load_wait || shift_raw_wait);
      if (shift_load_start || shift_raw_first) begin
        shift_wait_q <= half - 4'd1;
        shift_left_q <= shift_raw_first ? LOAD_BITS'(RAW_PERIODS) : load_length;
      end else if (shift_cut) begin
        shift_wait_q <= 4'd0;
        shift_left_q <= '0;
      end else if (shift_expected) begin
        shift_wait_q <= div - 4'd1;
        shift_left_q <= shift_left_q - 1'b1;
      end else if (shift_wait_q != 4'd0 && !shift_stretch_q && !shift_thr_wait) begin
        shift_wait_q <= shift_wait_q - 4'd1;
      end
    end
  end

  // Periods stretch only in stream mode, and never over a due pulse
  shift_wait_in_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_load_wait || shift_raw_wait |-> ssn_stream);

  shift_stretch_off_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) shift_stretch_q |-> !shift_expected);

  // A throttle wait stretches a period in the same way
  shift_thr_wait_off_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) shift_thr_wait |-> !shift_expected);

  // Edges since W0 of the capture window, with the program kept from W0 on
  logic [5:0] capture_age_q;
  logic [3:0] se_pre_q;
  logic [NUM_DOMAINS-1:0] domains_q;
  logic [2*NUM_DOMAINS-1:0] pulse_count_q;
  logic [4*NUM_DOMAINS-1:0] pulse_start_q;
  logic gates_open_q;
  logic [NUM_DOMAINS-1:0] memory_run_q;
  logic [NUM_DOMAINS-1:0] running_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      memory_run_q <= '0;
      running_q <= '0;
    end else begin
      memory_run_q <= mb_domains_run;
      for (int index = 0; index < NUM_DOMAINS; index++) begin
        running_q[index] <= seq_scope && (seq_scope_domain != 3'(index));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_age_q <= 6'd0;
      se_pre_q <= 4'd0;
      domains_q <= '0;
      pulse_count_q <= '0;
      pulse_start_q <= '0;
      gates_open_q <= 1'b1;
    end else begin
      gates_open_q <= seq_gates_open;
      if (shift_window_w0) begin
        capture_age_q <= 6'd1;
        se_pre_q <= seq_se_pre;
        domains_q <= seq_domains;
        pulse_count_q <= seq_pulse_count[2*NUM_DOMAINS-1:0];
        pulse_start_q <= seq_pulse_start[4*NUM_DOMAINS-1:0];
      end else if (capture_age_q != 6'd0 && capture_age_q != 6'(AGE_MAX)) begin
        capture_age_q <= capture_age_q + 6'd1;
      end
    end
  end

  // Slot count of the program
  logic [4:0] nslot_expected;

  always_comb begin
    nslot_expected = 5'd0;
    for (int index = 0; index < NUM_DOMAINS; index++) begin
      if (seq_domains[index] && 5'(seq_pulse_start[4*index+:4]) +
          5'(seq_pulse_count[2*index+:2]) + 5'd1 > nslot_expected) begin
        nslot_expected = 5'(seq_pulse_start[4*index+:4]) + 5'(seq_pulse_count[2*index+:2]) + 5'd1;
      end
    end
  end

  nslot_matches_program :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_window_w0 |-> seq_nslot == nslot_expected);

  genvar domain;
  generate
    for (domain = 0; domain < NUM_DOMAINS; domain++) begin : g_domain
      logic [5:0] first_edge;
      logic [5:0] end_edge;
      logic [2:0] count;
      logic capture_expected;
      logic capture_pulse;
      logic [2:0] capture_count_q;

      assign count = 3'(pulse_count_q[2*domain+:2]) + 3'd1;
      assign first_edge = 6'(se_pre_q) + 6'(pulse_start_q[4*domain+:4]);
      assign end_edge = first_edge + 6'(count);
      assign capture_expected = domains_q[domain] && capture_age_q != 6'd0 &&
          capture_age_q >= first_edge && capture_age_q < end_edge;
      assign capture_pulse = occ_enable[domain] && !gates_open_q && !running_q[domain] &&
          !shift_expected && capture_age_q != 6'd0;

      // Count the capture pulses of each window
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          capture_count_q <= 3'd0;
        end else if (shift_window_w0) begin
          capture_count_q <= 3'd0;
        end else if (capture_pulse && capture_count_q != 3'd7) begin
          capture_count_q <= capture_count_q + 3'd1;
        end
      end

      // Gates pass clk while they are open
      mission_pass_through :
      assert property (@(posedge clk) disable iff (!rst_n) gates_open_q |-> occ_enable[domain]);

      // A domain left running by a run of one domain keeps every clk pulse
      running_pass_through :
      assert property (@(posedge clk) disable iff (!rst_n) running_q[domain] |-> occ_enable[domain]);

      // Every domain gets every shift pulse
      shift_pulse_present :
      assert property (@(posedge clk) disable iff (!rst_n) shift_expected |-> occ_enable[domain]);

      // Shift pulses are one clk period wide
      shift_pulse_single :
      assert property (@(posedge clk) disable iff (!rst_n)
          shift_expected && !gates_open_q && !running_q[domain] |=>
          !occ_enable[domain] || gates_open_q || running_q[domain]);

      // Programmed capture pulses all come, in consecutive cycles from START_d
      capture_pulse_present :
      assert property (@(posedge clk) disable iff (!rst_n) capture_expected |-> occ_enable[domain]);

      // No pulse with the gates closed other than the programmed ones and those of a memory
      // session, which come two edges after the run domain bit
      no_stray_pulse :
      assert property (@(posedge clk) disable iff (!rst_n)
          !gates_open_q && !running_q[domain] && occ_enable[domain] |->
          shift_expected || capture_expected || memory_run_q[domain]);

      memory_run_pulse :
      assert property (@(posedge clk) disable iff (!rst_n)
          memory_run_q[domain] |-> occ_enable[domain]);

      // A domain outside the set gets no capture pulse
      outside_set_no_capture :
      assert property (@(posedge clk) disable iff (!rst_n)
          !domains_q[domain] && capture_age_q != 6'd0 && !gates_open_q && !running_q[domain] &&
          !shift_expected && !memory_run_q[domain] |-> !occ_enable[domain]);

      // Exactly COUNT_d capture pulses per window
      capture_count_exact :
      assert property (@(posedge clk) disable iff (!rst_n)
          capture_age_q == 6'(se_pre_q) + 6'(CAPTURE_SLOTS) |->
          capture_count_q == (domains_q[domain] ? count : 3'd0));
    end
  endgenerate

endmodule
