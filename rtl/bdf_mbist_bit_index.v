// Index of the lowest or highest set bit

module bdf_mbist_bit_index #(
    parameter integer WIDTH   = 8,
    parameter integer HIGHEST = 0
) (
    input  wire [                            WIDTH-1:0] bits,
    output wire [((WIDTH > 1) ? $clog2(WIDTH) : 1)-1:0] index
);

  localparam integer LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 0;
  localparam integer LEAVES = 1 << LEVELS;
  localparam integer INDEX_WIDTH = (LEVELS > 0) ? LEVELS : 1;

  // Level l holds LEAVES >> l nodes, each with its index among its own 2^l leaves
  genvar level;
  genvar node;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      wire [(LEAVES>>level)-1:0] level_found;
      wire [(LEAVES>>level)*INDEX_WIDTH-1:0] level_index;

      for (node = 0; node < (LEAVES >> level); node = node + 1) begin : g_node
        if (level == 0) begin : g_leaf
          if (node < WIDTH) begin : g_bit
            assign level_found[node] = bits[node];
          end else begin : g_pad
            assign level_found[node] = 1'b0;
          end
          assign level_index[node*INDEX_WIDTH+:INDEX_WIDTH] = {INDEX_WIDTH{1'b0}};
        end else begin : g_pick
          localparam integer HALF = 1 << (level - 1);
          localparam [INDEX_WIDTH-1:0] HALF_OFFSET = HALF[INDEX_WIDTH-1:0];

          wire low_found = g_level[level-1].level_found[2*node];
          wire high_found = g_level[level-1].level_found[2*node+1];
          wire [INDEX_WIDTH-1:0] low_index =
              g_level[level-1].level_index[2*node*INDEX_WIDTH+:INDEX_WIDTH];
          wire [INDEX_WIDTH-1:0] high_index =
              g_level[level-1].level_index[(2*node+1)*INDEX_WIDTH+:INDEX_WIDTH];
          wire take_high = (HIGHEST != 0) ? high_found : !low_found;

          assign level_found[node] = low_found || high_found;
          assign level_index[node*INDEX_WIDTH+:INDEX_WIDTH] = take_high ?
              (high_index | HALF_OFFSET) : low_index;
        end
      end
    end
  endgenerate

  wire unused_found = g_level[LEVELS].level_found[0];

  assign index = g_level[LEVELS].level_index;

endmodule
