`include "jv_defs.vh"

module jv_issue_miter (
    input wire                          clk,
    input wire                          rst_n,
    input wire [         `JV_CTX_N-1:0] issue_wr_en,
    input wire [`JV_CTX_N*`JV_OP_W-1:0] issue_op,
    input wire [`JV_CTX_N*`JV_RM_W-1:0] csr_rm,
    input wire [         `JV_CTX_N-1:0] csr_trap_en,
    input wire [         `JV_CTX_N-1:0] trap_valid,
    input wire [         `JV_CTX_N-1:0] trap_ack,
    input wire [         `JV_CTX_N-1:0] flush,
    input wire [         `JV_CTX_N-1:0] iq_pop
);

  localparam CTX_N = `JV_CTX_N;
  localparam UOP_W = `JV_UOP_W;
  localparam LDSEQ_W = `JV_LDSEQ_W;
  localparam MARK_W = `JV_MARK_W;
  localparam SEQ_LSB = 11 * CTX_N;
  localparam MARK_LSB = SEQ_LSB + CTX_N * LDSEQ_W;
  localparam OUT_W = MARK_LSB + CTX_N * MARK_W;

  wire [CTX_N*UOP_W-1:0] uop_ref;
  wire [CTX_N*UOP_W-1:0] uop_mut;
  wire [      OUT_W-1:0] out_ref;
  wire [      OUT_W-1:0] out_mut;
  wire [      CTX_N-1:0] valid_ref;

  jv_issue u_ref (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue_wr_en  (issue_wr_en),
      .issue_op     (issue_op),
      .issue_afull  (out_ref[0*CTX_N+:CTX_N]),
      .issue_mark   (out_ref[MARK_LSB+:CTX_N*MARK_W]),
      .csr_rm       (csr_rm),
      .csr_trap_en  (csr_trap_en),
      .trap_valid   (trap_valid),
      .trap_ack     (trap_ack),
      .flush        (flush),
      .iq_valid     (valid_ref),
      .iq_uop       (uop_ref),
      .iq_pop       (iq_pop),
      .ld_note_valid(out_ref[1*CTX_N+:CTX_N]),
      .ld_note_seq  (out_ref[SEQ_LSB+:CTX_N*LDSEQ_W]),
      .ld_note_live (out_ref[2*CTX_N+:CTX_N]),
      .st_note_valid(out_ref[7*CTX_N+:CTX_N]),
      .st_note_live (out_ref[8*CTX_N+:CTX_N]),
      .ix_note_valid(out_ref[9*CTX_N+:CTX_N]),
      .ix_note_live (out_ref[10*CTX_N+:CTX_N]),
      .ev_accept    (out_ref[3*CTX_N+:CTX_N]),
      .ev_discard   (out_ref[4*CTX_N+:CTX_N]),
      .ev_afull     (out_ref[5*CTX_N+:CTX_N]),
      .err_overflow (out_ref[6*CTX_N+:CTX_N])
  );

  jv_issue_mutant u_mut (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue_wr_en  (issue_wr_en),
      .issue_op     (issue_op),
      .issue_afull  (out_mut[0*CTX_N+:CTX_N]),
      .issue_mark   (out_mut[MARK_LSB+:CTX_N*MARK_W]),
      .csr_rm       (csr_rm),
      .csr_trap_en  (csr_trap_en),
      .trap_valid   (trap_valid),
      .trap_ack     (trap_ack),
      .flush        (flush),
      .iq_valid     (),
      .iq_uop       (uop_mut),
      .iq_pop       (iq_pop),
      .ld_note_valid(out_mut[1*CTX_N+:CTX_N]),
      .ld_note_seq  (out_mut[SEQ_LSB+:CTX_N*LDSEQ_W]),
      .ld_note_live (out_mut[2*CTX_N+:CTX_N]),
      .st_note_valid(out_mut[7*CTX_N+:CTX_N]),
      .st_note_live (out_mut[8*CTX_N+:CTX_N]),
      .ix_note_valid(out_mut[9*CTX_N+:CTX_N]),
      .ix_note_live (out_mut[10*CTX_N+:CTX_N]),
      .ev_accept    (out_mut[3*CTX_N+:CTX_N]),
      .ev_discard   (out_mut[4*CTX_N+:CTX_N]),
      .ev_afull     (out_mut[5*CTX_N+:CTX_N]),
      .err_overflow (out_mut[6*CTX_N+:CTX_N])
  );

  // the solver starts from this value, and the harness is never synthesized
  reg             init_reg = 1'b1;
  reg [CTX_N-1:0] trap_valid_reg;
  reg [CTX_N-1:0] trap_ack_reg;

  always @(posedge clk) begin
    init_reg       <= 1'b0;
    trap_valid_reg <= trap_valid;
    trap_ack_reg   <= trap_ack;
  end

  // rename raises trap_valid with flush and holds it until the ack cycle
  integer c;

  always @* begin
    if (init_reg) assume (!rst_n);
    for (c = 0; c < CTX_N; c = c + 1) begin
      if (!rst_n) assume (!flush[c] && !trap_valid[c]);
      if (flush[c]) assume (trap_valid[c]);
      if (!init_reg && trap_valid[c] && !trap_valid_reg[c]) assume (flush[c]);
      if (!init_reg && rst_n && trap_valid_reg[c] && !trap_ack_reg[c])
        assume (trap_valid[c] && !flush[c]);
      if (!init_reg && trap_valid_reg[c] && trap_ack_reg[c]) assume (!trap_valid[c] || flush[c]);
    end
  end

  // every output of the two copies agrees, queue heads wherever they are valid, and the
  // control state agrees too, which makes the property inductive
  integer k;

  always @* begin
    if (!init_reg) begin
      assert (out_ref == out_mut);
      assert (u_ref.count_reg == u_mut.count_reg);
      assert (u_ref.wr_ptr_reg == u_mut.wr_ptr_reg);
      assert (u_ref.rd_ptr_reg == u_mut.rd_ptr_reg);
      assert (u_ref.ld_seq_reg == u_mut.ld_seq_reg);
      assert (u_ref.trap_hold_reg == u_mut.trap_hold_reg);
      for (k = 0; k < CTX_N; k = k + 1) begin
        assert (!trap_valid[k] || flush[k] || u_ref.trap_hold_reg[k]);
        // a trap not acked last cycle is still held, which the step needs to keep trap_valid covered
        assert (!trap_valid_reg[k] || trap_ack_reg[k] || u_ref.trap_hold_reg[k]);
        if (valid_ref[k]) assert (uop_ref[k*UOP_W+:UOP_W] == uop_mut[k*UOP_W+:UOP_W]);
      end
    end
  end

  // stored entries agree wherever they are inside the queue
  localparam DEPTH = `JV_IQ_DEPTH;
  localparam PTR_W = $clog2(`JV_IQ_DEPTH);
  localparam CNT_W = `JV_IQ_CNT_W;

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
        wire [PTR_W-1:0] offset = gi[PTR_W-1:0] - u_ref.rd_ptr_reg[gc*PTR_W+:PTR_W];
        wire in_queue = {1'b0, offset} < u_ref.count_reg[gc*CNT_W+:CNT_W];

        always @* begin
          if (!init_reg && in_queue) begin
            assert (u_ref.g_ctx[gc].entry_reg[gi] == u_mut.g_ctx[gc].entry_reg[gi]);
          end
        end
      end
    end
  endgenerate

endmodule
