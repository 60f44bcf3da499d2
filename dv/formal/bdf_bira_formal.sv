// Spare allocation proof wrapper

module bdf_bira_formal (
    input logic       clk,
    input logic       collar_load,
    input logic [1:0] collar_load_row_used,
    input logic [3:0] collar_load_row_addr,
    input logic [1:0] collar_load_col_used,
    input logic [3:0] collar_load_col_bit,
    input logic       collar_fail_valid,
    input logic [1:0] collar_fail_row,
    input logic [3:0] collar_fail_bits,
    input logic       collar_resolve_start
);

  localparam integer DATA_WIDTH = 4;
  localparam integer ROW_WIDTH = 2;
  localparam integer SPARE_ROWS = 2;
  localparam integer SPARE_COLS = 2;
  localparam integer BIT_WIDTH = 2;

  // Hold reset for the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic [SPARE_ROWS-1:0] bira_row_used;
  logic [SPARE_ROWS*ROW_WIDTH-1:0] bira_row_addr;
  logic [SPARE_COLS-1:0] bira_col_used;
  logic [SPARE_COLS*BIT_WIDTH-1:0] bira_col_bit;
  logic bira_overflow;
  logic bira_resolve_done;

  bdf_mbist_bira #(
      .DATA_WIDTH(DATA_WIDTH),
      .ROW_WIDTH (ROW_WIDTH),
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_COLS(SPARE_COLS)
  ) u_bira (
      .clk                 (clk),
      .rst_n               (rst_n),
      .collar_load         (collar_load),
      .collar_load_row_used(collar_load_row_used),
      .collar_load_row_addr(collar_load_row_addr),
      .collar_load_col_used(collar_load_col_used),
      .collar_load_col_bit (collar_load_col_bit),
      .collar_fail_valid   (collar_fail_valid),
      .collar_fail_row     (collar_fail_row),
      .collar_fail_bits    (collar_fail_bits),
      .collar_resolve_start(collar_resolve_start),
      .bira_row_used       (bira_row_used),
      .bira_row_addr       (bira_row_addr),
      .bira_col_used       (bira_col_used),
      .bira_col_bit        (bira_col_bit),
      .bira_overflow       (bira_overflow),
      .bira_resolve_done   (bira_resolve_done)
  );

  // Spares held before the edge
  logic [SPARE_ROWS-1:0] row_used_q;
  logic [SPARE_ROWS*ROW_WIDTH-1:0] row_addr_q;
  logic [SPARE_COLS-1:0] col_used_q;
  logic [SPARE_COLS*BIT_WIDTH-1:0] col_bit_q;
  logic load_q;

  always_ff @(posedge clk) begin
    row_used_q <= bira_row_used;
    row_addr_q <= bira_row_addr;
    col_used_q <= bira_col_used;
    col_bit_q  <= bira_col_bit;
    load_q     <= !rst_n || collar_load;
  end

  // Load a repair without two equal entries, one request per cycle
  always @(posedge clk) begin
    if (collar_load) begin
      assume (!(collar_load_row_used[0] && collar_load_row_used[1] &&
                collar_load_row_addr[1:0] == collar_load_row_addr[3:2]));
      assume (!(collar_load_col_used[0] && collar_load_col_used[1] &&
                collar_load_col_bit[1:0] == collar_load_col_bit[3:2]));
    end
    assume (!(collar_load && collar_resolve_start));
  end

  // No spare twice, a covered row or column never allocated again, spares kept
  always @(posedge clk) begin
    if (rst_n) begin
      assert (!(bira_row_used[0] && bira_row_used[1] && bira_row_addr[1:0] == bira_row_addr[3:2]));
      assert (!(bira_col_used[0] && bira_col_used[1] && bira_col_bit[1:0] == bira_col_bit[3:2]));
      for (int spare = 0; spare < SPARE_ROWS; spare++) begin
        for (int held = 0; held < SPARE_ROWS; held++) begin
          if (!load_q && bira_row_used[spare] && !row_used_q[spare] && row_used_q[held]) begin
            assert (bira_row_addr[spare*ROW_WIDTH+:ROW_WIDTH] != row_addr_q[held*ROW_WIDTH+:ROW_WIDTH]);
          end
        end
        if (!load_q && row_used_q[spare]) begin
          assert (bira_row_used[spare] &&
                  bira_row_addr[spare*ROW_WIDTH+:ROW_WIDTH] == row_addr_q[spare*ROW_WIDTH+:ROW_WIDTH]);
        end
      end
      for (int spare = 0; spare < SPARE_COLS; spare++) begin
        for (int held = 0; held < SPARE_COLS; held++) begin
          if (!load_q && bira_col_used[spare] && !col_used_q[spare] && col_used_q[held]) begin
            assert (bira_col_bit[spare*BIT_WIDTH+:BIT_WIDTH] != col_bit_q[held*BIT_WIDTH+:BIT_WIDTH]);
          end
        end
        if (!load_q && col_used_q[spare]) begin
          assert (bira_col_used[spare] &&
                  bira_col_bit[spare*BIT_WIDTH+:BIT_WIDTH] == col_bit_q[spare*BIT_WIDTH+:BIT_WIDTH]);
        end
      end
    end
  end

endmodule
