// Domain scope cover points

module bdf_domain_cover #(
    parameter integer NUM_DOMAINS = 2
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   rst_req,
    input wire                   cut_test_mode,
    input wire [NUM_DOMAINS-1:0] cut_se,
    input wire [NUM_DOMAINS-1:0] cut_domain_test,
    input wire [NUM_DOMAINS-1:0] cut_iso,
    input wire [NUM_DOMAINS-1:0] occ_enable,
    input wire                   seq_scope,
    input wire [            2:0] seq_scope_domain
);

  // Bits of the domain under test
  wire [NUM_DOMAINS-1:0] own = seq_scope ? NUM_DOMAINS'(1) << seq_scope_domain : '0;

  wire own_test = |(cut_domain_test & own);
  wire own_iso = |(cut_iso & own);
  wire own_se = |(cut_se & own);
  wire own_gate = |(occ_enable & own);

  // Entry steps
  cover_scope_isolate :
  cover property (@(posedge clk) disable iff (!rst_n) seq_scope && $rose(own_iso));
  cover_scope_close :
  cover property (@(posedge clk) disable iff (!rst_n) seq_scope && !own_test && $fell(own_gate));
  cover_scope_test_mode :
  cover property (@(posedge clk) disable iff (!rst_n) seq_scope && $rose(own_test));
  cover_scope_scan_on :
  cover property (@(posedge clk) disable iff (!rst_n) seq_scope && $rose(own_se));

  // Exit steps
  cover_scope_stop :
  cover property (@(posedge clk) disable iff (!rst_n) seq_scope && $fell(own_se));
  cover_scope_request :
  cover property (@(posedge clk) disable iff (!rst_n) seq_scope && $rose(rst_req));
  cover_scope_release :
  cover property (@(posedge clk) disable iff (!rst_n) seq_scope && $fell(own_test));
  cover_scope_unisolate :
  cover property (@(posedge clk) disable iff (!rst_n) seq_scope && $fell(own_iso));
  cover_scope_end_request :
  cover property (@(posedge clk) disable iff (!rst_n) seq_scope && !own_test && $fell(rst_req));
  cover_scope_idle :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(seq_scope));

  // Retry after a handshake timeout, which drops the request with the CUT still in test
  cover_scope_retry :
  cover property (@(posedge clk) disable iff (!rst_n) seq_scope && own_test && $fell(rst_req));
  cover_chip_retry :
  cover property (@(posedge clk) disable iff (!rst_n) cut_test_mode && $fell(rst_req));

endmodule
