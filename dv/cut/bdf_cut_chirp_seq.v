// Reference CUT chirp sequencer

module bdf_cut_chirp_seq #(
    parameter integer STATE_WIDTH = 1002
) (
    input  wire [STATE_WIDTH-1:0] chirp_state_q,
    output wire [STATE_WIDTH-1:0] chirp_state_d,
    input  wire                   test_mode,
    input  wire [            1:0] chirp_analog_x,
    input  wire                   cfg_wr_en,
    input  wire [            7:0] cfg_wr_addr,
    input  wire [           31:0] cfg_wr_data,
    input  wire [            3:0] tp_ctrl_en,
    input  wire [            2:0] tp_obs_en,
    output wire [           15:0] chirp_phase,
    output wire                   chirp_active,
    output wire                   chirp_sample_en,
    output wire                   chirp_irq,
    output wire [           31:0] chirp_status
);

  `include "bdf_ref_cut_map.vh"

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LOCK = 3'd1;
  localparam [2:0] ST_SETTLE = 3'd2;
  localparam [2:0] ST_RAMP = 3'd3;
  localparam [2:0] ST_FLYBACK = 3'd4;
  localparam [2:0] ST_FRAME = 3'd5;
  localparam [2:0] ST_FAULT = 3'd6;

  // Hold enable control points
  localparam integer LOAD_START = 0;
  localparam integer LOAD_STEP = 1;
  localparam integer LOAD_LENGTH = 2;
  localparam integer LOAD_IDLE = 3;
  localparam integer LOAD_REGISTERS = 4;
  localparam integer LOAD_CRC = 5;
  localparam integer LOAD_PHASE = 6;

  localparam [23:0] WD_LIMIT = 24'hC35000;
  localparam [31:0] WD_KEY = 32'h5A5AC3C3;

  // State fields
  wire [                  2:0] fsm_q;
  wire                         enable_q;
  wire [                  2:0] profile_sel_q;
  wire [CHIRP_PROFILES*32-1:0] prof_start_q;
  wire [CHIRP_PROFILES*24-1:0] prof_step_q;
  wire [CHIRP_PROFILES*16-1:0] prof_len_q;
  wire [CHIRP_PROFILES*12-1:0] prof_idle_q;
  wire [                  9:0] chirps_q;
  wire [                 15:0] frame_target_q;
  wire [                 31:0] freq_limit_q;
  wire [                 31:0] tx_step_q;
  wire [                 19:0] lock_ref_q;
  wire [                 15:0] ramp_count_q;
  wire [                 11:0] gap_count_q;
  wire [                  9:0] chirp_count_q;
  wire [                 15:0] frame_count_q;
  wire [                 31:0] freq_q;
  wire [                 31:0] phase_q;
  wire [                 31:0] tx_phase_q;
  wire [                 23:0] watchdog_q;
  wire [                 15:0] crc_q;
  wire [                  7:0] status_q;
  wire [                  3:0] cp_q;
  wire [CHIRP_LOAD_POINTS-1:0] load_cp_q;
  // Observe cells are read only through the scan chains
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                  2:0] obs_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                         pll_lock_q;

  reg  [                  2:0] fsm_d;
  reg                          enable_d;
  reg  [                  2:0] profile_sel_d;
  reg  [CHIRP_PROFILES*32-1:0] prof_start_d;
  reg  [CHIRP_PROFILES*24-1:0] prof_step_d;
  reg  [CHIRP_PROFILES*16-1:0] prof_len_d;
  reg  [CHIRP_PROFILES*12-1:0] prof_idle_d;
  reg  [                  9:0] chirps_d;
  reg  [                 15:0] frame_target_d;
  reg  [                 31:0] freq_limit_d;
  reg  [                 31:0] tx_step_d;
  reg  [                 19:0] lock_ref_d;
  reg  [                 15:0] ramp_count_d;
  reg  [                 11:0] gap_count_d;
  reg  [                  9:0] chirp_count_d;
  reg  [                 15:0] frame_count_d;
  reg  [                 31:0] freq_d;
  reg  [                 31:0] phase_d;
  reg  [                 31:0] tx_phase_d;
  reg  [                 23:0] watchdog_d;
  reg  [                 15:0] crc_d;
  reg  [                  7:0] status_d;
  wire [                  3:0] cp_d;
  wire [CHIRP_LOAD_POINTS-1:0] load_cp_d;
  wire [                  2:0] obs_d;
  wire                         pll_lock_d;

  // The PLL lock flag is the last cell of the domain, so its X lands at
  // the tail of a chain.
  assign {pll_lock_q, obs_q, cp_q, load_cp_q, status_q, crc_q, watchdog_q, tx_phase_q, phase_q,
          freq_q, frame_count_q, chirp_count_q, gap_count_q, ramp_count_q, lock_ref_q, tx_step_q,
          freq_limit_q, frame_target_q, chirps_q, prof_idle_q, prof_len_q, prof_step_q,
          prof_start_q, profile_sel_q, enable_q, fsm_q} = chirp_state_q;

  assign chirp_state_d = {
    pll_lock_d,
    obs_d,
    cp_d,
    load_cp_d,
    status_d,
    crc_d,
    watchdog_d,
    tx_phase_d,
    phase_d,
    freq_d,
    frame_count_d,
    chirp_count_d,
    gap_count_d,
    ramp_count_d,
    lock_ref_d,
    tx_step_d,
    freq_limit_d,
    frame_target_d,
    chirps_d,
    prof_idle_d,
    prof_len_d,
    prof_step_d,
    prof_start_d,
    profile_sel_d,
    enable_d,
    fsm_d
  };

  // Fold one word into the CRC-16/CCITT
  function [15:0] crc16_word;
    input [15:0] crc;
    input [31:0] data;
    integer index;
    reg feedback;
    begin
      crc16_word = crc;
      for (index = 31; index >= 0; index = index - 1) begin
        feedback   = crc16_word[15] ^ data[index];
        crc16_word = {crc16_word[14:0], 1'b0} ^ (feedback ? 16'h1021 : 16'h0000);
      end
    end
  endfunction

  // Select the profile
  wire [31:0] sel_start = prof_start_q[profile_sel_q*32+:32];
  wire [23:0] sel_step = prof_step_q[profile_sel_q*24+:24];
  wire [15:0] sel_len = prof_len_q[profile_sel_q*16+:16];
  wire [11:0] sel_idle = prof_idle_q[profile_sel_q*12+:12];

  // Gate the control points
  wire [3:0] cp_force = tp_ctrl_en & cp_q;

  // Share the enables among the hold enable points, point k on enable k mod 4
  wire [CHIRP_LOAD_POINTS-1:0] load_force = load_cp_q & {tp_ctrl_en[2:0], tp_ctrl_en};

  // Decode configuration writes
  wire cfg_chirp = cfg_wr_en & (cfg_wr_addr[7:6] == CFG_PAGE_CHIRP);
  wire cfg_profile = cfg_chirp & ~cfg_wr_addr[5];
  wire cfg_register = cfg_chirp & cfg_wr_addr[5] & (cfg_wr_addr[4:3] == 2'b00);
  wire cfg_kick = cfg_register & (cfg_wr_addr[2:0] == CFG_CHIRP_KICK);
  wire cfg_clear = cfg_register & (cfg_wr_addr[2:0] == CFG_CHIRP_CLEAR);

  // Compare counters and keys
  wire ramp_done = (ramp_count_q == sel_len) | cp_force[1];
  wire gap_done = (gap_count_q == sel_idle);
  wire freq_over = (freq_q > freq_limit_q);
  wire lock_match = (freq_q[31:12] == lock_ref_q) | cp_force[2];
  wire wd_hit = (watchdog_q == WD_LIMIT) | cp_force[0];
  wire wd_kick = (cfg_kick & (cfg_wr_data == WD_KEY)) | cp_force[3];
  wire last_chirp = (chirp_count_q == chirps_q);
  wire last_frame = (frame_count_q == frame_target_q);

  // Analog inputs are unknown in test, so lock is forced and the ramp
  // comparator is blocked.
  wire pll_locked = test_mode | pll_lock_q;
  wire ramp_overflow = chirp_analog_x[1] & ~test_mode;

  // Write configuration registers
  always @(*) begin
    enable_d       = enable_q;
    profile_sel_d  = profile_sel_q;
    prof_start_d   = prof_start_q;
    prof_step_d    = prof_step_q;
    prof_len_d     = prof_len_q;
    prof_idle_d    = prof_idle_q;
    chirps_d       = chirps_q;
    frame_target_d = frame_target_q;
    freq_limit_d   = freq_limit_q;
    tx_step_d      = tx_step_q;
    lock_ref_d     = lock_ref_q;

    if (cfg_profile) begin
      case (cfg_wr_addr[1:0])
        2'd0: prof_start_d[cfg_wr_addr[4:2]*32+:32] = cfg_wr_data;
        2'd1: prof_step_d[cfg_wr_addr[4:2]*24+:24] = cfg_wr_data[23:0];
        2'd2: prof_len_d[cfg_wr_addr[4:2]*16+:16] = cfg_wr_data[15:0];
        default: prof_idle_d[cfg_wr_addr[4:2]*12+:12] = cfg_wr_data[11:0];
      endcase
    end

    if (cfg_register) begin
      case (cfg_wr_addr[2:0])
        CFG_CHIRP_CONTROL: {profile_sel_d, enable_d} = cfg_wr_data[3:0];
        CFG_CHIRP_COUNT: chirps_d = cfg_wr_data[9:0];
        CFG_CHIRP_FRAMES: frame_target_d = cfg_wr_data[15:0];
        CFG_CHIRP_LIMIT: freq_limit_d = cfg_wr_data;
        CFG_CHIRP_TX_STEP: tx_step_d = cfg_wr_data;
        CFG_CHIRP_LOCK_REF: lock_ref_d = cfg_wr_data[19:0];
        default: ;
      endcase
    end

    // Force the hold enables of every profile and register
    if (load_force[LOAD_START]) begin
      prof_start_d = {CHIRP_PROFILES{cfg_wr_data}};
    end
    if (load_force[LOAD_STEP]) begin
      prof_step_d = {CHIRP_PROFILES{cfg_wr_data[23:0]}};
    end
    if (load_force[LOAD_LENGTH]) begin
      prof_len_d = {CHIRP_PROFILES{cfg_wr_data[15:0]}};
    end
    if (load_force[LOAD_IDLE]) begin
      prof_idle_d = {CHIRP_PROFILES{cfg_wr_data[11:0]}};
    end
    if (load_force[LOAD_REGISTERS]) begin
      {profile_sel_d, enable_d} = cfg_wr_data[3:0];
      chirps_d                  = cfg_wr_data[9:0];
      frame_target_d            = cfg_wr_data[15:0];
      freq_limit_d              = cfg_wr_data;
      tx_step_d                 = cfg_wr_data;
      lock_ref_d                = cfg_wr_data[19:0];
    end

    if (fsm_q == ST_FRAME && last_frame) begin
      enable_d = 1'b0;
    end
  end

  // Step the sequencer
  always @(*) begin
    fsm_d         = fsm_q;
    ramp_count_d  = ramp_count_q;
    gap_count_d   = gap_count_q;
    chirp_count_d = chirp_count_q;
    frame_count_d = frame_count_q;
    freq_d        = freq_q;
    phase_d       = phase_q;
    tx_phase_d    = tx_phase_q;

    case (fsm_q)
      ST_IDLE: begin
        frame_count_d = 16'd0;
        chirp_count_d = 10'd0;
        if (enable_q) begin
          fsm_d = ST_LOCK;
        end
      end
      ST_LOCK: begin
        if (pll_locked) begin
          fsm_d       = ST_SETTLE;
          gap_count_d = 12'd0;
          freq_d      = sel_start;
        end
      end
      ST_SETTLE: begin
        gap_count_d = gap_count_q + 12'd1;
        if (gap_done) begin
          fsm_d        = ST_RAMP;
          ramp_count_d = 16'd0;
        end
      end
      ST_RAMP: begin
        ramp_count_d = ramp_count_q + 16'd1;
        freq_d       = freq_q + {8'd0, sel_step};
        phase_d      = phase_q + freq_q;
        if (freq_over) begin
          fsm_d = ST_FAULT;
        end else if (ramp_done) begin
          fsm_d = ST_FLYBACK;
        end
      end
      ST_FLYBACK: begin
        chirp_count_d = chirp_count_q + 10'd1;
        tx_phase_d = {
          tx_phase_q[31:24] + tx_step_q[31:24],
          tx_phase_q[23:16] + tx_step_q[23:16],
          tx_phase_q[15:8] + tx_step_q[15:8],
          tx_phase_q[7:0] + tx_step_q[7:0]
        };
        freq_d = sel_start;
        gap_count_d = 12'd0;
        fsm_d = last_chirp ? ST_FRAME : ST_SETTLE;
      end
      ST_FRAME: begin
        frame_count_d = frame_count_q + 16'd1;
        chirp_count_d = 10'd0;
        fsm_d         = last_frame ? ST_IDLE : ST_SETTLE;
      end
      ST_FAULT: begin
        if (cfg_clear) begin
          fsm_d = ST_IDLE;
        end
      end
      default: fsm_d = ST_IDLE;
    endcase

    // Force the ramp and flyback accumulators
    if (load_force[LOAD_PHASE]) begin
      ramp_count_d = ramp_count_q + 16'd1;
      phase_d = phase_q + freq_q;
      tx_phase_d = {
        tx_phase_q[31:24] + tx_step_q[31:24],
        tx_phase_q[23:16] + tx_step_q[23:16],
        tx_phase_q[15:8] + tx_step_q[15:8],
        tx_phase_q[7:0] + tx_step_q[7:0]
      };
    end

    if (wd_hit) begin
      fsm_d = ST_FAULT;
    end else if (!enable_q && fsm_q != ST_FAULT) begin
      fsm_d = ST_IDLE;
    end
  end

  // Update watchdog, CRC and status
  always @(*) begin
    // The watchdog also counts while idle in mission mode, so the domain
    // changes state in every cycle even before the CPU has configured it.
    watchdog_d = (wd_kick || (fsm_q == ST_IDLE && test_mode)) ? 24'd0 : watchdog_q + 24'd1;
    crc_d = (cfg_chirp || load_force[LOAD_CRC]) ? crc16_word(crc_q, cfg_wr_data) : crc_q;
    status_d = status_q | {
      ramp_overflow,
      lock_match,
      wd_hit,
      freq_over & (fsm_q == ST_RAMP),
      (fsm_q == ST_FRAME) & last_frame,
      fsm_q == ST_FLYBACK,
      fsm_q == ST_FAULT,
      wd_kick
    };
    if (cfg_clear) begin
      status_d = status_d & ~cfg_wr_data[7:0];
    end
  end

  // Load the test point cells
  assign cp_d = cp_q;
  assign load_cp_d = load_cp_q;
  assign obs_d = tp_obs_en & {
    ^(gap_count_q ^ sel_idle), ^(freq_q[31:12] ^ lock_ref_q), ^(ramp_count_q ^ sel_len)
  };

  assign pll_lock_d = chirp_analog_x[0];

  // Drive the other domains
  assign chirp_phase = phase_q[31:16];
  assign chirp_active = (fsm_q == ST_RAMP);
  assign chirp_sample_en = chirp_active & (ramp_count_q[1:0] == 2'b00);
  assign chirp_irq = |status_q;
  assign chirp_status = {
    fsm_q, enable_q, profile_sel_q, pll_locked, status_q, chirp_count_q, frame_count_q[5:0]
  };

endmodule
