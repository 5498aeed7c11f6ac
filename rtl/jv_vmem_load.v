`include "jv_defs.vh"

module jv_vmem_load (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             s_axis_load_tvalid,
    output wire                             s_axis_load_tready,
    input  wire [           `JV_HALF_W-1:0] s_axis_load_tdata,
    input  wire [            `JV_CTX_W-1:0] s_axis_load_tid,
    input  wire                             s_axis_load_tlast,
    input  wire [           `JV_LANE_N-1:0] s_axis_load_tuser,
    input  wire [            `JV_CTX_N-1:0] ld_note_valid,
    input  wire [`JV_CTX_N*`JV_LDSEQ_W-1:0] ld_note_seq,
    input  wire [            `JV_CTX_N-1:0] ld_note_live,
    input  wire                             disp_valid,
    // the load queue keeps only the context, reorder index, opcode and pd0
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           `JV_DISP_W-1:0] disp_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [            `JV_CTX_N-1:0] ld_room,
    input  wire [            `JV_CTX_N-1:0] flush,
    output wire                             ld_wr_req,
    output wire [           `JV_PREG_W-1:0] ld_wr_pd,
    output wire                             ld_wr_half,
    output wire [           `JV_HALF_W-1:0] ld_wr_data,
    output wire                             ld_wr_aged,
    input  wire                             ld_wr_gnt,
    output wire                             ld_done_valid,
    output wire [           `JV_DONE_W-1:0] ld_done,
    output wire [            `JV_CTX_N-1:0] err_ldproto
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam HALF_W = `JV_HALF_W;
  localparam LANE_N = `JV_LANE_N;
  localparam LANE_W = `JV_LANE_W;
  localparam PREG_W = `JV_PREG_W;
  localparam ROB_W = `JV_ROB_W;
  localparam SEQ_W = `JV_LDSEQ_W;
  localparam SEQ_N = 1 << SEQ_W;
  localparam ARRIVE_W = SEQ_W + 1;
  localparam LAND_DEPTH = `JV_LAND_DEPTH;
  localparam LAND_IDX_W = $clog2(LAND_DEPTH);
  localparam LAND_PTR_W = LAND_IDX_W + 1;
  localparam LAND_ADDR_W = CTX_W + LAND_IDX_W;
  localparam LAND_N = CTX_N * LAND_DEPTH;
  localparam LDQ_DEPTH = `JV_UQ_DEPTH;
  localparam LDQ_IDX_W = $clog2(LDQ_DEPTH);
  localparam LDQ_PTR_W = LDQ_IDX_W + 1;
  localparam LDQ_N = CTX_N * LDQ_DEPTH;
  localparam OUT_DEPTH = 3;
  localparam OUT_FILL_W = $clog2(OUT_DEPTH + 1);
  localparam AGE_LIMIT = 8;
  localparam AGE_W = 4;

  // skid stage
  reg                         head_valid_reg;
  reg                         head_valid_next;
  reg  [          HALF_W-1:0] head_data_reg;
  reg  [           CTX_W-1:0] head_ctx_reg;
  reg                         head_last_reg;
  reg  [          LANE_N-1:0] head_user_reg;
  reg                         skid_valid_reg;
  reg                         skid_valid_next;
  reg  [          HALF_W-1:0] skid_data_reg;
  reg  [           CTX_W-1:0] skid_ctx_reg;
  reg                         skid_last_reg;
  reg  [          LANE_N-1:0] skid_user_reg;
  reg                         head_load;
  wire                        in_fire;

  // load order
  reg  [  CTX_N*ARRIVE_W-1:0] arrive_count_reg;
  reg  [  CTX_N*ARRIVE_W-1:0] arrive_count_next;
  reg  [     CTX_N*SEQ_N-1:0] live_mask_reg;
  reg  [     CTX_N*SEQ_N-1:0] live_mask_next;
  reg  [           SEQ_N-1:0] live_set;
  reg  [           SEQ_N-1:0] live_clear;
  reg  [           CTX_N-1:0] err_ldproto_reg;
  reg  [           CTX_N-1:0] err_ldproto_next;
  reg  [           SEQ_W-1:0] head_seq;
  reg                         head_beat;
  reg                         head_live;
  reg                         head_pop;
  reg                         head_fault;
  reg  [          LANE_W-1:0] head_lane;

  // landing area
  reg  [CTX_N*LAND_PTR_W-1:0] land_wptr_reg;
  reg  [CTX_N*LAND_PTR_W-1:0] land_wptr_next;
  reg  [CTX_N*LAND_PTR_W-1:0] land_rptr_reg;
  reg  [CTX_N*LAND_PTR_W-1:0] land_rptr_next;
  reg  [           CTX_N-1:0] land_empty;
  reg  [           CTX_N-1:0] land_full;
  reg  [          LAND_N-1:0] land_fault_reg;
  reg  [   LAND_N*LANE_W-1:0] land_lane_reg;
  reg                         land_wr_en;
  reg  [     LAND_ADDR_W-1:0] land_wr_addr;
  reg  [     LAND_ADDR_W-1:0] land_rd_addr;
  wire [          HALF_W-1:0] land_rd_data;

  // load queues
  reg  [    LDQ_N*PREG_W-1:0] ldq_pd_reg;
  reg  [     LDQ_N*ROB_W-1:0] ldq_rob_reg;
  reg  [ CTX_N*LDQ_PTR_W-1:0] ldq_wptr_reg;
  reg  [ CTX_N*LDQ_PTR_W-1:0] ldq_wptr_next;
  reg  [ CTX_N*LDQ_PTR_W-1:0] ldq_rptr_reg;
  reg  [ CTX_N*LDQ_PTR_W-1:0] ldq_rptr_next;
  reg  [           CTX_N-1:0] ldq_half_reg;
  reg  [           CTX_N-1:0] ldq_half_next;
  reg  [           CTX_N-1:0] ldq_empty;
  reg  [           CTX_N-1:0] ldq_full;
  wire [           CTX_W-1:0] disp_ctx;
  wire                        disp_load;
  reg  [ LDQ_IDX_W+CTX_W-1:0] disp_slot;

  // landing read
  reg  [           CTX_W-1:0] read_rr_reg;
  reg  [           CTX_N-1:0] read_eligible;
  reg                         read_found;
  reg  [           CTX_W-1:0] read_ctx;
  reg  [           CTX_W-1:0] read_candidate;
  reg                         read_room;
  reg                         read_fire;
  reg  [ LDQ_IDX_W+CTX_W-1:0] read_slot;
  reg                         inflight_valid_reg;
  reg  [           CTX_W-1:0] inflight_ctx_reg;
  reg  [          PREG_W-1:0] inflight_pd_reg;
  reg                         inflight_half_reg;
  reg  [           ROB_W-1:0] inflight_rob_reg;
  reg                         inflight_fault_reg;
  reg  [          LANE_W-1:0] inflight_lane_reg;

  // write request buffer, slot 0 is the request
  reg  [       OUT_DEPTH-1:0] out_valid_reg;
  reg  [       OUT_DEPTH-1:0] out_valid_next;
  reg  [       OUT_DEPTH-1:0] out_flushing;
  reg  [       OUT_DEPTH-1:0] out_keep;
  reg  [      OUT_FILL_W-1:0] out_fill;
  reg  [ OUT_DEPTH*CTX_W-1:0] out_ctx_reg;
  reg  [ OUT_DEPTH*CTX_W-1:0] out_ctx_next;
  reg  [OUT_DEPTH*PREG_W-1:0] out_pd_reg;
  reg  [OUT_DEPTH*PREG_W-1:0] out_pd_next;
  reg  [       OUT_DEPTH-1:0] out_half_reg;
  reg  [       OUT_DEPTH-1:0] out_half_next;
  reg  [ OUT_DEPTH*ROB_W-1:0] out_rob_reg;
  reg  [ OUT_DEPTH*ROB_W-1:0] out_rob_next;
  reg  [       OUT_DEPTH-1:0] out_fault_reg;
  reg  [       OUT_DEPTH-1:0] out_fault_next;
  reg  [OUT_DEPTH*LANE_W-1:0] out_lane_reg;
  reg  [OUT_DEPTH*LANE_W-1:0] out_lane_next;
  reg  [OUT_DEPTH*HALF_W-1:0] out_data_reg;
  reg  [OUT_DEPTH*HALF_W-1:0] out_data_next;
  reg                         out_push;
  reg                         out_pop;
  reg                         out_placed;
  reg  [           AGE_W-1:0] age_reg;
  reg  [           AGE_W-1:0] age_next;
  reg  [      `JV_DONE_W-1:0] done_bus;

  // stream input
  assign in_fire = s_axis_load_tvalid & s_axis_load_tready;
  assign s_axis_load_tready = rst_n & ~skid_valid_reg;

  always @* begin : b_head
    integer slot;

    head_seq = arrive_count_reg[head_ctx_reg*ARRIVE_W+1+:SEQ_W];
    head_beat = arrive_count_reg[head_ctx_reg*ARRIVE_W];
    head_live = live_mask_reg[head_ctx_reg*SEQ_N+head_seq] & ~flush[head_ctx_reg];
    head_pop = head_valid_reg & (~head_live | ~land_full[head_ctx_reg]);
    land_wr_en = head_pop & head_live;
    land_wr_addr = {head_ctx_reg, land_wptr_reg[head_ctx_reg*LAND_PTR_W+:LAND_IDX_W]};

    head_fault = |head_user_reg;
    head_lane = {LANE_W{1'b0}};
    for (slot = LANE_N - 1; slot >= 0; slot = slot - 1) begin
      if (head_user_reg[slot]) begin
        head_lane = slot[LANE_W-1:0];
      end
    end
  end

  always @* begin
    head_load = ~head_valid_reg | head_pop;
    head_valid_next = head_valid_reg;
    skid_valid_next = skid_valid_reg;
    if (head_load) begin
      head_valid_next = skid_valid_reg | in_fire;
      skid_valid_next = 1'b0;
    end else if (in_fire) begin
      skid_valid_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else begin
      head_valid_reg <= head_valid_next;
      skid_valid_reg <= skid_valid_next;
    end
  end

  always @(posedge clk) begin
    if (head_load) begin
      if (skid_valid_reg) begin
        head_data_reg <= skid_data_reg;
        head_ctx_reg  <= skid_ctx_reg;
        head_last_reg <= skid_last_reg;
        head_user_reg <= skid_user_reg;
      end else begin
        head_data_reg <= s_axis_load_tdata;
        head_ctx_reg  <= s_axis_load_tid;
        head_last_reg <= s_axis_load_tlast;
        head_user_reg <= s_axis_load_tuser;
      end
    end
    if (!head_load && in_fire) begin
      skid_data_reg <= s_axis_load_tdata;
      skid_ctx_reg  <= s_axis_load_tid;
      skid_last_reg <= s_axis_load_tlast;
      skid_user_reg <= s_axis_load_tuser;
    end
  end

  // arrival count and live masks
  always @* begin : b_arrive
    integer ctx;

    arrive_count_next = arrive_count_reg;
    live_mask_next = live_mask_reg;
    err_ldproto_next = {CTX_N{1'b0}};
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      live_set   = {SEQ_N{1'b0}};
      live_clear = {SEQ_N{1'b0}};
      if (ld_note_valid[ctx] && ld_note_live[ctx]) begin
        live_set[ld_note_seq[ctx*SEQ_W+:SEQ_W]] = 1'b1;
      end
      if (head_pop && head_ctx_reg == ctx[CTX_W-1:0]) begin
        arrive_count_next[ctx*ARRIVE_W+:ARRIVE_W] = arrive_count_reg[ctx*ARRIVE_W+:ARRIVE_W] + 1'b1;
        err_ldproto_next[ctx] = head_last_reg ^ head_beat;
        live_clear[head_seq] = head_beat;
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
      arrive_count_reg <= {(CTX_N * ARRIVE_W) {1'b0}};
      live_mask_reg    <= {(CTX_N * SEQ_N) {1'b0}};
      err_ldproto_reg  <= {CTX_N{1'b0}};
    end else begin
      arrive_count_reg <= arrive_count_next;
      live_mask_reg    <= live_mask_next;
      err_ldproto_reg  <= err_ldproto_next;
    end
  end

  assign err_ldproto = err_ldproto_reg;

  // landing ram, sixteen beats per context
  jv_ram_1r1w #(
      .DEPTH(LAND_N),
      .WIDTH(HALF_W)
  ) u_land (
      .clk    (clk),
      .rd_en  (read_fire),
      .rd_addr(land_rd_addr),
      .rd_data(land_rd_data),
      .wr_en  (land_wr_en),
      .wr_addr(land_wr_addr),
      .wr_data(head_data_reg)
  );

  always @(posedge clk) begin
    if (land_wr_en) begin
      land_fault_reg[land_wr_addr] <= head_fault;
      land_lane_reg[land_wr_addr*LANE_W+:LANE_W] <= head_lane;
    end
  end

  // full comes from the registers, so a landing slot is never read and written in one cycle
  always @* begin : b_land_ptr
    integer ctx;

    land_wptr_next = land_wptr_reg;
    land_rptr_next = land_rptr_reg;
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      land_empty[ctx] = land_wptr_reg[ctx*LAND_PTR_W+:LAND_PTR_W] ==
          land_rptr_reg[ctx*LAND_PTR_W+:LAND_PTR_W];
      land_full[ctx] = (land_wptr_reg[ctx*LAND_PTR_W+LAND_IDX_W] !=
                        land_rptr_reg[ctx*LAND_PTR_W+LAND_IDX_W]) &&
          (land_wptr_reg[ctx*LAND_PTR_W+:LAND_IDX_W] == land_rptr_reg[ctx*LAND_PTR_W+:LAND_IDX_W]);

      if (flush[ctx]) begin
        land_wptr_next[ctx*LAND_PTR_W+:LAND_PTR_W] = {LAND_PTR_W{1'b0}};
        land_rptr_next[ctx*LAND_PTR_W+:LAND_PTR_W] = {LAND_PTR_W{1'b0}};
      end else begin
        if (land_wr_en && head_ctx_reg == ctx[CTX_W-1:0]) begin
          land_wptr_next[ctx*LAND_PTR_W+:LAND_PTR_W] =
              land_wptr_reg[ctx*LAND_PTR_W+:LAND_PTR_W] + 1'b1;
        end
        if (read_fire && read_ctx == ctx[CTX_W-1:0]) begin
          land_rptr_next[ctx*LAND_PTR_W+:LAND_PTR_W] =
              land_rptr_reg[ctx*LAND_PTR_W+:LAND_PTR_W] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      land_wptr_reg <= {(CTX_N * LAND_PTR_W) {1'b0}};
      land_rptr_reg <= {(CTX_N * LAND_PTR_W) {1'b0}};
    end else begin
      land_wptr_reg <= land_wptr_next;
      land_rptr_reg <= land_rptr_next;
    end
  end

  // load queues
  assign disp_ctx  = disp_bus[`JV_DISP_CTX];
  assign disp_load = disp_valid & (disp_bus[`JV_DISP_OPC] == `JV_UOPC_LD) & ~flush[disp_ctx];

  always @* begin
    disp_slot = {disp_ctx, ldq_wptr_reg[disp_ctx*LDQ_PTR_W+:LDQ_IDX_W]};
  end

  always @(posedge clk) begin
    if (disp_load) begin
      ldq_pd_reg[disp_slot*PREG_W+:PREG_W] <= disp_bus[`JV_DISP_PD0];
      ldq_rob_reg[disp_slot*ROB_W+:ROB_W]  <= disp_bus[`JV_DISP_ROB];
    end
  end

  always @* begin : b_ldq_ptr
    integer ctx;

    ldq_wptr_next = ldq_wptr_reg;
    ldq_rptr_next = ldq_rptr_reg;
    ldq_half_next = ldq_half_reg;
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      ldq_empty[ctx] = ldq_wptr_reg[ctx*LDQ_PTR_W+:LDQ_PTR_W] ==
          ldq_rptr_reg[ctx*LDQ_PTR_W+:LDQ_PTR_W];
      ldq_full[ctx] = (ldq_wptr_reg[ctx*LDQ_PTR_W+LDQ_IDX_W] !=
                       ldq_rptr_reg[ctx*LDQ_PTR_W+LDQ_IDX_W]) &&
          (ldq_wptr_reg[ctx*LDQ_PTR_W+:LDQ_IDX_W] == ldq_rptr_reg[ctx*LDQ_PTR_W+:LDQ_IDX_W]);

      if (flush[ctx]) begin
        ldq_wptr_next[ctx*LDQ_PTR_W+:LDQ_PTR_W] = {LDQ_PTR_W{1'b0}};
        ldq_rptr_next[ctx*LDQ_PTR_W+:LDQ_PTR_W] = {LDQ_PTR_W{1'b0}};
        ldq_half_next[ctx] = 1'b0;
      end else begin
        if (disp_load && disp_ctx == ctx[CTX_W-1:0]) begin
          ldq_wptr_next[ctx*LDQ_PTR_W+:LDQ_PTR_W] = ldq_wptr_reg[ctx*LDQ_PTR_W+:LDQ_PTR_W] + 1'b1;
        end
        if (read_fire && read_ctx == ctx[CTX_W-1:0]) begin
          ldq_half_next[ctx] = ~ldq_half_reg[ctx];
          if (ldq_half_reg[ctx]) begin
            ldq_rptr_next[ctx*LDQ_PTR_W+:LDQ_PTR_W] = ldq_rptr_reg[ctx*LDQ_PTR_W+:LDQ_PTR_W] + 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ldq_wptr_reg <= {(CTX_N * LDQ_PTR_W) {1'b0}};
      ldq_rptr_reg <= {(CTX_N * LDQ_PTR_W) {1'b0}};
      ldq_half_reg <= {CTX_N{1'b0}};
    end else begin
      ldq_wptr_reg <= ldq_wptr_next;
      ldq_rptr_reg <= ldq_rptr_next;
      ldq_half_reg <= ldq_half_next;
    end
  end

  assign ld_room = ~ldq_full;

  // landing read, round robin over contexts
  // a flushing context takes no read, so the read slot of its flush cycle goes to another context
  always @* begin : b_read
    integer offset;
    integer slot;

    read_eligible = ~ldq_empty & ~land_empty & ~flush;

    read_found = 1'b0;
    read_ctx = read_rr_reg;
    for (offset = 1; offset <= CTX_N; offset = offset + 1) begin
      read_candidate = read_rr_reg + offset[CTX_W-1:0];
      if (!read_found && read_eligible[read_candidate]) begin
        read_found = 1'b1;
        read_ctx   = read_candidate;
      end
    end

    // the request buffer must hold every read in flight without waiting for a grant
    if (inflight_valid_reg) begin
      read_room = ~out_valid_reg[OUT_DEPTH-2];
    end else begin
      read_room = ~out_valid_reg[OUT_DEPTH-1];
    end

    // an entry that a flush removes in this cycle already counts as room
    for (slot = 0; slot < OUT_DEPTH; slot = slot + 1) begin
      out_flushing[slot] = out_valid_reg[slot] & flush[out_ctx_reg[slot*CTX_W+:CTX_W]];
    end
    read_fire = read_found & (read_room | (|out_flushing) |
        (inflight_valid_reg & flush[inflight_ctx_reg]));

    land_rd_addr = {read_ctx, land_rptr_reg[read_ctx*LAND_PTR_W+:LAND_IDX_W]};
    read_slot = {read_ctx, ldq_rptr_reg[read_ctx*LDQ_PTR_W+:LDQ_IDX_W]};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_rr_reg        <= {CTX_W{1'b0}};
      inflight_valid_reg <= 1'b0;
    end else begin
      if (read_fire) begin
        read_rr_reg <= read_ctx;
      end
      inflight_valid_reg <= read_fire;
    end
  end

  always @(posedge clk) begin
    if (read_fire) begin
      inflight_ctx_reg   <= read_ctx;
      inflight_pd_reg    <= ldq_pd_reg[read_slot*PREG_W+:PREG_W];
      inflight_half_reg  <= ldq_half_reg[read_ctx];
      inflight_rob_reg   <= ldq_rob_reg[read_slot*ROB_W+:ROB_W];
      inflight_fault_reg <= land_fault_reg[land_rd_addr];
      inflight_lane_reg  <= land_lane_reg[land_rd_addr*LANE_W+:LANE_W];
    end
  end

  // write request buffer
  assign ld_wr_req = out_valid_reg[0] & ~out_flushing[0];

  // the granted entry and every entry of a flushing context leave together, and the rest
  // close up, so no dead entry is left to take a write cycle from another context
  always @* begin : b_out
    integer slot;

    out_push       = inflight_valid_reg & ~flush[inflight_ctx_reg];
    out_pop        = out_valid_reg[0] & (~ld_wr_req | ld_wr_gnt);
    out_keep       = out_valid_reg & ~out_flushing;
    out_keep[0]    = out_keep[0] & ~ld_wr_gnt;

    out_valid_next = {OUT_DEPTH{1'b0}};
    out_ctx_next   = out_ctx_reg;
    out_pd_next    = out_pd_reg;
    out_half_next  = out_half_reg;
    out_rob_next   = out_rob_reg;
    out_fault_next = out_fault_reg;
    out_lane_next  = out_lane_reg;
    out_data_next  = out_data_reg;
    out_fill       = {OUT_FILL_W{1'b0}};
    for (slot = 0; slot < OUT_DEPTH; slot = slot + 1) begin
      if (out_keep[slot]) begin
        out_valid_next[out_fill]               = 1'b1;
        out_ctx_next[out_fill*CTX_W+:CTX_W]    = out_ctx_reg[slot*CTX_W+:CTX_W];
        out_pd_next[out_fill*PREG_W+:PREG_W]   = out_pd_reg[slot*PREG_W+:PREG_W];
        out_half_next[out_fill]                = out_half_reg[slot];
        out_rob_next[out_fill*ROB_W+:ROB_W]    = out_rob_reg[slot*ROB_W+:ROB_W];
        out_fault_next[out_fill]               = out_fault_reg[slot];
        out_lane_next[out_fill*LANE_W+:LANE_W] = out_lane_reg[slot*LANE_W+:LANE_W];
        out_data_next[out_fill*HALF_W+:HALF_W] = out_data_reg[slot*HALF_W+:HALF_W];
        out_fill                               = out_fill + 1'b1;
      end
    end

    out_placed = out_push && out_fill != OUT_DEPTH[OUT_FILL_W-1:0];
    if (out_placed) begin
      out_valid_next[out_fill]               = 1'b1;
      out_ctx_next[out_fill*CTX_W+:CTX_W]    = inflight_ctx_reg;
      out_pd_next[out_fill*PREG_W+:PREG_W]   = inflight_pd_reg;
      out_half_next[out_fill]                = inflight_half_reg;
      out_rob_next[out_fill*ROB_W+:ROB_W]    = inflight_rob_reg;
      out_fault_next[out_fill]               = inflight_fault_reg;
      out_lane_next[out_fill*LANE_W+:LANE_W] = inflight_lane_reg;
      out_data_next[out_fill*HALF_W+:HALF_W] = land_rd_data;
    end

    if (out_pop) begin
      age_next = {AGE_W{1'b0}};
    end else if (ld_wr_req && age_reg != AGE_LIMIT[AGE_W-1:0]) begin
      age_next = age_reg + 1'b1;
    end else begin
      age_next = age_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= {OUT_DEPTH{1'b0}};
      age_reg       <= {AGE_W{1'b0}};
    end else begin
      out_valid_reg <= out_valid_next;
      age_reg       <= age_next;
    end
  end

  always @(posedge clk) begin
    out_ctx_reg   <= out_ctx_next;
    out_pd_reg    <= out_pd_next;
    out_half_reg  <= out_half_next;
    out_rob_reg   <= out_rob_next;
    out_fault_reg <= out_fault_next;
    out_lane_reg  <= out_lane_next;
    out_data_reg  <= out_data_next;
  end

  assign ld_wr_pd   = out_pd_reg[0+:PREG_W];
  assign ld_wr_half = out_half_reg[0];
  assign ld_wr_data = out_data_reg[0+:HALF_W];
  assign ld_wr_aged = ld_wr_req & (age_reg == AGE_LIMIT[AGE_W-1:0]);

  // done report in the write cycle
  always @* begin
    done_bus = {`JV_DONE_W{1'b0}};
    done_bus[`JV_DONE_CTX] = out_ctx_reg[0+:CTX_W];
    done_bus[`JV_DONE_ROB] = out_rob_reg[0+:ROB_W];
    done_bus[`JV_DONE_GRP] = out_half_reg[0];
    done_bus[`JV_DONE_EXC] = out_fault_reg[0];
    done_bus[`JV_DONE_LANE] = out_lane_reg[0+:LANE_W];
  end

  assign ld_done_valid = ld_wr_req & ld_wr_gnt;
  assign ld_done       = done_bus;

endmodule
