// Memory BIST controller

module bdf_mbist_ctrl #(
    parameter integer        NUM_MEMS         = 4,
    parameter integer        NUM_DOMAINS      = 2,
    parameter integer        MBIST_ADDR_WIDTH = 12,
    parameter         [79:0] MEM_ADDR_WIDTH   = 80'h0000000000000003214C,
    parameter         [47:0] MEM_DOMAIN       = 48'h000000000208,
    parameter integer        MBIST_PIPE       = 1
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        seq_mb_start,
    input  wire                        seq_mb_abort,
    input  wire [                 1:0] rf_sess_mem_mode,
    input  wire [                 3:0] rf_sess_mem_algorithm,
    input  wire [                 3:0] rf_sess_mem_backgrounds,
    input  wire [                15:0] rf_sess_mem_set,
    output reg                         mb_active,
    output reg  [     NUM_DOMAINS-1:0] mb_domains_run,
    output reg                         mb_done,
    output reg                         mb_res_fail,
    output reg                         mb_res_repaired,
    output reg  [                 3:0] mb_win_rd_index,
    output reg  [                 2:0] mb_win_rd_word,
    input  wire [                31:0] rf_win_rdata,
    output reg                         mb_win_we,
    output reg  [                 3:0] mb_win_wr_index,
    output reg  [                 2:0] mb_win_wr_word,
    output reg  [                31:0] mb_win_wdata,
    output wire [                 2:0] mbist_cmd_op,
    output wire [MBIST_ADDR_WIDTH-1:0] mbist_cmd_addr,
    output wire                        mbist_cmd_data,
    output wire [                 1:0] mbist_cmd_background,
    output wire [                 2:0] mbist_cmd_element,
    output wire                        mbist_cmd_pass,
    output wire                        mbist_cmd_repair,
    output reg  [        NUM_MEMS-1:0] mbist_mem_sel,
    output reg                         mbist_chain_si,
    input  wire                        mbist_chain_so
);

  `include "bdf_mbist_defs.vh"
  `include "bdf_mbist_alg.vh"

  localparam integer ADDR_WIDTH = MBIST_ADDR_WIDTH;
  localparam integer MAX_MEMS = 16;
  localparam integer MAX_DOMAINS = 8;
  localparam integer MEM_WIDTH_FIELD = 5;
  localparam integer MEM_DOMAIN_FIELD = 3;
  localparam integer MEM_INDEX_BITS = 4;
  localparam integer WORD_INDEX_BITS = 3;
  localparam integer BIT_INDEX_BITS = 5;
  localparam integer GAP_BITS = 5;

  // Command bus word of one stage
  localparam integer BUS_BITS = MB_OP_WIDTH + ADDR_WIDTH + 1 + MB_BACKGROUND_WIDTH +
      MB_ELEMENT_WIDTH + 1 + 1;

  // Result chain length
  localparam integer SHIFT_COUNT = MB_SEGMENT_WIDTH * NUM_MEMS;
  localparam integer SHIFT_BITS = $clog2(SHIFT_COUNT);
  localparam integer SEGMENT_WORDS = MB_SEGMENT_WIDTH / MB_WORD_WIDTH;
  localparam integer SHIFT_LAST_COUNT = SHIFT_COUNT - 1;
  localparam integer LAST_MEM_INDEX = NUM_MEMS - 1;
  localparam integer LAST_WORD_INDEX = SEGMENT_WORDS - 1;
  localparam integer LAST_BIT_INDEX = MB_WORD_WIDTH - 1;
  localparam [SHIFT_BITS-1:0] SHIFT_LAST = SHIFT_LAST_COUNT[SHIFT_BITS-1:0];
  localparam [MEM_INDEX_BITS-1:0] LAST_MEM = LAST_MEM_INDEX[MEM_INDEX_BITS-1:0];
  localparam [WORD_INDEX_BITS-1:0] LAST_WORD = LAST_WORD_INDEX[WORD_INDEX_BITS-1:0];
  localparam [BIT_INDEX_BITS-1:0] LAST_BIT = LAST_BIT_INDEX[BIT_INDEX_BITS-1:0];

  // Session phases
  localparam integer PHASE_BITS = 4;
  localparam [PHASE_BITS-1:0] PHASE_IDLE = 4'd0;
  localparam [PHASE_BITS-1:0] PHASE_SETUP = 4'd1;
  localparam [PHASE_BITS-1:0] PHASE_PASS_START = 4'd2;
  localparam [PHASE_BITS-1:0] PHASE_PASS = 4'd3;
  localparam [PHASE_BITS-1:0] PHASE_DRAIN = 4'd4;
  localparam [PHASE_BITS-1:0] PHASE_PASS_END = 4'd5;
  localparam [PHASE_BITS-1:0] PHASE_RESOLVE = 4'd6;
  localparam [PHASE_BITS-1:0] PHASE_CHAIN_LEAD = 4'd7;
  localparam [PHASE_BITS-1:0] PHASE_CAPTURE = 4'd8;
  localparam [PHASE_BITS-1:0] PHASE_SHIFT = 4'd9;
  localparam [PHASE_BITS-1:0] PHASE_UPDATE = 4'd10;
  localparam [PHASE_BITS-1:0] PHASE_END = 4'd11;

  // NOP gaps, loaded as their length less one
  localparam integer DRAIN_LENGTH = MB_DRAIN_CYCLES - 1;
  localparam integer RESOLVE_LENGTH = MB_RESOLVE_CYCLES - 1;
  localparam integer CHAIN_LEAD_LENGTH = MB_CHAIN_LEAD_CYCLES - 1;
  localparam [GAP_BITS-1:0] SETUP_GAP = 5'd1;
  localparam [GAP_BITS-1:0] DRAIN_GAP = DRAIN_LENGTH[GAP_BITS-1:0];
  localparam [GAP_BITS-1:0] RESOLVE_GAP = RESOLVE_LENGTH[GAP_BITS-1:0];
  localparam [GAP_BITS-1:0] CHAIN_LEAD_GAP = CHAIN_LEAD_LENGTH[GAP_BITS-1:0];

  // The end phase counts down from the engine's last slot to the edge at which mb_active
  // falls. That slot reaches the ports MBIST_PIPE edges later and is followed by
  // MB_END_CYCLES cycles of pulses, one cycle with the memory set and one without.
  localparam integer END_LENGTH = MBIST_PIPE + MB_END_CYCLES;
  localparam [GAP_BITS-1:0] END_GAP = END_LENGTH[GAP_BITS-1:0];
  localparam [GAP_BITS-1:0] END_DOMAINS_STOP = 5'd3;
  localparam [GAP_BITS-1:0] END_SEL_CLEAR = 5'd1;

  // Every collar domain pulses from the end of the first chain NOP on the ports, so the
  // run enables rise one edge before that NOP reaches the last stage
  localparam integer CHAIN_WIDEN_AT = MB_CHAIN_LEAD_CYCLES + 1 - MBIST_PIPE;
  localparam [GAP_BITS-1:0] CHAIN_WIDEN_GAP = CHAIN_WIDEN_AT[GAP_BITS-1:0];

  // Memories of the build
  localparam [MAX_MEMS-1:0] MEMS_BUILT = {MAX_MEMS{1'b1}} >> (MAX_MEMS - NUM_MEMS);

  // Domains that hold a memory of the set
  function [NUM_DOMAINS-1:0] domains_of;
    input [MAX_MEMS-1:0] set;
    integer index;
    reg [MAX_DOMAINS-1:0] domains;
    begin
      domains = {MAX_DOMAINS{1'b0}};
      for (index = 0; index < NUM_MEMS; index = index + 1) begin
        if (set[index]) begin
          domains = domains |
              ({{(MAX_DOMAINS - 1) {1'b0}}, 1'b1} <<
               MEM_DOMAIN[MEM_DOMAIN_FIELD*index+:MEM_DOMAIN_FIELD]);
        end
      end
      domains_of = domains[NUM_DOMAINS-1:0];
    end
  endfunction

  localparam [NUM_DOMAINS-1:0] COLLAR_DOMAINS = domains_of(MEMS_BUILT);

  // Algorithm codes above 2 fail the configuration check
  wire unused_algorithm = ^rf_sess_mem_algorithm[3:2];

  // Session fields
  reg sess_repair_q;
  reg sess_load_q;
  reg [1:0] sess_algorithm_q;
  reg [MB_BG_COUNT-1:0] sess_backgrounds_q;
  reg [MAX_MEMS-1:0] sess_set_q;
  reg [ADDR_WIDTH-1:0] depth_last_q;

  // Engine state
  reg [PHASE_BITS-1:0] phase_q;
  reg [GAP_BITS-1:0] gap_q;
  reg [SHIFT_BITS-1:0] shift_left_q;
  reg pass_verify_q;
  reg load_first_q;
  reg [MB_BG_COUNT-1:0] bg_left_q;
  reg [MB_ELEMENT_WIDTH-1:0] element_q;
  reg [ADDR_WIDTH-1:0] addr_q;
  reg [MB_ALG_OP_INDEX_WIDTH-1:0] op_index_q;

  reg [PHASE_BITS-1:0] phase_next;
  reg [GAP_BITS-1:0] gap_next;

  wire engine_idle = (phase_q == PHASE_IDLE);
  wire engine_start = engine_idle && seq_mb_start;
  wire engine_abort = seq_mb_abort && !engine_idle && (phase_q != PHASE_END);
  wire gap_done = (gap_q == {GAP_BITS{1'b0}});

  // Depth of the set, the largest address of its deepest memory
  reg [ADDR_WIDTH-1:0] depth_last;
  integer memory;

  always @* begin
    depth_last = {ADDR_WIDTH{1'b0}};
    for (memory = 0; memory < NUM_MEMS; memory = memory + 1) begin
      if (sess_set_q[memory]) begin
        depth_last = depth_last |
            ~({ADDR_WIDTH{1'b1}} << MEM_ADDR_WIDTH[MEM_WIDTH_FIELD*memory+:MEM_WIDTH_FIELD]);
      end
    end
  end

  // Algorithm row of the session
  reg [MB_ALG_ROW_BITS-1:0] alg_row;

  always @* begin
    case (sess_algorithm_q)
      MB_ALG_MARCH_C_MINUS[1:0]: alg_row = MB_ALG_ROW_MARCH_C_MINUS;
      MB_ALG_MARCH_SS[1:0]:      alg_row = MB_ALG_ROW_MARCH_SS;
      default:                   alg_row = MB_ALG_ROW_MATS_PLUS;
    endcase
  end

  // Current element and operation
  wire [MB_ELEMENT_WIDTH-1:0] element_last = alg_row[MB_ELEMENT_WIDTH-1:0];
  wire [MB_ALG_ELEMENT_BITS-1:0] element_entry =
      alg_row[MB_ALG_ELEMENTS_LSB+element_q*MB_ALG_ELEMENT_BITS+:MB_ALG_ELEMENT_BITS];
  wire element_down = element_entry[MB_ALG_DIRECTION_BIT];
  wire [MB_ALG_OP_INDEX_WIDTH-1:0] op_last =
      element_entry[MB_ALG_LAST_OP_LSB+:MB_ALG_OP_INDEX_WIDTH];
  wire [MB_ALG_OP_BITS-1:0] op_entry = element_entry[op_index_q*MB_ALG_OP_BITS+:MB_ALG_OP_BITS];

  wire at_op_last = (op_index_q == op_last);
  wire at_addr_last = element_down ? (addr_q == {ADDR_WIDTH{1'b0}}) : (addr_q == depth_last_q);
  wire at_element_last = (element_q == element_last);
  wire [MB_BG_COUNT-1:0] bg_rest = bg_left_q & (bg_left_q - 1'b1);
  wire at_bg_last = (bg_rest == {MB_BG_COUNT{1'b0}});
  wire at_pass_last = at_op_last && at_addr_last && at_element_last && at_bg_last;

  // Next element and its first address
  wire [MB_ELEMENT_WIDTH-1:0] element_next = at_element_last ? {MB_ELEMENT_WIDTH{1'b0}} :
      element_q + 1'b1;
  wire element_next_down =
      alg_row[MB_ALG_ELEMENTS_LSB+element_next*MB_ALG_ELEMENT_BITS+MB_ALG_DIRECTION_BIT];
  wire [ADDR_WIDTH-1:0] element_next_first = element_next_down ? depth_last_q : {ADDR_WIDTH{1'b0}};

  // First element of a pass
  wire pass_first_down = alg_row[MB_ALG_ELEMENTS_LSB+MB_ALG_DIRECTION_BIT];
  wire [ADDR_WIDTH-1:0] pass_first_addr = pass_first_down ? depth_last_q : {ADDR_WIDTH{1'b0}};

  // Background in progress, the lowest one left
  reg [MB_BACKGROUND_WIDTH-1:0] background;

  always @* begin
    casez (bg_left_q)
      4'b???1: background = MB_BG_SOLID;
      4'b??10: background = MB_BG_CHECKER;
      4'b?100: background = MB_BG_ROW_STRIPE;
      default: background = MB_BG_COL_STRIPE;
    endcase
  end

  // Phase sequence
  always @* begin
    phase_next = phase_q;
    gap_next   = gap_done ? {GAP_BITS{1'b0}} : gap_q - 1'b1;

    case (phase_q)
      PHASE_IDLE: begin
        if (seq_mb_start) begin
          phase_next = PHASE_SETUP;
          gap_next   = SETUP_GAP;
        end
      end

      PHASE_SETUP: begin
        if (gap_done) begin
          phase_next = sess_load_q ? PHASE_CHAIN_LEAD : PHASE_PASS_START;
          gap_next   = CHAIN_LEAD_GAP;
        end
      end

      PHASE_PASS_START: begin
        phase_next = PHASE_PASS;
      end

      PHASE_PASS: begin
        if (at_pass_last) begin
          phase_next = PHASE_DRAIN;
          gap_next   = DRAIN_GAP;
        end
      end

      PHASE_DRAIN: begin
        if (gap_done) begin
          phase_next = PHASE_PASS_END;
        end
      end

      PHASE_PASS_END: begin
        phase_next = PHASE_RESOLVE;
        gap_next   = RESOLVE_GAP;
      end

      PHASE_RESOLVE: begin
        if (gap_done) begin
          phase_next = (sess_repair_q && !pass_verify_q) ? PHASE_PASS_START : PHASE_CHAIN_LEAD;
          gap_next   = CHAIN_LEAD_GAP;
        end
      end

      PHASE_CHAIN_LEAD: begin
        if (gap_done) begin
          phase_next = load_first_q ? PHASE_SHIFT : PHASE_CAPTURE;
        end
      end

      PHASE_CAPTURE: begin
        phase_next = PHASE_SHIFT;
      end

      PHASE_SHIFT: begin
        if (shift_left_q == {SHIFT_BITS{1'b0}}) begin
          phase_next = load_first_q ? PHASE_UPDATE : PHASE_END;
          gap_next   = END_GAP;
        end
      end

      PHASE_UPDATE: begin
        phase_next = PHASE_CAPTURE;
      end

      PHASE_END: begin
        if (gap_done) begin
          phase_next = PHASE_IDLE;
        end
      end

      default: begin
        phase_next = PHASE_IDLE;
      end
    endcase

    // Stop at once on an abort, the stages drain through the end phase
    if (engine_abort) begin
      phase_next = PHASE_END;
      gap_next   = END_GAP;
    end
  end

  // Engine registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q            <= PHASE_IDLE;
      gap_q              <= {GAP_BITS{1'b0}};
      shift_left_q       <= {SHIFT_BITS{1'b0}};
      pass_verify_q      <= 1'b0;
      load_first_q       <= 1'b0;
      bg_left_q          <= {MB_BG_COUNT{1'b0}};
      element_q          <= {MB_ELEMENT_WIDTH{1'b0}};
      addr_q             <= {ADDR_WIDTH{1'b0}};
      op_index_q         <= {MB_ALG_OP_INDEX_WIDTH{1'b0}};
      sess_repair_q      <= 1'b0;
      sess_load_q        <= 1'b0;
      sess_algorithm_q   <= 2'd0;
      sess_backgrounds_q <= {MB_BG_COUNT{1'b0}};
      sess_set_q         <= {MAX_MEMS{1'b0}};
      depth_last_q       <= {ADDR_WIDTH{1'b0}};
    end else begin
      phase_q <= phase_next;
      gap_q   <= gap_next;

      // Latch the session
      if (engine_start) begin
        sess_repair_q      <= (rf_sess_mem_mode == MB_MODE_REPAIR);
        sess_load_q        <= (rf_sess_mem_mode == MB_MODE_LOAD);
        sess_algorithm_q   <= rf_sess_mem_algorithm[1:0];
        sess_backgrounds_q <= rf_sess_mem_backgrounds;
        sess_set_q         <= rf_sess_mem_set & MEMS_BUILT;
        pass_verify_q      <= 1'b0;
        load_first_q       <= (rf_sess_mem_mode == MB_MODE_LOAD);
      end

      // Register the depth one cycle after the set
      if (phase_q == PHASE_SETUP) begin
        depth_last_q <= depth_last;
      end

      // Load the sweep at the start of a pass
      if (phase_q == PHASE_PASS_START) begin
        bg_left_q  <= sess_backgrounds_q;
        element_q  <= {MB_ELEMENT_WIDTH{1'b0}};
        addr_q     <= pass_first_addr;
        op_index_q <= {MB_ALG_OP_INDEX_WIDTH{1'b0}};
      end

      // Step the sweep, operations inside addresses inside elements inside backgrounds
      if (phase_q == PHASE_PASS) begin
        if (!at_op_last) begin
          op_index_q <= op_index_q + 1'b1;
        end else begin
          op_index_q <= {MB_ALG_OP_INDEX_WIDTH{1'b0}};
          if (!at_addr_last) begin
            addr_q <= element_down ? addr_q - 1'b1 : addr_q + 1'b1;
          end else begin
            element_q <= element_next;
            addr_q    <= element_next_first;
            if (at_element_last) begin
              bg_left_q <= bg_rest;
            end
          end
        end
      end

      // The verify pass follows the test pass with repair
      if (phase_q == PHASE_RESOLVE && gap_done && sess_repair_q) begin
        pass_verify_q <= 1'b1;
      end

      // Count the chain shifts
      if (phase_next == PHASE_SHIFT && phase_q != PHASE_SHIFT) begin
        shift_left_q <= SHIFT_LAST;
      end else if (phase_q == PHASE_SHIFT) begin
        shift_left_q <= shift_left_q - 1'b1;
      end
      if (phase_q == PHASE_UPDATE) begin
        load_first_q <= 1'b0;
      end
    end
  end

  // Operation of the engine slot, zero in every field but those the operation uses
  reg [        MB_OP_WIDTH-1:0] slot_op;
  reg [         ADDR_WIDTH-1:0] slot_addr;
  reg                           slot_data;
  reg [MB_BACKGROUND_WIDTH-1:0] slot_background;
  reg [   MB_ELEMENT_WIDTH-1:0] slot_element;
  reg                           slot_pass;
  reg                           slot_repair;

  always @* begin
    slot_op         = MB_OP_NOP;
    slot_addr       = {ADDR_WIDTH{1'b0}};
    slot_data       = 1'b0;
    slot_background = {MB_BACKGROUND_WIDTH{1'b0}};
    slot_element    = {MB_ELEMENT_WIDTH{1'b0}};
    slot_pass       = 1'b0;
    slot_repair     = 1'b0;

    case (phase_q)
      PHASE_PASS_START, PHASE_PASS_END: begin
        slot_op     = (phase_q == PHASE_PASS_START) ? MB_OP_PASS_START : MB_OP_PASS_END;
        slot_pass   = pass_verify_q;
        slot_repair = sess_repair_q && !pass_verify_q;
      end

      PHASE_PASS: begin
        slot_op         = op_entry[MB_ALG_OP_READ_BIT] ? MB_OP_READ : MB_OP_WRITE;
        slot_addr       = addr_q;
        slot_data       = op_entry[MB_ALG_OP_DATA_BIT];
        slot_background = background;
        slot_element    = element_q;
        slot_pass       = pass_verify_q;
        slot_repair     = sess_repair_q && !pass_verify_q;
      end

      PHASE_CAPTURE: slot_op = MB_OP_CAPTURE;
      PHASE_SHIFT:   slot_op = MB_OP_SHIFT;
      PHASE_UPDATE:  slot_op = MB_OP_UPDATE;
      default:       slot_op = MB_OP_NOP;
    endcase

    // Start nothing once the abort is pending
    if (seq_mb_abort) begin
      slot_op         = MB_OP_NOP;
      slot_addr       = {ADDR_WIDTH{1'b0}};
      slot_data       = 1'b0;
      slot_background = {MB_BACKGROUND_WIDTH{1'b0}};
      slot_element    = {MB_ELEMENT_WIDTH{1'b0}};
      slot_pass       = 1'b0;
      slot_repair     = 1'b0;
    end
  end

  // Command bus stages, the last one drives the ports
  wire [BUS_BITS-1:0] bus_slot = {
    slot_op, slot_addr, slot_data, slot_background, slot_element, slot_pass, slot_repair
  };
  reg [MBIST_PIPE*BUS_BITS-1:0] bus_stages_q;
  wire [(MBIST_PIPE+1)*BUS_BITS-1:0] bus_chain = {bus_stages_q, bus_slot};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_stages_q <= {(MBIST_PIPE * BUS_BITS) {1'b0}};
    end else begin
      bus_stages_q <= bus_chain[MBIST_PIPE*BUS_BITS-1:0];
    end
  end

  assign {mbist_cmd_op, mbist_cmd_addr, mbist_cmd_data, mbist_cmd_background, mbist_cmd_element,
          mbist_cmd_pass, mbist_cmd_repair} = bus_chain[(MBIST_PIPE+1)*BUS_BITS-1-:BUS_BITS];

  // Session outputs
  wire chain_widen = (MBIST_PIPE == 1) ?
      (phase_q == PHASE_RESOLVE && phase_next == PHASE_CHAIN_LEAD) :
      (phase_q == PHASE_CHAIN_LEAD && gap_q == CHAIN_WIDEN_GAP);
  wire session_end = (phase_q == PHASE_END) && gap_done;
  wire [NUM_DOMAINS-1:0] set_domains = domains_of(rf_sess_mem_set);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mb_active      <= 1'b0;
      mb_done        <= 1'b0;
      mb_domains_run <= {NUM_DOMAINS{1'b0}};
      mbist_mem_sel  <= {NUM_MEMS{1'b0}};
    end else begin
      mb_done <= session_end;
      if (engine_start) begin
        mb_active <= 1'b1;
        mb_domains_run <= (rf_sess_mem_mode == MB_MODE_LOAD) ? COLLAR_DOMAINS : set_domains;
        mbist_mem_sel <= rf_sess_mem_set[NUM_MEMS-1:0];
      end
      if (chain_widen) begin
        mb_domains_run <= COLLAR_DOMAINS;
      end
      if (phase_q == PHASE_END && gap_q == END_DOMAINS_STOP) begin
        mb_domains_run <= {NUM_DOMAINS{1'b0}};
      end
      if (phase_q == PHASE_END && gap_q == END_SEL_CLEAR) begin
        mbist_mem_sel <= {NUM_MEMS{1'b0}};
      end
      if (session_end) begin
        mb_active <= 1'b0;
      end
    end
  end

  // Result chain, send side
  //
  // A SHIFT in the last stage puts its chain bit on the port at the next edge. The window
  // words go out in chain order from a 32-bit register, which reloads from the read port
  // at its last bit. The read address always points at the next word, and wraps from
  // memory 0 to memory NUM_MEMS - 1, so the second shift of a repair load finds its first
  // word already read.
  wire port_shift = (mbist_cmd_op == MB_OP_SHIFT);
  wire send_prime = (phase_q == PHASE_SETUP) && gap_done;
  reg [MB_WORD_WIDTH-1:0] send_word_q;
  reg [BIT_INDEX_BITS-1:0] send_bit_q;
  reg send_valid_q;

  wire send_load = send_prime || (port_shift && send_bit_q == LAST_BIT);
  wire [MEM_INDEX_BITS-1:0] read_index_next = (mb_win_rd_index == {MEM_INDEX_BITS{1'b0}}) ?
      LAST_MEM : mb_win_rd_index - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_word_q     <= {MB_WORD_WIDTH{1'b0}};
      send_bit_q      <= {BIT_INDEX_BITS{1'b0}};
      send_valid_q    <= 1'b0;
      mbist_chain_si  <= 1'b0;
      mb_win_rd_index <= {MEM_INDEX_BITS{1'b0}};
      mb_win_rd_word  <= {WORD_INDEX_BITS{1'b0}};
    end else begin
      send_valid_q   <= port_shift;
      mbist_chain_si <= port_shift && send_word_q[0];

      if (engine_start) begin
        send_bit_q      <= {BIT_INDEX_BITS{1'b0}};
        mb_win_rd_index <= LAST_MEM;
        mb_win_rd_word  <= {WORD_INDEX_BITS{1'b0}};
      end else if (send_load) begin
        send_word_q    <= rf_win_rdata;
        mb_win_rd_word <= mb_win_rd_word + 1'b1;
        if (mb_win_rd_word == LAST_WORD) begin
          mb_win_rd_index <= read_index_next;
        end
      end else if (port_shift) begin
        send_word_q <= send_word_q >> 1;
      end

      if (port_shift) begin
        send_bit_q <= send_bit_q + 1'b1;
      end
    end
  end

  // Result chain, receive side
  //
  // chain_so is sampled with nothing in front of the flop, at the edge at which the collars
  // shift, and goes into the word one cycle later.
  reg chain_so_q;
  reg receive_valid_q;
  reg [MB_WORD_WIDTH-2:0] receive_word_q;
  reg [BIT_INDEX_BITS-1:0] receive_bit_q;
  reg [MEM_INDEX_BITS-1:0] receive_index_q;
  reg [WORD_INDEX_BITS-1:0] receive_word_index_q;
  reg receive_keep_q;

  wire [MB_WORD_WIDTH-1:0] receive_word = {chain_so_q, receive_word_q};
  wire receive_done = receive_valid_q && (receive_bit_q == LAST_BIT);
  wire receive_write = receive_done && receive_keep_q && sess_set_q[receive_index_q];
  wire [MB_STATUS_WIDTH-1:0] receive_status = receive_word[MB_SEG_STATUS_LSB+:MB_STATUS_WIDTH];
  wire receive_status_word = (receive_word_index_q == {WORD_INDEX_BITS{1'b0}});
  wire receive_last_word = (receive_index_q == {MEM_INDEX_BITS{1'b0}}) &&
      (receive_word_index_q == LAST_WORD);
  wire status_failed = (receive_status == MB_STATUS_UNREPAIRABLE) ||
      (receive_status == MB_STATUS_FAILED_REPAIR) || (receive_status == MB_STATUS_FAILED);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_so_q           <= 1'b0;
      receive_valid_q      <= 1'b0;
      receive_word_q       <= {(MB_WORD_WIDTH - 1) {1'b0}};
      receive_bit_q        <= {BIT_INDEX_BITS{1'b0}};
      receive_index_q      <= {MEM_INDEX_BITS{1'b0}};
      receive_word_index_q <= {WORD_INDEX_BITS{1'b0}};
      receive_keep_q       <= 1'b0;
      mb_win_we            <= 1'b0;
      mb_win_wr_index      <= {MEM_INDEX_BITS{1'b0}};
      mb_win_wr_word       <= {WORD_INDEX_BITS{1'b0}};
      mb_win_wdata         <= {MB_WORD_WIDTH{1'b0}};
      mb_res_fail          <= 1'b0;
      mb_res_repaired      <= 1'b0;
    end else begin
      chain_so_q      <= mbist_chain_so;
      receive_valid_q <= send_valid_q;
      mb_win_we       <= receive_write;

      if (engine_start) begin
        receive_bit_q        <= {BIT_INDEX_BITS{1'b0}};
        receive_index_q      <= LAST_MEM;
        receive_word_index_q <= {WORD_INDEX_BITS{1'b0}};
        receive_keep_q       <= (rf_sess_mem_mode != MB_MODE_LOAD);
        mb_res_fail          <= 1'b0;
        mb_res_repaired      <= 1'b0;
      end else if (receive_valid_q) begin
        receive_word_q <= receive_word[MB_WORD_WIDTH-1:1];
        receive_bit_q  <= receive_bit_q + 1'b1;
      end

      // Write each word of the set, and take the result from its status word
      if (receive_done) begin
        receive_word_index_q <= receive_word_index_q + 1'b1;
        if (receive_word_index_q == LAST_WORD) begin
          receive_index_q <= (receive_index_q == {MEM_INDEX_BITS{1'b0}}) ? LAST_MEM :
              receive_index_q - 1'b1;
        end
        if (receive_last_word) begin
          receive_keep_q <= 1'b1;
        end
        mb_win_wr_index <= receive_index_q;
        mb_win_wr_word  <= receive_word_index_q;
        mb_win_wdata    <= receive_word;
        if (receive_write && receive_status_word) begin
          mb_res_fail     <= mb_res_fail || status_failed;
          mb_res_repaired <= mb_res_repaired || (receive_status == MB_STATUS_REPAIRED);
        end
      end
    end
  end

endmodule
