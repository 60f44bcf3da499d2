// Masking and MISR proof wrapper

module bdf_mask_formal #(
    parameter integer NUM_CHAINS = 20,
    parameter integer MAX_CHAIN_LEN = 4,
    parameter integer PRPG_WIDTH = 16,
    parameter integer MISR_WIDTH = 16,
    parameter integer SLICE_BITS = 2
) (
    input logic                  clk,
    input logic [NUM_CHAINS-1:0] rf_static_mask,
    input logic [           1:0] seq_mode,
    input logic                  seq_dyn_mask,
    input logic [PRPG_WIDTH-1:0] seq_mask_seed,
    input logic [         127:0] seq_xslice,
    input logic [PRPG_WIDTH-1:0] prpg_mask_seed,
    input logic                  shift_lead_w0,
    input logic                  shift_window_w0,
    input logic                  shift_topup_clear,
    input logic                  shift_slice,
    input logic                  shift_raw_slice,
    input logic                  shift_slice_first,
    input logic [SLICE_BITS-1:0] shift_slice_index,
    input logic                  seq_load_first,
    input logic                  diag_misr_clear,
    input logic [NUM_CHAINS-1:0] cut_so,
    input logic [NUM_CHAINS-1:0] cut_so_difference
);

  `include "bdf_defs.vh"

  // Hold reset for the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // One mask unit feeds two compactor and MISR copies whose scan-out data differ only in
  // the chains that the mask of the slice covers
  logic [NUM_CHAINS-1:0] xmask_bits;
  logic [MISR_WIDTH-1:0] misr_in[2];
  logic [1:0] misr_valid;
  logic [MISR_WIDTH-1:0] misr_state[2];
  logic [NUM_CHAINS-1:0] so_sample[2];

  bdf_xmask #(
      .NUM_CHAINS(NUM_CHAINS),
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
      .PRPG_WIDTH(PRPG_WIDTH)
  ) u_xmask (
      .clk(clk),
      .rst_n(rst_n),
      .rf_static_mask(rf_static_mask),
      .seq_mode(seq_mode),
      .seq_dyn_mask(seq_dyn_mask),
      .seq_scope(1'b0),
      .seq_scope_domain(3'd0),
      .seq_mask_seed(seq_mask_seed),
      .seq_xslice(seq_xslice),
      .prpg_mask_seed(prpg_mask_seed),
      .shift_lead_w0(shift_lead_w0),
      .shift_window_w0(shift_window_w0),
      .shift_topup_clear(shift_topup_clear),
      .shift_slice(shift_slice),
      .shift_slice_first(shift_slice_first),
      .shift_slice_index(shift_slice_index),
      .xmask_bits(xmask_bits)
  );

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    bdf_compactor #(
        .NUM_CHAINS(NUM_CHAINS),
        .MISR_WIDTH(MISR_WIDTH)
    ) u_compactor (
        .clk(clk),
        .rst_n(rst_n),
        .cut_so(copy == 0 ? cut_so : cut_so ^ cut_so_difference),
        .shift_slice(shift_slice),
        .shift_raw_slice(shift_raw_slice),
        .seq_mode(seq_mode),
        .seq_load_first(seq_load_first),
        .xmask_bits(xmask_bits),
        .cmp_so_sample(so_sample[copy]),
        .cmp_misr_in(misr_in[copy]),
        .cmp_misr_valid(misr_valid[copy])
    );

    bdf_misr #(
        .MISR_WIDTH(MISR_WIDTH)
    ) u_misr (
        .clk(clk),
        .rst_n(rst_n),
        .diag_misr_clear(diag_misr_clear),
        .cmp_misr_in(misr_in[copy]),
        .cmp_misr_valid(misr_valid[copy]),
        .misr_state(misr_state[copy])
    );
  end

  // Keep the difference of each sampled slice until its mask is known
  logic                  slice_q;
  logic                  slice_past_q;
  logic                  load_first_past_q;
  logic [NUM_CHAINS-1:0] difference_q;
  logic [MISR_WIDTH-1:0] misr_past_q;
  logic                  update_past_q;
  logic                  started_q = 1'b0;
  logic                  clear_past_q;
  logic [           1:0] rerun_past_q = 2'b00;

  always_ff @(posedge clk) begin
    slice_q           <= shift_slice && rst_n;
    slice_past_q      <= slice_q;
    load_first_past_q <= seq_load_first;
    misr_past_q       <= misr_state[0];
    update_past_q     <= misr_valid[0] || diag_misr_clear;
    started_q         <= rst_n;
    clear_past_q      <= diag_misr_clear;
    rerun_past_q      <= {rerun_past_q[0], rst_n && (seq_mode == MODE_RERUN)};
    if (shift_slice) begin
      difference_q <= cut_so_difference;
    end
  end

  // The mask of a slice is on xmask_bits after the slice edge
  always @(posedge clk) begin
    if (rst_n && slice_q) begin
      assume ((difference_q & ~xmask_bits) == '0);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // No masked chain bit reaches the MISR
      assert (misr_state[0] == misr_state[1]);

      // The MISR takes only slices of an unload after load 0
      if (misr_valid[0]) begin
        assert (slice_past_q && !load_first_past_q);
      end

      // The MISR holds unless it takes a slice or is cleared
      if (started_q && !update_past_q) begin
        assert (misr_state[0] == misr_past_q);
      end

      // A slice of a re-run session, two cycles back at the compactor, never reaches the MISR
      if (rerun_past_q[1] && !clear_past_q) begin
        assert (misr_state[0] == misr_past_q);
      end
    end
  end

endmodule
