`include "jv_defs.vh"

module jv_issue (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [            `JV_CTX_N-1:0] issue_wr_en,
    input  wire [   `JV_CTX_N*`JV_OP_W-1:0] issue_op,
    output wire [            `JV_CTX_N-1:0] issue_afull,
    output wire [ `JV_CTX_N*`JV_MARK_W-1:0] issue_mark,
    input  wire [   `JV_CTX_N*`JV_RM_W-1:0] csr_rm,
    input  wire [            `JV_CTX_N-1:0] csr_trap_en,
    input  wire [            `JV_CTX_N-1:0] trap_valid,
    input  wire [            `JV_CTX_N-1:0] trap_ack,
    input  wire [            `JV_CTX_N-1:0] flush,
    output wire [            `JV_CTX_N-1:0] iq_valid,
    output wire [  `JV_CTX_N*`JV_UOP_W-1:0] iq_uop,
    input  wire [            `JV_CTX_N-1:0] iq_pop,
    output wire [            `JV_CTX_N-1:0] ld_note_valid,
    output wire [`JV_CTX_N*`JV_LDSEQ_W-1:0] ld_note_seq,
    output wire [            `JV_CTX_N-1:0] ld_note_live,
    output wire [            `JV_CTX_N-1:0] st_note_valid,
    output wire [            `JV_CTX_N-1:0] st_note_live,
    output wire [            `JV_CTX_N-1:0] ix_note_valid,
    output wire [            `JV_CTX_N-1:0] ix_note_live,
    output wire [            `JV_CTX_N-1:0] ev_accept,
    output wire [            `JV_CTX_N-1:0] ev_discard,
    output wire [            `JV_CTX_N-1:0] ev_afull,
    output wire [            `JV_CTX_N-1:0] err_overflow
);

  localparam CTX_N = `JV_CTX_N;
  localparam OP_W = `JV_OP_W;
  localparam UOP_W = `JV_UOP_W;
  localparam RM_W = `JV_RM_W;
  localparam DEPTH = `JV_IQ_DEPTH;
  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = `JV_IQ_CNT_W;
  localparam LDSEQ_W = `JV_LDSEQ_W;
  localparam [CNT_W-1:0] FULL_COUNT = DEPTH;
  localparam [CNT_W-1:0] AFULL_COUNT = DEPTH - `JV_IQ_AFULL_FREE;

  // per-context state, flattened so the checker can bind to it
  reg     [  CTX_N*CNT_W-1:0] count_reg;
  reg     [  CTX_N*CNT_W-1:0] count_next;
  reg     [  CTX_N*PTR_W-1:0] wr_ptr_reg;
  reg     [  CTX_N*PTR_W-1:0] wr_ptr_next;
  reg     [  CTX_N*PTR_W-1:0] rd_ptr_reg;
  reg     [  CTX_N*PTR_W-1:0] rd_ptr_next;
  reg     [CTX_N*LDSEQ_W-1:0] ld_seq_reg;
  reg     [CTX_N*LDSEQ_W-1:0] ld_seq_next;
  reg     [        CTX_N-1:0] trap_hold_reg;
  reg     [        CTX_N-1:0] trap_hold_next;

  // write classification
  wire    [        CTX_N-1:0] write;
  wire    [        CTX_N-1:0] trapped;
  wire    [        CTX_N-1:0] full;
  wire    [        CTX_N-1:0] accept;
  wire    [        CTX_N-1:0] op_illegal;
  wire    [        CTX_N-1:0] discard;
  wire    [        CTX_N-1:0] drop;
  wire    [        CTX_N-1:0] is_load;
  wire    [        CTX_N-1:0] is_store;
  wire    [        CTX_N-1:0] is_indexed;
  wire    [        CTX_N-1:0] is_pair;
  wire    [        CTX_N-1:0] pop;

  integer                     ctx;

  genvar c;
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_ctx
      wire [      OP_W-1:0] op = issue_op[c*OP_W+:OP_W];
      wire [ `JV_OPC_W-1:0] opcode = op[`JV_OP_OPC];
      wire [      RM_W-1:0] rm_field = op[`JV_OP_RM];
      wire [`JV_AREG_W-1:0] vd = op[`JV_OP_VD];
      wire [`JV_AREG_W-1:0] va = op[`JV_OP_VA];
      wire                  vb_odd = op[`JV_OP_VB_LSB];
      wire [`JV_AREG_W-1:0] vc = op[`JV_OP_VC];
      wire [     CNT_W-1:0] count = count_reg[c*CNT_W+:CNT_W];
      wire                  mem_ext;
      wire [`JV_UOPC_W-1:0] uopc;
      reg  [`JV_MARK_W-1:0] mark;
      wire                  fmaw;
      wire                  pair_odd;
      wire                  rm_reserved;
      wire                  illegal;
      reg  [     UOP_W-1:0] uop;
      reg  [     UOP_W-1:0] entry_reg                         [0:DEPTH-1];

      // decode; strided and indexed ops run as ld and st in the vector unit
      assign mem_ext = (opcode[`JV_OPC_W-1:`JV_OPC_MEM_BIT] == 2'b01);
      assign is_load[c] = (opcode == `JV_OPC_LD) || (mem_ext && !opcode[`JV_OPC_STORE_BIT]);
      assign is_store[c] = (opcode == `JV_OPC_ST) || (mem_ext && opcode[`JV_OPC_STORE_BIT]);
      assign is_indexed[c] = mem_ext && opcode[`JV_OPC_INDEXED_BIT];
      assign is_pair[c] = is_indexed[c] && !opcode[`JV_OPC_WORD_BIT];
      assign uopc = !mem_ext ? opcode[`JV_UOPC_W-1:0] :
          opcode[`JV_OPC_STORE_BIT] ? `JV_UOPC_ST : `JV_UOPC_LD;

      assign fmaw = (opcode == `JV_OPC_FMAW_VV) || (opcode == `JV_OPC_FMAW_VF);
      assign pair_odd = (fmaw && (vd[0] || vc[0])) ||
          ((opcode == `JV_OPC_CVT_N) && va[0]) ||
          ((opcode == `JV_OPC_CVT_W) && vd[0]) || (is_pair[c] && vb_odd);
      assign rm_reserved = (rm_field > `JV_RM_RMM) && (rm_field != `JV_RM_DYN);
      assign illegal = opcode[`JV_OPC_W-1] || rm_reserved || pair_odd;
      assign op_illegal[c] = illegal;

      // dyn and the trap enable come from the configuration of the write cycle
      always @* begin
        uop                  = {UOP_W{1'b0}};
        uop[`JV_UOP_OPC]     = uopc;
        uop[`JV_UOP_ILLEGAL] = illegal;
        uop[`JV_UOP_RM]      = (rm_field == `JV_RM_DYN) ? csr_rm[c*RM_W+:RM_W] : rm_field;
        uop[`JV_UOP_TRAP_EN] = csr_trap_en[c];
        uop[`JV_UOP_VD]      = vd;
        uop[`JV_UOP_VA]      = va;
        uop[`JV_UOP_VB]      = op[`JV_OP_VB];
        uop[`JV_UOP_VC]      = vc;
        uop[`JV_UOP_SCALAR]  = op[`JV_OP_SCALAR];
        uop[`JV_UOP_TAG]     = op[`JV_OP_TAG];
        uop[`JV_UOP_LDSEQ]   = ld_seq_reg[c*LDSEQ_W+:LDSEQ_W];
        uop[`JV_UOP_INDEXED] = is_indexed[c];
        uop[`JV_UOP_PAIR]    = is_pair[c];
      end

      // classification
      assign write[c] = issue_wr_en[c] && rst_n;
      assign trapped[c] = flush[c] || trap_valid[c] || trap_hold_reg[c];
      assign full[c] = count == FULL_COUNT;
      assign discard[c] = write[c] && trapped[c];
      assign drop[c] = write[c] && !trapped[c] && full[c];
      assign accept[c] = write[c] && !trapped[c] && !full[c];
      assign pop[c] = iq_pop[c] && iq_valid[c];

      // queue storage
      always @(posedge clk) begin
        if (accept[c]) begin
          entry_reg[wr_ptr_reg[c*PTR_W+:PTR_W]] <= uop;
        end
      end

      assign iq_uop[c*UOP_W+:UOP_W] = entry_reg[rd_ptr_reg[c*PTR_W+:PTR_W]];
      assign iq_valid[c] = rst_n && (count != {CNT_W{1'b0}});
      assign issue_afull[c] = !rst_n || (count >= AFULL_COUNT) || trapped[c];

      // write-cycle mark for the load-store unit
      always @* begin
        if (discard[c]) begin
          mark = `JV_MARK_DISCARDED;
        end else if (drop[c]) begin
          mark = `JV_MARK_DROPPED;
        end else if (illegal) begin
          mark = `JV_MARK_ILLEGAL;
        end else begin
          mark = `JV_MARK_TAKEN;
        end
      end

      assign issue_mark[c*`JV_MARK_W+:`JV_MARK_W] = mark;
    end
  endgenerate

  // queue control
  always @* begin
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      count_next[ctx*CNT_W+:CNT_W] = count_reg[ctx*CNT_W+:CNT_W] +
          {{(CNT_W - 1) {1'b0}}, accept[ctx]} - {{(CNT_W - 1) {1'b0}}, pop[ctx]};
      wr_ptr_next[ctx*PTR_W+:PTR_W] = wr_ptr_reg[ctx*PTR_W+:PTR_W] +
          {{(PTR_W - 1) {1'b0}}, accept[ctx]};
      rd_ptr_next[ctx*PTR_W+:PTR_W] = rd_ptr_reg[ctx*PTR_W+:PTR_W] +
          {{(PTR_W - 1) {1'b0}}, pop[ctx]};

      // a flush empties the queue, including an op accepted the cycle before
      if (flush[ctx]) begin
        count_next[ctx*CNT_W+:CNT_W]  = {CNT_W{1'b0}};
        wr_ptr_next[ctx*PTR_W+:PTR_W] = {PTR_W{1'b0}};
        rd_ptr_next[ctx*PTR_W+:PTR_W] = {PTR_W{1'b0}};
      end

      // every ld written takes a number, whatever becomes of it
      ld_seq_next[ctx*LDSEQ_W+:LDSEQ_W] = ld_seq_reg[ctx*LDSEQ_W+:LDSEQ_W] +
          {{(LDSEQ_W - 1) {1'b0}}, ld_note_valid[ctx]};

      // held from the flush to the end of the ack cycle, so afull and the
      // discard window never depend on how long rename keeps trap_valid high
      trap_hold_next[ctx] = (trap_hold_reg[ctx] || flush[ctx]) &&
          !(trap_valid[ctx] && trap_ack[ctx]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg     <= {(CTX_N * CNT_W) {1'b0}};
      wr_ptr_reg    <= {(CTX_N * PTR_W) {1'b0}};
      rd_ptr_reg    <= {(CTX_N * PTR_W) {1'b0}};
      ld_seq_reg    <= {(CTX_N * LDSEQ_W) {1'b0}};
      trap_hold_reg <= {CTX_N{1'b0}};
    end else begin
      count_reg     <= count_next;
      wr_ptr_reg    <= wr_ptr_next;
      rd_ptr_reg    <= rd_ptr_next;
      ld_seq_reg    <= ld_seq_next;
      trap_hold_reg <= trap_hold_next;
    end
  end

  // load order notes
  assign ld_note_valid = write & is_load;
  assign ld_note_seq   = ld_seq_reg;
  // an illegal load is never dispatched, so its beats are dropped at its own position
  assign ld_note_live  = ld_note_valid & accept & ~op_illegal;

  // store check and index packet positions, as for loads
  assign st_note_valid = write & is_store;
  assign st_note_live  = st_note_valid & accept & ~op_illegal;
  assign ix_note_valid = write & is_indexed;
  assign ix_note_live  = ix_note_valid & accept & ~op_illegal;

  // events
  assign ev_accept     = accept;
  assign ev_discard    = discard;
  assign err_overflow  = drop;
  assign ev_afull      = issue_afull & {CTX_N{rst_n}};

endmodule
