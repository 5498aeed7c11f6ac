`include "jv_defs.vh"

module jv_issue_chk (
    input wire                              clk,
    input wire                              rst_n,
    input wire [             `JV_CTX_N-1:0] issue_wr_en,
    // only the opcode is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [    `JV_CTX_N*`JV_OP_W-1:0] issue_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [             `JV_CTX_N-1:0] issue_afull,
    input wire [             `JV_CTX_N-1:0] trap_valid,
    input wire [             `JV_CTX_N-1:0] trap_ack,
    input wire [             `JV_CTX_N-1:0] flush,
    input wire [             `JV_CTX_N-1:0] iq_valid,
    input wire [             `JV_CTX_N-1:0] iq_pop,
    input wire [             `JV_CTX_N-1:0] ld_note_valid,
    input wire [ `JV_CTX_N*`JV_LDSEQ_W-1:0] ld_note_seq,
    input wire [             `JV_CTX_N-1:0] ld_note_live,
    input wire [             `JV_CTX_N-1:0] ev_accept,
    input wire [             `JV_CTX_N-1:0] ev_discard,
    input wire [             `JV_CTX_N-1:0] ev_afull,
    input wire [             `JV_CTX_N-1:0] err_overflow,
    input wire [`JV_CTX_N*`JV_IQ_CNT_W-1:0] count_reg,
    input wire [             `JV_CTX_N-1:0] trap_hold_reg
);

  localparam CTX_N = `JV_CTX_N;
  localparam OP_W = `JV_OP_W;
  localparam CNT_W = `JV_IQ_CNT_W;
  localparam LDSEQ_W = `JV_LDSEQ_W;
  localparam [CNT_W-1:0] DEPTH = `JV_IQ_DEPTH;
  localparam [CNT_W-1:0] AFULL_COUNT = `JV_IQ_DEPTH - `JV_IQ_AFULL_FREE;
  localparam [2:0] CONTRACT_WRITES = 3;

  // a test that breaks the core contract on purpose names its contexts here
  reg [CTX_N-1:0] contract_off;

  initial begin
    contract_off = {CTX_N{1'b0}};
    if (!$value$plusargs("jv_contract_off=%h", contract_off)) begin
      contract_off = {CTX_N{1'b0}};
    end
  end

  genvar c;
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_ctx
      wire [CNT_W-1:0] count = count_reg[c*CNT_W+:CNT_W];
      wire [LDSEQ_W-1:0] seq = ld_note_seq[c*LDSEQ_W+:LDSEQ_W];
      wire write = rst_n && issue_wr_en[c];
      wire [`JV_OPC_W-1:0] opcode = issue_op[c*OP_W+`JV_OP_OPC_LSB+:`JV_OPC_W];
      wire mem_ext = opcode >= `JV_OPC_LDS_H && opcode <= `JV_OPC_STX_W;
      wire is_load = opcode == `JV_OPC_LD || (mem_ext && !opcode[`JV_OPC_STORE_BIT]);
      wire [`JV_RM_W-1:0] op_rm = issue_op[c*OP_W+`JV_OP_RM_LSB+:`JV_RM_W];
      // the only illegal loads: a reserved rounding mode, or an odd index pair
      wire illegal = (op_rm == 3'd5) || (op_rm == 3'd6) ||
          (mem_ext && opcode[`JV_OPC_INDEXED_BIT] && !opcode[`JV_OPC_WORD_BIT] &&
           issue_op[c*OP_W+`JV_OP_VB_LSB]);
      wire pop = iq_pop[c] && iq_valid[c];
      wire violation;
      reg [2:0] afull_writes_reg;
      reg broken_reg;
      reg armed_reg;
      reg [CNT_W-1:0] count_expect_reg;
      reg [LDSEQ_W-1:0] seq_expect_reg;

      // expected state of the next cycle; explicit registers stand in for $past,
      // which Verilator samples wrongly on nets declared in a generate block
      always @(posedge clk) begin
        armed_reg <= rst_n;
        count_expect_reg <= flush[c] ? {CNT_W{1'b0}} :
            count + {{(CNT_W - 1) {1'b0}}, ev_accept[c]} - {{(CNT_W - 1) {1'b0}}, pop};
        seq_expect_reg <= seq + {{(LDSEQ_W - 1) {1'b0}}, ld_note_valid[c]};
      end

      // writes since almost-full rose, that cycle included
      assign violation = write && issue_afull[c] && (afull_writes_reg >= CONTRACT_WRITES);

      always @(posedge clk) begin
        if (!rst_n || !issue_afull[c]) begin
          afull_writes_reg <= 3'd0;
        end else if (write && (afull_writes_reg != 3'd7)) begin
          afull_writes_reg <= afull_writes_reg + 3'd1;
        end
      end

      // almost-full low again means the queue holds four or fewer
      always @(posedge clk) begin
        if (!rst_n) begin
          broken_reg <= 1'b0;
        end else begin
          broken_reg <= violation || (broken_reg && issue_afull[c]);
        end
      end

      // reset
      a_reset_ports :
      assert property (@(posedge clk) !rst_n |-> issue_afull[c] && !iq_valid[c] &&
          !ev_accept[c] && !ev_discard[c] && !err_overflow[c] && !ev_afull[c] &&
          !ld_note_valid[c])
      else $error("issue ctx %0d: port active in reset", c);

      a_reset_state :
      assert property (@(posedge clk) !rst_n |=> count == {CNT_W{1'b0}} && !trap_hold_reg[c])
      else $error("issue ctx %0d: state not reset", c);

      // queue
      a_count_bound :
      assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH)
      else $error("issue ctx %0d: count %0d past depth", c, count);

      a_head_valid :
      assert property (@(posedge clk) disable iff (!rst_n) iq_valid[c] == (count != {CNT_W{1'b0}}))
      else $error("issue ctx %0d: iq_valid disagrees with count", c);

      a_pop_valid :
      assert property (@(posedge clk) disable iff (!rst_n) iq_pop[c] |-> iq_valid[c])
      else $error("issue ctx %0d: pop of an empty queue", c);

      a_count_step :
      assert property (@(posedge clk) disable iff (!rst_n) armed_reg |-> count == count_expect_reg)
      else $error("issue ctx %0d: count step", c);

      // almost-full
      a_afull_rule :
      assert property (@(posedge clk) disable iff (!rst_n) issue_afull[c] ==
          ((count >= AFULL_COUNT) || flush[c] || trap_valid[c] || trap_hold_reg[c]))
      else $error("issue ctx %0d: almost-full rule", c);

      a_afull_event :
      assert property (@(posedge clk) disable iff (!rst_n) ev_afull[c] == issue_afull[c])
      else $error("issue ctx %0d: afull event", c);

      a_hold_pending :
      assert property (@(posedge clk) disable iff (!rst_n) trap_hold_reg[c] |-> trap_valid[c])
      else $error("issue ctx %0d: trap hold without trap_valid", c);

      a_hold_release :
      assert property (@(posedge clk) disable iff (!rst_n) trap_valid[c] && trap_ack[c] |=>
          !trap_hold_reg[c])
      else $error("issue ctx %0d: trap hold kept after ack", c);

      // write outcome
      a_outcome_one :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          {ev_accept[c], ev_discard[c], err_overflow[c]}
      ) && (write == (ev_accept[c] || ev_discard[c] || err_overflow[c])))
      else $error("issue ctx %0d: write outcome not exactly one", c);

      a_discard_trap :
      assert property (@(posedge clk) disable iff (!rst_n) write && (flush[c] || trap_valid[c]) |->
          ev_discard[c])
      else $error("issue ctx %0d: write during trap not discarded", c);

      a_overflow_full :
      assert property (@(posedge clk) disable iff (!rst_n) err_overflow[c] |-> count == DEPTH)
      else $error("issue ctx %0d: overflow with room", c);

      a_accept_room :
      assert property (@(posedge clk) disable iff (!rst_n) ev_accept[c] |-> count < DEPTH)
      else $error("issue ctx %0d: accept into a full queue", c);

      // load order
      a_note_valid :
      assert property (@(posedge clk) disable iff (!rst_n) ld_note_valid[c] == (write && is_load))
      else $error("issue ctx %0d: load note valid", c);

      a_note_live :
      assert property (@(posedge clk) disable iff (!rst_n) ld_note_live[c] ==
          (ld_note_valid[c] && ev_accept[c] && !illegal))
      else $error("issue ctx %0d: load note live", c);

      a_note_seq :
      assert property (@(posedge clk) disable iff (!rst_n) armed_reg |-> seq == seq_expect_reg)
      else $error("issue ctx %0d: load number step", c);

      // core contract, and no lost op for a core that keeps it
      a_core_contract :
      assert property (@(posedge clk) disable iff (!rst_n || contract_off[c]) !violation)
      else $error("issue ctx %0d: core wrote a fourth op under almost-full", c);

      a_overflow_broken :
      assert property (@(posedge clk) disable iff (!rst_n) err_overflow[c] |->
          (broken_reg || violation))
      else $error("issue ctx %0d: overflow under the core contract", c);
    end
  endgenerate

endmodule

bind jv_issue jv_issue_chk u_issue_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .issue_wr_en  (issue_wr_en),
    .issue_op     (issue_op),
    .issue_afull  (issue_afull),
    .trap_valid   (trap_valid),
    .trap_ack     (trap_ack),
    .flush        (flush),
    .iq_valid     (iq_valid),
    .iq_pop       (iq_pop),
    .ld_note_valid(ld_note_valid),
    .ld_note_seq  (ld_note_seq),
    .ld_note_live (ld_note_live),
    .ev_accept    (ev_accept),
    .ev_discard   (ev_discard),
    .ev_afull     (ev_afull),
    .err_overflow (err_overflow),
    .count_reg    (count_reg),
    .trap_hold_reg(trap_hold_reg)
);
