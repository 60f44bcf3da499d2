// Reference CUT receive channel

module bdf_cut_rx_chain #(
    parameter integer STATE_WIDTH = 627,
    parameter integer CHANNEL = 0
) (
    input  wire [STATE_WIDTH-1:0] rx_state_q,
    output wire [STATE_WIDTH-1:0] rx_state_d,
    input  wire                   rx_enable,
    input  wire                   rx_sample_en,
    input  wire [           11:0] rx_adc_data,
    input  wire                   cfg_wr_en,
    input  wire [            7:0] cfg_wr_addr,
    // Receive registers are at most 16 bits wide
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           31:0] cfg_wr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   rx_cfg_force,
    input  wire                   rx_strobe_force,
    input  wire                   rx_last_force,
    input  wire                   rx_coef_force,
    input  wire                   rx_setting_force,
    input  wire                   rx_sample_force,
    output wire [           15:0] rx_fir_out,
    output wire                   rx_fir_valid,
    output wire                   rx_detect,
    output wire                   rx_observe
);

  `include "bdf_ref_cut_map.vh"

  localparam integer TAPS = RX_TAPS;
  localparam integer LAST_INDEX = RX_TAPS - 1;
  localparam [3:0] LAST_TAP = LAST_INDEX[3:0];
  localparam [1:0] CHANNEL_ID = CHANNEL[1:0];

  // State fields
  wire [       11:0] adc_q;
  wire [       11:0] dc_offset_q;
  wire [        2:0] gain_q;
  wire [       15:0] threshold_q;
  wire [TAPS*10-1:0] coef_q;
  wire [       71:0] integ_q;
  wire [        2:0] decim_count_q;
  wire [       71:0] comb_dly_q;
  wire [       23:0] cic_q;
  wire [TAPS*16-1:0] tap_q;
  wire [        3:0] mac_index_q;
  wire [       29:0] mac_acc_q;
  wire [       15:0] fir_q;
  wire               fir_valid_q;
  wire               sat_q;
  wire [       15:0] peak_q;
  wire [       31:0] power_q;
  wire               detect_q;

  reg  [       11:0] adc_d;
  reg  [       11:0] dc_offset_d;
  reg  [        2:0] gain_d;
  reg  [       15:0] threshold_d;
  reg  [TAPS*10-1:0] coef_d;
  reg  [       71:0] integ_d;
  reg  [        2:0] decim_count_d;
  reg  [       71:0] comb_dly_d;
  reg  [       23:0] cic_d;
  reg  [TAPS*16-1:0] tap_d;
  reg  [        3:0] mac_index_d;
  reg  [       29:0] mac_acc_d;
  reg  [       15:0] fir_d;
  reg                fir_valid_d;
  reg                sat_d;
  reg  [       15:0] peak_d;
  reg  [       31:0] power_d;
  reg                detect_d;

  assign {detect_q, power_q, peak_q, sat_q, fir_valid_q, fir_q, mac_acc_q, mac_index_q, tap_q,
          cic_q, comb_dly_q, decim_count_q, integ_q, coef_q, threshold_q, gain_q, dc_offset_q,
          adc_q} = rx_state_q;

  assign rx_state_d = {
    detect_d,
    power_d,
    peak_d,
    sat_d,
    fir_valid_d,
    fir_d,
    mac_acc_d,
    mac_index_d,
    tap_d,
    cic_d,
    comb_dly_d,
    decim_count_d,
    integ_d,
    coef_d,
    threshold_d,
    gain_d,
    dc_offset_d,
    adc_d
  };

  // Decode configuration writes
  wire        cfg_sel = rx_cfg_force |
      (cfg_wr_en & (cfg_wr_addr[7:6] == CFG_PAGE_RX) & (cfg_wr_addr[5:4] == CHANNEL_ID));
  wire [3:0] cfg_reg = cfg_wr_addr[3:0];

  // Remove DC and integrate
  wire [12:0] centered = {1'b0, adc_q} - {1'b0, dc_offset_q};
  wire [23:0] integ0_q = integ_q[23:0];
  wire [23:0] integ1_q = integ_q[47:24];
  wire [23:0] integ2_q = integ_q[71:48];
  wire decim_strobe = (decim_count_q == 3'd7) | rx_strobe_force;

  // Differentiate in the CIC combs
  wire [23:0] comb0 = integ2_q - comb_dly_q[23:0];
  wire [23:0] comb1 = comb0 - comb_dly_q[47:24];
  wire [23:0] comb2 = comb1 - comb_dly_q[71:48];
  // Only the low half of the scaled CIC output and the high part of the
  // square are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [23:0] cic_scaled = $signed(cic_q) >>> gain_q;

  // Serial FIR multiply-accumulate. The tap and coefficient vectors are
  // padded to 16 entries so that an index past the last tap, which a scan
  // load can set, reads zero instead of an out-of-range X.
  wire [16*16-1:0] tap_padded = {{(16 - TAPS) * 16{1'b0}}, tap_q};
  wire [16*10-1:0] coef_padded = {{(16 - TAPS) * 10{1'b0}}, coef_q};
  wire [15:0] mac_tap = tap_padded[mac_index_q*16+:16];
  wire [9:0] mac_coef = coef_padded[mac_index_q*10+:10];
  wire [25:0] mac_product = $signed(mac_tap) * $signed(mac_coef);
  wire [29:0] mac_sum = mac_acc_q + {{4{mac_product[25]}}, mac_product};
  wire mac_last = (mac_index_q == LAST_TAP) | rx_last_force;
  wire [19:0] fir_full = mac_sum[29:10];
  wire fir_high = ~fir_full[19] & (|fir_full[18:15]);
  wire fir_low = fir_full[19] & ~(&fir_full[18:15]);
  wire [15:0] fir_sat = fir_high ? 16'h7fff : (fir_low ? 16'h8000 : fir_full[15:0]);

  // Take magnitude and power
  wire [15:0] fir_abs = fir_q[15] ? (~fir_q + 16'd1) : fir_q;
  wire [31:0] fir_square = fir_abs * fir_abs;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    dc_offset_d = dc_offset_q;
    gain_d      = gain_q;
    threshold_d = threshold_q;
    coef_d      = coef_q;
    if (cfg_sel) begin
      if (cfg_reg <= LAST_TAP) begin
        coef_d[cfg_reg*10+:10] = cfg_wr_data[9:0];
      end else begin
        case (cfg_reg)
          CFG_RX_DC_OFFSET: dc_offset_d = cfg_wr_data[11:0];
          CFG_RX_GAIN: gain_d = cfg_wr_data[2:0];
          CFG_RX_THRESHOLD: threshold_d = cfg_wr_data[15:0];
          default: ;
        endcase
      end
    end

    // Force the hold enables of every coefficient and setting
    if (rx_coef_force) begin
      coef_d = {TAPS{cfg_wr_data[9:0]}};
    end
    if (rx_setting_force) begin
      dc_offset_d = cfg_wr_data[11:0];
      gain_d      = cfg_wr_data[2:0];
      threshold_d = cfg_wr_data[15:0];
    end
  end

  // Integrate, decimate and shift taps
  always @(*) begin
    adc_d         = (rx_sample_en || rx_sample_force) ? rx_adc_data : adc_q;
    integ_d       = integ_q;
    decim_count_d = decim_count_q;
    comb_dly_d    = comb_dly_q;
    cic_d         = cic_q;
    tap_d         = tap_q;
    if (rx_enable) begin
      integ_d = {
        integ2_q + integ1_q, integ1_q + integ0_q, integ0_q + {{11{centered[12]}}, centered}
      };
      decim_count_d = decim_count_q + 3'd1;
      if (decim_strobe) begin
        comb_dly_d = {comb1, comb0, integ2_q};
        cic_d      = comb2;
        tap_d      = {tap_q[(TAPS-1)*16-1:0], cic_scaled[15:0]};
      end
    end
  end

  // Update FIR output, peak, power and detection
  always @(*) begin
    mac_index_d = mac_last ? 4'd0 : mac_index_q + 4'd1;
    mac_acc_d   = mac_last ? 30'd0 : mac_sum;
    fir_d       = mac_last ? fir_sat : fir_q;
    fir_valid_d = mac_last;
    sat_d       = sat_q | (mac_last & (fir_high | fir_low));
    peak_d      = (fir_valid_q && fir_abs > peak_q) ? fir_abs : peak_q;
    power_d     = fir_valid_q ? power_q + {8'd0, fir_square[31:8]} : power_q;
    detect_d    = fir_valid_q & (fir_abs > threshold_q);
    if (cfg_sel && cfg_reg == CFG_RX_CLEAR) begin
      sat_d   = 1'b0;
      peak_d  = 16'd0;
      power_d = 32'd0;
    end
  end

  assign rx_fir_out = fir_q;
  assign rx_fir_valid = fir_valid_q;
  assign rx_detect = detect_q;
  assign rx_observe = ^mac_sum;

endmodule
