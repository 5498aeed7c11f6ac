`include "jv_defs.vh"

module jv_lsu_req_miter (
    input wire                              clk,
    input wire                              rst_n,
    input wire [             `JV_CTX_N-1:0] req_wr_en,
    input wire [   `JV_CTX_N*`JV_OPC_W-1:0] req_opcode,
    input wire [   `JV_CTX_N*`JV_TAG_W-1:0] req_tag,
    input wire [    `JV_CTX_N*`JV_VA_W-1:0] req_base,
    input wire [`JV_CTX_N*`JV_STRIDE_W-1:0] req_stride,
    input wire [  `JV_CTX_N*`JV_MARK_W-1:0] req_mark,
    input wire [             `JV_CTX_N-1:0] trap_valid,
    input wire [             `JV_CTX_N-1:0] trap_ack,
    input wire [             `JV_CTX_N-1:0] head_pop
);

  localparam CTX_N = `JV_CTX_N;
  localparam REQ_W = `JV_REQ_W;
  localparam DEPTH = `JV_LSU_REQ_DEPTH;
  localparam PTR_W = $clog2(`JV_LSU_REQ_DEPTH);
  localparam CNT_W = `JV_LSU_REQ_CNT_W;
  localparam OUT_W = 9 * CTX_N;

  wire [CTX_N*REQ_W-1:0] head_ref;
  wire [CTX_N*REQ_W-1:0] head_mut;
  wire [      OUT_W-1:0] out_ref;
  wire [      OUT_W-1:0] out_mut;

  jv_lsu_req u_ref (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_wr_en    (req_wr_en),
      .req_opcode   (req_opcode),
      .req_tag      (req_tag),
      .req_base     (req_base),
      .req_stride   (req_stride),
      .req_mark     (req_mark),
      .req_afull    (out_ref[0*CTX_N+:CTX_N]),
      .req_full     (out_ref[1*CTX_N+:CTX_N]),
      .trap_valid   (trap_valid),
      .trap_ack     (trap_ack),
      .kill         (out_ref[2*CTX_N+:CTX_N]),
      .head_valid   (out_ref[3*CTX_N+:CTX_N]),
      .head_req     (head_ref),
      .head_pop     (head_pop),
      .index_wr     (out_ref[4*CTX_N+:CTX_N]),
      .index_wr_word(out_ref[5*CTX_N+:CTX_N]),
      .index_wr_live(out_ref[6*CTX_N+:CTX_N]),
      .err_overflow (out_ref[7*CTX_N+:CTX_N]),
      .req_idle     (out_ref[8*CTX_N+:CTX_N])
  );

  jv_lsu_req_mutant u_mut (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_wr_en    (req_wr_en),
      .req_opcode   (req_opcode),
      .req_tag      (req_tag),
      .req_base     (req_base),
      .req_stride   (req_stride),
      .req_mark     (req_mark),
      .req_afull    (out_mut[0*CTX_N+:CTX_N]),
      .req_full     (out_mut[1*CTX_N+:CTX_N]),
      .trap_valid   (trap_valid),
      .trap_ack     (trap_ack),
      .kill         (out_mut[2*CTX_N+:CTX_N]),
      .head_valid   (out_mut[3*CTX_N+:CTX_N]),
      .head_req     (head_mut),
      .head_pop     (head_pop),
      .index_wr     (out_mut[4*CTX_N+:CTX_N]),
      .index_wr_word(out_mut[5*CTX_N+:CTX_N]),
      .index_wr_live(out_mut[6*CTX_N+:CTX_N]),
      .err_overflow (out_mut[7*CTX_N+:CTX_N]),
      .req_idle     (out_mut[8*CTX_N+:CTX_N])
  );

  // the solver starts from this value, and the harness is never synthesized
  reg init_reg = 1'b1;

  always @(posedge clk) init_reg <= 1'b0;

  always @* begin
    if (init_reg) assume (!rst_n);
  end

  // every output agrees, the head wherever it is valid, and so does the control state,
  // which makes the property inductive
  integer c;

  always @* begin
    if (!init_reg) begin
      assert (out_ref == out_mut);
      assert (u_ref.count_reg == u_mut.count_reg);
      assert (u_ref.wr_ptr_reg == u_mut.wr_ptr_reg);
      assert (u_ref.rd_ptr_reg == u_mut.rd_ptr_reg);
      assert (u_ref.live_reg == u_mut.live_reg);
      assert (u_ref.trap_seen_reg == u_mut.trap_seen_reg);
      assert (u_ref.trap_ack_seen_reg == u_mut.trap_ack_seen_reg);
      for (c = 0; c < CTX_N; c = c + 1) begin
        if (out_ref[3*CTX_N+c]) assert (head_ref[c*REQ_W+:REQ_W] == head_mut[c*REQ_W+:REQ_W]);
      end
    end
  end

  // stored entries agree wherever they are inside the queue
  genvar gc;
  genvar gi;
  generate
    for (gc = 0; gc < CTX_N; gc = gc + 1) begin : g_ctx
      wire [CNT_W-1:0] count = u_ref.count_reg[gc*CNT_W+:CNT_W];
      wire [PTR_W-1:0] rd_ptr = u_ref.rd_ptr_reg[gc*PTR_W+:PTR_W];
      wire [PTR_W-1:0] wr_ptr = u_ref.wr_ptr_reg[gc*PTR_W+:PTR_W];

      always @* begin
        if (!init_reg) begin
          assert (count <= DEPTH);
          assert (wr_ptr == rd_ptr + count[PTR_W-1:0]);
        end
      end

      for (gi = 0; gi < DEPTH; gi = gi + 1) begin : g_slot
        wire [PTR_W-1:0] offset = gi[PTR_W-1:0] - rd_ptr;
        wire in_queue = {1'b0, offset} < count;

        always @* begin
          if (!init_reg && in_queue) begin
            assert (u_ref.g_ctx[gc].entry_reg[gi] == u_mut.g_ctx[gc].entry_reg[gi]);
          end
        end
      end
    end
  endgenerate

endmodule
