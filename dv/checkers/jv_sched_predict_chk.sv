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
      int   expected_reg;

      // the sources of a granted op were written before its grant cycle, so the testbench holds
      // their data when the grant is sampled
      always_ff @(posedge clk) begin
        granted_reg  <= rst_n && op_grant[ctx] && !flush[ctx];
        expected_reg <= -1;
        if (rst_n && op_grant[ctx] && !flush[ctx])
          expected_reg <= jv_tb_select_hold(ctx, int'(head_entry[ctx*ENTRY_W+`JV_FQ_ROB+:ROB_W]));
      end

      a_select_hold_predicted :
      assert property (disable iff (!rst_n) granted_reg && expected_reg >= 0 |->
          select_wait[ctx] == expected_reg[0])
      else $error("ctx %0d: select hold %0d after an FMA grant, the testbench's register data give %0d", ctx,
                  select_wait[ctx], expected_reg);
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
