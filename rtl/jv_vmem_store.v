`include "jv_defs.vh"

module jv_vmem_store (
    input  wire                            clk,
    input  wire                            rst_n,
    output wire                            m_axis_store_tvalid,
    input  wire                            m_axis_store_tready,
    output wire [          `JV_HALF_W-1:0] m_axis_store_tdata,
    output wire [           `JV_CTX_W-1:0] m_axis_store_tid,
    output wire                            m_axis_store_tlast,
    input  wire                            disp_valid,
    // the store queue keeps only the context, reorder index, opcode and pa0
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          `JV_DISP_W-1:0] disp_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [           `JV_CTX_N-1:0] st_room,
    input  wire [           `JV_CTX_N-1:0] flush,
    input  wire [ `JV_CTX_N*`JV_ROB_W-1:0] rob_head,
    input  wire [           `JV_CTX_N-1:0] rob_head_valid,
    output wire                            st_rd_req,
    output wire [          `JV_PREG_W-1:0] st_rd_pd,
    output wire                            st_rd_half,
    output wire                            st_rd_aged,
    input  wire                            st_rd_gnt,
    input  wire [          `JV_HALF_W-1:0] st_rd_data,
    output wire                            st_done_valid,
    output wire [          `JV_DONE_W-1:0] st_done,
    input  wire [           `JV_CTX_N-1:0] chk_valid,
    input  wire [           `JV_CTX_N-1:0] chk_fault,
    input  wire [`JV_CTX_N*`JV_ELEM_W-1:0] chk_slot,
    output wire [           `JV_CTX_N-1:0] chk_pop,
    input  wire                            ix_req_valid,
    input  wire [           `JV_CTX_W-1:0] ix_req_ctx,
    input  wire [          `JV_PREG_W-1:0] ix_req_pd,
    input  wire                            ix_req_half,
    input  wire                            ix_req_dead,
    output wire                            ix_req_take,
    output wire                            ix_rsp_valid
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam HALF_W = `JV_HALF_W;
  localparam PREG_W = `JV_PREG_W;
  localparam ROB_W = `JV_ROB_W;
  localparam ELEM_W = `JV_ELEM_W;
  localparam LANE_W = `JV_LANE_W;
  localparam STQ_DEPTH = `JV_UQ_DEPTH;
  localparam STQ_IDX_W = $clog2(STQ_DEPTH);
  localparam STQ_PTR_W = STQ_IDX_W + 1;
  localparam STQ_N = CTX_N * STQ_DEPTH;
  localparam OUT_DEPTH = 4;
  localparam RESV_W = 3;
  localparam BEATS = 2;
  localparam AGE_LIMIT = 8;
  localparam AGE_W = 4;

  // store queues
  reg  [    STQ_N*PREG_W-1:0] stq_pd_reg;
  reg  [     STQ_N*ROB_W-1:0] stq_rob_reg;
  reg  [ CTX_N*STQ_PTR_W-1:0] stq_wptr_reg;
  reg  [ CTX_N*STQ_PTR_W-1:0] stq_wptr_next;
  reg  [ CTX_N*STQ_PTR_W-1:0] stq_rptr_reg;
  reg  [ CTX_N*STQ_PTR_W-1:0] stq_rptr_next;
  reg  [           CTX_N-1:0] stq_empty;
  reg  [           CTX_N-1:0] stq_full;
  reg  [ STQ_IDX_W+CTX_W-1:0] head_slot;
  wire [           CTX_W-1:0] disp_ctx;
  wire                        disp_store;
  reg  [ STQ_IDX_W+CTX_W-1:0] disp_slot;

  // store chains
  reg  [           CTX_N-1:0] chain_valid_reg;
  reg  [           CTX_N-1:0] chain_valid_next;
  reg  [     CTX_N*ROB_W-1:0] chain_rob_reg;
  reg  [     CTX_N*ROB_W-1:0] chain_rob_next;
  reg  [           CTX_N-1:0] chain_head_reg;
  reg  [           CTX_N-1:0] chain_head_next;
  reg  [           CTX_N-1:0] chain_live;
  reg  [           ROB_W-1:0] stq_head_rob;
  reg  [           ROB_W-1:0] chain_rob;
  reg                         chain_at_head;
  reg                         store_oldest;
  reg                         store_follows;

  // issue at the reorder head or behind an issued store
  reg  [           CTX_W-1:0] issue_rr_reg;
  reg  [           CTX_N-1:0] issue_eligible;
  reg  [           CTX_N-1:0] fault_ready;
  reg                         fault_found;
  reg  [           CTX_W-1:0] fault_ctx;
  reg                         fault_fire;
  reg  [ STQ_IDX_W+CTX_W-1:0] fault_slot;
  reg                         fault_valid_reg;
  reg  [           CTX_W-1:0] fault_ctx_reg;
  reg  [           ROB_W-1:0] fault_rob_reg;
  reg  [          ELEM_W-1:0] fault_elem_reg;
  reg  [           CTX_N-1:0] pop_vec;
  reg                         issue_found;
  reg  [           CTX_W-1:0] issue_ctx;
  reg  [           CTX_W-1:0] issue_candidate;
  reg  [ STQ_IDX_W+CTX_W-1:0] issue_slot;
  reg  [           ROB_W-1:0] issue_rob;
  reg                         issue_room;
  reg                         issue_fire;
  reg                         ix_take;

  // read request
  reg                         req_valid_reg;
  reg                         req_index_reg;
  reg                         req_dead_reg;
  reg                         req_skip;
  reg                         slot_free;
  reg                         store_want;
  reg                         pick_index;
  reg                         prefer_index_reg;
  reg                         rsp_index_reg;
  reg                         req_valid_next;
  reg  [           CTX_W-1:0] req_ctx_reg;
  reg  [          PREG_W-1:0] req_pd_reg;
  reg                         req_half_reg;
  reg  [           ROB_W-1:0] req_rob_reg;
  reg                         req_granted;
  reg                         req_advance;
  reg                         req_second;
  reg  [           AGE_W-1:0] age_reg;
  reg  [           AGE_W-1:0] age_next;

  // read data
  reg                         rsp_valid_reg;
  reg  [           CTX_W-1:0] rsp_ctx_reg;
  reg                         rsp_half_reg;
  reg  [           ROB_W-1:0] rsp_rob_reg;

  // output buffer, slot 0 drives the stream
  reg  [       OUT_DEPTH-1:0] out_valid_reg;
  reg  [       OUT_DEPTH-1:0] out_valid_next;
  reg  [ OUT_DEPTH*CTX_W-1:0] out_tid_reg;
  reg  [ OUT_DEPTH*CTX_W-1:0] out_tid_next;
  reg  [       OUT_DEPTH-1:0] out_last_reg;
  reg  [       OUT_DEPTH-1:0] out_last_next;
  reg  [OUT_DEPTH*HALF_W-1:0] out_data_reg;
  reg  [OUT_DEPTH*HALF_W-1:0] out_data_next;
  reg  [       OUT_DEPTH-1:0] shift_valid;
  reg                         out_push;
  reg                         out_pop;
  reg                         out_placed;
  reg  [          RESV_W-1:0] resv_reg;
  reg  [          RESV_W-1:0] resv_next;
  reg  [          RESV_W-1:0] resv_left;
  reg  [      `JV_DONE_W-1:0] done_bus;


  // store queues
  assign disp_ctx   = disp_bus[`JV_DISP_CTX];
  assign disp_store = disp_valid & (disp_bus[`JV_DISP_OPC] == `JV_UOPC_ST) & ~flush[disp_ctx];

  always @* begin
    disp_slot = {disp_ctx, stq_wptr_reg[disp_ctx*STQ_PTR_W+:STQ_IDX_W]};
  end

  always @(posedge clk) begin
    if (disp_store) begin
      stq_pd_reg[disp_slot*PREG_W+:PREG_W] <= disp_bus[`JV_DISP_PA0];
      stq_rob_reg[disp_slot*ROB_W+:ROB_W]  <= disp_bus[`JV_DISP_ROB];
    end
  end

  // every op ahead of an issued store is done and cannot trap, so a flush never reaches it
  always @* begin : b_stq_ptr
    integer ctx;

    stq_wptr_next = stq_wptr_reg;
    stq_rptr_next = stq_rptr_reg;
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      stq_empty[ctx] = stq_wptr_reg[ctx*STQ_PTR_W+:STQ_PTR_W] ==
          stq_rptr_reg[ctx*STQ_PTR_W+:STQ_PTR_W];
      stq_full[ctx] = (stq_wptr_reg[ctx*STQ_PTR_W+STQ_IDX_W] !=
                       stq_rptr_reg[ctx*STQ_PTR_W+STQ_IDX_W]) &&
          (stq_wptr_reg[ctx*STQ_PTR_W+:STQ_IDX_W] == stq_rptr_reg[ctx*STQ_PTR_W+:STQ_IDX_W]);

      head_slot = {ctx[CTX_W-1:0], stq_rptr_reg[ctx*STQ_PTR_W+:STQ_IDX_W]};
      stq_head_rob = stq_rob_reg[head_slot*ROB_W+:ROB_W];
      chain_rob = chain_rob_reg[ctx*ROB_W+:ROB_W];

      // the reorder index wraps, so the last issued store is forgotten once the head moves past it
      chain_at_head = rob_head_valid[ctx] & (rob_head[ctx*ROB_W+:ROB_W] == chain_rob);
      chain_live[ctx] = chain_valid_reg[ctx] & ~(chain_head_reg[ctx] & ~chain_at_head);

      store_oldest = rob_head_valid[ctx] & (rob_head[ctx*ROB_W+:ROB_W] == stq_head_rob);
      store_follows = chain_live[ctx] & (stq_head_rob == chain_rob + 1'b1);
      // a store reads only after its own clean check, and one with a faulting check
      // completes at once so that it traps when oldest
      issue_eligible[ctx] = ~stq_empty[ctx] & ~flush[ctx] & (store_oldest | store_follows) &
          chk_valid[ctx] & ~chk_fault[ctx];
      fault_ready[ctx] = ~stq_empty[ctx] & ~flush[ctx] & chk_valid[ctx] & chk_fault[ctx];

      if (flush[ctx]) begin
        stq_wptr_next[ctx*STQ_PTR_W+:STQ_PTR_W] = {STQ_PTR_W{1'b0}};
        stq_rptr_next[ctx*STQ_PTR_W+:STQ_PTR_W] = {STQ_PTR_W{1'b0}};
      end else begin
        if (disp_store && disp_ctx == ctx[CTX_W-1:0]) begin
          stq_wptr_next[ctx*STQ_PTR_W+:STQ_PTR_W] = stq_wptr_reg[ctx*STQ_PTR_W+:STQ_PTR_W] + 1'b1;
        end
        if (pop_vec[ctx]) begin
          stq_rptr_next[ctx*STQ_PTR_W+:STQ_PTR_W] = stq_rptr_reg[ctx*STQ_PTR_W+:STQ_PTR_W] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stq_wptr_reg <= {(CTX_N * STQ_PTR_W) {1'b0}};
      stq_rptr_reg <= {(CTX_N * STQ_PTR_W) {1'b0}};
    end else begin
      stq_wptr_reg <= stq_wptr_next;
      stq_rptr_reg <= stq_rptr_next;
    end
  end

  assign st_room = ~stq_full;

  // issue, round robin over contexts
  always @* begin : b_issue
    integer offset;

    issue_found = 1'b0;
    issue_ctx   = issue_rr_reg;
    for (offset = 1; offset <= CTX_N; offset = offset + 1) begin
      issue_candidate = issue_rr_reg + offset[CTX_W-1:0];
      if (!issue_found && issue_eligible[issue_candidate]) begin
        issue_found = 1'b1;
        issue_ctx   = issue_candidate;
      end
    end
    issue_slot  = {issue_ctx, stq_rptr_reg[issue_ctx*STQ_PTR_W+:STQ_IDX_W]};
    issue_rob   = stq_rob_reg[issue_slot*ROB_W+:ROB_W];

    // an index read of a flushed context takes its turn without reading
    req_skip    = req_valid_reg & req_index_reg & (req_dead_reg | flush[req_ctx_reg]);
    req_granted = req_valid_reg & (st_rd_gnt | req_skip);
    req_advance = ~req_valid_reg | req_granted;
    req_second  = req_valid_reg & ~req_index_reg & ~req_half_reg;

    // both beats of a store are reserved in the output buffer before its first read
    resv_left   = resv_reg - {{(RESV_W - 1) {1'b0}}, out_pop};
    issue_room  = resv_left <= OUT_DEPTH[RESV_W-1:0] - BEATS[RESV_W-1:0];

    // stores and index reads take turns at the request register
    slot_free   = req_advance & ~req_second;
    store_want  = issue_found & issue_room;
    pick_index  = ix_req_valid & (~store_want | prefer_index_reg);
    issue_fire  = slot_free & store_want & ~pick_index;
    ix_take     = slot_free & pick_index;

    if (req_advance) begin
      req_valid_next = req_second | issue_fire | ix_take;
    end else begin
      req_valid_next = req_valid_reg;
    end

    if (issue_fire) begin
      resv_next = resv_left + BEATS[RESV_W-1:0];
    end else begin
      resv_next = resv_left;
    end

    if (req_granted) begin
      age_next = {AGE_W{1'b0}};
    end else if (req_valid_reg && age_reg != AGE_LIMIT[AGE_W-1:0]) begin
      age_next = age_reg + 1'b1;
    end else begin
      age_next = age_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_rr_reg     <= {CTX_W{1'b0}};
      req_valid_reg    <= 1'b0;
      rsp_valid_reg    <= 1'b0;
      resv_reg         <= {RESV_W{1'b0}};
      age_reg          <= {AGE_W{1'b0}};
      prefer_index_reg <= 1'b0;
    end else begin
      if (issue_fire) begin
        issue_rr_reg <= issue_ctx;
      end
      if (issue_fire || ix_take) begin
        prefer_index_reg <= issue_fire;
      end
      req_valid_reg <= req_valid_next;
      rsp_valid_reg <= req_granted;
      resv_reg      <= resv_next;
      age_reg       <= age_next;
    end
  end

  always @(posedge clk) begin
    if (req_advance && req_second) begin
      req_half_reg <= 1'b1;
    end else if (issue_fire) begin
      req_ctx_reg   <= issue_ctx;
      req_pd_reg    <= stq_pd_reg[issue_slot*PREG_W+:PREG_W];
      req_half_reg  <= 1'b0;
      req_rob_reg   <= issue_rob;
      req_index_reg <= 1'b0;
      req_dead_reg  <= 1'b0;
    end else if (ix_take) begin
      req_ctx_reg   <= ix_req_ctx;
      req_pd_reg    <= ix_req_pd;
      req_half_reg  <= ix_req_half;
      req_index_reg <= 1'b1;
      req_dead_reg  <= ix_req_dead;
    end else if (req_skip) begin
      req_dead_reg <= 1'b1;
    end
    if (req_granted) begin
      rsp_ctx_reg   <= req_ctx_reg;
      rsp_half_reg  <= req_half_reg;
      rsp_rob_reg   <= req_rob_reg;
      rsp_index_reg <= req_index_reg;
    end
  end

  // faulting checks, lowest context first, in a cycle that leaves the done port free
  always @* begin : b_fault
    integer ctx;

    fault_found = 1'b0;
    fault_ctx   = {CTX_W{1'b0}};
    for (ctx = CTX_N - 1; ctx >= 0; ctx = ctx - 1) begin
      if (fault_ready[ctx]) begin
        fault_found = 1'b1;
        fault_ctx   = ctx[CTX_W-1:0];
      end
    end
    fault_slot = {fault_ctx, stq_rptr_reg[fault_ctx*STQ_PTR_W+:STQ_IDX_W]};
    fault_fire = fault_found & ~(req_granted & req_half_reg & ~req_index_reg);

    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      pop_vec[ctx] = (issue_fire & (issue_ctx == ctx[CTX_W-1:0])) |
          (fault_fire & (fault_ctx == ctx[CTX_W-1:0]));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_valid_reg <= 1'b0;
    end else begin
      fault_valid_reg <= fault_fire;
    end
  end

  always @(posedge clk) begin
    if (fault_fire) begin
      fault_ctx_reg  <= fault_ctx;
      fault_rob_reg  <= stq_rob_reg[fault_slot*ROB_W+:ROB_W];
      fault_elem_reg <= chk_slot[fault_ctx*ELEM_W+:ELEM_W];
    end
  end

  assign chk_pop = pop_vec;
  assign ix_req_take = ix_take;
  assign ix_rsp_valid = rsp_valid_reg & rsp_index_reg;

  // last issued store per context
  always @* begin : b_chain
    integer ctx;

    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      chain_valid_next[ctx] = chain_live[ctx];
      chain_rob_next[ctx*ROB_W+:ROB_W] = chain_rob_reg[ctx*ROB_W+:ROB_W];
      if (flush[ctx]) begin
        chain_valid_next[ctx] = 1'b0;
      end else if (issue_fire && issue_ctx == ctx[CTX_W-1:0]) begin
        chain_valid_next[ctx] = 1'b1;
        chain_rob_next[ctx*ROB_W+:ROB_W] = issue_rob;
      end
      chain_head_next[ctx] = chain_valid_next[ctx] & rob_head_valid[ctx] &
          (rob_head[ctx*ROB_W+:ROB_W] == chain_rob_next[ctx*ROB_W+:ROB_W]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      chain_valid_reg <= {CTX_N{1'b0}};
      chain_rob_reg   <= {(CTX_N * ROB_W) {1'b0}};
      chain_head_reg  <= {CTX_N{1'b0}};
    end else begin
      chain_valid_reg <= chain_valid_next;
      chain_rob_reg   <= chain_rob_next;
      chain_head_reg  <= chain_head_next;
    end
  end

  assign st_rd_req  = req_valid_reg & ~req_skip;
  assign st_rd_pd   = req_pd_reg;
  assign st_rd_half = req_half_reg;
  assign st_rd_aged = st_rd_req & (age_reg == AGE_LIMIT[AGE_W-1:0]);

  // output buffer
  always @* begin : b_out
    integer slot;

    out_push = rsp_valid_reg & ~rsp_index_reg;
    out_pop  = m_axis_store_tvalid & m_axis_store_tready;

    if (out_pop) begin
      shift_valid   = out_valid_reg >> 1;
      out_tid_next  = out_tid_reg >> CTX_W;
      out_last_next = out_last_reg >> 1;
      out_data_next = out_data_reg >> HALF_W;
    end else begin
      shift_valid   = out_valid_reg;
      out_tid_next  = out_tid_reg;
      out_last_next = out_last_reg;
      out_data_next = out_data_reg;
    end

    out_valid_next = shift_valid;
    out_placed = 1'b0;
    for (slot = 0; slot < OUT_DEPTH; slot = slot + 1) begin
      if (out_push && !out_placed && !shift_valid[slot]) begin
        out_placed                         = 1'b1;
        out_valid_next[slot]               = 1'b1;
        out_tid_next[slot*CTX_W+:CTX_W]    = rsp_ctx_reg;
        out_last_next[slot]                = rsp_half_reg;
        out_data_next[slot*HALF_W+:HALF_W] = st_rd_data;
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
    out_data_reg <= out_data_next;
  end

  assign m_axis_store_tvalid = rst_n & out_valid_reg[0];
  assign m_axis_store_tdata  = out_data_reg[0+:HALF_W];
  assign m_axis_store_tid    = out_tid_reg[0+:CTX_W];
  assign m_axis_store_tlast  = out_last_reg[0];

  // store done once its second half is captured, or with its faulting slot
  always @* begin
    done_bus = {`JV_DONE_W{1'b0}};
    if (fault_valid_reg) begin
      done_bus[`JV_DONE_CTX]  = fault_ctx_reg;
      done_bus[`JV_DONE_ROB]  = fault_rob_reg;
      done_bus[`JV_DONE_GRP]  = fault_elem_reg[ELEM_W-1];
      done_bus[`JV_DONE_EXC]  = 1'b1;
      done_bus[`JV_DONE_LANE] = fault_elem_reg[LANE_W-1:0];
    end else begin
      done_bus[`JV_DONE_CTX] = rsp_ctx_reg;
      done_bus[`JV_DONE_ROB] = rsp_rob_reg;
      done_bus[`JV_DONE_GRP] = 1'b1;
    end
  end

  // a flush of its context withdraws a fault report, as every done report of that cycle
  assign st_done_valid = (rsp_valid_reg & rsp_half_reg & ~rsp_index_reg) |
      (fault_valid_reg & ~flush[fault_ctx_reg]);
  assign st_done = done_bus;

endmodule
