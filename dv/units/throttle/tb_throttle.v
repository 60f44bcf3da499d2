// Throttle unit harness

module tb_throttle #(
    parameter integer TEMP_WIDTH = 10
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [TEMP_WIDTH-1:0] mon_temp_code,
    input  wire                  mon_temp_toggle,
    input  wire                  mon_vdd_warn,
    input  wire                  rf_thr_enable,
    input  wire [           1:0] rf_thr_supply_level,
    input  wire [           7:0] rf_thr_max_age,
    input  wire [TEMP_WIDTH-1:0] rf_thr_th_1,
    input  wire [TEMP_WIDTH-1:0] rf_thr_th_2,
    input  wire [TEMP_WIDTH-1:0] rf_thr_th_3,
    input  wire [TEMP_WIDTH-1:0] rf_thr_th_crit,
    input  wire [TEMP_WIDTH-1:0] rf_thr_hyst,
    input  wire [          15:0] rf_thr_supply_hold,
    input  wire                  seq_run_start,
    input  wire                  seq_thr_run,
    input  wire                  shift_thr_wait,
    output wire [TEMP_WIDTH-1:0] thr_code,
    output wire [           2:0] thr_flags,
    output wire                  thr_critical,
    output wire                  thr_warn,
    output wire                  thr_supply_on,
    output wire                  thr_valid,
    output wire                  thr_stale,
    output wire [           1:0] thr_level,
    output wire [           1:0] thr_level_next,
    output wire                  thr_crit_req,
    output wire [           1:0] thr_max_level,
    output wire                  thr_throttled,
    output wire [          31:0] thr_added
);

  // Hold clk low until the testbench turns it on
  // Each module's copy of a port starts from its own random value in Verilator, so a clock
  // that is high at time zero gives a rising edge before any reset. cocotb sets
  // tb_clocks_on once rst_n is asserted.
  reg  tb_clocks_on;
  wire tb_clk;

  initial tb_clocks_on = 1'b0;

  assign tb_clk = clk & tb_clocks_on;

  bdf_throttle #(
      .TEMP_WIDTH(TEMP_WIDTH)
  ) u_throttle (
      .clk                (tb_clk),
      .rst_n              (rst_n),
      .mon_temp_code      (mon_temp_code),
      .mon_temp_toggle    (mon_temp_toggle),
      .mon_vdd_warn       (mon_vdd_warn),
      .rf_thr_enable      (rf_thr_enable),
      .rf_thr_supply_level(rf_thr_supply_level),
      .rf_thr_max_age     (rf_thr_max_age),
      .rf_thr_th_1        (rf_thr_th_1),
      .rf_thr_th_2        (rf_thr_th_2),
      .rf_thr_th_3        (rf_thr_th_3),
      .rf_thr_th_crit     (rf_thr_th_crit),
      .rf_thr_hyst        (rf_thr_hyst),
      .rf_thr_supply_hold (rf_thr_supply_hold),
      .seq_run_start      (seq_run_start),
      .seq_thr_run        (seq_thr_run),
      .shift_thr_wait     (shift_thr_wait),
      .thr_code           (thr_code),
      .thr_flags          (thr_flags),
      .thr_critical       (thr_critical),
      .thr_warn           (thr_warn),
      .thr_supply_on      (thr_supply_on),
      .thr_valid          (thr_valid),
      .thr_stale          (thr_stale),
      .thr_level          (thr_level),
      .thr_level_next     (thr_level_next),
      .thr_crit_req       (thr_crit_req),
      .thr_max_level      (thr_max_level),
      .thr_throttled      (thr_throttled),
      .thr_added          (thr_added)
  );

endmodule
