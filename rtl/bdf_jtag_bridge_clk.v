// Bridge, clk half

module bdf_jtag_bridge_clk (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        bridge_link_rst_n,
    input  wire        bridge_tck_req,
    input  wire        bridge_tck_write,
    input  wire [15:0] bridge_tck_addr,
    input  wire [31:0] bridge_tck_wdata,
    input  wire        tap_reset_async,
    input  wire        bridge_rsp_valid,
    input  wire [31:0] bridge_rsp_rdata,
    input  wire        bridge_rsp_error,
    output wire        bridge_req_valid,
    output wire        bridge_req_write,
    output wire [15:0] bridge_req_addr,
    output wire [31:0] bridge_req_wdata,
    output wire        bridge_clk_ack,
    output wire [31:0] bridge_clk_rdata,
    output wire        bridge_clk_error,
    output wire        tap_reset_level
);

  localparam [1:0] BRIDGE_IDLE = 2'd0;
  localparam [1:0] BRIDGE_ACCESS = 2'd1;
  localparam [1:0] BRIDGE_ACK = 2'd2;

  // Edges after rst_n before the synchronized request shows a request raised since
  localparam [1:0] SETTLE_EDGES = 2'd2;

  reg  [ 1:0] bridge_state_q;
  reg  [ 1:0] bridge_state_next;
  reg  [ 1:0] bridge_settle_q;
  reg         bridge_lost_q;
  reg         bridge_valid_q;
  reg         bridge_ack_q;
  reg         bridge_write_q;
  reg  [15:0] bridge_addr_q;
  reg  [31:0] bridge_wdata_q;
  reg  [31:0] bridge_rdata_q;
  reg         bridge_error_q;

  // The handshake state has the same reset as the TCK half, so rst_n alone never breaks
  // it. A request that the TCK half keeps through rst_n is answered once, never twice.
  wire        bridge_req_sync;

  bdf_sync #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .clk(clk),
      .rst_n(bridge_link_rst_n),
      .data_in(bridge_tck_req),
      .data_out(bridge_req_sync)
  );

  wire bridge_settled = bridge_settle_q == SETTLE_EDGES;

  // Run the four-phase handshake toward the TCK half
  // A lost request is acknowledged only after rst_n has risen, so that it stays busy on
  // the TAP side while the register file is in reset.
  always @(*) begin
    bridge_state_next = bridge_state_q;
    case (bridge_state_q)
      BRIDGE_IDLE: begin
        if (bridge_req_sync) begin
          bridge_state_next = BRIDGE_ACCESS;
        end
      end
      BRIDGE_ACCESS: begin
        if (bridge_lost_q && rst_n || bridge_rsp_valid) begin
          bridge_state_next = BRIDGE_ACK;
        end
      end
      // Send the unused encoding to the acknowledge as well. A runt pulse on
      // bridge_link_rst_n can leave the state there, and holding it would never raise the
      // acknowledge.
      default: begin
        bridge_state_next = bridge_req_sync ? BRIDGE_ACK : BRIDGE_IDLE;
      end
    endcase
  end

  always @(posedge clk or negedge bridge_link_rst_n) begin
    if (!bridge_link_rst_n) begin
      bridge_state_q <= BRIDGE_IDLE;
      bridge_ack_q   <= 1'b0;
    end else begin
      bridge_state_q <= bridge_state_next;
      bridge_ack_q   <= bridge_state_next == BRIDGE_ACK;
    end
  end

  // Mark a request as lost from rst_n until the handshake is idle with a settled request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bridge_settle_q <= 2'd0;
      bridge_lost_q   <= 1'b1;
    end else begin
      if (!bridge_settled) begin
        bridge_settle_q <= bridge_settle_q + 2'd1;
      end
      if (bridge_settled && bridge_state_q == BRIDGE_IDLE && !bridge_req_sync) begin
        bridge_lost_q <= 1'b0;
      end
    end
  end

  // Present the access to the register file, never while it is in reset or lost
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bridge_valid_q <= 1'b0;
    end else begin
      bridge_valid_q <= bridge_state_next == BRIDGE_ACCESS && !bridge_lost_q;
    end
  end

  // Take the request data, stable while the request is high
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bridge_write_q <= 1'b0;
      bridge_addr_q  <= 16'd0;
      bridge_wdata_q <= 32'd0;
    end else if (bridge_state_q == BRIDGE_IDLE && bridge_req_sync) begin
      bridge_write_q <= bridge_tck_write;
      bridge_addr_q  <= bridge_tck_addr;
      bridge_wdata_q <= bridge_tck_wdata;
    end
  end

  // Hold the answer while acknowledging. A reset turns it into the error answer at once,
  // because the TCK half may already have seen the acknowledge and will still read it. A
  // lost request gets the same answer.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bridge_rdata_q <= 32'd0;
      bridge_error_q <= 1'b1;
    end else if (bridge_state_q == BRIDGE_ACCESS && bridge_rsp_valid) begin
      bridge_rdata_q <= bridge_rsp_rdata;
      bridge_error_q <= bridge_rsp_error;
    end
  end

  // Catch the TAP reset level, even a pulse shorter than a clk period. The flop has no
  // rst_n because its set is its only state and it clears itself at the first clk edge
  // after the set is released. Its output can go metastable at that edge, so the
  // sequencer's two-flop synchronizer must be its only reader.
  reg tap_reset_catch_q;

  always @(posedge clk or posedge tap_reset_async) begin
    if (tap_reset_async) begin
      tap_reset_catch_q <= 1'b1;
    end else begin
      tap_reset_catch_q <= 1'b0;
    end
  end

  assign bridge_req_valid = bridge_valid_q;
  assign bridge_req_write = bridge_write_q;
  assign bridge_req_addr  = bridge_addr_q;
  assign bridge_req_wdata = bridge_wdata_q;
  assign bridge_clk_ack   = bridge_ack_q;
  assign bridge_clk_rdata = bridge_rdata_q;
  assign bridge_clk_error = bridge_error_q;
  assign tap_reset_level  = tap_reset_catch_q;

endmodule
