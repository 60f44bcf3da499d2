// Sequencer checker binding for the unit test

// Hold the checker clock low until the testbench turns it on
// Each module's copy of a port starts from its own random value in Verilator, so a clock
// that is high at time zero gives a rising edge before any reset, on which the checker
// samples random state. cocotb sets tb_clocks_on once rst_n is asserted.
module tb_seq_clock_hold (
    input  wire clk,
    output wire clk_held
);

  reg tb_clocks_on;

  initial tb_clocks_on = 1'b0;

  assign clk_held = clk & tb_clocks_on;

endmodule

bind bdf_seq tb_seq_clock_hold u_clock_hold (
    .clk(clk),
    .clk_held()
);

bind bdf_seq bdf_seq_checker #(
    .NUM_DOMAINS(NUM_DOMAINS)
) u_seq_checker (
    .*,
    .clk(u_clock_hold.clk_held)
);

bind bdf_seq bdf_seq_cover u_seq_cover (
    .*,
    .clk(u_clock_hold.clk_held)
);
