// Sequencer configuration check

module bdf_seq_check #(
    parameter integer MAX_CHAIN_LEN = 256,
    parameter integer NUM_CHANNELS  = 2,
    parameter integer NUM_DOMAINS   = 2,
    parameter integer PRPG_WIDTH    = 32,
    parameter integer NUM_SESSIONS  = 4,
    parameter integer NUM_SEEDS     = 8,
    parameter integer GOLDEN_DEPTH  = 32,
    parameter integer NUM_MEMS      = 4,
    parameter integer SSN_WIDTH     = 8,
    parameter integer NUM_TP_CTRL   = 16,
    parameter integer NUM_TP_OBS    = 16,

    parameter [767:0] TP_CTRL_DOMAIN = 768'd0,
    parameter [767:0] TP_OBS_DOMAIN  = 768'd0
) (
    input wire clk,
    input wire rst_n,

    input wire       check_run,
    input wire       check_scope,
    input wire [2:0] check_domain,

    input wire [ 3:0] rf_run_sessions,
    input wire [ 1:0] rf_div_sel,
    input wire [ 3:0] rf_se_pre,
    input wire [ 3:0] rf_se_post,
    input wire [23:0] rf_timeout,

    input wire        check_stream,
    input wire        rf_ssn_node_en,
    input wire        rf_ssn_rx_en,
    input wire        rf_ssn_tx_en,
    input wire [ 7:0] rf_ssn_packet_m1,
    input wire [12:0] rf_ssn_offset,
    input wire        ssn_overrun,

    input wire rf_thr_enable,
    input wire thr_critical,
    input wire thr_stale,
    input wire thr_valid,

    input wire [  1:0] rf_sess_mode,
    input wire [  7:0] rf_sess_domains,
    input wire [  2:0] rf_sess_fill,
    input wire         rf_sess_dyn_mask,
    input wire [  6:0] rf_sess_init,
    input wire [ 23:0] rf_sess_patterns,
    input wire [ 23:0] rf_sess_reseed,
    input wire [ 23:0] rf_sess_checkpoint,
    input wire [  5:0] rf_sess_seed_base,
    input wire [  9:0] rf_sess_golden_base,
    input wire [ 15:0] rf_sess_pulse_count,
    input wire [ 31:0] rf_sess_pulse_start,
    input wire [127:0] rf_sess_xslice,
    input wire [  2:0] rf_sess_diag_session,
    input wire [ 15:0] rf_sess_diag_interval,
    input wire [  1:0] rf_sess_mem_mode,
    input wire [  3:0] rf_sess_mem_algorithm,
    input wire [  3:0] rf_sess_mem_backgrounds,
    input wire [ 15:0] rf_sess_mem_set,

    input wire [((NUM_TP_CTRL > 0) ? NUM_TP_CTRL : 1)-1:0] rf_tp_ctrl,
    input wire [  ((NUM_TP_OBS > 0) ? NUM_TP_OBS : 1)-1:0] rf_tp_obs,

    output wire [2:0] check_sess_sel,
    output wire [2:0] check_session,
    output wire       check_first_rerun,
    output wire [2:0] check_first_target,
    output wire       check_done,
    output reg  [7:0] check_code,
    output wire       check_throttle
);

  `include "bdf_defs.vh"
  `include "bdf_regmap.vh"
  `include "bdf_mbist_defs.vh"

  localparam integer MAX_DOMAINS = 8;
  localparam integer SEED_AVAIL_BITS = 7;
  localparam integer GOLDEN_AVAIL_BITS = 11;
  localparam integer SEED_LIMIT_BITS = RM_COUNT_WIDTH + SEED_AVAIL_BITS;
  localparam integer GOLDEN_LIMIT_BITS = RM_COUNT_WIDTH + GOLDEN_AVAIL_BITS;
  localparam integer PRODUCT_BITS = RM_COUNT_WIDTH + RM_DIAG_INTERVAL_WIDTH;

  localparam integer DOMAIN_VALID_VALUE = (1 << NUM_DOMAINS) - 1;
  localparam [3:0] SESSION_LIMIT = NUM_SESSIONS[3:0];
  localparam [3:0] DOMAIN_LIMIT = NUM_DOMAINS[3:0];
  localparam [7:0] DOMAIN_VALID = DOMAIN_VALID_VALUE[7:0];
  localparam integer MEM_VALID_VALUE = (1 << NUM_MEMS) - 1;
  localparam [15:0] MEM_VALID = MEM_VALID_VALUE[15:0];
  localparam [3:0] ALGORITHM_LIMIT = MB_ALG_COUNT[3:0];
  localparam [5:0] PULSE_SLOTS = CAPTURE_SLOTS[5:0];
  localparam [RM_XSLICE_INDEX_WIDTH:0] XSLICE_LIMIT = MAX_CHAIN_LEN[RM_XSLICE_INDEX_WIDTH:0];
  localparam [6:0] INIT_LIMIT = 7'd64;
  localparam [SEED_AVAIL_BITS-1:0] SEED_TOTAL = NUM_SEEDS[SEED_AVAIL_BITS-1:0];
  localparam [GOLDEN_AVAIL_BITS-1:0] GOLDEN_TOTAL = GOLDEN_DEPTH[GOLDEN_AVAIL_BITS-1:0];

  // Stream field and bandwidth limits
  localparam integer FIELD_BITS = 16;
  localparam integer PART_BITS_VALUE = NUM_CHANNELS + 1;
  localparam [FIELD_BITS-1:0] PART_BITS = PART_BITS_VALUE[FIELD_BITS-1:0];
  localparam [FIELD_BITS-1:0] LANES = SSN_WIDTH[FIELD_BITS-1:0];
  localparam integer PERIOD_BITS = $clog2(MAX_CHAIN_LEN + 128) + 4;
  localparam [PERIOD_BITS-1:0] CHAIN_LENGTH = MAX_CHAIN_LEN[PERIOD_BITS-1:0];
  localparam integer INIT_RING_VALUE = (PRPG_WIDTH + NUM_CHANNELS - 1) / NUM_CHANNELS;
  localparam [6:0] INIT_RING = (INIT_RING_VALUE > 127) ? 7'd127 : INIT_RING_VALUE[6:0];
  localparam [6:0] STREAM_INIT_LIMIT = SSN_MAX_INIT[6:0];
  localparam [1:0] STREAM_LAST = 2'd3;

  // Name the steps of one session
  localparam [2:0] STEP_SELECT = 3'd0;
  localparam [2:0] STEP_FIELDS = 3'd1;
  localparam [2:0] STEP_PRODUCTS = 3'd2;
  localparam [2:0] STEP_COMPARE = 3'd3;
  localparam [2:0] STEP_DECIDE = 3'd4;
  localparam [2:0] STEP_TARGET = 3'd5;
  localparam [2:0] STEP_MULTIPLY = 3'd6;
  localparam [2:0] STEP_STREAM = 3'd7;
  localparam [3:0] MULTIPLY_LAST = 4'd15;

  reg [2:0] check_step_q;
  reg [2:0] check_sess_q;
  reg topup_s1;
  reg [1:0] stream_count_q;

  wire check_last_sess = ({1'b0, check_sess_q} + 4'd1) == rf_run_sessions;
  wire check_decide = check_run && (check_step_q == STEP_DECIDE);

  // Follow a re-run session to its target
  reg target_pass_q;
  reg target_high_q;
  reg [2:0] target_q;
  reg [3:0] multiply_count_q;
  reg first_rerun_q;
  reg [2:0] first_target_q;

  wire check_fields = check_run && (check_step_q == STEP_FIELDS);
  wire       check_follow = check_fields && !target_pass_q && (rf_sess_mode == MODE_RERUN) &&
      !check_scope;

  assign check_sess_sel = target_pass_q ? target_q : check_sess_q;
  assign check_session = check_sess_q;
  assign check_first_rerun = first_rerun_q;
  assign check_first_target = first_target_q;
  assign check_done = check_decide && ((check_code != CFG_OK) || check_last_sess);

  // Walk the sessions of the run
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_step_q <= STEP_SELECT;
      check_sess_q <= 3'd0;
    end else if (!check_run) begin
      check_step_q <= STEP_SELECT;
      check_sess_q <= 3'd0;
    end else if (check_decide) begin
      check_step_q <= STEP_SELECT;
      check_sess_q <= check_sess_q + 3'd1;
    end else if (check_follow) begin
      check_step_q <= STEP_TARGET;
    end else if (check_step_q == STEP_TARGET) begin
      check_step_q <= STEP_FIELDS;
    end else if ((check_step_q == STEP_COMPARE) && target_pass_q) begin
      check_step_q <= STEP_MULTIPLY;
    end else if ((check_step_q == STEP_COMPARE) && check_stream && topup_s1) begin
      check_step_q <= STEP_STREAM;
    end else if (check_step_q == STEP_MULTIPLY) begin
      if (multiply_count_q == MULTIPLY_LAST) begin
        check_step_q <= STEP_DECIDE;
      end
    end else if (check_step_q == STEP_STREAM) begin
      if (stream_count_q == STREAM_LAST) begin
        check_step_q <= STEP_DECIDE;
      end
    end else begin
      check_step_q <= check_step_q + 3'd1;
    end
  end

  // Take the target of a re-run session from its DIAG word
  reg [15:0] target_interval_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_pass_q     <= 1'b0;
      target_high_q     <= 1'b0;
      target_q          <= 3'd0;
      target_interval_q <= 16'd0;
      first_rerun_q     <= 1'b0;
      first_target_q    <= 3'd0;
    end else if (!check_run || check_decide) begin
      target_pass_q <= 1'b0;
    end else if (check_fields && !target_pass_q) begin
      target_pass_q     <= check_follow;
      target_high_q     <= ({1'b0, rf_sess_diag_session} >= SESSION_LIMIT);
      target_q          <= rf_sess_diag_session;
      target_interval_q <= rf_sess_diag_interval;
      if (check_sess_q == 3'd0) begin
        first_rerun_q  <= check_follow;
        first_target_q <= rf_sess_diag_session;
      end
    end
  end

  // Find the bits of the packet and of the node's field
  reg  [FIELD_BITS-1:0] packet_bits_q;
  wire [FIELD_BITS-1:0] packet_cycles = {8'd0, rf_ssn_packet_m1} + 16'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_bits_q <= {FIELD_BITS{1'b0}};
    end else begin
      packet_bits_q <= packet_cycles * LANES;
    end
  end

  wire [FIELD_BITS-1:0] field_end = {3'd0, rf_ssn_offset} +
      (rf_ssn_rx_en ? PART_BITS : {FIELD_BITS{1'b0}}) +
      (rf_ssn_tx_en ? PART_BITS : {FIELD_BITS{1'b0}});
  wire field_over = rf_ssn_node_en && (field_end > packet_bits_q);

  // Decode the global fields
  reg [7:0] global_code;

  always @* begin
    if ((rf_run_sessions == 4'd0) || (rf_run_sessions > SESSION_LIMIT)) begin
      global_code = CFG_ERR_SESSION_COUNT;
    end else if (rf_div_sel == 2'd3) begin
      global_code = CFG_ERR_DIV;
    end else if (rf_se_pre == 4'd0) begin
      global_code = CFG_ERR_SE_PRE;
    end else if (rf_se_post == 4'd0) begin
      global_code = CFG_ERR_SE_POST;
    end else if (check_scope && ({1'b0, check_domain} >= DOMAIN_LIMIT)) begin
      global_code = CFG_ERR_SCOPE_DOMAIN;
    end else if (check_stream && (rf_timeout == 24'd0)) begin
      global_code = CFG_ERR_STREAM_TIMEOUT;
    end else if (check_stream && ssn_overrun) begin
      global_code = CFG_ERR_STREAM_OVERRUN;
    end else if (check_stream && field_over) begin
      global_code = CFG_ERR_STREAM_FIELD;
    end else if (rf_thr_enable && thr_critical) begin
      global_code = CFG_ERR_THR_CRITICAL;
    end else if (rf_thr_enable && (thr_stale || !thr_valid)) begin
      global_code = CFG_ERR_THR_STALE;
    end else begin
      global_code = CFG_OK;
    end
  end

  // Find pulse programs past the last slot and X slices past the chain
  reg [MAX_DOMAINS-1:0] pulse_over;
  reg [RM_XSLICE_ENTRIES-1:0] xslice_over;
  reg [5:0] pulse_end;
  reg [5:0] slot_count;
  reg [15:0] xslice_entry;
  integer domain;
  integer entry;

  always @* begin
    pulse_over = {MAX_DOMAINS{1'b0}};
    pulse_end  = 6'd0;
    slot_count = 6'd0;
    for (domain = 0; domain < MAX_DOMAINS; domain = domain + 1) begin
      pulse_end = {2'b00, rf_sess_pulse_start[RM_PULSE_START_FIELD*domain+:RM_PULSE_START_FIELD]} +
          {4'd0, rf_sess_pulse_count[RM_PULSE_COUNT_FIELD*domain+:RM_PULSE_COUNT_FIELD]} + 6'd1;
      pulse_over[domain] = rf_sess_domains[domain] && (pulse_end > PULSE_SLOTS);
      if (rf_sess_domains[domain] && (pulse_end > slot_count)) begin
        slot_count = pulse_end;
      end
    end
  end

  // Find the default INIT and the half period
  reg [6:0] init_limit;
  reg [3:0] half_period;

  always @* begin
    case (rf_div_sel)
      DIV_SEL_2: begin
        init_limit  = 7'd8;
        half_period = 4'd1;
      end
      DIV_SEL_4: begin
        init_limit  = 7'd16;
        half_period = 4'd2;
      end
      default: begin
        init_limit  = 7'd32;
        half_period = 4'd4;
      end
    endcase
  end

  wire [6:0] init_default = (INIT_RING < init_limit) ? INIT_RING : init_limit;
  wire [7:0] packet_limit = {3'd0, half_period, 1'b0};

  always @* begin
    xslice_over  = {RM_XSLICE_ENTRIES{1'b0}};
    xslice_entry = 16'd0;
    for (entry = 0; entry < RM_XSLICE_ENTRIES; entry = entry + 1) begin
      xslice_entry = rf_sess_xslice[16*entry+:16];
      xslice_over[entry] = xslice_entry[RM_XSLICE_VALID_BIT] &&
          ({1'b0, xslice_entry[RM_XSLICE_INDEX_WIDTH-1:0]} >= XSLICE_LIMIT);
    end
  end

  // Find the test points of the run's domain
  localparam integer TP_CTRL_BITS = (NUM_TP_CTRL > 0) ? NUM_TP_CTRL : 1;
  localparam integer TP_OBS_BITS = (NUM_TP_OBS > 0) ? NUM_TP_OBS : 1;
  localparam integer TP_CTRL_WORDS = (TP_CTRL_BITS + 31) / 32;
  localparam integer TP_OBS_WORDS = (TP_OBS_BITS + 31) / 32;

  reg [TP_CTRL_BITS-1:0] ctrl_in_domain;
  reg [TP_OBS_BITS-1:0] obs_in_domain;
  reg [TP_CTRL_BITS-1:0] ctrl_in_domain_q;
  reg [TP_OBS_BITS-1:0] obs_in_domain_q;
  integer point;

  always @* begin
    for (point = 0; point < TP_CTRL_BITS; point = point + 1) begin
      ctrl_in_domain[point] = (point >= NUM_TP_CTRL) ||
          (TP_CTRL_DOMAIN[DOMAIN_FIELD*point+:DOMAIN_FIELD] == check_domain);
    end
    for (point = 0; point < TP_OBS_BITS; point = point + 1) begin
      obs_in_domain[point] = (point >= NUM_TP_OBS) ||
          (TP_OBS_DOMAIN[DOMAIN_FIELD*point+:DOMAIN_FIELD] == check_domain);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_in_domain_q <= {TP_CTRL_BITS{1'b1}};
      obs_in_domain_q  <= {TP_OBS_BITS{1'b1}};
    end else begin
      ctrl_in_domain_q <= ctrl_in_domain;
      obs_in_domain_q  <= obs_in_domain;
    end
  end

  // Reduce the enables outside the domain one word at a time
  wire [TP_CTRL_WORDS*32-1:0] ctrl_outside = {
    {(TP_CTRL_WORDS * 32 - TP_CTRL_BITS) {1'b0}}, rf_tp_ctrl & ~ctrl_in_domain_q
  };
  wire [TP_OBS_WORDS*32-1:0] obs_outside = {
    {(TP_OBS_WORDS * 32 - TP_OBS_BITS) {1'b0}}, rf_tp_obs & ~obs_in_domain_q
  };
  reg [TP_CTRL_WORDS-1:0] ctrl_outside_words;
  reg [TP_OBS_WORDS-1:0] obs_outside_words;
  reg [TP_CTRL_WORDS-1:0] ctrl_outside_s1;
  reg [TP_OBS_WORDS-1:0] obs_outside_s1;
  reg scope_mode_bad_s1;
  reg scope_set_bad_s1;
  reg scope_points_bad_s2;
  integer word;

  always @* begin
    for (word = 0; word < TP_CTRL_WORDS; word = word + 1) begin
      ctrl_outside_words[word] = |ctrl_outside[32*word+:32];
    end
    for (word = 0; word < TP_OBS_WORDS; word = word + 1) begin
      obs_outside_words[word] = |obs_outside[32*word+:32];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_outside_s1   <= {TP_CTRL_WORDS{1'b0}};
      obs_outside_s1    <= {TP_OBS_WORDS{1'b0}};
      scope_mode_bad_s1 <= 1'b0;
      scope_set_bad_s1  <= 1'b0;
    end else if (check_run && (check_step_q == STEP_FIELDS)) begin
      ctrl_outside_s1   <= ctrl_outside_words;
      obs_outside_s1    <= obs_outside_words;
      scope_mode_bad_s1 <= check_scope && (rf_sess_mode != MODE_BIST);
      scope_set_bad_s1  <= check_scope && (rf_sess_domains != (8'd1 << check_domain));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scope_points_bad_s2 <= 1'b0;
    end else if (check_run && (check_step_q == STEP_PRODUCTS)) begin
      scope_points_bad_s2 <= check_scope && ((|ctrl_outside_s1) || (|obs_outside_s1));
    end
  end

  // Check the fields and find the table space left
  wire mem_test = (rf_sess_mem_mode == MB_MODE_TEST) || (rf_sess_mem_mode == MB_MODE_REPAIR);
  reg [7:0] global_code_s1;
  reg memory_s1;
  reg mem_mode_bad_s1;
  reg mem_set_bad_s1;
  reg algorithm_bad_s1;
  reg backgrounds_bad_s1;
  reg target_bad_s1;
  reg patterns_zero_s1;
  reg domains_bad_s1;
  reg pulses_bad_s1;
  reg fill_bad_s1;
  reg xslice_bad_s1;
  reg init_bad_s1;
  reg bist_s1;
  reg [23:0] patterns_s1;
  reg [23:0] reseed_s1;
  reg [23:0] checkpoint_s1;
  reg seeds_over_s1;
  reg goldens_over_s1;
  reg [SEED_AVAIL_BITS-1:0] seeds_avail_s1;
  reg [GOLDEN_AVAIL_BITS-1:0] goldens_avail_s1;
  reg rerun_s1;
  reg rx_off_s1;
  reg tx_off_s1;
  reg pace_bad_s1;
  reg [5:0] slot_count_s1;
  reg [6:0] init_eff_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_code_s1     <= CFG_OK;
      memory_s1          <= 1'b0;
      mem_mode_bad_s1    <= 1'b0;
      mem_set_bad_s1     <= 1'b0;
      algorithm_bad_s1   <= 1'b0;
      backgrounds_bad_s1 <= 1'b0;
      target_bad_s1      <= 1'b0;
      patterns_zero_s1   <= 1'b0;
      domains_bad_s1     <= 1'b0;
      pulses_bad_s1      <= 1'b0;
      fill_bad_s1        <= 1'b0;
      xslice_bad_s1      <= 1'b0;
      init_bad_s1        <= 1'b0;
      bist_s1            <= 1'b0;
      patterns_s1        <= 24'd0;
      reseed_s1          <= 24'd0;
      checkpoint_s1      <= 24'd0;
      seeds_over_s1      <= 1'b0;
      goldens_over_s1    <= 1'b0;
      seeds_avail_s1     <= {SEED_AVAIL_BITS{1'b0}};
      goldens_avail_s1   <= {GOLDEN_AVAIL_BITS{1'b0}};
      topup_s1           <= 1'b0;
      rerun_s1           <= 1'b0;
      rx_off_s1          <= 1'b0;
      tx_off_s1          <= 1'b0;
      pace_bad_s1        <= 1'b0;
      slot_count_s1      <= 6'd0;
      init_eff_s1        <= 7'd0;
    end else if (check_run && (check_step_q == STEP_FIELDS)) begin
      global_code_s1 <= global_code;
      memory_s1 <= !target_pass_q && (rf_sess_mode == MODE_MEMORY);
      mem_mode_bad_s1 <= (rf_sess_mem_mode == MB_MODE_RESERVED);
      mem_set_bad_s1 <= (rf_sess_mem_set == 16'd0) || ((rf_sess_mem_set & ~MEM_VALID) != 16'd0);
      algorithm_bad_s1 <= mem_test && (rf_sess_mem_algorithm >= ALGORITHM_LIMIT);
      backgrounds_bad_s1 <= mem_test && (rf_sess_mem_backgrounds == 4'd0);
      target_bad_s1 <= target_pass_q && (target_high_q || (rf_sess_mode != MODE_BIST));
      bist_s1 <= (rf_sess_mode == MODE_BIST);
      init_bad_s1 <= (rf_sess_mode == MODE_TOPUP) && (rf_sess_init > INIT_LIMIT);
      patterns_zero_s1 <= (rf_sess_patterns == 24'd0);
      domains_bad_s1 <= (rf_sess_domains == 8'd0) || ((rf_sess_domains & ~DOMAIN_VALID) != 8'd0);
      pulses_bad_s1 <= |pulse_over;
      fill_bad_s1 <= (rf_sess_fill > FILL_15_16);
      xslice_bad_s1 <= rf_sess_dyn_mask && (|xslice_over);
      patterns_s1 <= rf_sess_patterns;
      reseed_s1 <= rf_sess_reseed;
      checkpoint_s1 <= rf_sess_checkpoint;
      seeds_over_s1 <= ({1'b0, rf_sess_seed_base} >= SEED_TOTAL);
      goldens_over_s1 <= ({1'b0, rf_sess_golden_base} >= GOLDEN_TOTAL);
      seeds_avail_s1 <= SEED_TOTAL - {1'b0, rf_sess_seed_base};
      goldens_avail_s1 <= GOLDEN_TOTAL - {1'b0, rf_sess_golden_base};
      topup_s1 <= !target_pass_q && (rf_sess_mode == MODE_TOPUP);
      rerun_s1 <= target_pass_q;
      rx_off_s1 <= !rf_ssn_node_en || !rf_ssn_rx_en;
      tx_off_s1 <= !rf_ssn_node_en || !rf_ssn_tx_en;
      pace_bad_s1 <= (rf_ssn_packet_m1 >= packet_limit);
      slot_count_s1 <= slot_count;
      init_eff_s1 <= (rf_sess_init == 7'd0) ? init_default : rf_sess_init;
    end
  end

  // Multiply out the patterns that the free seeds and goldens cover
  reg [  SEED_LIMIT_BITS-1:0] seeds_limit_s2;
  reg [GOLDEN_LIMIT_BITS-1:0] goldens_limit_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seeds_limit_s2   <= {SEED_LIMIT_BITS{1'b0}};
      goldens_limit_s2 <= {GOLDEN_LIMIT_BITS{1'b0}};
    end else if (check_run && (check_step_q == STEP_PRODUCTS)) begin
      seeds_limit_s2   <= reseed_s1 * seeds_avail_s1;
      goldens_limit_s2 <= checkpoint_s1 * goldens_avail_s1;
    end
  end

  // Find the window and the pattern period of a top-up session
  reg [3:0] window_post;
  reg [6:0] window_capture;
  reg [6:0] window_s2;
  reg [PERIOD_BITS-1:0] period_s3;

  always @* begin
    window_post = (rf_se_post > half_period) ? rf_se_post : half_period;
    window_capture = {3'd0, rf_se_pre} + {1'b0, slot_count_s1} + {3'd0, window_post};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_s2 <= 7'd0;
      period_s3 <= {PERIOD_BITS{1'b0}};
    end else begin
      if (check_run && (check_step_q == STEP_PRODUCTS)) begin
        window_s2 <= (init_eff_s1 > window_capture) ? init_eff_s1 : window_capture;
      end
      if (check_run && (check_step_q == STEP_COMPARE)) begin
        period_s3 <= ({CHAIN_LENGTH[PERIOD_BITS-2:0], 1'b0} << rf_div_sel) +
            {{(PERIOD_BITS - 7) {1'b0}}, window_s2};
      end
    end
  end

  // Compare the pattern count with the limits
  reg seeds_bad_s3;
  reg goldens_bad_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seeds_bad_s3   <= 1'b0;
      goldens_bad_s3 <= 1'b0;
    end else if (check_run && (check_step_q == STEP_COMPARE)) begin
      seeds_bad_s3 <= bist_s1 && (seeds_over_s1 ||
          ((reseed_s1 != 24'd0) && ({{SEED_AVAIL_BITS{1'b0}}, patterns_s1} > seeds_limit_s2)));
      goldens_bad_s3 <= goldens_over_s1 || ((checkpoint_s1 != 24'd0) &&
          ({{GOLDEN_AVAIL_BITS{1'b0}}, patterns_s1} > goldens_limit_s2));
    end
  end

  // Multiply the target interval by K with one shift and add per cycle
  reg [PRODUCT_BITS-1:0] interval_product_q;
  reg [15:0] interval_multiplier_q;
  wire [PRODUCT_BITS-1:0] interval_addend = interval_multiplier_q[15] ?
      {{RM_DIAG_INTERVAL_WIDTH{1'b0}}, checkpoint_s1} : {PRODUCT_BITS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      multiply_count_q      <= 4'd0;
      interval_product_q    <= {PRODUCT_BITS{1'b0}};
      interval_multiplier_q <= 16'd0;
    end else if (check_step_q != STEP_MULTIPLY) begin
      multiply_count_q      <= 4'd0;
      interval_product_q    <= {PRODUCT_BITS{1'b0}};
      interval_multiplier_q <= target_interval_q;
    end else begin
      multiply_count_q      <= multiply_count_q + 4'd1;
      interval_product_q    <= {interval_product_q[PRODUCT_BITS-2:0], 1'b0} + interval_addend;
      interval_multiplier_q <= {interval_multiplier_q[14:0], 1'b0};
    end
  end

  // Multiply the words of a pattern by PACKET_CYCLES, which the pace rule keeps at 8 or less
  reg [PERIOD_BITS-1:0] words_product_q;
  reg [3:0] packet_multiplier_q;
  wire [PERIOD_BITS-1:0] pattern_words = CHAIN_LENGTH + {{(PERIOD_BITS - 7) {1'b0}}, init_eff_s1} +
      {{(PERIOD_BITS - 2) {1'b0}}, 2'd2};
  wire [PERIOD_BITS-1:0] words_addend = packet_multiplier_q[3] ?
      pattern_words : {PERIOD_BITS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_count_q      <= 2'd0;
      words_product_q     <= {PERIOD_BITS{1'b0}};
      packet_multiplier_q <= 4'd0;
    end else if (check_step_q != STEP_STREAM) begin
      stream_count_q      <= 2'd0;
      words_product_q     <= {PERIOD_BITS{1'b0}};
      packet_multiplier_q <= rf_ssn_packet_m1[3:0] + 4'd1;
    end else begin
      stream_count_q      <= stream_count_q + 2'd1;
      words_product_q     <= {words_product_q[PERIOD_BITS-2:0], 1'b0} + words_addend;
      packet_multiplier_q <= {packet_multiplier_q[2:0], 1'b0};
    end
  end

  wire bandwidth_bad = pace_bad_s1 || (init_eff_s1 > STREAM_INIT_LIMIT) ||
      (words_product_q > period_s3);

  // The product is complete in the decide step of a target pass
  wire interval_bad = target_pass_q && ((checkpoint_s1 == 24'd0) ?
      (target_interval_q != 16'd0) :
      (interval_product_q >= {{RM_DIAG_INTERVAL_WIDTH{1'b0}}, patterns_s1}));

  // Note the session kinds of the run for the throttle
  reg thr_excluded_q;
  reg thr_bist_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_excluded_q <= 1'b0;
      thr_bist_q     <= 1'b0;
    end else if (check_run && (check_step_q == STEP_SELECT) && (check_sess_q == 3'd0)) begin
      thr_excluded_q <= 1'b0;
      thr_bist_q     <= 1'b0;
    end else if (check_fields && !target_pass_q) begin
      thr_excluded_q <= thr_excluded_q || (rf_sess_mode == MODE_TOPUP) ||
          (rf_sess_mode == MODE_RERUN);
      thr_bist_q <= thr_bist_q || (rf_sess_mode == MODE_BIST);
    end
  end

  assign check_throttle = rf_thr_enable && !thr_excluded_q;

  // A held run that nothing else ends needs the timeout
  wire thr_timeout_bad = check_last_sess && check_throttle && thr_bist_q && (rf_timeout == 24'd0);

  // Report the first failing check in table order, the run's own check last
  reg [7:0] session_code;

  always @* begin
    if (session_code != CFG_OK) begin
      check_code = session_code;
    end else if (thr_timeout_bad) begin
      check_code = CFG_ERR_THR_TIMEOUT;
    end else begin
      check_code = CFG_OK;
    end
  end

  always @* begin
    if (global_code_s1 != CFG_OK) begin
      session_code = global_code_s1;
    end else if (scope_mode_bad_s1) begin
      session_code = CFG_ERR_SCOPE_MODE;
    end else if (scope_set_bad_s1) begin
      session_code = CFG_ERR_SCOPE_SET;
    end else if (scope_points_bad_s2) begin
      session_code = CFG_ERR_SCOPE_TEST_POINT;
    end else if (memory_s1) begin
      if (mem_mode_bad_s1) begin
        session_code = CFG_ERR_MEM_MODE;
      end else if (mem_set_bad_s1) begin
        session_code = CFG_ERR_MEM_SET;
      end else if (algorithm_bad_s1) begin
        session_code = CFG_ERR_ALGORITHM;
      end else if (backgrounds_bad_s1) begin
        session_code = CFG_ERR_BACKGROUNDS;
      end else begin
        session_code = CFG_OK;
      end
    end else if (target_bad_s1) begin
      session_code = CFG_ERR_TARGET;
    end else if (patterns_zero_s1) begin
      session_code = CFG_ERR_PATTERNS;
    end else if (domains_bad_s1) begin
      session_code = CFG_ERR_DOMAINS;
    end else if (pulses_bad_s1) begin
      session_code = CFG_ERR_PULSES;
    end else if (seeds_bad_s3) begin
      session_code = CFG_ERR_SEEDS;
    end else if (goldens_bad_s3) begin
      session_code = CFG_ERR_GOLDENS;
    end else if (fill_bad_s1) begin
      session_code = CFG_ERR_FILL;
    end else if (init_bad_s1) begin
      session_code = CFG_ERR_INIT;
    end else if (xslice_bad_s1) begin
      session_code = CFG_ERR_XSLICE;
    end else if (interval_bad) begin
      session_code = CFG_ERR_INTERVAL;
    end else if (check_stream && topup_s1 && rx_off_s1) begin
      session_code = CFG_ERR_STREAM_RX_OFF;
    end else if (check_stream && rerun_s1 && tx_off_s1) begin
      session_code = CFG_ERR_STREAM_TX_OFF;
    end else if (check_stream && topup_s1 && bandwidth_bad) begin
      session_code = CFG_ERR_STREAM_BANDWIDTH;
    end else begin
      session_code = CFG_OK;
    end
  end

endmodule
