`include "jv_defs.vh"

module jv_sched_fma_opnd (
    input  wire                             clk,
    input  wire                             valid,
    input  wire                             last,
    input  wire                             fmaw,
    input  wire                             scalar_operand,
    input  wire                             group,
    input  wire [           `JV_BANK_W-1:0] bank_a,
    input  wire [           `JV_BANK_W-1:0] bank_b,
    input  wire [           `JV_BANK_W-1:0] bank_c,
    input  wire [                      2:0] arrive,
    input  wire [         `JV_SCALAR_W-1:0] scalar,
    input  wire [`JV_PORT_N*`JV_HALF_W-1:0] rd_data,
    output wire [             `JV_VLEN-1:0] a,
    output wire [             `JV_VLEN-1:0] b,
    output wire [             `JV_VLEN-1:0] c
);

  localparam HALF_W = `JV_HALF_W;
  localparam VLEN = `JV_VLEN;
  localparam BANK_W = `JV_BANK_W;
  localparam LANE_N = `JV_LANE_N;
  localparam BF16_W = HALF_W / LANE_N;
  localparam F32_W = VLEN / LANE_N;

  function automatic [HALF_W-1:0] port_data;
    input [`JV_PORT_N*HALF_W-1:0] data;
    input [BANK_W-1:0] bank;
    input half;
    begin
      port_data = data[{bank, half}*HALF_W+:HALF_W];
    end
  endfunction

  // bf16 to fp32 is exact: the bf16 bits over sixteen zeros
  function automatic [VLEN-1:0] widen;
    input [HALF_W-1:0] bf16;
    integer lane;
    begin
      for (lane = 0; lane < LANE_N; lane = lane + 1) begin
        widen[lane*F32_W+:F32_W] = {bf16[lane*BF16_W+:BF16_W], {(F32_W - BF16_W) {1'b0}}};
      end
    end
  endfunction

  wire [HALF_W-1:0] a_low = port_data(rd_data, bank_a, 1'b0);
  wire [HALF_W-1:0] a_high = port_data(rd_data, bank_a, 1'b1);
  wire [HALF_W-1:0] b_low = port_data(rd_data, bank_b, 1'b0);
  wire [HALF_W-1:0] b_high = port_data(rd_data, bank_b, 1'b1);
  wire [HALF_W-1:0] c_low = port_data(rd_data, bank_c, 1'b0);
  wire [HALF_W-1:0] c_high = port_data(rd_data, bank_c, 1'b1);

  wire [VLEN-1:0] xbar_a = fmaw ? widen(group ? a_high : a_low) : {a_high, a_low};
  wire [VLEN-1:0] xbar_b = scalar_operand ? widen(
      {LANE_N{scalar}}
  ) : fmaw ? widen(
      group ? b_high : b_low
  ) : {b_high, b_low};
  wire [VLEN-1:0] xbar_c = {c_high, c_low};

  // operands read in an earlier read cycle of the group wait here
  reg [VLEN-1:0] hold_a_reg;
  reg [VLEN-1:0] hold_b_reg;
  reg [VLEN-1:0] hold_c_reg;

  always @(posedge clk) begin
    if (valid && !last && arrive[0]) begin
      hold_a_reg <= xbar_a;
    end
    if (valid && !last && arrive[1]) begin
      hold_b_reg <= xbar_b;
    end
    if (valid && !last && arrive[2]) begin
      hold_c_reg <= xbar_c;
    end
  end

  assign a = arrive[0] ? xbar_a : hold_a_reg;
  assign b = (arrive[1] || scalar_operand) ? xbar_b : hold_b_reg;
  assign c = arrive[2] ? xbar_c : hold_c_reg;

endmodule
