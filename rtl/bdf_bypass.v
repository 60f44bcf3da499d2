// Raw unload bypass

module bdf_bypass #(
    parameter integer NUM_CHAINS   = 32,
    parameter integer NUM_CHANNELS = 2
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [NUM_CHANNELS-1:0] chan_in,
    input  wire [  NUM_CHAINS-1:0] cut_so,
    input  wire [  NUM_CHAINS-1:0] cmp_so_sample,
    input  wire                    shift_raw_slice,
    input  wire                    shift_raw_end,
    input  wire                    shift_done,
    output wire [  NUM_CHAINS-1:0] bypass_si,
    output wire [NUM_CHANNELS-1:0] chan_out
);

  // Channels beyond the last chain have no group
  localparam integer USED_CHANNELS = (NUM_CHANNELS < NUM_CHAINS) ? NUM_CHANNELS : NUM_CHAINS;

  reg                     byp_strobe_q;
  reg [USED_CHANNELS-1:0] byp_channel_q;
  reg [USED_CHANNELS-1:0] byp_out_q;

  // Take chan_in in the cycle after each raw slice edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byp_strobe_q  <= 1'b0;
      byp_channel_q <= {USED_CHANNELS{1'b0}};
    end else begin
      byp_strobe_q <= shift_raw_slice;
      if (byp_strobe_q) begin
        byp_channel_q <= chan_in[USED_CHANNELS-1:0];
      end
    end
  end

  // Drive the head chain of each group to its channel for one shift period
  // A stream abort can end a raw unload in a wait, with no end edge, so the end of the
  // session clears the channels too.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byp_out_q <= {USED_CHANNELS{1'b0}};
    end else if (shift_raw_slice) begin
      byp_out_q <= cut_so[USED_CHANNELS-1:0];
    end else if (shift_raw_end || shift_done) begin
      byp_out_q <= {USED_CHANNELS{1'b0}};
    end
  end

  // Feed each chain from the sample of the next chain in its group, the last from its channel
  genvar chain;
  generate
    for (chain = 0; chain < NUM_CHAINS; chain = chain + 1) begin : g_chain
      if (chain + NUM_CHANNELS < NUM_CHAINS) begin : g_hop
        assign bypass_si[chain] = cmp_so_sample[chain+NUM_CHANNELS];
      end else begin : g_channel
        assign bypass_si[chain] = byp_channel_q[chain%NUM_CHANNELS];
      end
    end
  endgenerate

  // Hold the channels without a group low
  generate
    if (NUM_CHANNELS > USED_CHANNELS) begin : g_idle
      wire unused_chan_in = ^chan_in[NUM_CHANNELS-1:USED_CHANNELS];
      assign chan_out = {{(NUM_CHANNELS - USED_CHANNELS) {1'b0}}, byp_out_q};
    end else begin : g_all_used
      assign chan_out = byp_out_q;
    end
  endgenerate

  // Only the head chain of each group is driven out directly
  generate
    if (NUM_CHAINS > USED_CHANNELS) begin : g_tail_chains
      wire unused_cut_so = ^cut_so[NUM_CHAINS-1:USED_CHANNELS];
    end
  endgenerate

  // The head chains feed no hop
  wire unused_sample = ^cmp_so_sample[USED_CHANNELS-1:0];

endmodule
