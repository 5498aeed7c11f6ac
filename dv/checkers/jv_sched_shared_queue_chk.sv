`include "jv_defs.vh"

module jv_sched_shared_queue_chk #(
    parameter WIDTH = 64,
    parameter DEPTH = `JV_UQ_DEPTH
) (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire [                  `JV_CTX_N-1:0] clear,
    input wire [                  `JV_CTX_N-1:0] push,
    input wire [                      WIDTH-1:0] push_entry,
    input wire [                  `JV_CTX_N-1:0] pop,
    input wire [                  `JV_CTX_N-1:0] head_valid,
    input wire [            `JV_CTX_N*WIDTH-1:0] head_entry,
    input wire [            `JV_CTX_N*WIDTH-1:0] follow_entry,
    input wire [                  `JV_CTX_N-1:0] room,
    input wire [`JV_CTX_N*($clog2(DEPTH)+1)-1:0] count,
    input wire [                  `JV_CTX_N-1:0] second_valid_reg,
    input wire                                   fetch_valid_reg,
    input wire [                  `JV_CTX_W-1:0] fetch_ctx_reg
);

  localparam CTX_N = `JV_CTX_N;
  localparam CNT_W = $clog2(DEPTH) + 1;
  localparam [CNT_W-1:0] FULL = DEPTH;

  // one dispatch and one pop per cycle share the macro's two ports
  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(push));
  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pop));

  genvar gctx;
  generate
    for (gctx = 0; gctx < CTX_N; gctx = gctx + 1) begin : g_ctx
      reg     [CNT_W-1:0] count_reg;
      reg     [WIDTH-1:0] queue_entry                                        [0:DEPTH-1];
      wire                pushed = push[gctx] && !clear[gctx];
      wire                popped = pop[gctx] && (count_reg != {CNT_W{1'b0}});
      wire                arrive = fetch_valid_reg && fetch_ctx_reg == gctx;
      integer             slot;

      // reference queue of this context, shifted on every pop
      always @(posedge clk) begin
        if (!rst_n || clear[gctx]) begin
          count_reg <= {CNT_W{1'b0}};
        end else begin
          count_reg <= count_reg + {{(CNT_W - 1) {1'b0}}, pushed} - {{(CNT_W - 1) {1'b0}}, popped};
          if (popped) begin
            for (slot = 0; slot < DEPTH - 1; slot = slot + 1) begin
              queue_entry[slot] <= queue_entry[slot+1];
            end
          end
          if (pushed) begin
            queue_entry[32'(count_reg)-32'(popped)] <= push_entry;
          end
        end
      end

      a_push_room :
      assert property (@(posedge clk) disable iff (!rst_n) push[gctx] |-> room[gctx]);
      a_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          count[gctx*CNT_W+:CNT_W] == count_reg && head_valid[gctx] == (count_reg != '0) &&
          room[gctx] == (count_reg != FULL));
      a_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          count_reg != '0 |-> head_entry[gctx*WIDTH+:WIDTH] == queue_entry[0]);
      a_second_ready :
      assert property (@(posedge clk) disable iff (!rst_n)
          count_reg > 1 |-> second_valid_reg[gctx] != arrive);
      // the entry that a pop, or a push into the empty queue, makes the head
      a_follow :
      assert property (@(posedge clk) disable iff (!rst_n)
          follow_entry[gctx*WIDTH+:WIDTH] == (count_reg > 1 ? queue_entry[1] : push_entry));
    end
  endgenerate

endmodule

bind jv_sched_shared_queue jv_sched_shared_queue_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_sched_shared_queue_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .clear           (clear),
    .push            (push),
    .push_entry      (push_entry),
    .pop             (pop),
    .head_valid      (head_valid),
    .head_entry      (head_entry),
    .follow_entry    (follow_entry),
    .room            (room),
    .count           (count),
    .second_valid_reg(second_valid_reg),
    .fetch_valid_reg (fetch_valid_reg),
    .fetch_ctx_reg   (fetch_ctx_reg)
);
