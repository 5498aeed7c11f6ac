`include "jv_defs.vh"

module jv_core_chk (
    input wire                             clk,
    input wire                             rst_n,
    input wire [            `JV_CTX_N-1:0] issue_wr_en,
    input wire [            `JV_CTX_N-1:0] trap_valid,
    input wire [`JV_CTX_N*`JV_CAUSE_W-1:0] trap_cause,
    input wire [ `JV_CTX_N*`JV_ELEM_W-1:0] trap_element,
    input wire [ `JV_CTX_N*`JV_FLAG_W-1:0] trap_flags,
    input wire [            `JV_CTX_N-1:0] trap_ack,
    input wire [            `JV_CTX_N-1:0] retire_valid
);

  localparam integer COUNT_W = 32;
  localparam integer SINCE_W = 8;

  // the core's see delay comes from its testbench model, and failures go to the testbench
  import "DPI-C" function int jv_core_see_delay(input int ctx);
  import "DPI-C" function void jv_chk_fail(
    input string what,
    input int ctx
  );

  genvar c;
  for (c = 0; c < `JV_CTX_N; c = c + 1) begin : g_ctx
    wire [`JV_CAUSE_W-1:0] cause = trap_cause[c*`JV_CAUSE_W+:`JV_CAUSE_W];
    wire [ `JV_ELEM_W-1:0] element = trap_element[c*`JV_ELEM_W+:`JV_ELEM_W];
    wire [ `JV_FLAG_W-1:0] flags = trap_flags[c*`JV_FLAG_W+:`JV_FLAG_W];
    wire                   rise = trap_valid[c] && !trap_valid_prev_reg;
    reg                    trap_valid_prev_reg;
    reg  [    SINCE_W-1:0] since_rise_reg;
    reg  [    SINCE_W-1:0] see_delay_reg;
    reg                    acked_reg;
    reg  [    COUNT_W-1:0] live_writes_reg;

    // cycles since the record rose, and whether the core has acknowledged it
    always @(posedge clk) begin
      if (!rst_n) begin
        trap_valid_prev_reg <= 1'b0;
        since_rise_reg      <= {SINCE_W{1'b1}};
        see_delay_reg       <= {SINCE_W{1'b0}};
        acked_reg           <= 1'b0;
      end else begin
        trap_valid_prev_reg <= trap_valid[c];
        if (rise) begin
          since_rise_reg <= {{(SINCE_W - 1) {1'b0}}, 1'b1};
          see_delay_reg  <= SINCE_W'(jv_core_see_delay(c));
          acked_reg      <= trap_ack[c];
        end else begin
          if (since_rise_reg != {SINCE_W{1'b1}}) since_rise_reg <= since_rise_reg + 1'b1;
          if (trap_valid[c] && trap_ack[c]) acked_reg <= 1'b1;
        end
      end
    end

    // ops written after the acknowledge cycle, less retires; a rise squashes everything older
    always @(posedge clk) begin
      if (!rst_n || rise) begin
        live_writes_reg <= {COUNT_W{1'b0}};
      end else if (!trap_valid[c]) begin
        live_writes_reg <= live_writes_reg + COUNT_W'(issue_wr_en[c]) - COUNT_W'(retire_valid[c]);
      end
    end

    // a write after the acknowledge must not be an op launched before the core could see the record
    core_ack_after_launch :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_wr_en[c] && acked_reg && !trap_valid[c] && !rise |-> since_rise_reg >= see_delay_reg)
    else jv_chk_fail("core_ack_after_launch", c);

    // only an op written after the acknowledge cycle retires after a trap
    retire_written_after_ack :
    assert property (@(posedge clk) disable iff (!rst_n)
        retire_valid[c] |-> live_writes_reg != {COUNT_W{1'b0}})
    else jv_chk_fail("retire_written_after_ack", c);

    // record shape by cause
    trap_cause_known :
    assert property (@(posedge clk) disable iff (!rst_n) trap_valid[c] |-> cause != `JV_CAUSE_NONE)
    else jv_chk_fail("trap_cause_known", c);

    trap_overflow_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
        trap_valid[c] && cause == `JV_CAUSE_OVERFLOW |-> flags[`JV_FLAG_OF] && flags[`JV_FLAG_NX])
    else jv_chk_fail("trap_overflow_flags", c);

    trap_other_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
        trap_valid[c] && cause != `JV_CAUSE_OVERFLOW |-> flags == {`JV_FLAG_W{1'b0}})
    else jv_chk_fail("trap_other_flags", c);

    trap_illegal_element :
    assert property (@(posedge clk) disable iff (!rst_n)
        trap_valid[c] && cause == `JV_CAUSE_ILLEGAL |-> element == {`JV_ELEM_W{1'b0}})
    else jv_chk_fail("trap_illegal_element", c);
  end

endmodule

bind jv_top jv_core_chk u_core_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .issue_wr_en (issue_wr_en),
    .trap_valid  (trap_valid),
    .trap_cause  (trap_cause),
    .trap_element(trap_element),
    .trap_flags  (trap_flags),
    .trap_ack    (trap_ack),
    .retire_valid(retire_valid)
);
