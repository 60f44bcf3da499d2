// Clock controller proof wrapper

module bdf_occ_formal (
    input logic clk,
    input logic seq_sess_start,
    input logic seq_stop,
    input logic seq_load_last,
    input logic seq_scan_on,
    input logic seq_gates_open
);

  `include "bdf_defs.vh"

  localparam integer NUM_DOMAINS = 2;
  localparam integer MAX_CHAIN_LEN = 2;
  localparam integer SLICE_BITS = 1;

  // Program limits that keep one pattern within the proof depth
  localparam integer SE_LIMIT = 3;
  localparam integer START_LIMIT = 4;
  localparam integer INIT_LIMIT = 8;

  // Hold reset for the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Pick one legal program, held for the whole run
  logic [1:0] cfg_div_sel;
  logic [3:0] cfg_se_pre;
  logic [3:0] cfg_se_post;
  logic [NUM_DOMAINS-1:0] cfg_domains;
  logic [15:0] cfg_pulse_count;
  logic [31:0] cfg_pulse_start;
  logic [1:0] cfg_mode;
  logic [6:0] cfg_init;

  always_ff @(posedge clk) begin
    cfg_div_sel <= cfg_div_sel;
    cfg_se_pre <= cfg_se_pre;
    cfg_se_post <= cfg_se_post;
    cfg_domains <= cfg_domains;
    cfg_pulse_count <= cfg_pulse_count;
    cfg_pulse_start <= cfg_pulse_start;
    cfg_mode <= cfg_mode;
    cfg_init <= cfg_init;
  end

  // Work out NSLOT and WN from the program
  logic [4:0] slot_end[NUM_DOMAINS];
  logic [4:0] cfg_nslot;
  logic [3:0] cfg_half;
  logic [3:0] cfg_post;
  logic [6:0] cfg_capture;
  logic [6:0] cfg_window;

  always_comb begin
    cfg_nslot = 5'd0;
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      slot_end[domain] = 5'(cfg_pulse_start[4*domain+:4]) + 5'(cfg_pulse_count[2*domain+:2]) + 5'd1;
      if (cfg_domains[domain] && slot_end[domain] > cfg_nslot) begin
        cfg_nslot = slot_end[domain];
      end
    end
    cfg_half = (cfg_div_sel == DIV_SEL_2) ? 4'd1 : (cfg_div_sel == DIV_SEL_4) ? 4'd2 : 4'd4;
    cfg_post = (cfg_se_post > cfg_half) ? cfg_se_post : cfg_half;
    cfg_capture = 7'(cfg_se_pre) + 7'(cfg_nslot) + 7'(cfg_post);
    cfg_window = (cfg_mode == MODE_TOPUP && cfg_init > cfg_capture) ? cfg_init : cfg_capture;
  end

  // Design under proof
  logic [NUM_DOMAINS-1:0] cut_se;
  logic [NUM_DOMAINS-1:0] cut_clk;
  logic chan_strobe;
  logic shift_pulse_early;
  logic shift_capture_valid;
  logic [3:0] shift_capture_slot;
  logic shift_slice;
  logic shift_slice_first;
  logic [SLICE_BITS-1:0] shift_slice_index;
  logic shift_lead_w0;
  logic shift_window_w0;
  logic shift_tail_w0;
  logic shift_load_start;
  logic shift_done;
  logic shift_topup_clear;
  logic shift_topup_inject;
  logic shift_raw_slice;
  logic shift_raw_first;
  logic shift_raw_end;

  bdf_shift_ctrl #(
      .NUM_DOMAINS  (NUM_DOMAINS),
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN)
  ) u_shift_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .seq_sess_start(seq_sess_start),
      .seq_stop(seq_stop),
      .seq_load_last(seq_load_last),
      .seq_scan_on(seq_scan_on),
      .seq_scope(1'b0),
      .seq_scope_domain(3'd0),
      .seq_div_sel(cfg_div_sel),
      .seq_se_pre(cfg_se_pre),
      .seq_se_post(cfg_se_post),
      .seq_nslot(cfg_nslot),
      .seq_window(cfg_window),
      .seq_domains(cfg_domains),
      .seq_mode(cfg_mode),
      .seq_init(cfg_init),
      .mb_active(1'b0),
      .seq_abort(1'b0),
      .seq_lead_extra(14'd0),
      .ssn_stream(1'b0),
      .ssn_rx_ok(1'b0),
      .ssn_tx_ok(1'b0),
      .seq_throttle(1'b0),
      .thr_level_next(2'd0),
      .rf_thr_gap_1(8'd0),
      .rf_thr_gap_2(8'd0),
      .shift_thr_wait(),
      .cut_se(cut_se),
      .chan_strobe(chan_strobe),
      .shift_rx_take(),
      .shift_tx_push(),
      .shift_pulse_early(shift_pulse_early),
      .shift_capture_valid(shift_capture_valid),
      .shift_capture_slot(shift_capture_slot),
      .shift_slice(shift_slice),
      .shift_slice_first(shift_slice_first),
      .shift_slice_index(shift_slice_index),
      .shift_lead_w0(shift_lead_w0),
      .shift_window_w0(shift_window_w0),
      .shift_tail_w0(shift_tail_w0),
      .shift_load_start(shift_load_start),
      .shift_done(shift_done),
      .shift_cut(),
      .shift_topup_clear(shift_topup_clear),
      .shift_topup_inject(shift_topup_inject),
      .shift_raw_slice(shift_raw_slice),
      .shift_raw_first(shift_raw_first),
      .shift_raw_end(shift_raw_end)
  );

  bdf_occ #(
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_occ (
      .clk(clk),
      .rst_n(rst_n),
      .seq_gates_open(seq_gates_open),
      .seq_domain_run({NUM_DOMAINS{1'b1}}),
      .seq_domains(cfg_domains),
      .seq_pulse_count(cfg_pulse_count),
      .seq_pulse_start(cfg_pulse_start),
      .shift_pulse_early(shift_pulse_early),
      .shift_capture_valid(shift_capture_valid),
      .shift_capture_slot(shift_capture_slot),
      .mb_domains_run({NUM_DOMAINS{1'b0}}),
      .cut_clk(cut_clk)
  );

  wire [NUM_DOMAINS-1:0] occ_enable = u_occ.occ_enable_q;

  // Track the session the way the sequencer drives it
  logic session_q;
  logic gates_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      session_q <= 1'b0;
      gates_open_q <= 1'b1;
    end else begin
      gates_open_q <= seq_gates_open;
      if (seq_sess_start) begin
        session_q <= 1'b1;
      end else if (shift_done) begin
        session_q <= 1'b0;
      end
    end
  end

  // Edges since W0 of the current capture window
  logic [6:0] window_age_q;
  logic window_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_age_q  <= 7'd0;
      window_open_q <= 1'b0;
    end else if (shift_window_w0) begin
      window_age_q  <= 7'd1;
      window_open_q <= 1'b1;
    end else if (shift_load_start || shift_done) begin
      window_open_q <= 1'b0;
    end else if (window_open_q && window_age_q != 7'd127) begin
      window_age_q <= window_age_q + 7'd1;
    end
  end

  // Count the pulses of each domain in the window
  logic [2:0] pulse_count_q[NUM_DOMAINS];
  logic [NUM_DOMAINS-1:0] pulse_ended_q;
  logic [NUM_DOMAINS-1:0] window_pulse;

  always_comb begin
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      window_pulse[domain] = window_open_q && !shift_load_start && !shift_done &&
          !gates_open_q && occ_enable[domain];
    end
  end

  always_ff @(posedge clk) begin
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      if (!rst_n || shift_window_w0) begin
        pulse_count_q[domain] <= 3'd0;
        pulse_ended_q[domain] <= 1'b0;
      end else if (window_pulse[domain]) begin
        if (pulse_count_q[domain] != 3'd7) begin
          pulse_count_q[domain] <= pulse_count_q[domain] + 3'd1;
        end
      end else if (pulse_count_q[domain] != 3'd0) begin
        pulse_ended_q[domain] <= 1'b1;
      end
    end
  end

  // Drive the inputs as the sequencer does
  always @(posedge clk) begin
    assume (cfg_div_sel != 2'd3);
    assume (cfg_se_pre != 4'd0 && cfg_se_pre <= 4'(SE_LIMIT));
    assume (cfg_se_post != 4'd0 && cfg_se_post <= 4'(SE_LIMIT));
    assume (cfg_mode == MODE_BIST || cfg_mode == MODE_TOPUP);
    assume (cfg_domains != '0);
    assume (cfg_init != 7'd0 && cfg_init <= 7'(INIT_LIMIT));
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      assume (cfg_pulse_start[4*domain+:4] <= 4'(START_LIMIT));
    end
    if (!rst_n || session_q) begin
      assume (!seq_sess_start);
    end
    if (session_q || seq_sess_start) begin
      assume (seq_scan_on && !seq_gates_open);
    end
  end

  // Programmed pulses in consecutive cycles, none to a domain left out, none clipped
  always @(posedge clk) begin
    if (rst_n) begin
      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        if (window_open_q && (shift_load_start || shift_done)) begin
          assert (pulse_count_q[domain] ==
                  (cfg_domains[domain] ? 3'(cfg_pulse_count[2*domain+:2]) + 3'd1 : 3'd0));
        end
        if (window_pulse[domain]) begin
          assert (!pulse_ended_q[domain]);
          assert (window_age_q >= 7'(cfg_se_pre) + 7'(cfg_pulse_start[4*domain+:4]));
        end
      end
      if (session_q && !window_open_q && !gates_open_q) begin
        assert (occ_enable == '0 || occ_enable == '1);
      end
    end
  end

endmodule
