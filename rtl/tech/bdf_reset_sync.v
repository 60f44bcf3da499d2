// Reset synchronizer
module bdf_reset_sync (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out
);

  reg rsync_meta_q;
  reg rsync_out_q;

  // Assert at once, release after two edges
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      rsync_meta_q <= 1'b0;
      rsync_out_q  <= 1'b0;
    end else begin
      rsync_meta_q <= 1'b1;
      rsync_out_q  <= rsync_meta_q;
    end
  end

  assign rst_n_out = rsync_out_q;

endmodule
