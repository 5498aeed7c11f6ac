`include "jv_defs.vh"
`include "jv_sched_fma.vh"

// select hold of every granted FMA op against the prediction that the testbench recomputes from its own
// copy of the register data, by the rule of the exponent summary
module jv_sched_predict_chk (
    input wire                          clk,
    input wire                          rst_n,
    input wire [         `JV_CTX_N-1:0] flush,
    input wire [         `JV_CTX_N-1:0] op_grant,
    input wire [`JV_CTX_N*`JV_FQ_W-1:0] head_entry,
    input wire [         `JV_CTX_N-1:0] select_wait
);

  localparam CTX_N = `JV_CTX_N;
  localparam ENTRY_W = `JV_FQ_W;
  localparam ROB_W = `JV_ROB_W;

  // 1 when the op must start a select hold, 0 when it must not, -1 when the testbench has no live FMA op there
  import "DPI-C" function int jv_tb_select_hold(
    input int ctx,
    input int rob
  );

  default clocking cb @(posedge clk);
  endclocking

  genvar ctx;
  generate
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin : g_ctx
      logic granted_reg;
      logic [ROB_W-1:0] rob_reg;
      logic checked_reg;
      logic wait_reg;
      int expected_reg;

      // a source drained from a write buffer in the grant cycle reaches the testbench's copy of the
      // register data at the end of that cycle, so the prediction is asked for a cycle later
      always_ff @(posedge clk) begin
        granted_reg  <= rst_n && op_grant[ctx] && !flush[ctx];
        rob_reg      <= head_entry[ctx*ENTRY_W+`JV_FQ_ROB+:ROB_W];
        checked_reg  <= rst_n && granted_reg;
        wait_reg     <= select_wait[ctx];
        expected_reg <= -1;
        if (rst_n && granted_reg) expected_reg <= jv_tb_select_hold(ctx, int'(rob_reg));
      end

      a_select_hold_predicted :
      assert property (disable iff (!rst_n) checked_reg && expected_reg >= 0 |-> wait_reg == expected_reg[0])
      else $error("ctx %0d: select hold %0d after an FMA grant, the testbench's register data give %0d", ctx,
                  wait_reg, expected_reg);
    end
  endgenerate

endmodule

bind jv_sched_fma jv_sched_predict_chk u_jv_sched_predict_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .op_grant   (op_grant),
    .head_entry (head_entry),
    .select_wait(u_issue.select_wait_reg)
);
