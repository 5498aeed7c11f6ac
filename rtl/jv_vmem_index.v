`include "jv_defs.vh"

module jv_vmem_index (
    input  wire                           clk,
    input  wire                           rst_n,
    output wire                           m_axis_index_tvalid,
    input  wire                           m_axis_index_tready,
    output wire [         `JV_HALF_W-1:0] m_axis_index_tdata,
    output wire [          `JV_CTX_W-1:0] m_axis_index_tid,
    output wire                           m_axis_index_tlast,
    output wire                           m_axis_index_tuser,
    input  wire [          `JV_CTX_N-1:0] index_credit,
    input  wire [          `JV_CTX_N-1:0] ix_note_valid,
    input  wire [          `JV_CTX_N-1:0] ix_note_live,
    input  wire                           disp_valid,
    // the index queue keeps only the context, reorder index, index registers and size
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [         `JV_DISP_W-1:0] disp_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [          `JV_CTX_N-1:0] ix_room,
    input  wire [          `JV_CTX_N-1:0] flush,
    input  wire [`JV_CTX_N*`JV_ROB_W-1:0] rob_wait,
    input  wire [          `JV_CTX_N-1:0] rob_wait_valid,
    output wire                           ix_req_valid,
    output wire [          `JV_CTX_W-1:0] ix_req_ctx,
    output wire [         `JV_PREG_W-1:0] ix_req_pd,
    output wire                           ix_req_half,
    output wire                           ix_req_dead,
    input  wire                           ix_req_take,
    input  wire                           ix_rsp_valid,
    input  wire [         `JV_HALF_W-1:0] ix_rsp_data
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam HALF_W = `JV_HALF_W;
  localparam PREG_W = `JV_PREG_W;
  localparam ROB_W = `JV_ROB_W;
  localparam SEQ_W = `JV_LDSEQ_W;
  localparam SEQ_N = 1 << SEQ_W;
  localparam CREDIT_W = `JV_INDEX_CREDIT_W;
  localparam [CREDIT_W-1:0] CREDIT_RESET = `JV_INDEX_ROWS;
  localparam [CREDIT_W-1:0] CREDIT_VOID = 1;
  localparam [CREDIT_W-1:0] CREDIT_SINGLE = 2;
  localparam [CREDIT_W-1:0] CREDIT_PAIR = 4;
  localparam IXQ_DEPTH = 4;
  localparam IXQ_IDX_W = $clog2(IXQ_DEPTH);
  localparam IXQ_PTR_W = IXQ_IDX_W + 1;
  localparam IXQ_N = CTX_N * IXQ_DEPTH;
  localparam OUT_DEPTH = 3;
  localparam FILL_W = $clog2(OUT_DEPTH + 1);
  localparam [FILL_W-1:0] OUT_LIMIT = OUT_DEPTH;
  localparam BEAT_W = 2;

  // index order: every indexed op written owes one packet
  reg  [     CTX_N*SEQ_W-1:0] written_reg;
  reg  [     CTX_N*SEQ_W-1:0] written_next;
  reg  [     CTX_N*SEQ_W-1:0] sent_reg;
  reg  [     CTX_N*SEQ_W-1:0] sent_next;
  reg  [     CTX_N*SEQ_N-1:0] live_mask_reg;
  reg  [     CTX_N*SEQ_N-1:0] live_mask_next;
  reg  [           SEQ_N-1:0] live_set;
  reg  [           SEQ_N-1:0] live_clear;
  reg  [  CTX_N*CREDIT_W-1:0] credit_reg;
  reg  [  CTX_N*CREDIT_W-1:0] credit_next;

  // renamed indexed ops
  reg  [     IXQ_N*ROB_W-1:0] ixq_rob_reg;
  reg  [    IXQ_N*PREG_W-1:0] ixq_pb0_reg;
  reg  [    IXQ_N*PREG_W-1:0] ixq_pb1_reg;
  reg  [           IXQ_N-1:0] ixq_pair_reg;
  reg  [ CTX_N*IXQ_PTR_W-1:0] ixq_wptr_reg;
  reg  [ CTX_N*IXQ_PTR_W-1:0] ixq_wptr_next;
  reg  [ CTX_N*IXQ_PTR_W-1:0] ixq_rptr_reg;
  reg  [ CTX_N*IXQ_PTR_W-1:0] ixq_rptr_next;
  reg  [           CTX_N-1:0] ixq_empty;
  reg  [           CTX_N-1:0] ixq_full;
  wire [           CTX_W-1:0] disp_ctx;
  wire                        disp_index;
  reg  [ IXQ_IDX_W+CTX_W-1:0] disp_slot;

  // packet start, round robin over contexts
  reg  [           CTX_W-1:0] start_rr_reg;
  reg  [           CTX_N-1:0] start_void;
  reg  [           CTX_N-1:0] start_live;
  reg  [           CTX_N-1:0] start_ready;
  reg                         start_found;
  reg  [           CTX_W-1:0] start_ctx;
  reg  [           CTX_W-1:0] start_candidate;
  reg                         start_fire;
  reg                         start_is_void;
  reg  [ IXQ_IDX_W+CTX_W-1:0] head_slot;
  reg  [           SEQ_W-1:0] head_seq;
  reg  [           SEQ_N-1:0] head_live_mask;
  reg  [        CREDIT_W-1:0] head_credit;
  reg  [        CREDIT_W-1:0] need_credit;
  reg  [        CREDIT_W-1:0] start_credit;

  // packet engine, one live packet at a time
  reg                         busy_reg;
  reg  [           CTX_W-1:0] eng_ctx_reg;
  reg  [          BEAT_W-1:0] eng_last_reg;
  reg  [          BEAT_W-1:0] eng_next_reg;
  reg  [          PREG_W-1:0] eng_pb0_reg;
  reg  [          PREG_W-1:0] eng_pb1_reg;
  reg                         eng_dead_reg;
  reg  [          BEAT_W-1:0] rsp_beat_reg;
  reg  [                 1:0] pending_reg;
  reg  [                 1:0] pending_next;

  // output buffer, slot 0 drives the stream
  reg  [       OUT_DEPTH-1:0] out_valid_reg;
  reg  [       OUT_DEPTH-1:0] out_valid_next;
  reg  [ OUT_DEPTH*CTX_W-1:0] out_tid_reg;
  reg  [ OUT_DEPTH*CTX_W-1:0] out_tid_next;
  reg  [       OUT_DEPTH-1:0] out_last_reg;
  reg  [       OUT_DEPTH-1:0] out_last_next;
  reg  [       OUT_DEPTH-1:0] out_void_reg;
  reg  [       OUT_DEPTH-1:0] out_void_next;
  reg  [OUT_DEPTH*HALF_W-1:0] out_data_reg;
  reg  [OUT_DEPTH*HALF_W-1:0] out_data_next;
  reg  [       OUT_DEPTH-1:0] shift_valid;
  reg                         out_push;
  reg                         out_pop;
  reg                         out_placed;
  reg                         push_void;
  reg  [           CTX_W-1:0] push_ctx;
  reg                         push_last;
  reg  [          HALF_W-1:0] push_data;
  reg  [          FILL_W-1:0] out_fill;
  reg                         out_room;

  // packet order and credit
  always @* begin : b_order
    integer ctx;

    written_next = written_reg;
    sent_next = sent_reg;
    live_mask_next = live_mask_reg;
    credit_next = credit_reg;
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      live_set   = {SEQ_N{1'b0}};
      live_clear = {SEQ_N{1'b0}};
      if (ix_note_valid[ctx]) begin
        written_next[ctx*SEQ_W+:SEQ_W] = written_reg[ctx*SEQ_W+:SEQ_W] + 1'b1;
        live_set[written_reg[ctx*SEQ_W+:SEQ_W]] = ix_note_live[ctx];
      end
      start_credit = {CREDIT_W{1'b0}};
      if (start_fire && start_ctx == ctx[CTX_W-1:0]) begin
        sent_next[ctx*SEQ_W+:SEQ_W] = sent_reg[ctx*SEQ_W+:SEQ_W] + 1'b1;
        live_clear[sent_reg[ctx*SEQ_W+:SEQ_W]] = 1'b1;
        start_credit = need_credit;
      end
      credit_next[ctx*CREDIT_W+:CREDIT_W] = credit_reg[ctx*CREDIT_W+:CREDIT_W] - start_credit +
          {{(CREDIT_W - 1) {1'b0}}, index_credit[ctx]};

      // a flush turns every packet not yet started into a void one
      if (flush[ctx]) begin
        live_mask_next[ctx*SEQ_N+:SEQ_N] = {SEQ_N{1'b0}};
      end else begin
        live_mask_next[ctx*SEQ_N+:SEQ_N] = (live_mask_reg[ctx*SEQ_N+:SEQ_N] & ~live_clear) | live_set;
      end
    end
  end

  always @(posedge clk) begin : b_order_reg
    integer ctx;

    if (!rst_n) begin
      written_reg   <= {(CTX_N * SEQ_W) {1'b0}};
      sent_reg      <= {(CTX_N * SEQ_W) {1'b0}};
      live_mask_reg <= {(CTX_N * SEQ_N) {1'b0}};
      for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
        credit_reg[ctx*CREDIT_W+:CREDIT_W] <= CREDIT_RESET;
      end
    end else begin
      written_reg   <= written_next;
      sent_reg      <= sent_next;
      live_mask_reg <= live_mask_next;
      credit_reg    <= credit_next;
    end
  end

  // index queues
  assign disp_ctx   = disp_bus[`JV_DISP_CTX];
  assign disp_index = disp_valid & disp_bus[`JV_DISP_INDEXED] & ~flush[disp_ctx];

  always @* begin
    disp_slot = {disp_ctx, ixq_wptr_reg[disp_ctx*IXQ_PTR_W+:IXQ_IDX_W]};
  end

  always @(posedge clk) begin
    if (disp_index) begin
      ixq_rob_reg[disp_slot*ROB_W+:ROB_W]   <= disp_bus[`JV_DISP_ROB];
      ixq_pb0_reg[disp_slot*PREG_W+:PREG_W] <= disp_bus[`JV_DISP_PC0];
      ixq_pb1_reg[disp_slot*PREG_W+:PREG_W] <= disp_bus[`JV_DISP_PC1];
      ixq_pair_reg[disp_slot]               <= disp_bus[`JV_DISP_PAIR];
    end
  end

  always @* begin : b_ixq_ptr
    integer ctx;

    ixq_wptr_next = ixq_wptr_reg;
    ixq_rptr_next = ixq_rptr_reg;
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      ixq_empty[ctx] = ixq_wptr_reg[ctx*IXQ_PTR_W+:IXQ_PTR_W] ==
          ixq_rptr_reg[ctx*IXQ_PTR_W+:IXQ_PTR_W];
      ixq_full[ctx] = (ixq_wptr_reg[ctx*IXQ_PTR_W+IXQ_IDX_W] !=
                       ixq_rptr_reg[ctx*IXQ_PTR_W+IXQ_IDX_W]) &&
          (ixq_wptr_reg[ctx*IXQ_PTR_W+:IXQ_IDX_W] == ixq_rptr_reg[ctx*IXQ_PTR_W+:IXQ_IDX_W]);

      if (flush[ctx]) begin
        ixq_wptr_next[ctx*IXQ_PTR_W+:IXQ_PTR_W] = {IXQ_PTR_W{1'b0}};
        ixq_rptr_next[ctx*IXQ_PTR_W+:IXQ_PTR_W] = {IXQ_PTR_W{1'b0}};
      end else begin
        if (disp_index && disp_ctx == ctx[CTX_W-1:0]) begin
          ixq_wptr_next[ctx*IXQ_PTR_W+:IXQ_PTR_W] = ixq_wptr_reg[ctx*IXQ_PTR_W+:IXQ_PTR_W] + 1'b1;
        end
        if (start_fire && !start_is_void && start_ctx == ctx[CTX_W-1:0]) begin
          ixq_rptr_next[ctx*IXQ_PTR_W+:IXQ_PTR_W] = ixq_rptr_reg[ctx*IXQ_PTR_W+:IXQ_PTR_W] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ixq_wptr_reg <= {(CTX_N * IXQ_PTR_W) {1'b0}};
      ixq_rptr_reg <= {(CTX_N * IXQ_PTR_W) {1'b0}};
    end else begin
      ixq_wptr_reg <= ixq_wptr_next;
      ixq_rptr_reg <= ixq_rptr_next;
    end
  end

  assign ix_room = ~ixq_full;

  // a live packet starts when every older op of its context is done, so its index
  // registers are written, and its credit covers the whole packet
  always @* begin : b_start
    integer ctx;
    integer offset;

    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      head_seq = sent_reg[ctx*SEQ_W+:SEQ_W];
      head_live_mask = live_mask_reg[ctx*SEQ_N+:SEQ_N];
      head_slot = {ctx[CTX_W-1:0], ixq_rptr_reg[ctx*IXQ_PTR_W+:IXQ_IDX_W]};
      head_credit = credit_reg[ctx*CREDIT_W+:CREDIT_W];
      start_void[ctx] = (head_seq != written_reg[ctx*SEQ_W+:SEQ_W]) &
          ~head_live_mask[head_seq] & (head_credit != {CREDIT_W{1'b0}});
      start_live[ctx] = (head_seq != written_reg[ctx*SEQ_W+:SEQ_W]) &
          head_live_mask[head_seq] & ~ixq_empty[ctx] & ~flush[ctx] &
          rob_wait_valid[ctx] & (rob_wait[ctx*ROB_W+:ROB_W] == ixq_rob_reg[head_slot*ROB_W+:ROB_W]) &
          (head_credit >= (ixq_pair_reg[head_slot] ? CREDIT_PAIR : CREDIT_SINGLE));
    end

    // the engine and the read path are empty, so beats leave in the order of their packets
    start_ready = (start_void | start_live) & {CTX_N{~busy_reg & (pending_reg == 2'd0)}};

    start_found = 1'b0;
    start_ctx   = start_rr_reg;
    for (offset = 1; offset <= CTX_N; offset = offset + 1) begin
      start_candidate = start_rr_reg + offset[CTX_W-1:0];
      if (!start_found && start_ready[start_candidate]) begin
        start_found = 1'b1;
        start_ctx   = start_candidate;
      end
    end
    start_is_void = start_void[start_ctx];
    head_slot = {start_ctx, ixq_rptr_reg[start_ctx*IXQ_PTR_W+:IXQ_IDX_W]};
    if (start_is_void) begin
      need_credit = CREDIT_VOID;
    end else if (ixq_pair_reg[head_slot]) begin
      need_credit = CREDIT_PAIR;
    end else begin
      need_credit = CREDIT_SINGLE;
    end
    start_fire = start_found & (~start_is_void | out_room);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      start_rr_reg <= {CTX_W{1'b0}};
      busy_reg     <= 1'b0;
      pending_reg  <= 2'd0;
    end else begin
      if (start_fire) begin
        start_rr_reg <= start_ctx;
      end
      if (start_fire && !start_is_void) begin
        busy_reg <= 1'b1;
      end else if (ix_req_take && eng_next_reg == eng_last_reg) begin
        busy_reg <= 1'b0;
      end
      pending_reg <= pending_next;
    end
  end

  always @* begin
    pending_next = pending_reg + {1'b0, ix_req_take} - {1'b0, ix_rsp_valid};
  end

  // beats after a flush of the packet's context are sent without a read
  always @(posedge clk) begin
    if (start_fire && !start_is_void) begin
      eng_ctx_reg  <= start_ctx;
      eng_last_reg <= ixq_pair_reg[head_slot] ? 2'd3 : 2'd1;
      eng_next_reg <= 2'd0;
      eng_pb0_reg  <= ixq_pb0_reg[head_slot*PREG_W+:PREG_W];
      eng_pb1_reg  <= ixq_pb1_reg[head_slot*PREG_W+:PREG_W];
      eng_dead_reg <= 1'b0;
      rsp_beat_reg <= 2'd0;
    end else begin
      if (ix_req_take) begin
        eng_next_reg <= eng_next_reg + 1'b1;
      end
      if (busy_reg && flush[eng_ctx_reg]) begin
        eng_dead_reg <= 1'b1;
      end
      if (ix_rsp_valid) begin
        rsp_beat_reg <= rsp_beat_reg + 1'b1;
      end
    end
  end

  assign ix_req_valid = busy_reg & out_room;
  assign ix_req_ctx   = eng_ctx_reg;
  assign ix_req_pd    = eng_next_reg[1] ? eng_pb1_reg : eng_pb0_reg;
  assign ix_req_half  = eng_next_reg[0];
  assign ix_req_dead  = eng_dead_reg | flush[eng_ctx_reg];

  // output buffer; a slot is counted from the read that will fill it
  always @* begin : b_out
    integer slot;

    out_fill = {{(FILL_W - 2) {1'b0}}, pending_reg};
    for (slot = 0; slot < OUT_DEPTH; slot = slot + 1) begin
      out_fill = out_fill + {{(FILL_W - 1) {1'b0}}, out_valid_reg[slot]};
    end
    out_room  = out_fill < OUT_LIMIT;

    push_void = start_fire & start_is_void;
    out_push  = push_void | ix_rsp_valid;
    push_ctx  = push_void ? start_ctx : eng_ctx_reg;
    push_last = push_void | (rsp_beat_reg == eng_last_reg);
    push_data = push_void ? {HALF_W{1'b0}} : ix_rsp_data;
    out_pop   = m_axis_index_tvalid & m_axis_index_tready;

    if (out_pop) begin
      shift_valid   = out_valid_reg >> 1;
      out_tid_next  = out_tid_reg >> CTX_W;
      out_last_next = out_last_reg >> 1;
      out_void_next = out_void_reg >> 1;
      out_data_next = out_data_reg >> HALF_W;
    end else begin
      shift_valid   = out_valid_reg;
      out_tid_next  = out_tid_reg;
      out_last_next = out_last_reg;
      out_void_next = out_void_reg;
      out_data_next = out_data_reg;
    end

    out_valid_next = shift_valid;
    out_placed = 1'b0;
    for (slot = 0; slot < OUT_DEPTH; slot = slot + 1) begin
      if (out_push && !out_placed && !shift_valid[slot]) begin
        out_placed                         = 1'b1;
        out_valid_next[slot]               = 1'b1;
        out_tid_next[slot*CTX_W+:CTX_W]    = push_ctx;
        out_last_next[slot]                = push_last;
        out_void_next[slot]                = push_void;
        out_data_next[slot*HALF_W+:HALF_W] = push_data;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= {OUT_DEPTH{1'b0}};
    end else begin
      out_valid_reg <= out_valid_next;
    end
  end

  always @(posedge clk) begin
    out_tid_reg  <= out_tid_next;
    out_last_reg <= out_last_next;
    out_void_reg <= out_void_next;
    out_data_reg <= out_data_next;
  end

  assign m_axis_index_tvalid = rst_n & out_valid_reg[0];
  assign m_axis_index_tdata  = out_data_reg[0+:HALF_W];
  assign m_axis_index_tid    = out_tid_reg[0+:CTX_W];
  assign m_axis_index_tlast  = out_last_reg[0];
  assign m_axis_index_tuser  = out_void_reg[0];

endmodule
