// Clock gate proof wrapper

module bdf_gate_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        seq_gates_open,
    input wire [ 1:0] seq_domain_run,
    input wire [ 1:0] seq_domains,
    input wire [15:0] seq_pulse_count,
    input wire [31:0] seq_pulse_start,
    input wire        shift_pulse_early,
    input wire        shift_capture_valid,
    input wire [ 3:0] shift_capture_slot,
    input wire [ 1:0] mb_domains_run,
    input wire        enable_settle
);

  // Gate enables of the controller, connected by the proof script
  (* keep *)wire [1:0] gate_enable;

  wire [1:0] cut_clk;

  bdf_occ u_occ (
      .clk(clk),
      .rst_n(rst_n),
      .seq_gates_open(seq_gates_open),
      .seq_domain_run(seq_domain_run),
      .seq_domains(seq_domains),
      .seq_pulse_count(seq_pulse_count),
      .seq_pulse_start(seq_pulse_start),
      .shift_pulse_early(shift_pulse_early),
      .shift_capture_valid(shift_capture_valid),
      .shift_capture_slot(shift_capture_slot),
      .mb_domains_run(mb_domains_run),
      .cut_clk(cut_clk)
  );

  // A second gate sees the enable after a clock-to-output delay that ends while clk is high
  reg  enable_late_q;
  wire late_clk;

  bdf_clock_gate u_late_gate (
      .clk        (clk),
      .enable     (enable_late_q),
      .test_enable(1'b0),
      .gated_clk  (late_clk)
  );

  // Values of the previous time step
  reg started = 1'b0;
  reg clk_past;
  reg rst_n_past;
  reg [1:0] cut_clk_past;
  reg [1:0] gate_enable_past;
  reg late_clk_past;

  always @($global_clock) begin
    started <= 1'b1;
    clk_past <= clk;
    rst_n_past <= rst_n;
    cut_clk_past <= cut_clk;
    gate_enable_past <= gate_enable;
    late_clk_past <= late_clk;
    if (enable_settle) begin
      enable_late_q <= gate_enable[0];
    end
  end

  wire clk_rise = clk && !clk_past;
  wire clk_fall = !clk && clk_past;

  always @* begin
    if (!started) begin
      assume (!clk && !rst_n);
    end
    if (started && !clk) begin
      assume (enable_late_q == gate_enable[0]);
    end

    if (started) begin
      // The gate enables are flops on the rising edge of clk
      if (rst_n && rst_n_past && !clk_rise) begin
        assert (gate_enable == gate_enable_past);
      end

      // Gated clocks rise and fall only with clk, so every pulse is a whole one
      assert ((cut_clk & ~cut_clk_past) == 2'b00 || clk_rise);
      assert ((~cut_clk & cut_clk_past) == 2'b00 || clk_fall);
      assert (!late_clk || late_clk_past || clk_rise);
      assert (late_clk || !late_clk_past || clk_fall);
    end
  end

endmodule
