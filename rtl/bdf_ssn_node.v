// Streaming scan node

module bdf_ssn_node #(
    parameter integer SSN_WIDTH    = 8,
    parameter integer NUM_CHANNELS = 2
) (
    input  wire                    ssn_clk,
    input  wire                    ssn_rst_n,
    input  wire [   SSN_WIDTH-1:0] ssn_data_in,
    output wire [   SSN_WIDTH-1:0] ssn_data_out,
    input  wire                    cfg_node_en,
    input  wire                    cfg_rx_en,
    input  wire                    cfg_tx_en,
    input  wire [             7:0] cfg_packet_m1,
    input  wire [            12:0] cfg_offset,
    output wire                    node_rx_valid,
    output wire [NUM_CHANNELS-1:0] node_rx_word,
    input  wire                    rx_drop,
    input  wire                    rx_emptying,
    input  wire                    tx_valid,
    input  wire [NUM_CHANNELS-1:0] tx_word,
    output wire                    node_tx_take,
    output wire                    node_tx_empty_start,
    output wire                    node_overrun,
    output wire                    node_in_step,
    output wire                    node_on
);

  // Part and position widths
  localparam integer PART_BITS = NUM_CHANNELS + 1;
  localparam integer PART_INDEX_BITS = $clog2(PART_BITS);
  localparam integer PART_PAD_BITS = 1 << PART_INDEX_BITS;
  localparam integer LANE_INDEX_BITS = (SSN_WIDTH > 1) ? $clog2(SSN_WIDTH) : 1;
  localparam integer LANE_PAD_BITS = 1 << LANE_INDEX_BITS;
  localparam integer POS_WIDTH = 15;
  localparam integer REL_WIDTH = 7;

  localparam integer WINDOW_LOW_INT = 1 - SSN_WIDTH;
  localparam integer PART_LAST_INT = PART_BITS - 1;

  localparam [POS_WIDTH-1:0] BUS_STEP = SSN_WIDTH[POS_WIDTH-1:0];
  localparam [POS_WIDTH-1:0] PART_SIZE = PART_BITS[POS_WIDTH-1:0];
  localparam signed [POS_WIDTH-1:0] WINDOW_LOW = WINDOW_LOW_INT[POS_WIDTH-1:0];
  localparam signed [POS_WIDTH-1:0] WINDOW_HIGH = PART_LAST_INT[POS_WIDTH-1:0];
  localparam [REL_WIDTH-1:0] PART_LAST = PART_LAST_INT[REL_WIDTH-1:0];
  localparam [REL_WIDTH-1:0] LANE_COUNT = SSN_WIDTH[REL_WIDTH-1:0];

  // Bus pipeline registers, plain data flops outside every reset
  reg  [SSN_WIDTH-1:0] node_in_q;
  reg  [SSN_WIDTH-1:0] node_pass_q;
  reg  [SSN_WIDTH-1:0] node_out_q;

  // Configuration copies
  reg                  cfg_rx_en_q;
  reg                  cfg_tx_en_q;
  reg  [          7:0] cfg_packet_m1_q;
  reg  [POS_WIDTH-1:0] cfg_in_start_q;
  reg  [POS_WIDTH-1:0] cfg_out_start_q;

  // Control state
  reg                  node_on_q;
  reg                  node_in_step_q;
  reg                  node_overrun_q;
  reg  [          7:0] node_cycle_q;
  reg  [POS_WIDTH-1:0] node_in_rel_q;
  reg  [POS_WIDTH-1:0] node_out_rel_q;
  reg  [PART_BITS-1:0] node_in_part_q;
  reg  [PART_BITS-1:0] node_out_part_q;

  // Synchronize the enable
  wire                 node_on_sync;

  bdf_sync #(
      .WIDTH(1)
  ) u_enable_sync (
      .clk(ssn_clk),
      .rst_n(ssn_rst_n),
      .data_in(cfg_node_en),
      .data_out(node_on_sync)
  );

  // Copy the configuration
  // The fields are written only while the node is disabled, so they are stable whenever
  // the enable can reach this side and need no synchronizer.
  always @(posedge ssn_clk or negedge ssn_rst_n) begin
    if (!ssn_rst_n) begin
      cfg_rx_en_q     <= 1'b0;
      cfg_tx_en_q     <= 1'b0;
      cfg_packet_m1_q <= 8'd0;
      cfg_in_start_q  <= {POS_WIDTH{1'b0}};
      cfg_out_start_q <= {POS_WIDTH{1'b0}};
    end else begin
      cfg_rx_en_q     <= cfg_rx_en;
      cfg_tx_en_q     <= cfg_tx_en;
      cfg_packet_m1_q <= cfg_packet_m1;
      cfg_in_start_q  <= {2'b00, cfg_offset};
      cfg_out_start_q <= {2'b00, cfg_offset} + (cfg_rx_en ? PART_SIZE : {POS_WIDTH{1'b0}});
    end
  end

  // Find packet starts
  // A bus cycle is handled at the edge after the one that samples it. In step falls at the
  // first edge that sees the enable low, so the last cycle sampled while enabled is still
  // handled, and only the take needs the enable itself.
  wire node_active = node_in_step_q;
  wire node_sync_seen = node_on_sync && !node_in_step_q && node_in_q[0];
  wire node_packet_end = node_active && (node_cycle_q == cfg_packet_m1_q);
  wire node_packet_next = node_sync_seen || node_packet_end;

  // Take the next transmit word at the edge that samples cycle 0, only while enabled
  assign node_tx_take = node_packet_next && node_on_sync && cfg_tx_en_q && tx_valid;

  // Step through the packet
  // The relative positions are the bit base of the cycle in node_in_q minus the first bit
  // of each part. They move by SSN_WIDTH per cycle, so no lane needs a divide, and each
  // lane compares only their low bits.
  always @(posedge ssn_clk or negedge ssn_rst_n) begin
    if (!ssn_rst_n) begin
      node_on_q       <= 1'b0;
      node_in_step_q  <= 1'b0;
      node_overrun_q  <= 1'b0;
      node_cycle_q    <= 8'd0;
      node_in_rel_q   <= {POS_WIDTH{1'b0}};
      node_out_rel_q  <= {POS_WIDTH{1'b0}};
      node_out_part_q <= {PART_BITS{1'b0}};
    end else begin
      node_on_q <= node_on_sync;

      if (!node_on_sync) begin
        node_in_step_q <= 1'b0;
      end else if (node_sync_seen) begin
        node_in_step_q <= 1'b1;
      end

      if (!node_on_sync) begin
        node_overrun_q <= 1'b0;
      end else if (rx_drop && !rx_emptying) begin
        node_overrun_q <= 1'b1;
      end

      if (node_packet_next) begin
        node_cycle_q    <= 8'd0;
        node_in_rel_q   <= -cfg_in_start_q;
        node_out_rel_q  <= -cfg_out_start_q;
        node_out_part_q <= node_tx_take ? {tx_word, 1'b1} : {PART_BITS{1'b0}};
      end else if (node_active) begin
        node_cycle_q   <= node_cycle_q + 8'd1;
        node_in_rel_q  <= node_in_rel_q + BUS_STEP;
        node_out_rel_q <= node_out_rel_q + BUS_STEP;
      end
    end
  end

  // Locate the parts in this cycle
  wire in_window = $signed(node_in_rel_q) >= WINDOW_LOW && $signed(node_in_rel_q) <= WINDOW_HIGH;
  wire out_window = $signed(node_out_rel_q) >= WINDOW_LOW && $signed(node_out_rel_q) <= WINDOW_HIGH;
  wire in_enabled = node_active && cfg_rx_en_q && in_window;
  wire out_enabled = node_active && cfg_tx_en_q && out_window;

  // Pad the bus and the out part to whole index ranges
  wire [LANE_PAD_BITS-1:0] in_lanes;
  wire [PART_PAD_BITS-1:0] out_part;

  assign in_lanes[SSN_WIDTH-1:0] = node_in_q;
  assign out_part[PART_BITS-1:0] = node_out_part_q;

  generate
    if (LANE_PAD_BITS > SSN_WIDTH) begin : g_lane_pad
      assign in_lanes[LANE_PAD_BITS-1:SSN_WIDTH] = {(LANE_PAD_BITS - SSN_WIDTH) {1'b0}};
    end
    if (PART_PAD_BITS > PART_BITS) begin : g_part_pad
      assign out_part[PART_PAD_BITS-1:PART_BITS] = {(PART_PAD_BITS - PART_BITS) {1'b0}};
    end
  endgenerate

  // Gather the in part, one bit from its lane
  wire [PART_BITS-1:0] in_here;
  wire [PART_BITS-1:0] in_bits;

  genvar part_bit;
  generate
    for (part_bit = 0; part_bit < PART_BITS; part_bit = part_bit + 1) begin : g_in_bit
      localparam [REL_WIDTH-1:0] BIT_INDEX = part_bit;
      wire [REL_WIDTH-1:0] lane = BIT_INDEX - node_in_rel_q[REL_WIDTH-1:0];

      assign in_here[part_bit] = in_enabled && !lane[REL_WIDTH-1] && (lane < LANE_COUNT);
      assign in_bits[part_bit] = in_here[part_bit] ? in_lanes[lane[LANE_INDEX_BITS-1:0]] :
          node_in_part_q[part_bit];
    end
  endgenerate

  // Keep the bits of a part that spans cycles
  always @(posedge ssn_clk or negedge ssn_rst_n) begin
    if (!ssn_rst_n) begin
      node_in_part_q <= {PART_BITS{1'b0}};
    end else if (in_enabled) begin
      node_in_part_q <= in_bits;
    end
  end

  // Offer the word in the cycle after its last bit is sampled
  assign node_rx_valid = in_here[PART_BITS-1] && in_bits[0];
  assign node_rx_word  = in_bits[PART_BITS-1:1];

  // Substitute the out part, lane by lane
  wire [SSN_WIDTH-1:0] out_here;
  wire [SSN_WIDTH-1:0] out_bits;

  genvar lane_bit;
  generate
    for (lane_bit = 0; lane_bit < SSN_WIDTH; lane_bit = lane_bit + 1) begin : g_out_lane
      localparam [REL_WIDTH-1:0] LANE_INDEX = lane_bit;
      wire [REL_WIDTH-1:0] index = node_out_rel_q[REL_WIDTH-1:0] + LANE_INDEX;

      assign out_here[lane_bit] = out_enabled && !index[REL_WIDTH-1] && (index <= PART_LAST);
      assign out_bits[lane_bit] = out_part[index[PART_INDEX_BITS-1:0]];
    end
  endgenerate

  // Move the bus through the node
  always @(posedge ssn_clk) begin
    node_in_q   <= ssn_data_in;
    node_pass_q <= (node_in_q & ~out_here) | (out_bits & out_here);
  end

  // Drive the output from the falling edge for hold margin at the next die
  always @(negedge ssn_clk) begin
    node_out_q <= node_pass_q;
  end

  assign ssn_data_out        = node_out_q;
  assign node_tx_empty_start = node_on_q && !node_on_sync;
  assign node_overrun        = node_overrun_q;
  assign node_in_step        = node_in_step_q;
  assign node_on             = node_on_sync;

endmodule
