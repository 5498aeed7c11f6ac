module jv_ram_1r1w_chk #(
    parameter DEPTH = 64,
    parameter WIDTH = 256
) (
    input wire                     clk,
    input wire                     rd_en,
    input wire [$clog2(DEPTH)-1:0] rd_addr,
    input wire                     wr_en,
    input wire [$clog2(DEPTH)-1:0] wr_addr
);

  // macro geometry
  initial begin
    a_depth : assert (DEPTH > 1 && (DEPTH <= 64 || DEPTH % 64 == 0));
    a_width : assert (WIDTH > 0 && WIDTH % 64 == 0);
  end

  // the first edge samples the driver before its own reset has taken effect,
  // so every check starts one cycle later
  a_same_row :
  assert property (@(posedge clk) ##1 !(rd_en && wr_en && rd_addr == wr_addr));
  a_rd_range :
  assert property (@(posedge clk) ##1 !rd_en || 32'(rd_addr) < DEPTH);
  a_wr_range :
  assert property (@(posedge clk) ##1 !wr_en || 32'(wr_addr) < DEPTH);

endmodule

bind jv_ram_1r1w jv_ram_1r1w_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_jv_ram_1r1w_chk (.*);
