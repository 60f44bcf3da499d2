// Saturating bit count

module bdf_mbist_bit_count #(
    parameter integer WIDTH       = 8,
    parameter integer COUNT_WIDTH = 2
) (
    input  wire [      WIDTH-1:0] bits,
    output wire [COUNT_WIDTH-1:0] count
);

  localparam integer LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 0;
  localparam integer LEAVES = 1 << LEVELS;
  localparam [COUNT_WIDTH-1:0] COUNT_MAX = {COUNT_WIDTH{1'b1}};

  // Level l holds LEAVES >> l counts, each of two counts of level l - 1
  genvar level;
  genvar node;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      wire [(LEAVES>>level)*COUNT_WIDTH-1:0] level_count;

      for (node = 0; node < (LEAVES >> level); node = node + 1) begin : g_node
        if (level == 0 && node < WIDTH) begin : g_bit
          assign level_count[node*COUNT_WIDTH+:COUNT_WIDTH] = {
            {(COUNT_WIDTH - 1) {1'b0}}, bits[node]
          };
        end else if (level == 0) begin : g_pad
          assign level_count[node*COUNT_WIDTH+:COUNT_WIDTH] = {COUNT_WIDTH{1'b0}};
        end else begin : g_sum
          wire [COUNT_WIDTH:0] count_sum =
              {1'b0, g_level[level-1].level_count[2*node*COUNT_WIDTH+:COUNT_WIDTH]} +
              {1'b0, g_level[level-1].level_count[(2*node+1)*COUNT_WIDTH+:COUNT_WIDTH]};

          // Saturate at the largest count
          assign level_count[node*COUNT_WIDTH+:COUNT_WIDTH] = count_sum[COUNT_WIDTH] ?
              COUNT_MAX : count_sum[COUNT_WIDTH-1:0];
        end
      end
    end
  endgenerate

  assign count = g_level[LEVELS].level_count;

endmodule
