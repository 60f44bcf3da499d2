// Sequencer session fields and load counters

module bdf_seq_session #(
    parameter integer NUM_CHANNELS = 2,
    parameter integer NUM_DOMAINS  = 2,
    parameter integer PRPG_WIDTH   = 32
) (
    input wire clk,
    input wire rst_n,

    input wire        sess_latch,
    input wire        sess_rerun,
    input wire [23:0] rerun_first_pattern,
    input wire [23:0] rerun_loads_left,
    input wire [23:0] rerun_reseed_left,
    input wire [ 5:0] rerun_seed_index,
    input wire        load_start,

    input wire [1:0] rf_div_sel,
    input wire [3:0] rf_se_pre,
    input wire [3:0] rf_se_post,

    input wire [            1:0] rf_sess_mode,
    input wire [NUM_DOMAINS-1:0] rf_sess_domains,
    input wire [            2:0] rf_sess_fill,
    input wire                   rf_sess_dyn_mask,
    input wire [            6:0] rf_sess_init,
    input wire [           23:0] rf_sess_patterns,
    input wire [           23:0] rf_sess_reseed,
    input wire [           23:0] rf_sess_checkpoint,
    input wire [            5:0] rf_sess_seed_base,
    input wire [            9:0] rf_sess_golden_base,
    input wire [           15:0] rf_sess_pulse_count,
    input wire [           31:0] rf_sess_pulse_start,
    input wire [ PRPG_WIDTH-1:0] rf_sess_mask_seed,
    input wire [          127:0] rf_sess_xslice,

    output wire [            1:0] seq_div_sel,
    output wire [            3:0] seq_se_pre,
    output wire [            3:0] seq_se_post,
    output wire [            4:0] seq_nslot,
    output wire [            6:0] seq_window,
    output wire [NUM_DOMAINS-1:0] seq_domains,
    output wire [           15:0] seq_pulse_count,
    output wire [           31:0] seq_pulse_start,
    output wire [            1:0] seq_mode,
    output wire [            6:0] seq_init,
    output wire [            2:0] seq_fill,
    output wire                   seq_dyn_mask,
    output wire [ PRPG_WIDTH-1:0] seq_mask_seed,
    output wire [          127:0] seq_xslice,
    output wire [            9:0] seq_golden_base,

    output wire [23:0] seq_pattern,
    output wire        seq_load_first,
    output wire        seq_interval_end,
    output wire        seq_reseed_next,
    output wire [15:0] seq_interval,
    output wire [ 5:0] seq_seed_index,
    output wire        load_last
);

  `include "bdf_defs.vh"
  `include "bdf_regmap.vh"

  localparam integer MAX_DOMAINS = 8;
  localparam integer INIT_RING_VALUE = (PRPG_WIDTH + NUM_CHANNELS - 1) / NUM_CHANNELS;
  localparam [6:0] INIT_RING = INIT_RING_VALUE[6:0];

  // Latch the session fields
  reg [            1:0] div_sel_q;
  reg [            3:0] se_pre_q;
  reg [            3:0] se_post_q;
  reg [NUM_DOMAINS-1:0] domains_q;
  reg [           15:0] pulse_count_q;
  reg [           31:0] pulse_start_q;
  reg [            1:0] mode_q;
  reg [            6:0] init_q;
  reg [            2:0] fill_q;
  reg                   dyn_mask_q;
  reg [ PRPG_WIDTH-1:0] mask_seed_q;
  reg [          127:0] xslice_q;
  reg [            9:0] golden_base_q;
  reg [           23:0] reseed_q;
  reg [           23:0] checkpoint_q;

  // Limit the default INIT to four shift periods
  reg [            6:0] init_limit;

  always @* begin
    case (rf_div_sel)
      DIV_SEL_2: init_limit = 7'd8;
      DIV_SEL_4: init_limit = 7'd16;
      default:   init_limit = 7'd32;
    endcase
  end

  wire [6:0] init_default = (INIT_RING < init_limit) ? INIT_RING : init_limit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_sel_q     <= DIV_SEL_2;
      se_pre_q      <= 4'd0;
      se_post_q     <= 4'd0;
      domains_q     <= {NUM_DOMAINS{1'b0}};
      pulse_count_q <= 16'd0;
      pulse_start_q <= 32'd0;
      mode_q        <= MODE_BIST;
      init_q        <= 7'd0;
      fill_q        <= FILL_OFF;
      dyn_mask_q    <= 1'b0;
      mask_seed_q   <= {PRPG_WIDTH{1'b0}};
      xslice_q      <= 128'd0;
      golden_base_q <= 10'd0;
      reseed_q      <= 24'd0;
      checkpoint_q  <= 24'd0;
    end else if (sess_latch) begin
      div_sel_q     <= rf_div_sel;
      se_pre_q      <= rf_se_pre;
      se_post_q     <= rf_se_post;
      domains_q     <= rf_sess_domains;
      pulse_count_q <= rf_sess_pulse_count;
      pulse_start_q <= rf_sess_pulse_start;
      mode_q        <= sess_rerun ? MODE_RERUN : rf_sess_mode;
      init_q        <= (rf_sess_init == 7'd0) ? init_default : rf_sess_init;
      fill_q        <= rf_sess_fill;
      dyn_mask_q    <= rf_sess_dyn_mask;
      mask_seed_q   <= rf_sess_mask_seed;
      xslice_q      <= rf_sess_xslice;
      golden_base_q <= rf_sess_golden_base;
      reseed_q      <= rf_sess_reseed;
      checkpoint_q  <= rf_sess_checkpoint;
    end
  end

  assign seq_div_sel = div_sel_q;
  assign seq_se_pre = se_pre_q;
  assign seq_se_post = se_post_q;
  assign seq_domains = domains_q;
  assign seq_pulse_count = pulse_count_q;
  assign seq_pulse_start = pulse_start_q;
  assign seq_mode = mode_q;
  assign seq_init = init_q;
  assign seq_fill = fill_q;
  assign seq_dyn_mask = dyn_mask_q;
  assign seq_mask_seed = mask_seed_q;
  assign seq_xslice = xslice_q;
  assign seq_golden_base = golden_base_q;

  // Find the slot end of each domain in the set
  reg [MAX_DOMAINS*5-1:0] slot_end;
  integer domain;

  always @* begin
    slot_end = {(MAX_DOMAINS * 5) {1'b0}};
    for (domain = 0; domain < NUM_DOMAINS; domain = domain + 1) begin
      if (domains_q[domain]) begin
        slot_end[5*domain+:5] = {1'b0, pulse_start_q[RM_PULSE_START_FIELD*domain+:4]} +
            {3'b000, pulse_count_q[RM_PULSE_COUNT_FIELD*domain+:2]} + 5'd1;
      end
    end
  end

  // Take the largest slot end as a balanced tree
  function [4:0] slot_max;
    input [4:0] first;
    input [4:0] second;
    begin
      slot_max = (first > second) ? first : second;
    end
  endfunction

  wire [4:0] slot_max01 = slot_max(slot_end[4:0], slot_end[9:5]);
  wire [4:0] slot_max23 = slot_max(slot_end[14:10], slot_end[19:15]);
  wire [4:0] slot_max45 = slot_max(slot_end[24:20], slot_end[29:25]);
  wire [4:0] slot_max67 = slot_max(slot_end[34:30], slot_end[39:35]);
  wire [4:0] slot_max03 = slot_max(slot_max01, slot_max23);
  wire [4:0] slot_max47 = slot_max(slot_max45, slot_max67);
  wire [4:0] slot_max07 = slot_max(slot_max03, slot_max47);

  reg  [4:0] nslot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nslot_q <= 5'd0;
    end else begin
      nslot_q <= slot_max07;
    end
  end

  assign seq_nslot = nslot_q;

  // Derive the window length from the slot count
  reg [3:0] half_period;

  always @* begin
    case (div_sel_q)
      DIV_SEL_2: half_period = 4'd1;
      DIV_SEL_4: half_period = 4'd2;
      default:   half_period = 4'd4;
    endcase
  end

  wire [3:0] window_post = (se_post_q > half_period) ? se_post_q : half_period;
  wire [6:0] window_capture = {3'b000, se_pre_q} + {2'b00, nslot_q} + {3'b000, window_post};
  wire       window_init = (mode_q == MODE_TOPUP) && (init_q > window_capture);

  reg  [6:0] window_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= 7'd0;
    end else begin
      window_q <= window_init ? init_q : window_capture;
    end
  end

  assign seq_window = window_q;

  // Count loads
  //
  // The counters describe the next load. Every flag of that load is then a compare with
  // zero or one, so the outputs update in the cycle after shift_load_start without a
  // wide compare on the path.
  reg [23:0] next_load_q;
  reg [23:0] loads_left_q;
  reg [23:0] reseed_left_q;
  reg [23:0] interval_left_q;
  reg [15:0] interval_index_q;
  reg first_pending_q;
  reg reseed_on_q;
  reg checkpoint_on_q;

  reg [23:0] pattern_q;
  reg load_first_q;
  reg interval_end_q;
  reg reseed_next_q;
  reg [15:0] interval_q;
  reg [5:0] seed_index_q;
  reg load_last_q;

  wire next_is_last = (loads_left_q == 24'd0);
  wire rerun_q = (mode_q == MODE_RERUN);
  wire        next_ends_interval = !first_pending_q && !rerun_q &&
      (next_is_last || (checkpoint_on_q && (interval_left_q == 24'd1)));

  // A re-run reseeds before every load that it applies, and BIST before every load but the filler
  wire        next_reseeds = (mode_q != MODE_TOPUP) && reseed_on_q && (reseed_left_q == 24'd1) &&
      (rerun_q ? !next_is_last : (loads_left_q > 24'd1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_load_q      <= 24'd0;
      loads_left_q     <= 24'd0;
      reseed_left_q    <= 24'd0;
      interval_left_q  <= 24'd0;
      interval_index_q <= 16'd0;
      first_pending_q  <= 1'b0;
      reseed_on_q      <= 1'b0;
      checkpoint_on_q  <= 1'b0;
      pattern_q        <= 24'd0;
      load_first_q     <= 1'b0;
      interval_end_q   <= 1'b0;
      reseed_next_q    <= 1'b0;
      interval_q       <= 16'd0;
      seed_index_q     <= 6'd0;
      load_last_q      <= 1'b0;
    end else if (sess_latch) begin
      next_load_q      <= sess_rerun ? rerun_first_pattern : 24'd0;
      loads_left_q     <= sess_rerun ? rerun_loads_left : rf_sess_patterns;
      reseed_left_q    <= sess_rerun ? rerun_reseed_left : rf_sess_reseed;
      interval_left_q  <= rf_sess_checkpoint;
      interval_index_q <= 16'd0;
      first_pending_q  <= 1'b1;
      reseed_on_q      <= (rf_sess_reseed != 24'd0);
      checkpoint_on_q  <= (rf_sess_checkpoint != 24'd0);
      pattern_q        <= sess_rerun ? rerun_first_pattern : 24'd0;
      load_first_q     <= 1'b1;
      interval_end_q   <= 1'b0;
      reseed_next_q    <= 1'b0;
      interval_q       <= 16'd0;
      seed_index_q     <= sess_rerun ? rerun_seed_index : rf_sess_seed_base;
      load_last_q      <= 1'b0;
    end else if (load_start) begin
      // Set the flags of the load that starts now
      pattern_q       <= next_load_q;
      load_first_q    <= first_pending_q;
      interval_end_q  <= next_ends_interval;
      reseed_next_q   <= next_reseeds;
      interval_q      <= interval_index_q;
      load_last_q     <= next_is_last;
      first_pending_q <= 1'b0;

      // Name the seed of the reseed after this load
      if (next_reseeds) begin
        seed_index_q <= seed_index_q + 6'd1;
      end

      // Count towards the next load
      next_load_q  <= next_load_q + 24'd1;
      loads_left_q <= loads_left_q - 24'd1;

      if (reseed_on_q) begin
        reseed_left_q <= (reseed_left_q == 24'd1) ? reseed_q : reseed_left_q - 24'd1;
      end

      if (next_ends_interval) begin
        interval_left_q  <= checkpoint_q;
        interval_index_q <= interval_index_q + 16'd1;
      end else if (!first_pending_q && checkpoint_on_q) begin
        interval_left_q <= interval_left_q - 24'd1;
      end
    end
  end

  assign seq_pattern = pattern_q;
  assign seq_load_first = load_first_q;
  assign seq_interval_end = interval_end_q;
  assign seq_reseed_next = reseed_next_q;
  assign seq_interval = interval_q;
  assign seq_seed_index = seed_index_q;
  assign load_last = load_last_q;

endmodule
