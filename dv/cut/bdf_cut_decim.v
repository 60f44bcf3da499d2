// Reference CUT decimation block

module bdf_cut_decim #(
    parameter integer STATE_WIDTH = 2622
) (
    input  wire [STATE_WIDTH-1:0] decim_state_q,
    output wire [STATE_WIDTH-1:0] decim_state_d,
    input  wire                   test_mode,
    input  wire [            7:0] decim_analog_x,
    // The loopback takes the top 12 phase bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           15:0] chirp_phase,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   chirp_active,
    input  wire                   chirp_sample_en,
    input  wire                   cfg_wr_en,
    input  wire [            7:0] cfg_wr_addr,
    input  wire [           31:0] cfg_wr_data,
    input  wire                   cpu_rd_en,
    input  wire [            3:0] cpu_rd_addr,
    input  wire [            3:0] tp_ctrl_en,
    input  wire [            3:0] tp_obs_en,
    output wire [           63:0] decim_out,
    output wire [           31:0] decim_status,
    output wire                   decim_irq
);

  `include "bdf_ref_cut_map.vh"

  localparam [47:0] LOOP_MASK = 48'h9A3_5C6_E71_000;

  // Hold enable control points, three per channel and one common
  localparam integer LOAD_COEF = 0;
  localparam integer LOAD_SETTING = 1;
  localparam integer LOAD_SAMPLE = 2;
  localparam integer LOAD_COMMON = RX_CHANNELS * RX_LOAD_POINTS;

  // Unpack the common state
  wire [RX_CTRL_STATE_WIDTH-1:0] ctrl_q = decim_state_q[STATE_WIDTH-1-:RX_CTRL_STATE_WIDTH];
  wire [                    3:0] chan_en_q;
  wire [                    1:0] mode_q;
  wire [                   63:0] out_buf_q;
  wire [                    3:0] out_valid_q;
  wire [                   15:0] sample_count_q;
  wire                           irq_q;
  wire [                    3:0] cp_q;
  wire [  DECIM_LOAD_POINTS-1:0] load_cp_q;
  // Observe cells are read only through the scan chains
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                    3:0] obs_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                    1:0] ovr_q;

  reg  [                    3:0] chan_en_d;
  reg  [                    1:0] mode_d;
  reg  [                   63:0] out_buf_d;
  reg  [                    3:0] out_valid_d;
  reg  [                   15:0] sample_count_d;
  reg                            irq_d;
  wire [                    3:0] cp_d;
  wire [  DECIM_LOAD_POINTS-1:0] load_cp_d;
  wire [                    3:0] obs_d;
  wire [                    1:0] ovr_d;

  // The overrange flags are the last cells of the domain, so their X
  // lands at the tail of a chain.
  assign {ovr_q, obs_q, cp_q, load_cp_q, irq_q, sample_count_q, out_valid_q, out_buf_q, mode_q,
          chan_en_q} = ctrl_q;

  // Select the ADC source
  wire [3:0] rx_fir_valid;
  wire [3:0] rx_detect;
  wire [3:0] rx_observe;
  wire [63:0] rx_fir_out;
  wire adc_loopback = test_mode | mode_q[0];
  wire [11:0] adc_analog = {decim_analog_x[7:4], decim_analog_x[3:0], decim_analog_x[7:4]};
  wire [3:0] cp_force = tp_ctrl_en & cp_q;

  // Gate the hold enable points, coefficients on enable 5, settings on 6,
  // samples on 7 and the common register on 4
  wire [DECIM_LOAD_POINTS-1:0] load_force = load_cp_q & {
    tp_ctrl_en[0], {RX_CHANNELS{tp_ctrl_en[3:1]}}
  };

  // Build the receive channels
  genvar channel;
  generate
    for (channel = 0; channel < RX_CHANNELS; channel = channel + 1) begin : g_rx
      wire [11:0] adc_data = adc_loopback ?
          (chirp_phase[15:4] ^ LOOP_MASK[channel*12+:12]) : adc_analog;

      bdf_cut_rx_chain #(
          .STATE_WIDTH(RX_STATE_WIDTH),
          .CHANNEL(channel)
      ) u_rx (
          .rx_state_q  (decim_state_q[channel*RX_STATE_WIDTH+:RX_STATE_WIDTH]),
          .rx_state_d  (decim_state_d[channel*RX_STATE_WIDTH+:RX_STATE_WIDTH]),
          .rx_enable   ((chan_en_q[channel] & (chirp_active | mode_q[1])) | cp_force[2]),
          .rx_sample_en(chirp_sample_en),
          .rx_adc_data (adc_data),
          .cfg_wr_en   (cfg_wr_en),
          .cfg_wr_addr (cfg_wr_addr),
          .cfg_wr_data (cfg_wr_data),
          .rx_cfg_force(cp_force[0]),
          .rx_strobe_force(cp_force[1]),
          .rx_last_force(cp_force[3]),
          .rx_coef_force(load_force[channel*RX_LOAD_POINTS+LOAD_COEF]),
          .rx_setting_force(load_force[channel*RX_LOAD_POINTS+LOAD_SETTING]),
          .rx_sample_force(load_force[channel*RX_LOAD_POINTS+LOAD_SAMPLE]),
          .rx_fir_out  (rx_fir_out[channel*16+:16]),
          .rx_fir_valid(rx_fir_valid[channel]),
          .rx_detect   (rx_detect[channel]),
          .rx_observe  (rx_observe[channel])
      );
    end
  endgenerate

  // Update control and output buffer
  wire cfg_common = cfg_wr_en & (cfg_wr_addr[7:6] == CFG_PAGE_COMMON) &
      (cfg_wr_addr[5:0] == CFG_COMMON_DECIM);
  wire [3:0] read_clear = {4{cpu_rd_en}} & {
    cpu_rd_addr == 4'd4, cpu_rd_addr == 4'd3, cpu_rd_addr == 4'd2, cpu_rd_addr == 4'd1
  };
  integer index;
  always @(*) begin
    chan_en_d = chan_en_q;
    mode_d    = mode_q;
    if (cfg_common || load_force[LOAD_COMMON]) begin
      {mode_d, chan_en_d} = cfg_wr_data[5:0];
    end

    out_buf_d   = out_buf_q;
    out_valid_d = out_valid_q;
    for (index = 0; index < RX_CHANNELS; index = index + 1) begin
      if (rx_fir_valid[index]) begin
        out_buf_d[index*16+:16] = rx_fir_out[index*16+:16];
        out_valid_d[index]      = 1'b1;
      end else if (read_clear[index]) begin
        out_valid_d[index] = 1'b0;
      end
    end

    sample_count_d = sample_count_q + {15'd0, |rx_fir_valid};
    irq_d          = (|(out_valid_q & chan_en_q)) | (|rx_detect);
  end

  assign cp_d = cp_q;
  assign load_cp_d = load_cp_q;
  assign obs_d = tp_obs_en & rx_observe;
  assign ovr_d = decim_analog_x[3:2];

  assign decim_state_d[STATE_WIDTH-1-:RX_CTRL_STATE_WIDTH] = {
    ovr_d, obs_d, cp_d, load_cp_d, irq_d, sample_count_d, out_valid_d, out_buf_d, mode_d, chan_en_d
  };

  // Drive the CPU side
  wire [1:0] ovr_safe = ovr_q & {2{~test_mode}};
  assign decim_out = out_buf_q;
  assign decim_status = {3'd0, ovr_safe, irq_q, out_valid_q, mode_q, chan_en_q, sample_count_q};
  assign decim_irq = irq_q;

endmodule
