module jv_fma_csa #(
    parameter WIDTH    = 48,
    parameter IN_COUNT = 3
) (
    input  wire [                     IN_COUNT*WIDTH-1:0] in_vectors,
    output wire [(2*(IN_COUNT/3)+(IN_COUNT%3))*WIDTH-1:0] out_vectors
);

  localparam ADDER_N = IN_COUNT / 3;
  localparam PASS_N = IN_COUNT % 3;

  genvar adder;
  genvar pass;
  generate
    // full adders, carries move up one column and the top carry is dropped
    for (adder = 0; adder < ADDER_N; adder = adder + 1) begin : g_adder
      wire [WIDTH-1:0] x = in_vectors[(3*adder+0)*WIDTH+:WIDTH];
      wire [WIDTH-1:0] y = in_vectors[(3*adder+1)*WIDTH+:WIDTH];
      wire [WIDTH-1:0] z = in_vectors[(3*adder+2)*WIDTH+:WIDTH];
      wire [WIDTH-2:0] majority = (x[WIDTH-2:0] & y[WIDTH-2:0]) |
                                  (x[WIDTH-2:0] & z[WIDTH-2:0]) |
                                  (y[WIDTH-2:0] & z[WIDTH-2:0]);

      assign out_vectors[(2*adder+0)*WIDTH+:WIDTH] = x ^ y ^ z;
      assign out_vectors[(2*adder+1)*WIDTH+:WIDTH] = {majority, 1'b0};
    end

    // leftovers pass straight to the next level
    for (pass = 0; pass < PASS_N; pass = pass + 1) begin : g_pass
      assign out_vectors[(2*ADDER_N+pass)*WIDTH+:WIDTH] = in_vectors[(3*ADDER_N+pass)*WIDTH+:WIDTH];
    end
  endgenerate

endmodule
