module jv_fma_lzc #(
    parameter LOG2_WIDTH = 7
) (
    input  wire [(1<<LOG2_WIDTH)-1:0] value,
    output wire [       LOG2_WIDTH:0] count
);

  localparam WIDTH = 1 << LOG2_WIDTH;

  // a node at level l covers 2**l bits and counts its leading zeros in l+1
  // bits, so an all-zero node reads exactly 2**l
  genvar level;
  genvar node;
  generate
    for (level = 1; level <= LOG2_WIDTH; level = level + 1) begin : g_level
      localparam NODE_N = WIDTH >> level;
      wire [NODE_N*(level+1)-1:0] zeros;

      for (node = 0; node < NODE_N; node = node + 1) begin : g_node
        if (level == 1) begin : g_leaf
          wire upper = value[2*node+1];
          wire lower = value[2*node];

          assign zeros[2*node+:2] = {~upper & ~lower, ~upper & lower};
        end else begin : g_merge
          wire [level-1:0] upper = g_level[level-1].zeros[(2*node+1)*level+:level];
          wire [level-1:0] lower = g_level[level-1].zeros[(2*node)*level+:level];

          assign zeros[node*(level+1)+:level+1] = upper[level-1] ?
              {lower[level-1], ~lower[level-1], lower[level-2:0]} : {1'b0, upper};
        end
      end
    end
  endgenerate

  assign count = g_level[LOG2_WIDTH].zeros;

endmodule
