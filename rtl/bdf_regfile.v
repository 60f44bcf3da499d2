// Register file

module bdf_regfile #(
    parameter integer NUM_CHAINS       = 32,
    parameter integer MAX_CHAIN_LEN    = 256,
    parameter integer NUM_CHANNELS     = 2,
    parameter integer NUM_DOMAINS      = 2,
    parameter integer PRPG_WIDTH       = 32,
    parameter integer MISR_WIDTH       = 32,
    parameter integer NUM_SESSIONS     = 4,
    parameter integer NUM_SEEDS        = 8,
    parameter integer GOLDEN_DEPTH     = 32,
    parameter integer NUM_TP_CTRL      = 16,
    parameter integer NUM_TP_OBS       = 16,
    parameter integer NUM_MEMS         = 4,
    parameter integer MBIST_ADDR_WIDTH = 12,
    parameter integer MBIST_PIPE       = 1,
    parameter integer MEM_INDEX_BITS   = 4,
    parameter integer SSN_WIDTH        = 8,
    parameter integer TEMP_WIDTH       = 10
) (
    input wire clk,
    input wire rst_n,

    input  wire        apb_req_valid,
    input  wire        apb_req_write,
    input  wire [15:0] apb_req_addr,
    input  wire [31:0] apb_req_wdata,
    input  wire [ 3:0] apb_req_strb,
    output wire        apb_rsp_valid,
    output wire [31:0] apb_rsp_rdata,
    output wire        apb_rsp_error,

    input  wire        bridge_req_valid,
    input  wire        bridge_req_write,
    input  wire [15:0] bridge_req_addr,
    input  wire [31:0] bridge_req_wdata,
    output wire        bridge_rsp_valid,
    output wire [31:0] bridge_rsp_rdata,
    output wire        bridge_rsp_error,

    output wire [                                      3:0] rf_run_sessions,
    output wire                                             rf_run_scope,
    output wire [                                      2:0] rf_run_domain,
    output wire [                                      1:0] rf_div_sel,
    output wire [                                      3:0] rf_se_pre,
    output wire [                                      3:0] rf_se_post,
    output wire [                                     23:0] rf_timeout,
    output wire [                           NUM_CHAINS-1:0] rf_static_mask,
    output wire [                                      1:0] rf_sess_mode,
    output wire [                                      7:0] rf_sess_domains,
    output wire [                                      2:0] rf_sess_fill,
    output wire                                             rf_sess_dyn_mask,
    output wire [                                      6:0] rf_sess_init,
    output wire [                                     23:0] rf_sess_patterns,
    output wire [                                     23:0] rf_sess_reseed,
    output wire [                                     23:0] rf_sess_checkpoint,
    output wire [                                      5:0] rf_sess_seed_base,
    output wire [                                      9:0] rf_sess_golden_base,
    output wire [                                     15:0] rf_sess_pulse_count,
    output wire [                                     31:0] rf_sess_pulse_start,
    output wire [                           PRPG_WIDTH-1:0] rf_sess_mask_seed,
    output wire [                                    127:0] rf_sess_xslice,
    output wire [                                      2:0] rf_sess_diag_session,
    output wire [                                     15:0] rf_sess_diag_interval,
    output wire [                                      1:0] rf_sess_mem_mode,
    output wire [                                      3:0] rf_sess_mem_algorithm,
    output wire [                                      3:0] rf_sess_mem_backgrounds,
    output wire [                                     15:0] rf_sess_mem_set,
    output wire [((NUM_TP_CTRL > 0) ? NUM_TP_CTRL : 1)-1:0] rf_tp_ctrl,
    output wire [  ((NUM_TP_OBS > 0) ? NUM_TP_OBS : 1)-1:0] rf_tp_obs,
    output wire [                           PRPG_WIDTH-1:0] rf_seed,
    output wire [                           MISR_WIDTH-1:0] rf_golden_rdata,
    output wire                                             rf_golden_valid,
    output reg                                              rf_start,
    output reg                                              rf_start_tap,
    output reg                                              rf_abort,
    output reg                                              rf_abort_tap,
    output reg                                              rf_irq,

    input wire                   seq_busy,
    input wire                   seq_test_mode,
    input wire                   seq_scope,
    input wire [            2:0] seq_scope_domain,
    input wire [NUM_DOMAINS-1:0] seq_domain_test,
    input wire                   seq_tap_started,
    input wire                   seq_rst_req,
    input wire [            3:0] seq_state,
    input wire [            2:0] seq_session,
    input wire [           23:0] seq_pattern,
    input wire [            2:0] seq_sess_sel,
    input wire [            5:0] seq_seed_index,
    input wire                   seq_evt_done,
    input wire                   seq_evt_aborted,
    input wire                   seq_evt_timeout,
    input wire                   seq_evt_cfg_error,
    input wire [            7:0] seq_cfg_code,
    input wire [            2:0] seq_cfg_session,
    input wire                   seq_evt_hs_timeout,
    input wire [            2:0] seq_abort_source,
    input wire                   seq_evt_thermal,
    input wire                   seq_res_clear,
    input wire                   seq_res_ran,
    input wire                   seq_res_aborted,
    input wire                   seq_res_mem_fail,
    input wire                   seq_res_mem_repaired,

    input wire                                                       diag_golden_req,
    input wire [((GOLDEN_DEPTH > 1) ? $clog2(GOLDEN_DEPTH) : 1)-1:0] diag_golden_index,
    input wire                                                       diag_res_update,
    input wire                                                       diag_res_fail_first,
    input wire [                                               15:0] diag_res_interval,
    input wire [                                               23:0] diag_res_pattern,
    input wire [                                     MISR_WIDTH-1:0] diag_res_signature,
    input wire                                                       diag_evt_fail,

    input  wire [MEM_INDEX_BITS-1:0] mb_win_rd_index,
    input  wire [               2:0] mb_win_rd_word,
    output wire [              31:0] rf_win_rdata,
    input  wire                      mb_win_we,
    input  wire [MEM_INDEX_BITS-1:0] mb_win_wr_index,
    input  wire [               2:0] mb_win_wr_word,
    input  wire [              31:0] mb_win_wdata,

    output wire        rf_ssn_source,
    output wire        rf_ssn_node_en,
    output wire        rf_ssn_rx_en,
    output wire        rf_ssn_tx_en,
    output wire [ 7:0] rf_ssn_packet_m1,
    output wire [12:0] rf_ssn_offset,
    input  wire        ssn_overrun,
    input  wire        ssn_in_step,
    input  wire        ssn_node_on,
    input  wire [23:0] ssn_rx_count,
    input  wire [23:0] ssn_tx_count,

    output wire                  rf_thr_enable,
    output wire [           1:0] rf_thr_supply_level,
    output wire [           7:0] rf_thr_gap_1,
    output wire [           7:0] rf_thr_gap_2,
    output wire [           7:0] rf_thr_max_age,
    output wire [TEMP_WIDTH-1:0] rf_thr_th_1,
    output wire [TEMP_WIDTH-1:0] rf_thr_th_2,
    output wire [TEMP_WIDTH-1:0] rf_thr_th_3,
    output wire [TEMP_WIDTH-1:0] rf_thr_th_crit,
    output wire [TEMP_WIDTH-1:0] rf_thr_hyst,
    output wire [          15:0] rf_thr_supply_hold,
    input  wire [TEMP_WIDTH-1:0] thr_code,
    input  wire [           2:0] thr_flags,
    input  wire                  thr_critical,
    input  wire                  thr_warn,
    input  wire                  thr_supply_on,
    input  wire                  thr_valid,
    input  wire                  thr_stale,
    input  wire [           1:0] thr_level,
    input  wire                  thr_crit_req,
    input  wire [           1:0] thr_max_level,
    input  wire                  thr_throttled,
    input  wire [          31:0] thr_added
);

  `include "bdf_regmap.vh"

  localparam integer GOLDEN_BITS = (GOLDEN_DEPTH > 1) ? $clog2(GOLDEN_DEPTH) : 1;
  localparam integer MASK_WORDS = (NUM_CHAINS + 31) / 32;
  localparam integer TP_CTRL_WORDS = (NUM_TP_CTRL + 31) / 32;
  localparam integer TP_OBS_WORDS = (NUM_TP_OBS + 31) / 32;
  localparam integer TP_OBS_BIT = $clog2(RM_TP_OBS_OFFSET);

  // Window limits
  localparam [15:0] SESSION_LIMIT = RM_SESSION_BASE + NUM_SESSIONS[15:0] * RM_SESSION_STRIDE;
  localparam [15:0] RESULT_LIMIT = RM_RESULT_BASE + NUM_SESSIONS[15:0] * RM_RESULT_STRIDE;
  localparam [15:0] SEED_LIMIT = RM_SEED_BASE + NUM_SEEDS[15:0] * RM_SEED_STRIDE;
  localparam [15:0] MASK_LIMIT = RM_STATIC_MASK_BASE + MASK_WORDS[15:0] * 16'd4;
  localparam [15:0] TP_LIMIT = RM_TP_BASE + NUM_SESSIONS[15:0] * RM_TP_STRIDE;
  localparam [15:0] GOLDEN_LIMIT = RM_GOLDEN_BASE + GOLDEN_DEPTH[15:0] * RM_GOLDEN_STRIDE;
  localparam [15:0] MEM_LIMIT = RM_MEM_BASE + NUM_MEMS[15:0] * RM_MEM_STRIDE;
  localparam [15:0] STREAM_LIMIT = RM_STREAM_BASE + RM_STREAM_WORDS[15:0] * 16'd4;
  localparam [15:0] THROTTLE_LIMIT = RM_THR_BASE + RM_THR_WORDS[15:0] * 16'd4;
  localparam [15:0] SESSION_WORD_MAP = (16'd2 << RM_SESS_MEM_SET[5:2]) - 16'd1;
  localparam [2:0] MEM_FIRST_RW_WORD = RM_MEM_FIRST_RW_WORD[2:0];
  localparam [7:0] TP_CTRL_WORD_MAP = (TP_CTRL_WORDS >= 8) ? 8'hFF : (8'd1 << TP_CTRL_WORDS) - 8'd1;
  localparam [7:0] TP_OBS_WORD_MAP = (TP_OBS_WORDS >= 8) ? 8'hFF : (8'd1 << TP_OBS_WORDS) - 8'd1;

  // Global register fields
  localparam [31:0] RUN_CFG_MASK =
      (((32'd1 << RM_RUN_SESSIONS_WIDTH) - 1) << RM_RUN_SESSIONS_LSB) |
      (32'd1 << RM_RUN_SCOPE_BIT) |
      (((32'd1 << RM_RUN_DOMAIN_WIDTH) - 1) << RM_RUN_DOMAIN_LSB);
  localparam [31:0] STICKY_MASK = (32'd1 << RM_STICKY_WIDTH) - 1;
  localparam [31:0] TIMEOUT_MASK = (32'd1 << RM_TIMEOUT_WIDTH) - 1;
  localparam [31:0] SHIFT_CFG_MASK =
      (((32'd1 << RM_SHIFT_DIV_WIDTH) - 1) << RM_SHIFT_DIV_LSB) |
      (((32'd1 << RM_SHIFT_SE_PRE_WIDTH) - 1) << RM_SHIFT_SE_PRE_LSB) |
      (((32'd1 << RM_SHIFT_SE_POST_WIDTH) - 1) << RM_SHIFT_SE_POST_LSB);
  localparam [31:0] SHIFT_CFG_RESET =
      (32'd1 << RM_SHIFT_SE_PRE_LSB) | (32'd1 << RM_SHIFT_SE_POST_LSB);
  localparam [31:0] PARAM0_VALUE = NUM_CHAINS | (NUM_CHANNELS << 16) | (NUM_DOMAINS << 24);
  localparam [31:0] PARAM1_VALUE = MAX_CHAIN_LEN | (PRPG_WIDTH << 16) | (MISR_WIDTH << 24);
  localparam [31:0] PARAM2_VALUE = NUM_SESSIONS | (NUM_SEEDS << 8) | (GOLDEN_DEPTH << 16);
  localparam [31:0] PARAM3_VALUE = NUM_TP_CTRL | (NUM_TP_OBS << 16);
  localparam [31:0] PARAM4_VALUE = (NUM_MEMS << RM_PARAM4_NUM_MEMS_LSB) |
      (MBIST_ADDR_WIDTH << RM_PARAM4_ADDR_WIDTH_LSB) | (MBIST_PIPE << RM_PARAM4_PIPE_LSB) |
      (SSN_WIDTH << RM_PARAM4_SSN_WIDTH_LSB);
  localparam [31:0] PARAM5_VALUE = TEMP_WIDTH << RM_PARAM5_TEMP_WIDTH_LSB;

  // Read windows
  localparam integer SEL_GLOBAL = 0;
  localparam integer SEL_SESSION = 1;
  localparam integer SEL_RESULT = 2;
  localparam integer SEL_SEED = 3;
  localparam integer SEL_MASK = 4;
  localparam integer SEL_TP_CTRL = 5;
  localparam integer SEL_TP_OBS = 6;
  localparam integer SEL_MEM = 7;
  localparam integer SEL_STREAM = 8;
  localparam integer SEL_THROTTLE = 9;
  localparam integer SEL_COUNT = 10;

  reg apb_rsp_valid_q;
  reg apb_rsp_error_q;
  reg bridge_rsp_valid_q;
  reg bridge_rsp_error_q;
  reg golden_bridge_q;
  reg apb_golden_read_q;
  reg bridge_golden_read_q;
  reg read_bridge_q;
  reg start_pending_q;
  reg [SEL_COUNT-1:0] read_sel_q;
  reg [6:0] read_address_q;

  reg [31:0] run_cfg_q;
  reg [31:0] sticky_q;
  reg [31:0] irq_en_q;
  reg [31:0] error_info_q;
  reg [31:0] shift_cfg_q;
  reg [31:0] timeout_q;
  reg ssn_overrun_q;

  wire golden_busy;
  wire golden_done;
  wire golden_done_read;
  wire [31:0] golden_read_data;
  wire [31:0] session_read_data;
  wire [31:0] result_read_data;
  wire [31:0] seed_read_data;
  wire [31:0] mask_read_data;
  wire [31:0] tp_ctrl_read_data;
  wire [31:0] tp_obs_read_data;
  wire [31:0] mem_read_data;
  wire [31:0] stream_read_data;
  wire [31:0] throttle_read_data;

  // Find the requests that need the golden RAM
  wire locked = seq_busy || start_pending_q;
  wire apb_golden = apb_req_addr >= RM_GOLDEN_BASE && apb_req_addr < GOLDEN_LIMIT &&
      (!apb_req_write || !locked);
  wire bridge_golden = bridge_req_addr >= RM_GOLDEN_BASE && bridge_req_addr < GOLDEN_LIMIT &&
      (!bridge_req_write || !locked);
  wire apb_golden_owner = golden_busy && !golden_bridge_q;
  wire bridge_golden_owner = golden_busy && golden_bridge_q;
  wire golden_free = !golden_busy || golden_done;

  // Take one request per cycle, APB first
  wire apb_take = apb_req_valid && !apb_rsp_valid_q && !apb_golden_owner &&
      (!apb_golden || golden_free);
  wire bridge_take = !apb_take && bridge_req_valid && !bridge_rsp_valid_q &&
      !bridge_golden_owner && (!bridge_golden || golden_free);
  wire take = apb_take || bridge_take;

  wire req_write = apb_take ? apb_req_write : bridge_req_write;
  wire [15:0] req_addr = apb_take ? apb_req_addr : bridge_req_addr;
  wire [31:0] req_wdata = apb_take ? apb_req_wdata : bridge_req_wdata;
  wire [3:0] req_strb = apb_take ? apb_req_strb : 4'b1111;
  wire [31:0] write_mask = {{8{req_strb[3]}}, {8{req_strb[2]}}, {8{req_strb[1]}}, {8{req_strb[0]}}};

  // Decode the windows
  wire in_global = req_addr < RM_SESSION_BASE;
  wire in_session = req_addr >= RM_SESSION_BASE && req_addr < SESSION_LIMIT;
  wire in_result = req_addr >= RM_RESULT_BASE && req_addr < RESULT_LIMIT;
  wire in_seed = req_addr >= RM_SEED_BASE && req_addr < SEED_LIMIT;
  wire in_mask = req_addr >= RM_STATIC_MASK_BASE && req_addr < MASK_LIMIT;
  wire in_tp = req_addr >= RM_TP_BASE && req_addr < TP_LIMIT;
  wire in_golden = req_addr >= RM_GOLDEN_BASE && req_addr < GOLDEN_LIMIT;
  wire in_mem = req_addr >= RM_MEM_BASE && req_addr < MEM_LIMIT;
  wire in_stream = req_addr >= RM_STREAM_BASE && req_addr < STREAM_LIMIT;
  wire in_throttle = req_addr >= RM_THR_BASE && req_addr < THROTTLE_LIMIT;

  // Decode the global registers
  wire [7:0] global_word = req_addr[9:2];
  wire hit_id = in_global && global_word == RM_ID[9:2];
  wire hit_param0 = in_global && global_word == RM_PARAM0[9:2];
  wire hit_param1 = in_global && global_word == RM_PARAM1[9:2];
  wire hit_param2 = in_global && global_word == RM_PARAM2[9:2];
  wire hit_param3 = in_global && global_word == RM_PARAM3[9:2];
  wire hit_param4 = in_global && global_word == RM_PARAM4[9:2];
  wire hit_param5 = in_global && global_word == RM_PARAM5[9:2];
  wire hit_ctrl = in_global && global_word == RM_CTRL[9:2];
  wire hit_run_cfg = in_global && global_word == RM_RUN_CFG[9:2];
  wire hit_status = in_global && global_word == RM_STATUS[9:2];
  wire hit_sticky = in_global && global_word == RM_STICKY[9:2];
  wire hit_irq_en = in_global && global_word == RM_IRQ_EN[9:2];
  wire hit_error_info = in_global && global_word == RM_ERROR_INFO[9:2];
  wire hit_pattern_live = in_global && global_word == RM_PATTERN_LIVE[9:2];
  wire hit_shift_cfg = in_global && global_word == RM_SHIFT_CFG[9:2];
  wire hit_timeout = in_global && global_word == RM_TIMEOUT[9:2];

  wire global_read_only = hit_id || hit_param0 || hit_param1 || hit_param2 || hit_param3 ||
      hit_param4 || hit_param5 || hit_status || hit_error_info || hit_pattern_live;
  wire global_mapped = global_read_only || hit_ctrl || hit_run_cfg || hit_sticky ||
      hit_irq_en || hit_shift_cfg || hit_timeout;

  // Decode the tables
  wire session_mapped = in_session && SESSION_WORD_MAP[req_addr[5:2]];
  wire tp_ctrl_mapped = in_tp && !req_addr[TP_OBS_BIT] && TP_CTRL_WORD_MAP[req_addr[4:2]];
  wire tp_obs_mapped = in_tp && req_addr[TP_OBS_BIT] && TP_OBS_WORD_MAP[req_addr[4:2]];
  wire mem_read_only = in_mem && (req_addr[4:2] < MEM_FIRST_RW_WORD);

  // Decode the stream window
  wire hit_stream_ctrl = in_stream && req_addr[4:2] == RM_STREAM_CTRL[4:2];
  wire hit_stream_node = in_stream && req_addr[4:2] == RM_STREAM_NODE[4:2];
  wire stream_read_only = in_stream && !hit_stream_ctrl && !hit_stream_node;

  // Decode the throttle window, its status words follow the configuration words
  wire throttle_read_only = in_throttle && req_addr[4:2] >= RM_THR_STATUS[4:2];

  wire [SEL_COUNT-1:0] window;
  assign window[SEL_GLOBAL]   = global_mapped;
  assign window[SEL_SESSION]  = session_mapped;
  assign window[SEL_RESULT]   = in_result;
  assign window[SEL_SEED]     = in_seed;
  assign window[SEL_MASK]     = in_mask;
  assign window[SEL_TP_CTRL]  = tp_ctrl_mapped;
  assign window[SEL_TP_OBS]   = tp_obs_mapped;
  assign window[SEL_MEM]      = in_mem;
  assign window[SEL_STREAM]   = in_stream;
  assign window[SEL_THROTTLE] = in_throttle;

  wire mapped = |window || in_golden;
  wire read_only = global_read_only || in_result || mem_read_only || stream_read_only ||
      throttle_read_only;

  // Check the command keys and the lock
  wire full_strobe = req_strb == 4'b1111;
  wire key_start = full_strobe && req_wdata == RM_KEY_START;
  wire key_abort = full_strobe && req_wdata == RM_KEY_ABORT;

  // Refuse node fields while the node runs on them
  wire node_refused = hit_stream_node && rf_ssn_node_en;

  wire write_error = !mapped || read_only || node_refused ||
      (hit_ctrl ? !(key_abort || (key_start && !locked)) : locked);
  wire error = req_write ? write_error : !mapped;

  wire register_write = take && req_write && !error;
  wire start_accept = register_write && hit_ctrl && key_start;
  wire abort_accept = register_write && hit_ctrl && key_abort && locked;
  wire golden_start = take && in_golden && !error;
  wire respond = take && !golden_start;

  // Register the responses, a register access and a golden access can finish together
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_rsp_valid_q      <= 1'b0;
      apb_rsp_error_q      <= 1'b0;
      bridge_rsp_valid_q   <= 1'b0;
      bridge_rsp_error_q   <= 1'b0;
      golden_bridge_q      <= 1'b0;
      apb_golden_read_q    <= 1'b0;
      bridge_golden_read_q <= 1'b0;
      read_sel_q           <= {SEL_COUNT{1'b0}};
      read_bridge_q        <= 1'b0;
      read_address_q       <= 7'd0;
    end else begin
      apb_rsp_valid_q      <= (respond && apb_take) || (golden_done && !golden_bridge_q);
      apb_rsp_error_q      <= respond && apb_take && error;
      bridge_rsp_valid_q   <= (respond && bridge_take) || (golden_done && golden_bridge_q);
      bridge_rsp_error_q   <= respond && bridge_take && error;
      apb_golden_read_q    <= golden_done_read && !golden_bridge_q;
      bridge_golden_read_q <= golden_done_read && golden_bridge_q;

      if (golden_start) begin
        golden_bridge_q <= bridge_take;
      end

      if (respond && !req_write && !error) begin
        read_sel_q    <= window;
        read_bridge_q <= bridge_take;
      end else begin
        read_sel_q <= {SEL_COUNT{1'b0}};
      end

      if (respond) begin
        read_address_q <= req_addr[8:2];
      end
    end
  end

  // Pulse the commands
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rf_start        <= 1'b0;
      rf_start_tap    <= 1'b0;
      rf_abort        <= 1'b0;
      rf_abort_tap    <= 1'b0;
      start_pending_q <= 1'b0;
    end else begin
      rf_start     <= start_accept;
      rf_start_tap <= start_accept && bridge_take;
      rf_abort     <= abort_accept;
      rf_abort_tap <= abort_accept && bridge_take;

      // Hold the lock from the accepting edge until the sequencer reports busy
      if (start_accept) begin
        start_pending_q <= 1'b1;
      end else if (seq_busy) begin
        start_pending_q <= 1'b0;
      end
    end
  end

  // Write the configuration registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_cfg_q   <= 32'd0;
      irq_en_q    <= 32'd0;
      shift_cfg_q <= SHIFT_CFG_RESET;
      timeout_q   <= 32'd0;
    end else if (register_write) begin
      if (hit_run_cfg) begin
        run_cfg_q <= ((run_cfg_q & ~write_mask) | (req_wdata & write_mask)) & RUN_CFG_MASK;
      end
      if (hit_irq_en) begin
        irq_en_q <= ((irq_en_q & ~write_mask) | (req_wdata & write_mask)) & STICKY_MASK;
      end
      if (hit_shift_cfg) begin
        shift_cfg_q <= ((shift_cfg_q & ~write_mask) | (req_wdata & write_mask)) & SHIFT_CFG_MASK;
      end
      if (hit_timeout) begin
        timeout_q <= ((timeout_q & ~write_mask) | (req_wdata & write_mask)) & TIMEOUT_MASK;
      end
    end
  end

  assign rf_run_sessions = run_cfg_q[RM_RUN_SESSIONS_LSB+:RM_RUN_SESSIONS_WIDTH];
  assign rf_run_scope = run_cfg_q[RM_RUN_SCOPE_BIT];
  assign rf_run_domain = run_cfg_q[RM_RUN_DOMAIN_LSB+:RM_RUN_DOMAIN_WIDTH];
  assign rf_div_sel = shift_cfg_q[RM_SHIFT_DIV_LSB+:RM_SHIFT_DIV_WIDTH];
  assign rf_se_pre = shift_cfg_q[RM_SHIFT_SE_PRE_LSB+:RM_SHIFT_SE_PRE_WIDTH];
  assign rf_se_post = shift_cfg_q[RM_SHIFT_SE_POST_LSB+:RM_SHIFT_SE_POST_WIDTH];
  assign rf_timeout = timeout_q[RM_TIMEOUT_WIDTH-1:0];

  // Collect the sticky events
  reg [31:0] sticky_set;
  always @* begin
    sticky_set = 32'd0;
    sticky_set[RM_STICKY_DONE_BIT] = seq_evt_done;
    sticky_set[RM_STICKY_FAIL_BIT] = diag_evt_fail || seq_res_mem_fail;
    sticky_set[RM_STICKY_ABORTED_BIT] = seq_evt_aborted;
    sticky_set[RM_STICKY_TIMEOUT_BIT] = seq_evt_timeout;
    sticky_set[RM_STICKY_CONFIG_ERROR_BIT] = seq_evt_cfg_error;
    sticky_set[RM_STICKY_HANDSHAKE_TIMEOUT_BIT] = seq_evt_hs_timeout;
    sticky_set[RM_STICKY_MEM_REPAIRED_BIT] = seq_res_mem_repaired;
    sticky_set[RM_STICKY_STREAM_ERROR_BIT] = ssn_overrun && !ssn_overrun_q;
    sticky_set[RM_STICKY_THERMAL_BIT] = seq_evt_thermal;
  end

  wire [31:0] sticky_clear = (register_write && hit_sticky) ? (req_wdata & write_mask) : 32'd0;

  // Update sticky status, an event wins over a clear in the same cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sticky_q      <= 32'd0;
      rf_irq        <= 1'b0;
      ssn_overrun_q <= 1'b0;
    end else begin
      sticky_q      <= ((sticky_q & ~sticky_clear) | sticky_set) & STICKY_MASK;
      rf_irq        <= |(sticky_q & irq_en_q);
      ssn_overrun_q <= ssn_overrun;
    end
  end

  // Record the error information
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_info_q <= 32'd0;
    end else begin
      if (start_accept) begin
        error_info_q <= 32'd0;
      end
      if (seq_evt_cfg_error) begin
        error_info_q[RM_ERROR_CODE_LSB+:RM_ERROR_CODE_WIDTH] <= seq_cfg_code;
        error_info_q[RM_ERROR_SESSION_LSB+:RM_ERROR_SESSION_WIDTH] <= seq_cfg_session;
      end
      if (seq_evt_aborted || seq_evt_timeout || seq_evt_thermal) begin
        error_info_q[RM_ABORT_SOURCE_LSB+:RM_ABORT_SOURCE_WIDTH] <= seq_abort_source;
      end
    end
  end

  // Take test mode from the domain bits, which cover both scopes
  wire unused_test_mode = seq_test_mode;

  // Build the status word
  reg [31:0] status_word;
  always @* begin
    status_word = 32'd0;
    status_word[RM_STATUS_BUSY_BIT] = seq_busy || start_pending_q;
    status_word[RM_STATUS_TEST_MODE_BIT] = |seq_domain_test;
    status_word[RM_STATUS_TAP_STARTED_BIT] = seq_tap_started;
    status_word[RM_STATUS_RST_REQ_BIT] = seq_rst_req;
    status_word[RM_STATUS_SESSION_LSB+:RM_STATUS_SESSION_WIDTH] = seq_session;
    status_word[RM_STATUS_STATE_LSB+:RM_STATUS_STATE_WIDTH] = seq_state;
    status_word[RM_STATUS_SCOPE_BIT] = seq_scope;
    status_word[RM_STATUS_DOMAIN_LSB+:RM_STATUS_DOMAIN_WIDTH] = seq_scope_domain;
  end

  // Select a global register
  reg [31:0] global_read_data;
  always @* begin
    case (read_address_q[4:0])
      RM_ID[6:2]: global_read_data = RM_ID_VALUE;
      RM_PARAM0[6:2]: global_read_data = PARAM0_VALUE;
      RM_PARAM1[6:2]: global_read_data = PARAM1_VALUE;
      RM_PARAM2[6:2]: global_read_data = PARAM2_VALUE;
      RM_PARAM3[6:2]: global_read_data = PARAM3_VALUE;
      RM_PARAM4[6:2]: global_read_data = PARAM4_VALUE;
      RM_PARAM5[6:2]: global_read_data = PARAM5_VALUE;
      RM_RUN_CFG[6:2]: global_read_data = run_cfg_q;
      RM_STATUS[6:2]: global_read_data = status_word;
      RM_STICKY[6:2]: global_read_data = sticky_q;
      RM_IRQ_EN[6:2]: global_read_data = irq_en_q;
      RM_ERROR_INFO[6:2]: global_read_data = error_info_q;
      RM_PATTERN_LIVE[6:2]: global_read_data = {8'd0, seq_pattern};
      RM_SHIFT_CFG[6:2]: global_read_data = shift_cfg_q;
      RM_TIMEOUT[6:2]: global_read_data = timeout_q;
      default: global_read_data = 32'd0;
    endcase
  end

  // Select the window registered with the response
  wire [31:0] read_data =
      ({32{read_sel_q[SEL_GLOBAL]}} & global_read_data) |
      ({32{read_sel_q[SEL_SESSION]}} & session_read_data) |
      ({32{read_sel_q[SEL_RESULT]}} & result_read_data) |
      ({32{read_sel_q[SEL_SEED]}} & seed_read_data) |
      ({32{read_sel_q[SEL_MASK]}} & mask_read_data) |
      ({32{read_sel_q[SEL_TP_CTRL]}} & tp_ctrl_read_data) |
      ({32{read_sel_q[SEL_TP_OBS]}} & tp_obs_read_data) |
      ({32{read_sel_q[SEL_MEM]}} & mem_read_data) |
      ({32{read_sel_q[SEL_STREAM]}} & stream_read_data) |
      ({32{read_sel_q[SEL_THROTTLE]}} & throttle_read_data);

  assign apb_rsp_valid = apb_rsp_valid_q;
  assign apb_rsp_error = apb_rsp_error_q;
  assign apb_rsp_rdata = ({32{!read_bridge_q}} & read_data) |
      ({32{apb_golden_read_q}} & golden_read_data);
  assign bridge_rsp_valid = bridge_rsp_valid_q;
  assign bridge_rsp_error = bridge_rsp_error_q;
  assign bridge_rsp_rdata = ({32{read_bridge_q}} & read_data) |
      ({32{bridge_golden_read_q}} & golden_read_data);

  bdf_regfile_sessions #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .PRPG_WIDTH  (PRPG_WIDTH)
  ) u_sessions (
      .clk(clk),
      .rst_n(rst_n),
      .write_enable(register_write && session_mapped),
      .write_address(req_addr[8:2]),
      .write_data(req_wdata),
      .write_mask(write_mask),
      .read_address(read_address_q),
      .read_data(session_read_data),
      .seq_sess_sel(seq_sess_sel),
      .rf_sess_mode(rf_sess_mode),
      .rf_sess_domains(rf_sess_domains),
      .rf_sess_fill(rf_sess_fill),
      .rf_sess_dyn_mask(rf_sess_dyn_mask),
      .rf_sess_init(rf_sess_init),
      .rf_sess_patterns(rf_sess_patterns),
      .rf_sess_reseed(rf_sess_reseed),
      .rf_sess_checkpoint(rf_sess_checkpoint),
      .rf_sess_seed_base(rf_sess_seed_base),
      .rf_sess_golden_base(rf_sess_golden_base),
      .rf_sess_pulse_count(rf_sess_pulse_count),
      .rf_sess_pulse_start(rf_sess_pulse_start),
      .rf_sess_mask_seed(rf_sess_mask_seed),
      .rf_sess_xslice(rf_sess_xslice),
      .rf_sess_diag_session(rf_sess_diag_session),
      .rf_sess_diag_interval(rf_sess_diag_interval),
      .rf_sess_mem_mode(rf_sess_mem_mode),
      .rf_sess_mem_algorithm(rf_sess_mem_algorithm),
      .rf_sess_mem_backgrounds(rf_sess_mem_backgrounds),
      .rf_sess_mem_set(rf_sess_mem_set)
  );

  bdf_regfile_tables #(
      .NUM_CHAINS  (NUM_CHAINS),
      .PRPG_WIDTH  (PRPG_WIDTH),
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_SEEDS   (NUM_SEEDS),
      .NUM_TP_CTRL (NUM_TP_CTRL),
      .NUM_TP_OBS  (NUM_TP_OBS)
  ) u_tables (
      .clk(clk),
      .rst_n(rst_n),
      .seed_write(register_write && in_seed),
      .mask_write(register_write && in_mask),
      .tp_ctrl_write(register_write && tp_ctrl_mapped),
      .tp_obs_write(register_write && tp_obs_mapped),
      .write_address(req_addr[8:2]),
      .write_data(req_wdata),
      .write_mask(write_mask),
      .read_address(read_address_q),
      .seed_read_data(seed_read_data),
      .mask_read_data(mask_read_data),
      .tp_ctrl_read_data(tp_ctrl_read_data),
      .tp_obs_read_data(tp_obs_read_data),
      .seq_sess_sel(seq_sess_sel),
      .seq_seed_index(seq_seed_index),
      .rf_seed(rf_seed),
      .rf_static_mask(rf_static_mask),
      .rf_tp_ctrl(rf_tp_ctrl),
      .rf_tp_obs(rf_tp_obs)
  );

  bdf_regfile_results #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .MISR_WIDTH  (MISR_WIDTH)
  ) u_results (
      .clk(clk),
      .rst_n(rst_n),
      .read_address(read_address_q[5:0]),
      .read_data(result_read_data),
      .seq_session(seq_session),
      .seq_res_clear(seq_res_clear),
      .seq_res_ran(seq_res_ran),
      .seq_res_aborted(seq_res_aborted),
      .seq_res_mem_fail(seq_res_mem_fail),
      .seq_res_mem_repaired(seq_res_mem_repaired),
      .diag_res_update(diag_res_update),
      .diag_res_fail_first(diag_res_fail_first),
      .diag_res_interval(diag_res_interval),
      .diag_res_pattern(diag_res_pattern),
      .diag_res_signature(diag_res_signature)
  );

  bdf_regfile_mem #(
      .NUM_MEMS      (NUM_MEMS),
      .MEM_INDEX_BITS(MEM_INDEX_BITS)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .write_enable(register_write && in_mem),
      .write_address(req_addr[8:2]),
      .write_data(req_wdata),
      .write_mask(write_mask),
      .read_address(read_address_q),
      .read_data(mem_read_data),
      .seq_res_clear(seq_res_clear),
      .mb_win_rd_index(mb_win_rd_index),
      .mb_win_rd_word(mb_win_rd_word),
      .rf_win_rdata(rf_win_rdata),
      .mb_win_we(mb_win_we),
      .mb_win_wr_index(mb_win_wr_index),
      .mb_win_wr_word(mb_win_wr_word),
      .mb_win_wdata(mb_win_wdata)
  );

  bdf_regfile_stream u_stream (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_write(register_write && hit_stream_ctrl),
      .node_write(register_write && hit_stream_node),
      .write_data(req_wdata),
      .write_mask(write_mask),
      .read_address(read_address_q[2:0]),
      .read_data(stream_read_data),
      .ssn_overrun(ssn_overrun),
      .ssn_in_step(ssn_in_step),
      .ssn_node_on(ssn_node_on),
      .ssn_rx_count(ssn_rx_count),
      .ssn_tx_count(ssn_tx_count),
      .rf_ssn_source(rf_ssn_source),
      .rf_ssn_node_en(rf_ssn_node_en),
      .rf_ssn_rx_en(rf_ssn_rx_en),
      .rf_ssn_tx_en(rf_ssn_tx_en),
      .rf_ssn_packet_m1(rf_ssn_packet_m1),
      .rf_ssn_offset(rf_ssn_offset)
  );

  bdf_regfile_throttle #(
      .TEMP_WIDTH(TEMP_WIDTH)
  ) u_throttle (
      .clk(clk),
      .rst_n(rst_n),
      .write_enable(register_write && in_throttle),
      .write_address(req_addr[4:2]),
      .write_data(req_wdata),
      .write_mask(write_mask),
      .read_address(read_address_q[2:0]),
      .read_data(throttle_read_data),
      .thr_code(thr_code),
      .thr_flags(thr_flags),
      .thr_critical(thr_critical),
      .thr_warn(thr_warn),
      .thr_supply_on(thr_supply_on),
      .thr_valid(thr_valid),
      .thr_stale(thr_stale),
      .thr_level(thr_level),
      .thr_crit_req(thr_crit_req),
      .thr_max_level(thr_max_level),
      .thr_throttled(thr_throttled),
      .thr_added(thr_added),
      .rf_thr_enable(rf_thr_enable),
      .rf_thr_supply_level(rf_thr_supply_level),
      .rf_thr_gap_1(rf_thr_gap_1),
      .rf_thr_gap_2(rf_thr_gap_2),
      .rf_thr_max_age(rf_thr_max_age),
      .rf_thr_th_1(rf_thr_th_1),
      .rf_thr_th_2(rf_thr_th_2),
      .rf_thr_th_3(rf_thr_th_3),
      .rf_thr_th_crit(rf_thr_th_crit),
      .rf_thr_hyst(rf_thr_hyst),
      .rf_thr_supply_hold(rf_thr_supply_hold)
  );

  bdf_regfile_golden #(
      .MISR_WIDTH  (MISR_WIDTH),
      .GOLDEN_DEPTH(GOLDEN_DEPTH),
      .GOLDEN_BITS (GOLDEN_BITS)
  ) u_golden (
      .clk(clk),
      .rst_n(rst_n),
      .op_start(golden_start),
      .op_write(req_write),
      .op_index(req_addr[3+:GOLDEN_BITS]),
      .op_high(req_addr[2]),
      .op_data(req_wdata),
      .op_mask(write_mask),
      .op_busy(golden_busy),
      .op_done(golden_done),
      .op_done_read(golden_done_read),
      .read_data(golden_read_data),
      .diag_golden_req(diag_golden_req),
      .diag_golden_index(diag_golden_index),
      .rf_golden_rdata(rf_golden_rdata),
      .rf_golden_valid(rf_golden_valid)
  );

endmodule
