// Shift throttle

module bdf_throttle #(
    parameter integer TEMP_WIDTH = 10
) (
    input wire clk,
    input wire rst_n,

    input wire [TEMP_WIDTH-1:0] mon_temp_code,
    input wire                  mon_temp_toggle,
    input wire                  mon_vdd_warn,

    input wire                  rf_thr_enable,
    input wire [           1:0] rf_thr_supply_level,
    input wire [           7:0] rf_thr_max_age,
    input wire [TEMP_WIDTH-1:0] rf_thr_th_1,
    input wire [TEMP_WIDTH-1:0] rf_thr_th_2,
    input wire [TEMP_WIDTH-1:0] rf_thr_th_3,
    input wire [TEMP_WIDTH-1:0] rf_thr_th_crit,
    input wire [TEMP_WIDTH-1:0] rf_thr_hyst,
    input wire [          15:0] rf_thr_supply_hold,

    input wire seq_run_start,
    input wire seq_thr_run,
    input wire shift_thr_wait,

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

  `include "bdf_defs.vh"

  localparam integer PRESCALE_BITS = $clog2(THR_AGE_UNIT_CYCLES);

  // Edges from the release until the copy of the toggle holds the sampled pin
  localparam integer THR_ARM_WIDTH = 2;
  localparam [THR_ARM_WIDTH-1:0] THR_ARM_EDGES = 2'd3;

  wire                       thr_toggle_sync;
  wire                       thr_warn_sync;

  reg  [  THR_ARM_WIDTH-1:0] thr_arm_q;
  wire                       thr_armed;
  reg                        thr_toggle_seen_q;
  reg  [     TEMP_WIDTH-1:0] thr_code_q;
  reg                        thr_valid_q;
  reg  [  PRESCALE_BITS-1:0] thr_prescale_q;
  reg  [  THR_AGE_WIDTH-1:0] thr_age_q;
  reg  [                2:0] thr_flags_q;
  reg                        thr_critical_q;
  reg                        thr_stale_q;
  reg  [ THR_HOLD_WIDTH-1:0] thr_hold_q;
  reg                        thr_supply_on_q;
  reg  [THR_LEVEL_WIDTH-1:0] thr_supply_level_q;
  reg  [THR_LEVEL_WIDTH-1:0] thr_level_q;
  reg                        thr_crit_req_q;
  reg  [THR_LEVEL_WIDTH-1:0] thr_max_level_q;
  reg                        thr_throttled_q;
  reg  [THR_ADDED_WIDTH-1:0] thr_added_q;

  // Synchronize the conversion toggle and the supply warning
  bdf_sync u_toggle_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .data_in (mon_temp_toggle),
      .data_out(thr_toggle_sync)
  );

  bdf_sync u_warn_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .data_in (mon_vdd_warn),
      .data_out(thr_warn_sync)
  );

  // Arm the take once the copy of the toggle holds the level sampled at the release
  // The synchronizer and the copy reset low whatever the pin's level, so the first edges
  // after rst_n would show a toggle that is high at the release as a change. No code is
  // taken for it, because the sensor may be changing the bus at those edges.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_arm_q <= {THR_ARM_WIDTH{1'b0}};
    end else if (!thr_armed) begin
      thr_arm_q <= thr_arm_q + 1'b1;
    end
  end

  assign thr_armed = thr_arm_q == THR_ARM_EDGES;

  // Take the code in the cycle after the synchronized toggle changes
  // The code bus is not synchronized. The sensor holds it for at least 4 clk periods after
  // the toggle changes, and the timing constraints bound its pins to this register to one
  // period, so every bit has settled when it is taken.
  wire thr_take = thr_armed && (thr_toggle_sync != thr_toggle_seen_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_toggle_seen_q <= 1'b0;
      thr_code_q        <= {TEMP_WIDTH{1'b0}};
      thr_valid_q       <= 1'b0;
    end else begin
      thr_toggle_seen_q <= thr_toggle_sync;
      if (thr_take) begin
        thr_code_q  <= mon_temp_code;
        thr_valid_q <= 1'b1;
      end
    end
  end

  // Count the code age in units of 1024 cycles, saturating
  wire [PRESCALE_BITS:0] thr_prescale_next = {1'b0, thr_prescale_q} + 1'b1;
  wire                   thr_age_full = &thr_age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_prescale_q <= {PRESCALE_BITS{1'b0}};
      thr_age_q      <= {THR_AGE_WIDTH{1'b0}};
    end else if (thr_take) begin
      thr_prescale_q <= {PRESCALE_BITS{1'b0}};
      thr_age_q      <= {THR_AGE_WIDTH{1'b0}};
    end else begin
      thr_prescale_q <= thr_prescale_next[PRESCALE_BITS-1:0];
      if (thr_prescale_next[PRESCALE_BITS] && !thr_age_full) begin
        thr_age_q <= thr_age_q + 1'b1;
      end
    end
  end

  // Compare the code with each threshold, sums one bit wider so they never wrap
  wire [TEMP_WIDTH:0] thr_code_plus_hyst = {1'b0, thr_code_q} + {1'b0, rf_thr_hyst};
  wire [TEMP_WIDTH*4-1:0] thr_thresholds = {rf_thr_th_crit, rf_thr_th_3, rf_thr_th_2, rf_thr_th_1};
  wire [3:0] thr_flags_now = {thr_critical_q, thr_flags_q};
  reg [3:0] thr_flags_next;
  integer flag;

  always @(*) begin
    for (flag = 0; flag < 4; flag = flag + 1) begin
      if (thr_code_q >= thr_thresholds[TEMP_WIDTH*flag+:TEMP_WIDTH]) begin
        thr_flags_next[flag] = 1'b1;
      end else if (thr_code_plus_hyst < {1'b0, thr_thresholds[TEMP_WIDTH*flag+:TEMP_WIDTH]}) begin
        thr_flags_next[flag] = 1'b0;
      end else begin
        thr_flags_next[flag] = thr_flags_now[flag];
      end
    end
  end

  // Register the flags and the stale state
  // The flags stay clear until the first code is taken, so the reset value of the status
  // holds while no conversion has arrived, whatever the thresholds. The level in force is
  // 3 all that time because the code is stale.
  wire thr_age_expired = (rf_thr_max_age != {THR_AGE_WIDTH{1'b0}}) && (thr_age_q >= rf_thr_max_age);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_flags_q    <= 3'b000;
      thr_critical_q <= 1'b0;
      thr_stale_q    <= 1'b1;
    end else begin
      if (thr_valid_q) begin
        thr_flags_q    <= thr_flags_next[2:0];
        thr_critical_q <= thr_flags_next[3];
      end
      thr_stale_q <= !thr_valid_q || thr_age_expired;
    end
  end

  // Hold the supply request for SUPPLY_HOLD cycles after the warning falls
  wire thr_supply_next = thr_warn_sync || (thr_hold_q != {THR_HOLD_WIDTH{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_hold_q         <= {THR_HOLD_WIDTH{1'b0}};
      thr_supply_on_q    <= 1'b0;
      thr_supply_level_q <= {THR_LEVEL_WIDTH{1'b0}};
    end else begin
      if (thr_warn_sync) begin
        thr_hold_q <= rf_thr_supply_hold;
      end else if (thr_supply_next) begin
        thr_hold_q <= thr_hold_q - 1'b1;
      end
      thr_supply_on_q    <= thr_supply_next;
      thr_supply_level_q <= thr_supply_next ? rf_thr_supply_level : {THR_LEVEL_WIDTH{1'b0}};
    end
  end

  // Pick the level in force from the registered flags, stale state and supply level
  wire [THR_LEVEL_WIDTH-1:0] thr_temp_level = thr_flags_q[2] ? 2'd3 :
      thr_flags_q[1] ? 2'd2 : thr_flags_q[0] ? 2'd1 : 2'd0;
  wire thr_hold_all = thr_critical_q || thr_stale_q;

  // The shift controller decides a period's wait from this level one cycle ahead
  reg [THR_LEVEL_WIDTH-1:0] thr_level_d;

  always @(*) begin
    if (thr_hold_all) begin
      thr_level_d = THR_LEVEL_HOLD;
    end else if (thr_supply_level_q > thr_temp_level) begin
      thr_level_d = thr_supply_level_q;
    end else begin
      thr_level_d = thr_temp_level;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_level_q    <= THR_LEVEL_HOLD;
      thr_crit_req_q <= 1'b0;
    end else begin
      thr_level_q    <= thr_level_d;
      thr_crit_req_q <= rf_thr_enable && thr_hold_all;
    end
  end

  // Record the run's highest level and its wait cycles
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_max_level_q <= {THR_LEVEL_WIDTH{1'b0}};
      thr_throttled_q <= 1'b0;
      thr_added_q     <= {THR_ADDED_WIDTH{1'b0}};
    end else if (seq_run_start) begin
      thr_max_level_q <= {THR_LEVEL_WIDTH{1'b0}};
      thr_throttled_q <= 1'b0;
      thr_added_q     <= {THR_ADDED_WIDTH{1'b0}};
    end else begin
      if (seq_thr_run && thr_level_q > thr_max_level_q) begin
        thr_max_level_q <= thr_level_q;
      end
      if (shift_thr_wait) begin
        thr_throttled_q <= 1'b1;
        if (!(&thr_added_q)) begin
          thr_added_q <= thr_added_q + 1'b1;
        end
      end
    end
  end

  assign thr_code       = thr_code_q;
  assign thr_flags      = thr_flags_q;
  assign thr_critical   = thr_critical_q;
  assign thr_warn       = thr_warn_sync;
  assign thr_supply_on  = thr_supply_on_q;
  assign thr_valid      = thr_valid_q;
  assign thr_stale      = thr_stale_q;
  assign thr_level      = thr_level_q;
  assign thr_level_next = thr_level_d;
  assign thr_crit_req   = thr_crit_req_q;
  assign thr_max_level  = thr_max_level_q;
  assign thr_throttled  = thr_throttled_q;
  assign thr_added      = thr_added_q;

endmodule
