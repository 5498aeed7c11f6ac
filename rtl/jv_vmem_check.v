`include "jv_defs.vh"

module jv_vmem_check (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            s_axis_check_tvalid,
    output wire                            s_axis_check_tready,
    input  wire [         `JV_CHECK_W-1:0] s_axis_check_tdata,
    input  wire [           `JV_CTX_W-1:0] s_axis_check_tid,
    input  wire [           `JV_CTX_N-1:0] st_note_valid,
    input  wire [           `JV_CTX_N-1:0] st_note_live,
    input  wire [           `JV_CTX_N-1:0] flush,
    output wire [           `JV_CTX_N-1:0] chk_valid,
    output wire [           `JV_CTX_N-1:0] chk_fault,
    output wire [`JV_CTX_N*`JV_ELEM_W-1:0] chk_slot,
    input  wire [           `JV_CTX_N-1:0] chk_pop,
    output wire [           `JV_CTX_N-1:0] err_chkproto
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam CHECK_W = `JV_CHECK_W;
  localparam ELEM_W = `JV_ELEM_W;
  localparam SEQ_W = `JV_LDSEQ_W;
  localparam SEQ_N = 1 << SEQ_W;
  localparam HOLD_DEPTH = `JV_STORE_PEND_N;
  localparam HOLD_IDX_W = $clog2(HOLD_DEPTH);
  localparam HOLD_PTR_W = HOLD_IDX_W + 1;
  // the pointers wrap at a power of two, so each context owns that many entries
  localparam HOLD_N = CTX_N << HOLD_IDX_W;
  localparam ENTRY_W = 1 + ELEM_W;

  // check at the port
  wire                        in_valid;
  wire [           CTX_W-1:0] in_ctx;
  wire [         CHECK_W-1:0] in_mask;

  // store order
  reg  [     CTX_N*SEQ_W-1:0] written_reg;
  reg  [     CTX_N*SEQ_W-1:0] written_next;
  reg  [     CTX_N*SEQ_W-1:0] arrive_reg;
  reg  [     CTX_N*SEQ_W-1:0] arrive_next;
  reg  [     CTX_N*SEQ_N-1:0] live_mask_reg;
  reg  [     CTX_N*SEQ_N-1:0] live_mask_next;
  reg  [           SEQ_N-1:0] live_set;
  reg  [           SEQ_N-1:0] live_clear;
  reg  [           CTX_N-1:0] err_chkproto_reg;
  reg  [           CTX_N-1:0] err_chkproto_next;
  reg  [           SEQ_W-1:0] in_seq;
  reg                         in_waiting;
  reg                         in_live;
  reg                         in_take;
  reg                         in_fault;
  reg  [          ELEM_W-1:0] in_slot;

  // held checks of live stores
  reg  [  HOLD_N*ENTRY_W-1:0] hold_reg;
  reg  [CTX_N*HOLD_PTR_W-1:0] hold_wptr_reg;
  reg  [CTX_N*HOLD_PTR_W-1:0] hold_wptr_next;
  reg  [CTX_N*HOLD_PTR_W-1:0] hold_rptr_reg;
  reg  [CTX_N*HOLD_PTR_W-1:0] hold_rptr_next;
  reg  [           CTX_N-1:0] hold_empty;
  reg  [           CTX_N-1:0] hold_full;
  reg  [HOLD_IDX_W+CTX_W-1:0] hold_wr_slot;
  reg  [HOLD_IDX_W+CTX_W-1:0] hold_rd_slot;
  reg  [         ENTRY_W-1:0] hold_head;
  reg  [           CTX_N-1:0] head_valid;
  reg  [           CTX_N-1:0] head_fault;
  reg  [    CTX_N*ELEM_W-1:0] head_slot;

  // the stream is always ready, and a check is placed in its arrival cycle, so that a store
  // whose check comes the cycle after its write may issue as early as without checks
  assign s_axis_check_tready = rst_n;
  assign in_valid = s_axis_check_tvalid & rst_n;
  assign in_ctx = s_axis_check_tid;
  assign in_mask = s_axis_check_tdata;

  // position, liveness and lowest faulting slot
  always @* begin : b_in
    integer slot;

    in_seq = arrive_reg[in_ctx*SEQ_W+:SEQ_W];
    in_waiting = in_seq != written_reg[in_ctx*SEQ_W+:SEQ_W];
    in_live = live_mask_reg[in_ctx*SEQ_N+in_seq] & ~flush[in_ctx];
    in_take = in_valid & in_waiting;
    in_fault = |in_mask;
    in_slot = {ELEM_W{1'b0}};
    for (slot = CHECK_W - 1; slot >= 0; slot = slot - 1) begin
      if (in_mask[slot]) in_slot = slot[ELEM_W-1:0];
    end
  end

  always @* begin : b_order
    integer ctx;

    written_next = written_reg;
    arrive_next = arrive_reg;
    live_mask_next = live_mask_reg;
    err_chkproto_next = {CTX_N{1'b0}};
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      live_set   = {SEQ_N{1'b0}};
      live_clear = {SEQ_N{1'b0}};
      if (st_note_valid[ctx]) begin
        written_next[ctx*SEQ_W+:SEQ_W] = written_reg[ctx*SEQ_W+:SEQ_W] + 1'b1;
        live_set[written_reg[ctx*SEQ_W+:SEQ_W]] = st_note_live[ctx];
      end
      if (in_valid && in_ctx == ctx[CTX_W-1:0]) begin
        if (in_waiting) begin
          arrive_next[ctx*SEQ_W+:SEQ_W] = arrive_reg[ctx*SEQ_W+:SEQ_W] + 1'b1;
          live_clear[in_seq] = 1'b1;
        end else begin
          err_chkproto_next[ctx] = 1'b1;
        end
      end

      // a note in the flush cycle belongs to a discarded op
      if (flush[ctx]) begin
        live_mask_next[ctx*SEQ_N+:SEQ_N] = {SEQ_N{1'b0}};
      end else begin
        live_mask_next[ctx*SEQ_N+:SEQ_N] = (live_mask_reg[ctx*SEQ_N+:SEQ_N] & ~live_clear) | live_set;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg      <= {(CTX_N * SEQ_W) {1'b0}};
      arrive_reg       <= {(CTX_N * SEQ_W) {1'b0}};
      live_mask_reg    <= {(CTX_N * SEQ_N) {1'b0}};
      err_chkproto_reg <= {CTX_N{1'b0}};
    end else begin
      written_reg      <= written_next;
      arrive_reg       <= arrive_next;
      live_mask_reg    <= live_mask_next;
      err_chkproto_reg <= err_chkproto_next;
    end
  end

  assign err_chkproto = err_chkproto_reg;

  // hold queues
  always @* begin
    hold_wr_slot = {in_ctx, hold_wptr_reg[in_ctx*HOLD_PTR_W+:HOLD_IDX_W]};
  end

  always @(posedge clk) begin
    if (in_take && in_live && !hold_full[in_ctx]) begin
      hold_reg[hold_wr_slot*ENTRY_W+:ENTRY_W] <= {in_slot, in_fault};
    end
  end

  always @* begin : b_hold
    integer ctx;

    hold_wptr_next = hold_wptr_reg;
    hold_rptr_next = hold_rptr_reg;
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      hold_empty[ctx] = hold_wptr_reg[ctx*HOLD_PTR_W+:HOLD_PTR_W] ==
          hold_rptr_reg[ctx*HOLD_PTR_W+:HOLD_PTR_W];
      hold_full[ctx] = (hold_wptr_reg[ctx*HOLD_PTR_W+HOLD_IDX_W] !=
                        hold_rptr_reg[ctx*HOLD_PTR_W+HOLD_IDX_W]) &&
          (hold_wptr_reg[ctx*HOLD_PTR_W+:HOLD_IDX_W] == hold_rptr_reg[ctx*HOLD_PTR_W+:HOLD_IDX_W]);

      hold_rd_slot = {ctx[CTX_W-1:0], hold_rptr_reg[ctx*HOLD_PTR_W+:HOLD_IDX_W]};
      hold_head = hold_reg[hold_rd_slot*ENTRY_W+:ENTRY_W];
      head_valid[ctx] = ~hold_empty[ctx];
      head_fault[ctx] = hold_head[0];
      head_slot[ctx*ELEM_W+:ELEM_W] = hold_head[ENTRY_W-1:1];

      if (flush[ctx]) begin
        hold_wptr_next[ctx*HOLD_PTR_W+:HOLD_PTR_W] = {HOLD_PTR_W{1'b0}};
        hold_rptr_next[ctx*HOLD_PTR_W+:HOLD_PTR_W] = {HOLD_PTR_W{1'b0}};
      end else begin
        if (in_take && in_live && !hold_full[ctx] && in_ctx == ctx[CTX_W-1:0]) begin
          hold_wptr_next[ctx*HOLD_PTR_W+:HOLD_PTR_W] =
              hold_wptr_reg[ctx*HOLD_PTR_W+:HOLD_PTR_W] + 1'b1;
        end
        if (chk_pop[ctx] && !hold_empty[ctx]) begin
          hold_rptr_next[ctx*HOLD_PTR_W+:HOLD_PTR_W] =
              hold_rptr_reg[ctx*HOLD_PTR_W+:HOLD_PTR_W] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_wptr_reg <= {(CTX_N * HOLD_PTR_W) {1'b0}};
      hold_rptr_reg <= {(CTX_N * HOLD_PTR_W) {1'b0}};
    end else begin
      hold_wptr_reg <= hold_wptr_next;
      hold_rptr_reg <= hold_rptr_next;
    end
  end

  assign chk_valid = head_valid;
  assign chk_fault = head_fault;
  assign chk_slot  = head_slot;

endmodule
