`include "jv_defs.vh"

module jv_lsu_req_chk (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire [                  `JV_CTX_N-1:0] req_wr_en,
    input wire [        `JV_CTX_N*`JV_OPC_W-1:0] req_opcode,
    input wire [        `JV_CTX_N*`JV_TAG_W-1:0] req_tag,
    input wire [         `JV_CTX_N*`JV_VA_W-1:0] req_base,
    input wire [     `JV_CTX_N*`JV_STRIDE_W-1:0] req_stride,
    input wire [       `JV_CTX_N*`JV_MARK_W-1:0] req_mark,
    input wire [                  `JV_CTX_N-1:0] req_afull,
    input wire [                  `JV_CTX_N-1:0] req_full,
    input wire [                  `JV_CTX_N-1:0] trap_valid,
    input wire [                  `JV_CTX_N-1:0] trap_ack,
    input wire [                  `JV_CTX_N-1:0] kill,
    input wire [                  `JV_CTX_N-1:0] head_valid,
    input wire [        `JV_CTX_N*`JV_REQ_W-1:0] head_req,
    input wire [                  `JV_CTX_N-1:0] head_pop,
    input wire [                  `JV_CTX_N-1:0] err_overflow,
    input wire [                  `JV_CTX_N-1:0] req_idle,
    input wire [`JV_CTX_N*`JV_LSU_REQ_CNT_W-1:0] count_reg,
    input wire [`JV_CTX_N*`JV_LSU_REQ_DEPTH-1:0] live_reg
);

  localparam CTX_N = `JV_CTX_N;
  localparam OPC_W = `JV_OPC_W;
  localparam REQ_W = `JV_REQ_W;
  localparam CNT_W = `JV_LSU_REQ_CNT_W;
  localparam DEPTH = `JV_LSU_REQ_DEPTH;
  localparam [CNT_W-1:0] FULL_COUNT = `JV_LSU_REQ_DEPTH;
  localparam [CNT_W-1:0] AFULL_COUNT = `JV_LSU_REQ_DEPTH - `JV_LSU_REQ_AFULL_FREE;
  localparam PTR_W = $clog2(DEPTH);
  localparam BODY_LSB = `JV_REQ_TAG_LSB;
  localparam BODY_W = REQ_W - BODY_LSB;

  genvar c;
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_ctx
      wire [CNT_W-1:0] count = count_reg[c*CNT_W+:CNT_W];
      wire [OPC_W-1:0] opcode = req_opcode[c*OPC_W+:OPC_W];
      wire write = rst_n && req_wr_en[c];
      wire pop = head_pop[c] && head_valid[c];
      wire memory_op = (opcode == `JV_OPC_LD) || (opcode == `JV_OPC_ST) ||
          (opcode[OPC_W-1:`JV_OPC_MEM_BIT] == 2'b01);
      reg armed_reg;
      reg trap_reg;
      reg ack_reg;
      reg first_reg;
      reg overflow_expect_reg;
      reg [CNT_W-1:0] count_expect_reg;
      reg dead_write_reg;
      reg [CNT_W-1:0] live_count_reg;

      // explicit registers stand in for $past on nets of a generate block
      always @(posedge clk) begin
        armed_reg <= rst_n;
        trap_reg <= rst_n && trap_valid[c];
        ack_reg <= rst_n && trap_ack[c];
        first_reg <= rst_n && trap_valid[c] && (!trap_reg || ack_reg);
        overflow_expect_reg <= write && (count == FULL_COUNT);
        dead_write_reg <= write && (count != FULL_COUNT) &&
            (req_mark[c*`JV_MARK_W+:`JV_MARK_W] != `JV_MARK_TAKEN);
        live_count_reg <= CNT_W'($countones(live_reg[c*DEPTH+:DEPTH]));
        count_expect_reg <= count + {{(CNT_W - 1) {1'b0}}, write && (count != FULL_COUNT)} -
            {{(CNT_W - 1) {1'b0}}, pop};
      end

      // reset
      a_reset_ports :
      assert property (@(posedge clk) !rst_n |-> req_afull[c] && req_full[c] && !head_valid[c])
      else $error("req ctx %0d: port open in reset", c);

      a_reset_pulses :
      assert property (@(posedge clk) !rst_n |=> !kill[c] && !err_overflow[c] && count == 0)
      else $error("req ctx %0d: state not reset", c);

      // queue
      a_count_bound :
      assert property (@(posedge clk) disable iff (!rst_n) count <= FULL_COUNT)
      else $error("req ctx %0d: count %0d past depth", c, count);

      a_count_step :
      assert property (@(posedge clk) disable iff (!rst_n) armed_reg |-> count == count_expect_reg)
      else $error("req ctx %0d: count step", c);

      a_head_valid :
      assert property (@(posedge clk) disable iff (!rst_n) head_valid[c] == (count != 0) &&
          req_idle[c] == (count == 0))
      else $error("req ctx %0d: head valid or idle disagrees with the count", c);

      a_pop_valid :
      assert property (@(posedge clk) disable iff (!rst_n) head_pop[c] |-> head_valid[c])
      else $error("req ctx %0d: pop of an empty queue", c);

      a_afull_rule :
      assert property (@(posedge clk) disable iff (!rst_n) req_afull[c] == (count >= AFULL_COUNT) &&
          req_full[c] == (count == FULL_COUNT))
      else $error("req ctx %0d: almost-full or full rule", c);

      a_overflow :
      assert property (@(posedge clk) disable iff (!rst_n) armed_reg |->
          err_overflow[c] == overflow_expect_reg)
      else $error("req ctx %0d: overflow pulse", c);

      a_memory_op :
      assert property (@(posedge clk) disable iff (!rst_n) write |-> memory_op)
      else $error("req ctx %0d: request for opcode %0d", c, opcode);

      // trap kill
      a_kill_rule :
      assert property (@(posedge clk) disable iff (!rst_n) armed_reg |-> kill[c] == first_reg)
      else $error("req ctx %0d: kill not the cycle after the trap record starts", c);

      a_kill_head :
      assert property (@(posedge clk) disable iff (!rst_n) kill[c] |->
          !head_req[c*REQ_W+`JV_REQ_LIVE])
      else $error("req ctx %0d: live head in the kill cycle", c);

      a_kill_clears :
      assert property (@(posedge clk) disable iff (!rst_n) kill[c] && !write |=>
          live_reg[c*DEPTH+:DEPTH] == 0)
      else $error("req ctx %0d: entry live after a kill", c);

      // order twin: a model queue of tag, base and stride, written only when not full
      reg [BODY_W-1:0] model_reg[0:DEPTH-1];
      reg [PTR_W-1:0] model_wr_reg;
      reg [PTR_W-1:0] model_rd_reg;
      reg [CNT_W-1:0] model_count_reg;
      wire model_store = write && (model_count_reg != FULL_COUNT);
      wire model_pop = rst_n && head_pop[c] && (model_count_reg != 0);
      wire [BODY_W-1:0] body_in = {
        req_stride[c*`JV_STRIDE_W+:`JV_STRIDE_W],
        req_base[c*`JV_VA_W+:`JV_VA_W],
        req_tag[c*`JV_TAG_W+:`JV_TAG_W]
      };

      always @(posedge clk) begin
        if (!rst_n) begin
          model_wr_reg <= {PTR_W{1'b0}};
          model_rd_reg <= {PTR_W{1'b0}};
          model_count_reg <= {CNT_W{1'b0}};
        end else begin
          if (model_store) begin
            model_reg[model_wr_reg] <= body_in;
            model_wr_reg <= model_wr_reg + 1'b1;
          end
          if (model_pop) begin
            model_rd_reg <= model_rd_reg + 1'b1;
          end
          model_count_reg <= model_count_reg + {{(CNT_W - 1) {1'b0}}, model_store} -
              {{(CNT_W - 1) {1'b0}}, model_pop};
        end
      end

      a_model_count :
      assert property (@(posedge clk) disable iff (!rst_n) count == model_count_reg &&
          req_afull[c] == (model_count_reg >= FULL_COUNT - 3) &&
          req_full[c] == (model_count_reg == FULL_COUNT))
      else $error("req ctx %0d: count %0d, model %0d", c, count, model_count_reg);

      a_order :
      assert property (@(posedge clk) disable iff (!rst_n) head_valid[c] |->
          head_req[c*REQ_W+BODY_LSB+:BODY_W] == model_reg[model_rd_reg])
      else $error("req ctx %0d: head is not the oldest op written", c);

      a_live_mark :
      assert property (@(posedge clk) disable iff (!rst_n) armed_reg && dead_write_reg |->
          $countones(
          live_reg[c*DEPTH+:DEPTH]
      ) <= live_count_reg)
      else $error("req ctx %0d: an op that was not taken became live", c);
    end
  endgenerate

endmodule

bind jv_lsu_req jv_lsu_req_chk u_jv_lsu_req_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .req_wr_en   (req_wr_en),
    .req_opcode  (req_opcode),
    .req_tag     (req_tag),
    .req_base    (req_base),
    .req_stride  (req_stride),
    .req_mark    (req_mark),
    .req_afull   (req_afull),
    .req_full    (req_full),
    .trap_valid  (trap_valid),
    .trap_ack    (trap_ack),
    .kill        (kill),
    .head_valid  (head_valid),
    .head_req    (head_req),
    .head_pop    (head_pop),
    .err_overflow(err_overflow),
    .req_idle    (req_idle),
    .count_reg   (count_reg),
    .live_reg    (live_reg)
);
