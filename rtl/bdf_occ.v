// On-chip clock controller

module bdf_occ #(
    parameter integer NUM_DOMAINS = 2
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   seq_gates_open,
    input  wire [NUM_DOMAINS-1:0] seq_domain_run,
    input  wire [NUM_DOMAINS-1:0] seq_domains,
    input  wire [           15:0] seq_pulse_count,
    input  wire [           31:0] seq_pulse_start,
    input  wire                   shift_pulse_early,
    input  wire                   shift_capture_valid,
    input  wire [            3:0] shift_capture_slot,
    input  wire [NUM_DOMAINS-1:0] mb_domains_run,
    output wire [NUM_DOMAINS-1:0] cut_clk
);

  `include "bdf_regmap.vh"

  localparam integer MAX_DOMAINS = 8;

  reg  [NUM_DOMAINS-1:0] occ_enable_q;
  wire [NUM_DOMAINS-1:0] occ_capture_hit;

  // Programs of domains that are not built
  generate
    if (NUM_DOMAINS < MAX_DOMAINS) begin : g_unused_program
      wire unused_program = ^{
        seq_pulse_count[RM_PULSE_COUNT_FIELD*MAX_DOMAINS-1:RM_PULSE_COUNT_FIELD*NUM_DOMAINS],
        seq_pulse_start[RM_PULSE_START_FIELD*MAX_DOMAINS-1:RM_PULSE_START_FIELD*NUM_DOMAINS]
      };
    end
  endgenerate

  genvar domain;
  generate
    for (domain = 0; domain < NUM_DOMAINS; domain = domain + 1) begin : g_domain
      wire [3:0] occ_start = seq_pulse_start[RM_PULSE_START_FIELD*domain+:RM_PULSE_START_FIELD];
      wire [1:0] occ_count = seq_pulse_count[RM_PULSE_COUNT_FIELD*domain+:RM_PULSE_COUNT_FIELD];
      wire [4:0] occ_end = {1'b0, occ_start} + {3'b000, occ_count} + 5'd1;

      // Match the slot against the domain program
      assign occ_capture_hit[domain] = shift_capture_valid && seq_domains[domain] &&
          (shift_capture_slot >= occ_start) && ({1'b0, shift_capture_slot} < occ_end);

      // Gate enable, open after reset for mission mode
      // A domain left running by a run of one domain keeps its gate open, so its clock never
      // loses a pulse while the block tests another domain.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          occ_enable_q[domain] <= 1'b1;
        end else begin
          occ_enable_q[domain] <= seq_gates_open || !seq_domain_run[domain] ||
              shift_pulse_early || occ_capture_hit[domain] || mb_domains_run[domain];
        end
      end

      bdf_clock_gate u_clock_gate (
          .clk        (clk),
          .enable     (occ_enable_q[domain]),
          .test_enable(1'b0),
          .gated_clk  (cut_clk[domain])
      );
    end
  endgenerate

endmodule
