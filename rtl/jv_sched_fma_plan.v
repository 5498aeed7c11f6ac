`include "jv_defs.vh"
`include "jv_sched_fma.vh"

module jv_sched_fma_plan (
    input  wire [`JV_FQ_KIND_W-1:0] kind,
    input  wire [   `JV_BANK_W-1:0] bank_a,
    input  wire [   `JV_BANK_W-1:0] bank_b,
    input  wire [   `JV_BANK_W-1:0] bank_c,
    input  wire                     group,
    input  wire [  `JV_PHASE_W-1:0] phase,
    output reg  [              3:0] plan,
    output reg  [  `JV_PHASE_W-1:0] last_phase,
    output wire [   `JV_PORT_N-1:0] ports_a,
    output wire [   `JV_PORT_N-1:0] ports_b,
    output wire [   `JV_PORT_N-1:0] ports_c
);

  localparam BANK_W = `JV_BANK_W;
  localparam PORT_N = `JV_PORT_N;
  localparam PHASE_W = `JV_PHASE_W;
  localparam [`JV_FQ_KIND_W-1:0] KIND_FMAW_VF = `JV_FQ_KIND_FMAW_VF;
  localparam [`JV_FQ_KIND_W-1:0] KIND_FMA_VV = `JV_FQ_KIND_FMA_VV;

  // read ports of each operand in one phase
  function automatic [PORT_N-1:0] operand_ports;
    input wide;
    input half;
    input [BANK_W-1:0] bank;
    reg [PORT_N-1:0] ports;
    begin
      ports = {PORT_N{1'b0}};
      if (wide) begin
        ports[{bank, 1'b0}] = 1'b1;
        ports[{bank, 1'b1}] = 1'b1;
      end else begin
        ports[{bank, half}] = 1'b1;
      end
      operand_ports = ports;
    end
  endfunction

  // the read cycle in which each operand is read
  reg [PHASE_W-1:0] phase_a;
  reg [PHASE_W-1:0] phase_b;
  reg [PHASE_W-1:0] phase_c;
  reg conflict_ab;
  reg conflict_ac;
  reg conflict_bc;

  always @* begin
    conflict_ab = bank_a == bank_b;
    conflict_ac = bank_a == bank_c;
    conflict_bc = bank_b == bank_c;
    if (kind == KIND_FMA_VV) begin
      // 1,536 bits never fit one read cycle
      phase_a    = 2'd0;
      phase_b    = conflict_ab ? 2'd1 : 2'd0;
      phase_c    = (conflict_ab && conflict_bc) ? 2'd2 : 2'd1;
      last_phase = phase_c;
    end else begin
      phase_c = 2'd0;
      phase_a = conflict_ac ? 2'd1 : 2'd0;
      if (kind == KIND_FMAW_VF) begin
        phase_b = 2'd3;
      end else if (!conflict_bc && !(phase_a == 2'd0 && conflict_ab)) begin
        phase_b = 2'd0;
      end else if (!(phase_a == 2'd1 && conflict_ab)) begin
        phase_b = 2'd1;
      end else begin
        phase_b = 2'd2;
      end
      last_phase = (kind == KIND_FMAW_VF || phase_a > phase_b) ? phase_a : phase_b;
    end

    plan[`JV_PLAN_A]    = phase_a == phase;
    plan[`JV_PLAN_B]    = phase_b == phase;
    plan[`JV_PLAN_C]    = phase_c == phase;
    plan[`JV_PLAN_LAST] = last_phase == phase;
  end

  wire fmaw = kind != KIND_FMA_VV;

  assign ports_a = plan[`JV_PLAN_A] ? operand_ports(~fmaw, group, bank_a) : {PORT_N{1'b0}};
  assign ports_b = (plan[`JV_PLAN_B] && kind != KIND_FMAW_VF) ? operand_ports(
      ~fmaw, group, bank_b
  ) : {PORT_N{1'b0}};
  assign ports_c = plan[`JV_PLAN_C] ? operand_ports(1'b1, 1'b0, bank_c) : {PORT_N{1'b0}};

endmodule
