`include "jv_defs.vh"

// the twins of several units share this file
/* verilator lint_off DECLFILENAME */

module jv_issue_twin (
    input wire                             clk,
    input wire                             rst_n,
    input wire [            `JV_CTX_N-1:0] issue_wr_en,
    input wire [   `JV_CTX_N*`JV_OP_W-1:0] issue_op,
    input wire [            `JV_CTX_N-1:0] issue_afull,
    input wire [   `JV_CTX_N*`JV_RM_W-1:0] csr_rm,
    input wire [            `JV_CTX_N-1:0] csr_trap_en,
    input wire [            `JV_CTX_N-1:0] trap_valid,
    input wire [            `JV_CTX_N-1:0] trap_ack,
    input wire [            `JV_CTX_N-1:0] flush,
    input wire [            `JV_CTX_N-1:0] iq_valid,
    input wire [  `JV_CTX_N*`JV_UOP_W-1:0] iq_uop,
    input wire [            `JV_CTX_N-1:0] iq_pop,
    input wire [            `JV_CTX_N-1:0] ld_note_valid,
    input wire [`JV_CTX_N*`JV_LDSEQ_W-1:0] ld_note_seq,
    input wire [            `JV_CTX_N-1:0] ld_note_live,
    input wire [            `JV_CTX_N-1:0] ev_accept,
    input wire [            `JV_CTX_N-1:0] ev_discard,
    input wire [            `JV_CTX_N-1:0] err_overflow
);

  localparam CTX_N = `JV_CTX_N;
  localparam OP_W = `JV_OP_W;
  localparam UOP_W = `JV_UOP_W;
  localparam RM_W = `JV_RM_W;
  localparam CNT_W = `JV_IQ_CNT_W;
  localparam LDSEQ_W = `JV_LDSEQ_W;
  localparam DEPTH_N = `JV_IQ_DEPTH;
  localparam [CNT_W-1:0] DEPTH = `JV_IQ_DEPTH;
  localparam [CNT_W-1:0] AFULL_COUNT = `JV_IQ_DEPTH - `JV_IQ_AFULL_FREE;

  genvar c;
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_ctx
      wire    [      OP_W-1:0] op = issue_op[c*OP_W+:OP_W];
      wire    [ `JV_OPC_W-1:0] opcode = op[`JV_OP_OPC];
      wire    [      RM_W-1:0] rm_field = op[`JV_OP_RM];
      // a pair base is checked on its low bit only
      /* verilator lint_off UNUSEDSIGNAL */
      wire    [`JV_AREG_W-1:0] vd = op[`JV_OP_VD];
      wire    [`JV_AREG_W-1:0] va = op[`JV_OP_VA];
      wire    [`JV_AREG_W-1:0] vb = op[`JV_OP_VB];
      wire    [`JV_AREG_W-1:0] vc = op[`JV_OP_VC];
      /* verilator lint_on UNUSEDSIGNAL */
      wire                     write = rst_n && issue_wr_en[c];
      wire                     mem_ext = opcode >= 5'd8 && opcode <= 5'd15;
      wire                     is_load = opcode == `JV_OPC_LD || (mem_ext && !opcode[1]);
      wire                     is_pair = mem_ext && opcode[2] && !opcode[0];
      wire                     pair_odd;
      wire                     illegal;
      wire                     accepted;
      wire                     popped;
      wire    [     UOP_W-1:0] head_uop = iq_uop[c*UOP_W+:UOP_W];
      reg     [     CNT_W-1:0] count_reg;
      reg     [   LDSEQ_W-1:0] seq_reg;
      reg                      trap_valid_reg;
      reg                      trap_ack_reg;
      reg     [     UOP_W-1:0] uop;
      reg     [     UOP_W-1:0] mask;
      reg     [     UOP_W-1:0] queue_uop                         [0:DEPTH_N-1];
      reg     [     UOP_W-1:0] queue_mask                        [0:DEPTH_N-1];
      integer                  slot;

      // op word decode from the opcode table
      assign pair_odd = (((opcode == `JV_OPC_FMAW_VV) || (opcode == `JV_OPC_FMAW_VF)) &&
                         (vd[0] || vc[0])) || ((opcode == `JV_OPC_CVT_N) && va[0]) ||
          ((opcode == `JV_OPC_CVT_W) && vd[0]) || (is_pair && vb[0]);
      assign illegal = (opcode >= 5'd16) || (rm_field == 3'd5) || (rm_field == 3'd6) || pair_odd;

      always @* begin
        uop                  = {UOP_W{1'b0}};
        uop[`JV_UOP_OPC]     = !mem_ext ? opcode[2:0] : opcode[1] ? `JV_UOPC_ST : `JV_UOPC_LD;
        uop[`JV_UOP_ILLEGAL] = illegal;
        uop[`JV_UOP_RM]      = (rm_field == `JV_RM_DYN) ? csr_rm[c*RM_W+:RM_W] : rm_field;
        uop[`JV_UOP_TRAP_EN] = csr_trap_en[c];
        uop[`JV_UOP_VD]      = op[`JV_OP_VD];
        uop[`JV_UOP_VA]      = op[`JV_OP_VA];
        uop[`JV_UOP_VB]      = op[`JV_OP_VB];
        uop[`JV_UOP_VC]      = op[`JV_OP_VC];
        uop[`JV_UOP_SCALAR]  = op[`JV_OP_SCALAR];
        uop[`JV_UOP_TAG]     = op[`JV_OP_TAG];
        uop[`JV_UOP_LDSEQ]   = seq_reg;
        uop[`JV_UOP_INDEXED] = mem_ext && opcode[2];
        uop[`JV_UOP_PAIR]    = is_pair;
        mask                 = {UOP_W{1'b1}};
        if (!is_load) mask[`JV_UOP_LDSEQ] = {LDSEQ_W{1'b0}};
      end

      // reference queue, shifted on every pop
      assign accepted = write && !trap_valid[c] && (count_reg != DEPTH);
      assign popped   = rst_n && iq_pop[c] && (count_reg != {CNT_W{1'b0}});

      always @(posedge clk) begin
        trap_valid_reg <= rst_n && trap_valid[c];
        trap_ack_reg   <= trap_ack[c];
        if (!rst_n || flush[c]) begin
          count_reg <= {CNT_W{1'b0}};
        end else begin
          count_reg <= count_reg + {{(CNT_W - 1) {1'b0}}, accepted} -
              {{(CNT_W - 1) {1'b0}}, popped};
          if (popped) begin
            for (slot = 0; slot < DEPTH_N - 1; slot = slot + 1) begin
              queue_uop[slot]  <= queue_uop[slot+1];
              queue_mask[slot] <= queue_mask[slot+1];
            end
          end
          if (accepted) begin
            queue_uop[32'(count_reg)-32'(popped)]  <= uop & mask;
            queue_mask[32'(count_reg)-32'(popped)] <= mask;
          end
        end
        if (!rst_n) begin
          seq_reg <= {LDSEQ_W{1'b0}};
        end else begin
          seq_reg <= seq_reg + {{(LDSEQ_W - 1) {1'b0}}, write && is_load};
        end
      end

      // the CSR and rename sides, as the formal proof assumes them
      a_env_rm :
      assert property (@(posedge clk) disable iff (!rst_n) csr_rm[c*RM_W+:RM_W] <= `JV_RM_RMM);
      a_env_flush_trap :
      assert property (@(posedge clk) disable iff (!rst_n) flush[c] |-> trap_valid[c]);
      a_env_trap_rise :
      assert property (@(posedge clk) disable iff (!rst_n)
          trap_valid[c] && !trap_valid_reg |-> flush[c]);
      a_env_trap_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          trap_valid_reg && !trap_ack_reg |-> trap_valid[c] && !flush[c]);
      a_env_trap_fall :
      assert property (@(posedge clk) disable iff (!rst_n)
          trap_valid_reg && trap_ack_reg |-> !trap_valid[c] || flush[c]);

      // port behaviour against the reference
      a_valid :
      assert property (@(posedge clk) disable iff (!rst_n) iq_valid[c] == (count_reg != '0));
      a_accept :
      assert property (@(posedge clk) disable iff (!rst_n) ev_accept[c] == accepted);
      a_discard :
      assert property (@(posedge clk) disable iff (!rst_n)
          ev_discard[c] == (write && trap_valid[c]));
      a_drop :
      assert property (@(posedge clk) disable iff (!rst_n)
          err_overflow[c] == (write && !trap_valid[c] && count_reg == DEPTH));
      a_afull :
      assert property (@(posedge clk) disable iff (!rst_n)
          issue_afull[c] == (count_reg >= AFULL_COUNT || trap_valid[c]));
      a_trap_empty :
      assert property (@(posedge clk) disable iff (!rst_n)
          trap_valid[c] && !flush[c] |-> count_reg == '0);
      a_note :
      assert property (@(posedge clk) disable iff (!rst_n)
          ld_note_valid[c] == (write && is_load) &&
          (!ld_note_valid[c] || ld_note_seq[c*LDSEQ_W+:LDSEQ_W] == seq_reg) &&
          ld_note_live[c] == (write && is_load && accepted && !illegal));
      a_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          iq_valid[c] && count_reg != '0 |-> (head_uop & queue_mask[0]) == queue_uop[0]);
    end
  endgenerate

endmodule

module jv_sched_queue_twin #(
    parameter WIDTH = 64,
    parameter DEPTH = `JV_UQ_DEPTH
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   clear,
    input wire                   push,
    input wire [      WIDTH-1:0] push_entry,
    input wire                   pop,
    input wire                   head_valid,
    input wire [      WIDTH-1:0] head_entry,
    input wire                   room,
    input wire [$clog2(DEPTH):0] count
);

  localparam CNT_W = $clog2(DEPTH) + 1;
  localparam [CNT_W-1:0] FULL = DEPTH;

  reg     [CNT_W-1:0] count_reg;
  reg     [WIDTH-1:0] queue_entry                                  [0:DEPTH-1];
  wire                pushed = push && !clear;
  wire                popped = pop && (count_reg != {CNT_W{1'b0}});
  integer             slot;

  // reference queue, shifted on every pop
  always @(posedge clk) begin
    if (!rst_n || clear) begin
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
  assert property (@(posedge clk) disable iff (!rst_n) push |-> room);
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      count == count_reg && head_valid == (count_reg != '0) && room == (count_reg != FULL));
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && count_reg != '0 |-> head_entry == queue_entry[0]);

endmodule

module jv_vmem_load_twin (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             s_axis_load_tvalid,
    input wire                             s_axis_load_tready,
    input wire [           `JV_HALF_W-1:0] s_axis_load_tdata,
    input wire [            `JV_CTX_W-1:0] s_axis_load_tid,
    input wire [           `JV_LANE_N-1:0] s_axis_load_tuser,
    input wire [            `JV_CTX_N-1:0] ld_note_valid,
    input wire [`JV_CTX_N*`JV_LDSEQ_W-1:0] ld_note_seq,
    input wire [            `JV_CTX_N-1:0] ld_note_live,
    input wire                             disp_valid,
    // the load queue keeps only the context, reorder index, opcode and pd0
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [           `JV_DISP_W-1:0] disp_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [            `JV_CTX_N-1:0] flush,
    input wire [           `JV_PREG_W-1:0] ld_wr_pd,
    input wire                             ld_wr_half,
    input wire [           `JV_HALF_W-1:0] ld_wr_data,
    input wire                             ld_done_valid,
    // flags are not reported for load beats
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [           `JV_DONE_W-1:0] ld_done
    /* verilator lint_on UNUSEDSIGNAL */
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
  localparam INDEX_W = SEQ_W + 1;
  localparam INDEX_N = 1 << INDEX_W;
  localparam [INDEX_W-1:0] OWED_MAX = 2 * (SEQ_N - 2);

  wire beat_fire = s_axis_load_tvalid && s_axis_load_tready;
  wire [CTX_W-1:0] disp_ctx = disp_bus[`JV_DISP_CTX];
  wire disp_load = disp_valid && (disp_bus[`JV_DISP_OPC] == `JV_UOPC_LD);
  wire [CTX_W-1:0] write_ctx = ld_done[`JV_DONE_CTX];

  // reference per context: numbers to live indices, then beats, dispatches and writes by live index
  // a number comes round again after 32 loads, and a core that overruns its queue can write them all,
  // dropped at a full queue, while the beats of the number's last live load still wait to be written,
  // so beats are kept by live index, not by number
  reg table_live_reg[0:CTX_N-1][0:SEQ_N-1];
  reg [INDEX_W-1:0] table_index_reg[0:CTX_N-1][0:SEQ_N-1];
  reg [PREG_W-1:0] index_pd_reg[0:CTX_N-1][0:INDEX_N-1];
  reg [ROB_W-1:0] index_rob_reg[0:CTX_N-1][0:INDEX_N-1];
  reg [1:0] arrived_reg[0:CTX_N-1][0:INDEX_N-1];
  reg [HALF_W-1:0] beat_data_reg[0:CTX_N-1][0:INDEX_N-1][0:1];
  reg [LANE_N-1:0] beat_user_reg[0:CTX_N-1][0:INDEX_N-1][0:1];
  reg [INDEX_W-1:0] arrive_reg[0:CTX_N-1];
  reg [INDEX_W-1:0] live_seen_reg[0:CTX_N-1];
  reg [INDEX_W-1:0] dispatched_reg[0:CTX_N-1];
  reg [INDEX_W-1:0] write_index_reg[0:CTX_N-1];
  reg [CTX_N-1:0] write_half_reg;

  wire [SEQ_W-1:0] arrive_seq = arrive_reg[s_axis_load_tid][INDEX_W-1:1];
  wire arrive_half = arrive_reg[s_axis_load_tid][0];
  wire arrive_live = table_live_reg[s_axis_load_tid][arrive_seq];
  wire [INDEX_W-1:0] arrive_index = table_index_reg[s_axis_load_tid][arrive_seq];

  integer c;

  always @(posedge clk) begin
    for (c = 0; c < CTX_N; c = c + 1) begin
      if (!rst_n) begin
        arrive_reg[c]      <= {INDEX_W{1'b0}};
        live_seen_reg[c]   <= {INDEX_W{1'b0}};
        dispatched_reg[c]  <= {INDEX_W{1'b0}};
        write_index_reg[c] <= {INDEX_W{1'b0}};
        write_half_reg[c]  <= 1'b0;
      end else begin
        if (ld_note_valid[c]) begin
          table_live_reg[c][ld_note_seq[c*SEQ_W+:SEQ_W]]  <= ld_note_live[c];
          table_index_reg[c][ld_note_seq[c*SEQ_W+:SEQ_W]] <= live_seen_reg[c];
          if (ld_note_live[c]) begin
            arrived_reg[c][live_seen_reg[c]] <= 2'b00;
            live_seen_reg[c] <= live_seen_reg[c] + 1'b1;
          end
        end
        if (beat_fire && s_axis_load_tid == c[CTX_W-1:0]) begin
          arrive_reg[c] <= arrive_reg[c] + 1'b1;
          if (arrive_live) begin
            arrived_reg[c][arrive_index][arrive_half]   <= 1'b1;
            beat_data_reg[c][arrive_index][arrive_half] <= s_axis_load_tdata;
            beat_user_reg[c][arrive_index][arrive_half] <= s_axis_load_tuser;
          end
        end

        // a flush squashes every load that has not written both beats
        if (flush[c]) begin
          dispatched_reg[c]  <= live_seen_reg[c];
          write_index_reg[c] <= live_seen_reg[c];
          write_half_reg[c]  <= 1'b0;
        end else begin
          if (disp_load && disp_ctx == c[CTX_W-1:0]) begin
            index_pd_reg[c][dispatched_reg[c]] <= disp_bus[`JV_DISP_PD0];
            index_rob_reg[c][dispatched_reg[c]] <= disp_bus[`JV_DISP_ROB];
            dispatched_reg[c] <= dispatched_reg[c] + 1'b1;
          end
          if (ld_done_valid && write_ctx == c[CTX_W-1:0]) begin
            write_half_reg[c] <= !write_half_reg[c];
            if (write_half_reg[c]) write_index_reg[c] <= write_index_reg[c] + 1'b1;
          end
        end
      end
    end
  end

  // the expected beat of the next write of the writing context
  wire    [INDEX_W-1:0] expect_index = write_index_reg[write_ctx];
  wire                  expect_half = write_half_reg[write_ctx];
  wire    [ LANE_N-1:0] expect_user = beat_user_reg[write_ctx][expect_index][expect_half];
  reg     [ LANE_W-1:0] expect_lane;

  integer               slot;

  always @* begin
    expect_lane = {LANE_W{1'b0}};
    for (slot = LANE_N - 1; slot >= 0; slot = slot - 1) begin
      if (expect_user[slot]) expect_lane = slot[LANE_W-1:0];
    end
  end

  // at most 31 loads owed, so a number comes round again only after the beats of its last load arrived
  genvar ctx;
  generate
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin : g_owed
      wire [INDEX_W-1:0] owed = {ld_note_seq[ctx*SEQ_W+:SEQ_W], 1'b0} - arrive_reg[ctx];

      a_env_owed :
      assert property (@(posedge clk) disable iff (!rst_n) ld_note_valid[ctx] |-> owed <= OWED_MAX);
    end
  endgenerate

  a_env_note_flush :
  assert property (@(posedge clk) disable iff (!rst_n) (ld_note_live & flush) == '0);
  a_env_disp_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_load |-> !flush[disp_ctx] && dispatched_reg[disp_ctx] != live_seen_reg[disp_ctx]);
  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_done_valid |-> expect_index != dispatched_reg[write_ctx] && !flush[write_ctx] &&
      ld_wr_pd == index_pd_reg[write_ctx][expect_index] && ld_wr_half == expect_half &&
      ld_done[`JV_DONE_GRP] == expect_half &&
      ld_done[`JV_DONE_ROB] == index_rob_reg[write_ctx][expect_index]);
  a_write_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_done_valid |-> arrived_reg[write_ctx][expect_index][expect_half] &&
      ld_wr_data == beat_data_reg[write_ctx][expect_index][expect_half]);
  a_write_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_done_valid |-> ld_done[`JV_DONE_EXC] == (expect_user != '0) &&
      (expect_user == '0 || ld_done[`JV_DONE_LANE] == expect_lane));

endmodule

module jv_vmem_land_twin (
    input wire                                            clk,
    input wire                                            rst_n,
    input wire                                            ld_wr_req,
    input wire                                            ld_wr_gnt,
    input wire                                            ld_wr_aged,
    input wire [`JV_CTX_N*($clog2(`JV_LAND_DEPTH)+1)-1:0] land_wptr,
    input wire [`JV_CTX_N*($clog2(`JV_LAND_DEPTH)+1)-1:0] land_rptr,
    input wire [  `JV_CTX_N*($clog2(`JV_UQ_DEPTH)+1)-1:0] ldq_wptr,
    input wire [  `JV_CTX_N*($clog2(`JV_UQ_DEPTH)+1)-1:0] ldq_rptr,
    input wire                                            inflight_valid,
    input wire                                            buffer_last_valid
);

  localparam CTX_N = `JV_CTX_N;
  localparam LAND_PTR_W = $clog2(`JV_LAND_DEPTH) + 1;
  localparam LDQ_PTR_W = $clog2(`JV_UQ_DEPTH) + 1;
  localparam [LAND_PTR_W-1:0] LAND_DEPTH = `JV_LAND_DEPTH;
  localparam [LDQ_PTR_W-1:0] LDQ_DEPTH = `JV_UQ_DEPTH;

  reg [3:0] request_wait_reg;

  always @(posedge clk) begin
    if (!rst_n || !ld_wr_req || ld_wr_gnt) begin
      request_wait_reg <= 4'd0;
    end else if (request_wait_reg != 4'd15) begin
      request_wait_reg <= request_wait_reg + 4'd1;
    end
  end

  a_aged :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_wr_aged == (ld_wr_req && request_wait_reg >= 4'd8));
  a_buffer_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_valid |-> !buffer_last_valid);

  genvar c;
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_ctx
      wire [LAND_PTR_W-1:0] land_used = land_wptr[c*LAND_PTR_W+:LAND_PTR_W] -
          land_rptr[c*LAND_PTR_W+:LAND_PTR_W];
      wire [ LDQ_PTR_W-1:0] ldq_used = ldq_wptr[c*LDQ_PTR_W+:LDQ_PTR_W] -
          ldq_rptr[c*LDQ_PTR_W+:LDQ_PTR_W];

      a_land_bound :
      assert property (@(posedge clk) disable iff (!rst_n) land_used <= LAND_DEPTH);
      a_ldq_bound :
      assert property (@(posedge clk) disable iff (!rst_n) ldq_used <= LDQ_DEPTH);
    end
  endgenerate

endmodule

module jv_rename_trap_twin (
    input wire                 clk,
    input wire                 rst_n,
    input wire [`JV_CTX_N-1:0] iq_pop,
    input wire [`JV_CTX_N-1:0] trap_valid,
    input wire [`JV_CTX_N-1:0] retire_valid
);

  a_trap_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) (trap_valid & (iq_pop | retire_valid)) == '0);

endmodule

module jv_vmem_store_twin (
    input wire                           clk,
    input wire                           rst_n,
    input wire                           m_axis_store_tvalid,
    input wire                           m_axis_store_tready,
    input wire [         `JV_HALF_W-1:0] m_axis_store_tdata,
    input wire [          `JV_CTX_W-1:0] m_axis_store_tid,
    input wire                           m_axis_store_tlast,
    input wire                           disp_valid,
    // only the context, reorder index, opcode and pa0 are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [         `JV_DISP_W-1:0] disp_bus,
    input wire [         `JV_DONE_W-1:0] st_done,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [          `JV_CTX_N-1:0] flush,
    input wire [`JV_CTX_N*`JV_ROB_W-1:0] rob_head,
    input wire [          `JV_CTX_N-1:0] rob_head_valid,
    input wire                           st_rd_req,
    input wire [         `JV_PREG_W-1:0] st_rd_pd,
    input wire                           st_rd_half,
    input wire                           st_rd_gnt,
    input wire [         `JV_HALF_W-1:0] st_rd_data,
    input wire                           st_done_valid,
    input wire [          `JV_CTX_W-1:0] req_ctx,
    input wire [          `JV_ROB_W-1:0] req_rob,
    input wire                           req_index,
    input wire                           ix_take,
    input wire [          `JV_CTX_N-1:0] chk_valid,
    input wire [          `JV_CTX_N-1:0] chk_fault
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam ROB_N = `JV_ROB_N;
  localparam ROB_W = `JV_ROB_W;
  localparam PREG_W = `JV_PREG_W;
  localparam HALF_W = `JV_HALF_W;
  localparam BEAT_W = CTX_W + 1 + HALF_W;
  localparam OWED_N = 8;
  localparam STORE_BOUND = 9;
  localparam BEAT_BOUND = 2;

  default clocking cb @(posedge clk);
  endclocking

  // dispatched entries of each context as the store path sees them, until commit or flush
  logic [ROB_N-1:0] valid_reg[CTX_N];
  logic [ROB_N-1:0] store_reg[CTX_N];
  logic [ROB_N-1:0] read0_reg[CTX_N];
  logic [ROB_N-1:0] read1_reg[CTX_N];
  logic [ROB_N-1:0] faulted_reg[CTX_N];
  logic [PREG_W-1:0] pd_reg[CTX_N][ROB_N];
  logic [ROB_W-1:0] head_prev_reg[CTX_N];
  logic [CTX_N-1:0] head_prev_valid_reg;
  logic disp_prev_reg;
  logic [CTX_W-1:0] disp_prev_ctx_reg;
  logic [ROB_W-1:0] disp_prev_rob_reg;

  wire [CTX_W-1:0] disp_ctx = disp_bus[`JV_DISP_CTX];
  wire [ROB_W-1:0] disp_rob = disp_bus[`JV_DISP_ROB];
  wire disp_store = disp_valid && disp_bus[`JV_DISP_OPC] == `JV_UOPC_ST;
  // index reads share the request register and are checked by the stream checker
  wire store_req = st_rd_req && !req_index;
  wire read_fire = store_req && st_rd_gnt;
  wire fault_done = st_done_valid && st_done[`JV_DONE_EXC];

  always_ff @(posedge clk) begin
    for (int c = 0; c < CTX_N; c++) begin
      if (!rst_n || flush[c]) begin
        valid_reg[c] <= '0;
      end else begin
        // a committed entry may be renamed again in its commit cycle
        if (head_prev_valid_reg[c] && !(rob_head_valid[c] &&
            rob_head[c*ROB_W+:ROB_W] == head_prev_reg[c]) &&
            !(disp_prev_reg && disp_prev_ctx_reg == c[CTX_W-1:0] &&
              disp_prev_rob_reg == head_prev_reg[c])) begin
          valid_reg[c][head_prev_reg[c]] <= 1'b0;
        end
        if (disp_valid && disp_ctx == c[CTX_W-1:0]) begin
          valid_reg[c][disp_rob] <= 1'b1;
          store_reg[c][disp_rob] <= disp_store;
          read0_reg[c][disp_rob] <= 1'b0;
          read1_reg[c][disp_rob] <= 1'b0;
          faulted_reg[c][disp_rob] <= 1'b0;
          pd_reg[c][disp_rob]    <= disp_bus[`JV_DISP_PA0];
        end
        if (fault_done && st_done[`JV_DONE_CTX] == c[CTX_W-1:0]) begin
          faulted_reg[c][st_done[`JV_DONE_ROB]] <= 1'b1;
        end
        if (read_fire && req_ctx == c[CTX_W-1:0]) begin
          if (st_rd_half) read1_reg[c][req_rob] <= 1'b1;
          else read0_reg[c][req_rob] <= 1'b1;
        end
      end
      head_prev_reg[c] <= rob_head[c*ROB_W+:ROB_W];
    end
    head_prev_valid_reg <= rst_n ? rob_head_valid : '0;
    disp_prev_reg       <= rst_n && disp_valid;
    disp_prev_ctx_reg   <= disp_ctx;
    disp_prev_rob_reg   <= disp_rob;
  end

  // entries older than the one in the read stage, in its context's order
  logic [ROB_N-1:0] older;
  always_comb begin
    logic [ROB_W-1:0] head;
    logic [ROB_W-1:0] offset;
    logic [ROB_W-1:0] limit;
    head  = rob_head[req_ctx*ROB_W+:ROB_W];
    limit = req_rob - head;
    for (int e = 0; e < ROB_N; e++) begin
      offset   = ROB_W'(e) - head;
      older[e] = valid_reg[req_ctx][e] && rob_head_valid[req_ctx] && offset < limit;
    end
  end


  wire [ROB_N-1:0] read_both = store_reg[req_ctx] & read0_reg[req_ctx] & read1_reg[req_ctx];

  // reads: the next half of a store whose older entries are all stores that have read both
  a_read_entry :
  assert property (disable iff (!rst_n) store_req |->
      valid_reg[req_ctx][req_rob] && store_reg[req_ctx][req_rob] && !flush[req_ctx] &&
      !faulted_reg[req_ctx][req_rob] &&
      st_rd_pd == pd_reg[req_ctx][req_rob]);
  a_read_half :
  assert property (disable iff (!rst_n) store_req |->
      st_rd_half == read0_reg[req_ctx][req_rob] && !read1_reg[req_ctx][req_rob]);
  a_read_older :
  assert property (disable iff (!rst_n) store_req |-> (older & ~read_both) == '0);
  a_read_pair :
  assert property (disable iff (!rst_n) read_fire && !st_rd_half |=>
      store_req && st_rd_half && $stable(
      st_rd_pd
  ) && $stable(
      req_ctx
  ) && $stable(
      req_rob
  ));
  a_done :
  assert property (disable iff (!rst_n) (st_done_valid && !fault_done) == $past(
      rst_n && read_fire && st_rd_half
  ) && (!st_done_valid || fault_done || (st_done[`JV_DONE_CTX] == $past(
      req_ctx
  ) && st_done[`JV_DONE_ROB] == $past(
      req_rob
  ) && st_done[`JV_DONE_GRP])));

  // a flush finds no store of its context that has been read and not committed
  genvar g;
  generate
    for (g = 0; g < CTX_N; g = g + 1) begin : g_ctx
      a_squash_read :
      assert property (disable iff (!rst_n) flush[g] |->
          (valid_reg[g] & (read0_reg[g] | read1_reg[g])) == '0);
    end
  endgenerate

  // beats leave in read order, once each, with the data read
  logic [BEAT_W-1:0] owed_q                                                                 [$];
  logic              rsp_valid_reg;
  logic              rsp_half_reg;
  logic [ CTX_W-1:0] rsp_ctx_reg;
  wire               beat = m_axis_store_tvalid && m_axis_store_tready;
  wire  [BEAT_W-1:0] beat_seen = {m_axis_store_tid, m_axis_store_tlast, m_axis_store_tdata};
  logic [BEAT_W-1:0] beat_expect;
  logic              beat_owed;

  always_comb begin
    beat_owed   = owed_q.size() != 0;
    beat_expect = beat_owed ? owed_q[0] : '0;
  end

  always_ff @(posedge clk) begin
    rsp_valid_reg <= rst_n && read_fire;
    rsp_half_reg  <= st_rd_half;
    rsp_ctx_reg   <= req_ctx;
    if (!rst_n) begin
      owed_q.delete();
    end else begin
      if (beat && owed_q.size() != 0) void'(owed_q.pop_front());
      if (rsp_valid_reg && owed_q.size() < OWED_N) begin
        owed_q.push_back({rsp_ctx_reg, rsp_half_reg, st_rd_data});
      end
    end
  end

  a_beat_owed :
  assert property (disable iff (!rst_n) beat |-> beat_owed);
  a_beat_order :
  assert property (disable iff (!rst_n) beat && beat_owed |-> beat_seen == beat_expect);

  // with the sink always ready and every read granted at once since reset, a beat leaves
  // two cycles after its read and an eligible store reads both halves within nine cycles
  logic ideal_reg;
  int   store_wait[CTX_N];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ideal_reg <= 1'b1;
    end else if (!m_axis_store_tready || (st_rd_req && !st_rd_gnt) || ix_take) begin
      ideal_reg <= 1'b0;
    end
  end

  // the first store of each context that has not read its first half, and whether it may
  // read by the rule of the specification
  logic [CTX_N-1:0] store_eligible;
  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      logic [ROB_W-1:0] head;
      logic [ROB_W-1:0] e;
      logic [ROB_W-1:0] prev;
      logic found;
      head = rob_head[c*ROB_W+:ROB_W];
      found = 1'b0;
      store_eligible[c] = 1'b0;
      for (int k = 0; k < ROB_N; k++) begin
        e = head + ROB_W'(k);
        prev = e - 1'b1;
        if (!found && rob_head_valid[c] && valid_reg[c][e] && store_reg[c][e] && !read0_reg[c][e] &&
            !faulted_reg[c][e]) begin
          found = 1'b1;
          store_eligible[c] = (k == 0 || (valid_reg[c][prev] && store_reg[c][prev] &&
                                          read0_reg[c][prev] && read1_reg[c][prev])) &&
              chk_valid[c] && !chk_fault[c];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CTX_N; c++) begin
      if (!rst_n || !store_eligible[c] || flush[c]) store_wait[c] <= 0;
      else store_wait[c] <= store_wait[c] + 1;
    end
  end

  generate
    for (g = 0; g < CTX_N; g = g + 1) begin : g_drain
      a_store_drained :
      assert property (disable iff (!rst_n) ideal_reg && store_eligible[g] |->
          store_wait[g] < STORE_BOUND);
    end
  endgenerate

  // ideal_reg falls a cycle after a stall, so a stall in the beat's own cycle needs only the beat
  // offered
  a_beat_drained :
  assert property (disable iff (!rst_n) ideal_reg && read_fire |->
      ##BEAT_BOUND (m_axis_store_tvalid || !ideal_reg));

endmodule

module jv_sched_fma_arb_twin (
    input wire                                     clk,
    input wire                                     rst_n,
    input wire        [             `JV_CTX_N-1:0] flush,
    input wire        [`JV_CTX_N*`JV_WEIGHT_W-1:0] csr_weight,
    input wire                                     slot_free,
    input wire        [             `JV_CTX_N-1:0] op_ready,
    input wire        [             `JV_CTX_N-1:0] op_eligible,
    input wire        [             `JV_CTX_N-1:0] op_oldest,
    input wire        [           3*`JV_CTX_N-1:0] op_slots,
    input wire        [           3*`JV_CTX_N-1:0] op_slots_next,
    input wire        [             `JV_CTX_N-1:0] op_soon,
    input wire        [           4*`JV_CTX_N-1:0] op_ahead,
    input wire        [             `JV_CTX_N-1:0] op_free,
    input wire        [             `JV_CTX_N-1:0] op_due,
    input wire        [             `JV_CTX_N-1:0] op_near,
    input wire        [             `JV_CTX_N-1:0] grant,
    input wire        [             `JV_CTX_N-1:0] free_grant,
    input wire        [             `JV_CTX_N-1:0] held,
    input wire        [             `JV_CTX_N-1:0] empty_turn,
    input wire                                     slot_stall,
    input wire                                     slot_busy,
    input wire        [             `JV_CTX_W-1:0] slot_ctx,
    input wire        [             `JV_ROB_W-1:0] slot_rob,
    input wire        [   `JV_CTX_N*`JV_ROB_W-1:0] rob_head,
    input wire        [             `JV_CTX_N-1:0] rob_head_valid,
    input wire        [                      11:0] arb_lead      [`JV_CTX_N],
    input wire        [                      11:0] arb_urgent_lead[`JV_CTX_N],
    input wire signed [`JV_WEIGHT_W+`JV_CTX_W+4:0] arb_allow     [`JV_CTX_N],
    input wire        [                       3:0] arb_wait      [`JV_CTX_N]
);

  localparam CTX_N = `JV_CTX_N;
  localparam ROB_W = `JV_ROB_W;
  localparam SLOTS_W = 3;
  localparam STALL_LIMIT = 2;
  localparam WEIGHT_W = `JV_WEIGHT_W;
  localparam OLDEST_BOUND = 10;
  localparam NOTICE_MOST = 6;

  // a notice two to five cycles ahead
  logic [CTX_N-1:0] noticing_ahead;
  always_comb begin
    for (int c = 0; c < CTX_N; c++) noticing_ahead[c] = op_ahead[c*4+:4] != '0;
  end

  // the trap-latency bound is stated at equal and at 4:2:1:1 weights
  wire weights_equal = csr_weight == {CTX_N{csr_weight[WEIGHT_W-1:0]}};
  wire weights_4211 = csr_weight == {4'd1, 4'd1, 4'd2, 4'd4};

  default clocking cb @(posedge clk);
  endclocking

  // grants
  a_grant_one :
  assert property (disable iff (!rst_n) $onehot0(grant));
  a_grant_free :
  assert property (disable iff (!rst_n) grant != '0 |-> slot_free);
  a_grant_eligible :
  assert property (disable iff (!rst_n) (grant & ~(op_eligible | op_due)) == '0);

  // the scheduler side, as the formal proof assumes it
  a_env_subsets :
  assert property (disable iff (!rst_n)
      (op_eligible & ~op_free) == '0 && (op_free & ~op_ready) == '0);
  a_env_due :
  assert property (disable iff (!rst_n) $onehot0(op_due) && (op_due == '0 || slot_free));
  a_env_held_turn :
  assert property (disable iff (!rst_n) (grant & held & ~empty_turn) == '0);

  // the slot: an op holds it for the read cycles after the grant cycle, each up to three
  // cycles long, and a flush of its owner frees it; an empty turn holds it for exactly its
  // read cycles, through a flush, unless it was kept for a hold that ends without a flush
  logic busy_reg;
  int   busy_ctx_reg;
  int   busy_slots_reg;
  int   busy_cycles_reg;
  logic busy_empty_reg;
  logic busy_cut_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
    end else if (grant != '0) begin
      busy_reg        <= 1'b1;
      busy_cycles_reg <= 0;
      for (int c = 0; c < CTX_N; c++) begin
        // a turn kept in its own flush cycle holds the slot as a two-slot op
        if (grant[c]) begin
          busy_ctx_reg   <= c;
          busy_slots_reg <= flush[c] ? 2 : int'(op_slots[c*SLOTS_W+:SLOTS_W]);
          busy_empty_reg <= empty_turn[c];
          busy_cut_reg   <= held[c] && !flush[c];
        end
      end
    end else if (slot_free) begin
      busy_reg <= 1'b0;
    end else begin
      busy_cycles_reg <= busy_cycles_reg + 1;
      if (flush[busy_ctx_reg]) busy_cut_reg <= 1'b0;
    end
  end

  wire busy_cut = busy_cut_reg && !held[busy_ctx_reg] && !flush[busy_ctx_reg];

  a_env_slot_held :
  assert property (disable iff (!rst_n) busy_reg && !busy_empty_reg && slot_free &&
      !flush[busy_ctx_reg] |->
      busy_cycles_reg >= busy_slots_reg - 1 &&
      busy_cycles_reg <= (STALL_LIMIT + 1) * (busy_slots_reg - 1));
  a_env_slot_released :
  assert property (disable iff (!rst_n) busy_reg && !busy_empty_reg &&
      (flush[busy_ctx_reg] || busy_cycles_reg >= (STALL_LIMIT + 1) * (busy_slots_reg - 1)) |->
      slot_free);
  a_env_turn_held :
  assert property (disable iff (!rst_n) busy_reg && busy_empty_reg |->
      slot_free == (busy_cycles_reg >= busy_slots_reg - 1 || busy_cut));
  a_env_slot_free :
  assert property (disable iff (!rst_n) !busy_reg |-> slot_free);
  a_env_slot_young :
  assert property (disable iff (!rst_n) busy_reg && !busy_empty_reg |-> !op_oldest[busy_ctx_reg]);

  // convert reads hold a read cycle of the slot only while its op is not its context's
  // oldest entry and no other context's oldest op is near urgent, and an op once oldest stays so
  wire slot_oldest = rob_head_valid[slot_ctx] && rob_head[slot_ctx*ROB_W+:ROB_W] == slot_rob;
  a_env_slot_keep :
  assert property (disable iff (!rst_n) slot_stall |->
      !slot_oldest && (op_near & ~(CTX_N'(1) << slot_ctx)) == '0);
  a_env_slot_oldest :
  assert property (disable iff (!rst_n) slot_busy && slot_oldest && grant == '0 |=>
      !slot_busy || flush[slot_ctx] || slot_oldest);

  // one op's virtual time, 1024 over the weight rounded to an integer
  function automatic [11:0] step_of;
    input [3:0] weight;
    begin
      case (weight)
        4'd1: step_of = 12'd1024;
        4'd2: step_of = 12'd512;
        4'd3: step_of = 12'd341;
        4'd4: step_of = 12'd256;
        4'd5: step_of = 12'd205;
        4'd6: step_of = 12'd171;
        4'd7: step_of = 12'd146;
        4'd8: step_of = 12'd128;
        4'd9: step_of = 12'd114;
        4'd10: step_of = 12'd102;
        4'd11: step_of = 12'd93;
        4'd12: step_of = 12'd85;
        4'd13: step_of = 12'd79;
        4'd14: step_of = 12'd73;
        4'd15: step_of = 12'd68;
        default: step_of = 12'd1024;
      endcase
    end
  endfunction

  // lead and urgency as the specification states them, from the ports; the urgent lead rises
  // only at a grant that issues an op and is cleared at the flush
  localparam LEAD_W = 12;
  localparam URGENT_WAIT = 8;
  localparam WAIT_MAX = 15;
  logic [LEAD_W-1:0] lead_ref_reg[CTX_N];
  logic [LEAD_W-1:0] urgent_lead_ref_reg[CTX_N];
  int                waited_reg  [CTX_N];
  logic [LEAD_W-1:0] step_ref    [CTX_N];
  logic [LEAD_W-1:0] advance;
  logic [ CTX_N-1:0] urgent_ref;

  always_comb begin
    advance = '1;
    for (int c = 0; c < CTX_N; c++) begin
      step_ref[c] = step_of(csr_weight[c*WEIGHT_W+:WEIGHT_W]);
      if (op_ready[c] && lead_ref_reg[c] < advance) advance = lead_ref_reg[c];
    end
    if (grant == '0 || op_ready == '0) advance = '0;
    for (int c = 0; c < CTX_N; c++) begin
      int overrun;
      overrun = 0;
      for (int k = 0; k < CTX_N; k++) begin
        if (k != c && int'(op_slots[k*SLOTS_W+:SLOTS_W]) - 2 > overrun)
          overrun = int'(op_slots[k*SLOTS_W+:SLOTS_W]) - 2;
      end
      urgent_ref[c] = op_eligible[c] && op_oldest[c] && urgent_lead_ref_reg[c] < step_ref[c] &&
          waited_reg[c] + int'(op_slots[c*SLOTS_W+:SLOTS_W]) - 2 + overrun >= URGENT_WAIT;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CTX_N; c++) begin
      int raised;
      raised = int'(lead_ref_reg[c] > advance ? lead_ref_reg[c] - advance : '0) +
          (grant[c] ? int'(step_ref[c]) : 0);
      lead_ref_reg[c] <= !rst_n ? '0 : (raised > 4095 ? '1 : LEAD_W'(raised));
      raised = int'(urgent_lead_ref_reg[c] > advance ? urgent_lead_ref_reg[c] - advance : '0) +
          ((grant[c] && !empty_turn[c]) ? int'(step_ref[c]) : 0);
      urgent_lead_ref_reg[c] <= (!rst_n || flush[c]) ? '0 :
          (raised > 4095 ? '1 : LEAD_W'(raised));
      if (!rst_n || flush[c] || grant[c] || !op_oldest[c]) waited_reg[c] <= 0;
      else if (waited_reg[c] != WAIT_MAX) waited_reg[c] <= waited_reg[c] + 1;
    end
  end

  // per context: read cycles in range and kept while the op waits; a notice followed by
  // readiness, except for a dispatch into an empty queue and for a hold that starts, each once
  // per op; due after two blocked cycles as the free pick
  genvar g;
  generate
    for (g = 0; g < CTX_N; g = g + 1) begin : g_ctx
      wire [SLOTS_W-1:0] slots = op_slots[g*SLOTS_W+:SLOTS_W];
      wire op_taken = grant[g] && !empty_turn[g];
      logic push_token_reg;
      logic hold_token_reg;
      logic spent_reg;
      logic soon_promised_reg;
      logic [2:0] promise_reg;
      logic [1:0] blocked_reg;
      logic [SLOTS_W-1:0] slots_reg;
      logic kept_reg;
      logic soon_reg;

      // a notice by cycles ahead, bit d-1 for readiness in d cycles
      wire [4:0] notice = {op_ahead[g*4+:4], op_soon[g]};
      wire soon_lost = soon_reg && !op_ready[g] && !flush[g];
      wire noticing = op_soon[g] || noticing_ahead[g];
      wire noticed_ready = noticing && op_ready[g];
      wire dispatch_open = push_token_reg && !soon_promised_reg;

      // a reset clears the head op, so a reset cycle leaves no kept op and no notice
      always_ff @(posedge clk) begin
        slots_reg      <= slots;
        kept_reg       <= rst_n && op_ready[g] && !grant[g] && !op_soon[g] && !flush[g];
        soon_reg       <= rst_n && op_soon[g] && !op_ready[g];
        if (!rst_n || flush[g] || op_taken) begin
          push_token_reg    <= 1'b1;
          hold_token_reg    <= 1'b1;
          spent_reg         <= 1'b0;
          promise_reg       <= 3'd0;
          soon_promised_reg <= 1'b0;
          blocked_reg       <= 2'd0;
        end else begin
          // the dispatch exception first, then a hold that takes the promised readiness
          if (soon_lost && dispatch_open) push_token_reg <= 1'b0;
          else if (soon_lost) hold_token_reg <= 1'b0;
          else if (noticed_ready) push_token_reg <= 1'b0;
          spent_reg <= spent_reg || (soon_reg && op_ready[g]) || (soon_lost && !dispatch_open);
          // cycles to the readiness that a notice two to five cycles ahead promised
          promise_reg <= op_ahead[g*4] ? 3'd1 : op_ahead[g*4+1] ? 3'd2 : op_ahead[g*4+2] ? 3'd3 :
              op_ahead[g*4+3] ? 3'd4 : 3'd0;
          soon_promised_reg <= promise_reg == 3'd1;
          if (free_grant[g] && op_free[g] && !op_eligible[g] && blocked_reg != 2'd2)
            blocked_reg <= blocked_reg + 2'd1;
        end
      end

      a_env_slots :
      assert property (disable iff (!rst_n) slots >= 3'd2 && slots <= 3'd6);
      // the read cycles announced for the next cycle are the head op's, except for an op
      // dispatched into an empty queue, which gives notice or comes to a held context, and
      // they are those of the head op then, unless a grant or a flush changes it
      a_env_slots_same :
      assert property (disable iff (!rst_n) !op_soon[g] && !held[g] |->
          op_slots_next[g*SLOTS_W+:SLOTS_W] == slots);
      a_env_slots_next :
      assert property (disable iff (!rst_n) !grant[g] && !flush[g] |=>
          flush[g] || slots == $past(op_slots_next[g*SLOTS_W+:SLOTS_W]));
      a_env_slots_kept :
      assert property (disable iff (!rst_n) kept_reg && !flush[g] |-> slots == slots_reg);
      // one distance per cycle, counting down to a notice one cycle ahead, then readiness unless
      // a hold takes it or it was the dispatch exception, each once per op, and no notice once
      // the op turned ready or lost its readiness to a hold
      a_env_notice_one :
      assert property (disable iff (!rst_n) $onehot0(notice));
      a_env_countdown :
      assert property (disable iff (!rst_n) promise_reg != 3'd0 && !flush[g] |->
          notice == 5'd1 << (promise_reg - 3'd1));
      a_env_soon :
      assert property (disable iff (!rst_n) soon_lost && !held[g] |-> dispatch_open);
      a_env_withdrawn :
      assert property (disable iff (!rst_n) soon_lost && held[g] |-> dispatch_open || hold_token_reg);
      a_env_spent :
      assert property (disable iff (!rst_n) spent_reg || (soon_reg && !dispatch_open) |-> !noticing);
      a_env_due_blocked :
      assert property (disable iff (!rst_n) op_due[g] |->
          op_free[g] && !flush[g] && !held[g] && blocked_reg == 2'd2 && !empty_turn[g]);
      // a held context's head op is not its oldest entry, and a turn kept with no head op has
      // none, so an op that is or has waited as the oldest entry gets no empty turn but at its
      // flush
      a_env_turn_young :
      assert property (disable iff (!rst_n) op_oldest[g] || waited_reg[g] != 0 |->
          !held[g] && !(grant[g] && empty_turn[g] && !flush[g]));

      // a notice comes only while the op is not ready, except for a dispatch into the empty
      // queue during a turn kept from the flush cycle on, and a ready op stays ready until its
      // grant, its flush or a hold, or until that kept turn ends
      logic live_reg;
      logic ready_reg;
      logic keep_open_reg;
      logic noticed_ready_reg;
      logic op_taken_reg;
      logic flush_reg;
      logic held_reg;
      int   notices;
      always_ff @(posedge clk) begin
        live_reg          <= rst_n;
        ready_reg         <= op_ready[g];
        noticed_ready_reg <= noticed_ready;
        op_taken_reg      <= op_taken;
        flush_reg         <= flush[g];
        held_reg          <= held[g];
        if (!rst_n) keep_open_reg <= 1'b0;
        else if (flush[g]) keep_open_reg <= op_ready[g];
        else if (noticed_ready || (ready_reg && !op_ready[g]) || op_taken) keep_open_reg <= 1'b0;
        if (!rst_n) notices <= 0;
        else if (flush[g] || op_taken || (held[g] && !held_reg)) notices <= int'(noticing);
        else notices <= notices + int'(noticing);
      end

      a_env_notice_flush :
      assert property (disable iff (!rst_n) flush[g] |-> !noticing);
      a_env_notice_ready :
      assert property (disable iff (!rst_n) noticed_ready |->
          keep_open_reg && push_token_reg && !op_taken);
      a_env_ready_kept :
      assert property (disable iff (!rst_n) live_reg && ready_reg && !op_ready[g] |->
          op_taken_reg || flush_reg || flush[g] || held[g] || held_reg || keep_open_reg ||
          noticed_ready_reg);

      // at most six notices between two grants of an op, flushes or hold starts: a dispatch
      // notice and one in each of the five cycles before the op turns ready
      a_notice_most :
      assert property (disable iff (!rst_n) notices <= NOTICE_MOST);

      // an op that is its context's oldest entry, with nothing holding it off, is granted
      // within the wait that the trap-latency bound leaves after its read cycles and the
      // pipeline, 12 less its read cycles
      int oldest_wait;
      always_ff @(posedge clk) begin
        if (!rst_n || !op_oldest[g] || grant[g] || flush[g]) oldest_wait <= 0;
        else oldest_wait <= oldest_wait + 1;
      end

      // the conditions under which the specification gives the wait, held since it became
      // oldest: eligible, less than a whole step ahead, and no other context with a due or
      // urgent op
      wire others_clear = ((op_due | urgent_ref) & ~(CTX_N'(1) << g)) == '0;
      wire conditions = op_eligible[g] && !held[g] &&
          urgent_lead_ref_reg[g] < step_ref[g] && others_clear;
      logic held_off_reg;
      always_ff @(posedge clk) begin
        if (!rst_n || !op_oldest[g] || grant[g] || flush[g]) held_off_reg <= 1'b0;
        else if (!conditions) held_off_reg <= 1'b1;
      end

      a_oldest_wait :
      assert property (disable iff (!rst_n)
          (weights_equal || weights_4211) && op_oldest[g] && conditions && !held_off_reg |->
          oldest_wait <= OLDEST_BOUND + 2 - int'(slots));
    end
  endgenerate

  // order among urgent ops
  // an urgent op is in time while its wait as its context's oldest entry is at most 12 less its
  // read cycles, and late after that. ops in time go first with the longest wait first, and the
  // rest of the arbitration orders equal waits and the late ops
  logic [CTX_N-1:0] in_time;
  logic [CTX_N-1:0] overtakes;
  logic [CTX_N-1:0] urgent_unequal;

  always_comb begin
    for (int c = 0; c < CTX_N; c++)
      in_time[c] = waited_reg[c] <= OLDEST_BOUND + 2 - int'(op_slots[c*SLOTS_W+:SLOTS_W]);
    for (int c = 0; c < CTX_N; c++) begin
      overtakes[c] = 1'b0;
      urgent_unequal[c] = 1'b0;
      for (int d = 0; d < CTX_N; d++) begin
        if (d != c && urgent_ref[d] && in_time[d] &&
            (!in_time[c] || waited_reg[d] > waited_reg[c]))
          overtakes[c] = 1'b1;
        if (d != c && urgent_ref[d] &&
            (in_time[c] != in_time[d] || (in_time[c] && waited_reg[d] != waited_reg[c])))
          urgent_unequal[c] = 1'b1;
      end
    end
  end

  // a due op goes ahead of every urgent op
  wire urgent_pick = slot_free && op_due == '0;

  generate
    for (g = 0; g < CTX_N; g = g + 1) begin : g_urgent
      a_urgent_order :
      assert property (disable iff (!rst_n) urgent_pick && grant[g] && urgent_ref[g] |->
          !overtakes[g]);
    end
  endgenerate

  c_urgent_pair :
  cover property (disable iff (!rst_n) urgent_pick && $countones(urgent_ref) >= 2);
  c_urgent_pair_unequal :
  cover property (disable iff (!rst_n) urgent_pick && (urgent_ref & urgent_unequal) != '0);

  // allowance as the specification states it, for the rate tier
  localparam ALLOW_W = WEIGHT_W + `JV_CTX_W + 5;
  logic signed [ALLOW_W-1:0] allow_ref_reg[CTX_N];
  logic        [  CTX_N-1:0] rate_ref;
  int                        weight_total;

  always_comb begin
    weight_total = 0;
    for (int c = 0; c < CTX_N; c++) begin
      weight_total += int'(csr_weight[c*WEIGHT_W+:WEIGHT_W]);
      rate_ref[c] = allow_ref_reg[c] > 0;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CTX_N; c++) begin
      int sum;
      sum = int'(allow_ref_reg[c]) + int'(csr_weight[c*WEIGHT_W+:WEIGHT_W]) -
          (grant[c] ? 2 * weight_total : 0);
      if (!rst_n) allow_ref_reg[c] <= '0;
      else if (sum > 2 * weight_total) allow_ref_reg[c] <= ALLOW_W'(2 * weight_total);
      else if (sum < -8 * weight_total) allow_ref_reg[c] <= ALLOW_W'(-8 * weight_total);
      else allow_ref_reg[c] <= ALLOW_W'(sum);
    end
  end

  // leads, allowances and oldest-entry waits follow the documented rules
  generate
    for (g = 0; g < CTX_N; g = g + 1) begin : g_rules
      a_lead_rule :
      assert property (disable iff (!rst_n) arb_lead[g] == lead_ref_reg[g]);
      a_urgent_lead_rule :
      assert property (disable iff (!rst_n) arb_urgent_lead[g] == urgent_lead_ref_reg[g]);
      a_allow_rule :
      assert property (disable iff (!rst_n) arb_allow[g] == allow_ref_reg[g]);
      a_wait_rule :
      assert property (disable iff (!rst_n) int'(arb_wait[g]) == waited_reg[g]);
    end
  endgenerate

  // a continuously eligible op is granted within the bound of its context, plus 24 cycles for
  // every cycle, with its context within its rate, in which the slot is free and a context
  // that goes first gives a notice that withholds it, plus 24 cycles for every grant that a
  // flush of another context reopens by clearing its urgent lead, and one more
  localparam GRANT_COST = 24;
  localparam ENTRY_COST = 63;
  localparam WITHHELD_COST = 24;
  wire weights_one = csr_weight == {CTX_N{4'd1}};

  // the same bound without credit for withheld cycles, with the notices of the others charged
  // to their grants, plus 144 cycles for every flush or hold start of another context while
  // the waiting context is within its rate, and the grants that a flush reopens at 168 cycles
  localparam QUIET_GRANT_COST = 168;
  localparam QUIET_ENTRY_COST = 495;
  localparam RENEW_COST = 144;
  logic [CTX_N-1:0] held_prev_reg;
  always_ff @(posedge clk) held_prev_reg <= held;

  // grants a context takes while less than a step ahead, by lead or by urgent lead
  function automatic int grants_most(input int index);
    grants_most = (int'(step_ref[index]) + 4095 + int'(step_ref[index]) - 1) / int'(step_ref[index]);
  endfunction

  function automatic int quiet_bound(input int track);
    int weight;
    weight = int'(csr_weight[track*WEIGHT_W+:WEIGHT_W]);
    quiet_bound = (8 * weight_total + weight) / weight + QUIET_ENTRY_COST;
    for (int c = 0; c < CTX_N; c++) begin
      if (c != track) quiet_bound += QUIET_GRANT_COST * (2 * grants_most(c) + 1);
    end
  endfunction

  function automatic int progress_bound(input int track);
    int weight;
    weight = int'(csr_weight[track*WEIGHT_W+:WEIGHT_W]);
    progress_bound = (8 * weight_total + weight) / weight + ENTRY_COST;
    for (int c = 0; c < CTX_N; c++) begin
      if (c != track) progress_bound += GRANT_COST * (2 * grants_most(c) + 1);
    end
  endfunction

  generate
    for (g = 0; g < CTX_N; g = g + 1) begin : g_progress
      logic withheld;
      // readiness two to five cycles ahead falls within an op of three to six read cycles
      wire [3:0] window = {
        op_slots[g*SLOTS_W+:SLOTS_W] > 3'd5,
        op_slots[g*SLOTS_W+:SLOTS_W] > 3'd4,
        op_slots[g*SLOTS_W+:SLOTS_W] > 3'd3,
        op_slots[g*SLOTS_W+:SLOTS_W] > 3'd2
      };
      always_comb begin
        withheld = 1'b0;
        for (int c = 0; c < CTX_N; c++) begin
          for (int d = 1; d <= 5; d++) begin
            logic rate_c;
            logic rate_g;
            rate_c = int'(allow_ref_reg[c]) + d * int'(csr_weight[c*WEIGHT_W+:WEIGHT_W]) > 0;
            rate_g = int'(allow_ref_reg[g]) + d * int'(csr_weight[g*WEIGHT_W+:WEIGHT_W]) > 0;
            if (c != g && ((rate_c && !rate_g) || (rate_c == rate_g && lead_ref_reg[c] < lead_ref_reg[g])) &&
                (d == 1 ? op_soon[c] : op_ahead[c*4+d-2] && window[d-2]) &&
                !(op_oldest[g] && urgent_lead_ref_reg[g] >= step_ref[g]))
              withheld = 1'b1;
          end
        end
      end

      // the bound is stated at weights 1:1:1:1 and 4:2:1:1, so a wait counts only under one of them
      wire waiting = op_eligible[g] && !flush[g] && (weights_one || weights_4211);
      int wait_cycles;
      int withheld_cycles;
      logic [CTX_N*WEIGHT_W-1:0] weight_reg;
      always_ff @(posedge clk) begin
        weight_reg <= csr_weight;
        if (!rst_n || !waiting || grant[g] || csr_weight != weight_reg) begin
          wait_cycles     <= 0;
          withheld_cycles <= 0;
        end else begin
          wait_cycles <= wait_cycles + 1;
          if (slot_free && withheld && rate_ref[g]) withheld_cycles <= withheld_cycles + 1;
        end
      end

      // a flush of another context clears its urgent lead, in any cycle of the wait
      int reopening;
      int reopened;
      always_comb begin
        reopening = 0;
        for (int c = 0; c < CTX_N; c++) begin
          if (c != g && flush[c]) reopening += grants_most(c) + 1;
        end
      end
      always_ff @(posedge clk) begin
        if (!rst_n || !waiting || grant[g] || csr_weight != weight_reg) reopened <= 0;
        else reopened <= reopened + reopening;
      end

      int limit;
      always_comb
        limit = progress_bound(g) + WITHHELD_COST * withheld_cycles + GRANT_COST * reopened;

      a_progress :
      assert property (disable iff (!rst_n) waiting |-> wait_cycles <= limit);

      int renewals;
      always_ff @(posedge clk) begin
        if (!rst_n || !waiting || grant[g] || csr_weight != weight_reg) renewals <= 0;
        else if (rate_ref[g])
          renewals <= renewals + $countones((flush | (held & ~held_prev_reg)) & ~(CTX_N'(1) << g));
      end

      int quiet_limit;
      always_comb quiet_limit = quiet_bound(g) + RENEW_COST * renewals + QUIET_GRANT_COST * reopened;

      a_progress_quiet :
      assert property (disable iff (!rst_n) waiting |-> wait_cycles <= quiet_limit);
    end
  endgenerate

endmodule

bind jv_issue jv_issue_twin u_issue_twin (
    .clk          (clk),
    .rst_n        (rst_n),
    .issue_wr_en  (issue_wr_en),
    .issue_op     (issue_op),
    .issue_afull  (issue_afull),
    .csr_rm       (csr_rm),
    .csr_trap_en  (csr_trap_en),
    .trap_valid   (trap_valid),
    .trap_ack     (trap_ack),
    .flush        (flush),
    .iq_valid     (iq_valid),
    .iq_uop       (iq_uop),
    .iq_pop       (iq_pop),
    .ld_note_valid(ld_note_valid),
    .ld_note_seq  (ld_note_seq),
    .ld_note_live (ld_note_live),
    .ev_accept    (ev_accept),
    .ev_discard   (ev_discard),
    .err_overflow (err_overflow)
);

bind jv_sched_queue jv_sched_queue_twin #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_sched_queue_twin (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (clear),
    .push      (push),
    .push_entry(push_entry),
    .pop       (pop),
    .head_valid(head_valid),
    .head_entry(head_entry),
    .room      (room),
    .count     (count)
);

bind jv_vmem_load jv_vmem_load_twin u_vmem_load_twin (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axis_load_tvalid(s_axis_load_tvalid),
    .s_axis_load_tready(s_axis_load_tready),
    .s_axis_load_tdata (s_axis_load_tdata),
    .s_axis_load_tid   (s_axis_load_tid),
    .s_axis_load_tuser (s_axis_load_tuser),
    .ld_note_valid     (ld_note_valid),
    .ld_note_seq       (ld_note_seq),
    .ld_note_live      (ld_note_live),
    .disp_valid        (disp_valid),
    .disp_bus          (disp_bus),
    .flush             (flush),
    .ld_wr_pd          (ld_wr_pd),
    .ld_wr_half        (ld_wr_half),
    .ld_wr_data        (ld_wr_data),
    .ld_done_valid     (ld_done_valid),
    .ld_done           (ld_done)
);

bind jv_vmem_load jv_vmem_land_twin u_vmem_land_twin (
    .clk              (clk),
    .rst_n            (rst_n),
    .ld_wr_req        (ld_wr_req),
    .ld_wr_gnt        (ld_wr_gnt),
    .ld_wr_aged       (ld_wr_aged),
    .land_wptr        (land_wptr_reg),
    .land_rptr        (land_rptr_reg),
    .ldq_wptr         (ldq_wptr_reg),
    .ldq_rptr         (ldq_rptr_reg),
    .inflight_valid   (inflight_valid_reg),
    .buffer_last_valid(out_valid_reg[2])
);

bind jv_rename jv_rename_trap_twin u_rename_trap_twin (
    .clk         (clk),
    .rst_n       (rst_n),
    .iq_pop      (iq_pop),
    .trap_valid  (trap_valid),
    .retire_valid(retire_valid)
);

bind jv_vmem_store jv_vmem_store_twin u_vmem_store_twin (
    .clk                (clk),
    .rst_n              (rst_n),
    .m_axis_store_tvalid(m_axis_store_tvalid),
    .m_axis_store_tready(m_axis_store_tready),
    .m_axis_store_tdata (m_axis_store_tdata),
    .m_axis_store_tid   (m_axis_store_tid),
    .m_axis_store_tlast (m_axis_store_tlast),
    .disp_valid         (disp_valid),
    .disp_bus           (disp_bus),
    .st_done            (st_done),
    .flush              (flush),
    .rob_head           (rob_head),
    .rob_head_valid     (rob_head_valid),
    .st_rd_req          (st_rd_req),
    .st_rd_pd           (st_rd_pd),
    .st_rd_half         (st_rd_half),
    .st_rd_gnt          (st_rd_gnt),
    .st_rd_data         (st_rd_data),
    .st_done_valid      (st_done_valid),
    .req_ctx            (req_ctx_reg),
    .req_rob            (req_rob_reg),
    .req_index          (req_index_reg),
    .ix_take            (ix_take),
    .chk_valid          (chk_valid),
    .chk_fault          (chk_fault)
);

bind jv_sched_fma jv_sched_fma_arb_twin u_sched_fma_arb_twin (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .csr_weight    (csr_weight),
    .slot_free     (u_arb.slot_free),
    .op_ready      (u_arb.op_ready),
    .op_eligible   (u_arb.op_eligible),
    .op_oldest     (u_arb.op_oldest),
    .op_slots      (u_arb.op_slots),
    .op_slots_next (u_arb.op_slots_next),
    .op_soon       (u_arb.op_soon),
    .op_ahead      (u_arb.op_ahead),
    .op_free       (u_arb.op_free),
    .op_due        (u_arb.op_due),
    .op_near       (u_arb.op_near),
    .grant         (u_arb.grant),
    .free_grant    (u_arb.free_grant),
    .held          (held),
    .empty_turn    (u_turn.empty_turn),
    .slot_stall    (u_issue.slot_go & ~u_issue.slot_clear),
    .slot_busy     (slot_busy),
    .slot_ctx      (slot_ctx),
    .slot_rob      (slot_rob),
    .rob_head      (rob_head),
    .rob_head_valid(rob_head_valid),
    .arb_lead      (u_arb.lead_reg),
    .arb_urgent_lead(u_arb.urgent_lead_reg),
    .arb_allow     (u_arb.allow_reg),
    .arb_wait      (u_arb.wait_reg)
);

module jv_vmem_load_place_twin (
    input wire                                            clk,
    input wire                                            rst_n,
    input wire                                            s_axis_load_tvalid,
    input wire                                            s_axis_load_tready,
    input wire [                          `JV_HALF_W-1:0] s_axis_load_tdata,
    input wire [                           `JV_CTX_W-1:0] s_axis_load_tid,
    input wire [                          `JV_LANE_N-1:0] s_axis_load_tuser,
    input wire [                           `JV_CTX_N-1:0] ld_note_valid,
    input wire [                           `JV_CTX_N-1:0] ld_note_live,
    input wire                                            disp_valid,
    // the load queue keeps only the context, reorder index, opcode and pd0
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                          `JV_DISP_W-1:0] disp_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [                           `JV_CTX_N-1:0] flush,
    input wire                                            ld_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                          `JV_DONE_W-1:0] ld_done,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [           `JV_CTX_N*(`JV_LDSEQ_W+1)-1:0] arrive_count,
    input wire [          `JV_CTX_N*(1<<`JV_LDSEQ_W)-1:0] live_mask,
    input wire                                            head_valid,
    input wire [                           `JV_CTX_W-1:0] head_ctx,
    input wire [                          `JV_HALF_W-1:0] head_data,
    input wire [                          `JV_LANE_N-1:0] head_user,
    input wire                                            skid_valid,
    input wire [                           `JV_CTX_W-1:0] skid_ctx,
    input wire [                          `JV_HALF_W-1:0] skid_data,
    input wire [                          `JV_LANE_N-1:0] skid_user,
    input wire [`JV_CTX_N*($clog2(`JV_LAND_DEPTH)+1)-1:0] land_wptr,
    input wire [`JV_CTX_N*($clog2(`JV_LAND_DEPTH)+1)-1:0] land_rptr,
    input wire [            `JV_CTX_N*`JV_LAND_DEPTH-1:0] land_fault,
    input wire [ `JV_CTX_N*`JV_LAND_DEPTH*`JV_LANE_W-1:0] land_lane,
    input wire [                          `JV_HALF_W-1:0] land_rd_data,
    input wire [  `JV_CTX_N*($clog2(`JV_UQ_DEPTH)+1)-1:0] ldq_wptr,
    input wire [  `JV_CTX_N*($clog2(`JV_UQ_DEPTH)+1)-1:0] ldq_rptr,
    input wire [                           `JV_CTX_N-1:0] ldq_half,
    input wire [   `JV_CTX_N*`JV_UQ_DEPTH*`JV_PREG_W-1:0] ldq_pd,
    input wire [    `JV_CTX_N*`JV_UQ_DEPTH*`JV_ROB_W-1:0] ldq_rob,
    input wire                                            inflight_valid,
    input wire [                           `JV_CTX_W-1:0] inflight_ctx,
    input wire [                          `JV_PREG_W-1:0] inflight_pd,
    input wire                                            inflight_half,
    input wire [                           `JV_ROB_W-1:0] inflight_rob,
    input wire                                            inflight_fault,
    input wire [                          `JV_LANE_W-1:0] inflight_lane,
    input wire [                                     2:0] out_valid,
    input wire [                         3*`JV_CTX_W-1:0] out_ctx,
    input wire [                        3*`JV_PREG_W-1:0] out_pd,
    input wire [                                     2:0] out_half,
    input wire [                         3*`JV_ROB_W-1:0] out_rob,
    input wire [                                     2:0] out_fault,
    input wire [                        3*`JV_LANE_W-1:0] out_lane,
    input wire [                        3*`JV_HALF_W-1:0] out_data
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
  localparam OWED_W = SEQ_W + 1;
  localparam INDEX_W = SEQ_W + 1;
  localparam INDEX_N = 1 << INDEX_W;
  localparam POS_W = INDEX_W + 1;
  localparam POS_N = 1 << POS_W;
  localparam LAND_DEPTH = `JV_LAND_DEPTH;
  localparam LAND_IDX_W = $clog2(LAND_DEPTH);
  localparam LAND_PTR_W = LAND_IDX_W + 1;
  localparam LDQ_DEPTH = `JV_UQ_DEPTH;
  localparam LDQ_IDX_W = $clog2(LDQ_DEPTH);
  localparam LDQ_PTR_W = LDQ_IDX_W + 1;

  function automatic [LANE_W-1:0] lowest_lane(input [LANE_N-1:0] user);
    integer bit_index;
    lowest_lane = {LANE_W{1'b0}};
    for (bit_index = LANE_N - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      if (user[bit_index]) lowest_lane = bit_index[LANE_W-1:0];
    end
  endfunction

  wire beat_fire = s_axis_load_tvalid && s_axis_load_tready;
  wire [CTX_W-1:0] disp_ctx = disp_bus[`JV_DISP_CTX];
  wire disp_load = disp_valid && (disp_bus[`JV_DISP_OPC] == `JV_UOPC_LD);
  wire [CTX_W-1:0] write_ctx = ld_done[`JV_DONE_CTX];

  // reference per context: beats by live position, loads by live index, and the write position
  reg [HALF_W-1:0] pos_data_reg[0:CTX_N-1][0:POS_N-1];
  reg [LANE_N-1:0] pos_user_reg[0:CTX_N-1][0:POS_N-1];
  reg [PREG_W-1:0] index_pd_reg[0:CTX_N-1][0:INDEX_N-1];
  reg [ROB_W-1:0] index_rob_reg[0:CTX_N-1][0:INDEX_N-1];
  reg [SEQ_W-1:0] note_count_reg[0:CTX_N-1];
  reg [OWED_W-1:0] arrive_reg[0:CTX_N-1];
  reg [SEQ_N-1:0] alive_reg[0:CTX_N-1];
  reg [POS_W-1:0] next_pos_reg[0:CTX_N-1];
  reg [INDEX_W-1:0] live_seen_reg[0:CTX_N-1];
  reg [INDEX_W-1:0] dispatched_reg[0:CTX_N-1];
  reg [POS_W-1:0] write_pos_reg[0:CTX_N-1];

  integer c;

  always @(posedge clk) begin
    for (c = 0; c < CTX_N; c = c + 1) begin
      if (!rst_n) begin
        note_count_reg[c] <= {SEQ_W{1'b0}};
        arrive_reg[c]     <= {OWED_W{1'b0}};
        alive_reg[c]      <= {SEQ_N{1'b0}};
        next_pos_reg[c]   <= {POS_W{1'b0}};
        live_seen_reg[c]  <= {INDEX_W{1'b0}};
        dispatched_reg[c] <= {INDEX_W{1'b0}};
        write_pos_reg[c]  <= {POS_W{1'b0}};
      end else begin
        if (ld_note_valid[c]) begin
          note_count_reg[c] <= note_count_reg[c] + 1'b1;
        end
        if (ld_note_live[c]) begin
          live_seen_reg[c] <= live_seen_reg[c] + 1'b1;
        end
        if (beat_fire && s_axis_load_tid == c[CTX_W-1:0]) begin
          arrive_reg[c] <= arrive_reg[c] + 1'b1;
        end

        // a flush squashes every load that has not written both beats
        if (flush[c]) begin
          alive_reg[c]      <= {SEQ_N{1'b0}};
          next_pos_reg[c]   <= {live_seen_reg[c], 1'b0};
          dispatched_reg[c] <= live_seen_reg[c];
          write_pos_reg[c]  <= {live_seen_reg[c], 1'b0};
        end else begin
          if (ld_note_valid[c]) begin
            alive_reg[c][note_count_reg[c]] <= ld_note_live[c];
          end
          if (beat_fire && s_axis_load_tid == c[CTX_W-1:0] &&
              alive_reg[c][arrive_reg[c][OWED_W-1:1]]) begin
            pos_data_reg[c][next_pos_reg[c]] <= s_axis_load_tdata;
            pos_user_reg[c][next_pos_reg[c]] <= s_axis_load_tuser;
            next_pos_reg[c] <= next_pos_reg[c] + 1'b1;
          end
          if (disp_load && disp_ctx == c[CTX_W-1:0]) begin
            index_pd_reg[c][dispatched_reg[c]] <= disp_bus[`JV_DISP_PD0];
            index_rob_reg[c][dispatched_reg[c]] <= disp_bus[`JV_DISP_ROB];
            dispatched_reg[c] <= dispatched_reg[c] + 1'b1;
          end
          if (ld_done_valid && write_ctx == c[CTX_W-1:0]) begin
            write_pos_reg[c] <= write_pos_reg[c] + 1'b1;
          end
        end
      end
    end
  end

  // positions per context: read from the landing area, landed, and held by the write pipeline
  reg [POS_W-1:0] read_pos[0:CTX_N-1];
  reg [POS_W-1:0] land_pos[0:CTX_N-1];
  reg [1:0] held[0:CTX_N-1];
  reg [1:0] buffer_before[0:2];
  reg [1:0] inflight_before;
  reg [LDQ_PTR_W-1:0] queue_count;
  reg [LAND_PTR_W-1:0] land_count;
  integer entry;
  integer older;

  always @* begin
    for (c = 0; c < CTX_N; c = c + 1) begin
      queue_count = ldq_wptr[c*LDQ_PTR_W+:LDQ_PTR_W] - ldq_rptr[c*LDQ_PTR_W+:LDQ_PTR_W];
      land_count = land_wptr[c*LAND_PTR_W+:LAND_PTR_W] - land_rptr[c*LAND_PTR_W+:LAND_PTR_W];
      read_pos[c] = {dispatched_reg[c] - INDEX_W'(queue_count), ldq_half[c]};
      land_pos[c] = read_pos[c] + POS_W'(land_count);
      held[c] = {1'b0, inflight_valid && inflight_ctx == c[CTX_W-1:0]};
      for (entry = 0; entry < 3; entry = entry + 1) begin
        if (out_valid[entry] && out_ctx[entry*CTX_W+:CTX_W] == c[CTX_W-1:0]) begin
          held[c] = held[c] + 1'b1;
        end
      end
    end
    inflight_before = 2'd0;
    for (entry = 0; entry < 3; entry = entry + 1) begin
      buffer_before[entry] = 2'd0;
      for (older = 0; older < entry; older = older + 1) begin
        if (out_valid[older] && out_ctx[older*CTX_W+:CTX_W] == out_ctx[entry*CTX_W+:CTX_W]) begin
          buffer_before[entry] = buffer_before[entry] + 1'b1;
        end
      end
      if (out_valid[entry] && out_ctx[entry*CTX_W+:CTX_W] == inflight_ctx) begin
        inflight_before = inflight_before + 1'b1;
      end
    end
  end

  a_skid_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> head_valid);

  genvar g;
  generate
    for (g = 0; g < CTX_N; g = g + 1) begin : g_ctx
      localparam [CTX_W-1:0] CTX = g;
      wire [OWED_W-1:0] count = arrive_count[g*OWED_W+:OWED_W];
      wire [SEQ_N-1:0] mask = live_mask[g*SEQ_N+:SEQ_N];
      wire head_here = head_valid && head_ctx == CTX;
      wire skid_here = skid_valid && skid_ctx == CTX;
      wire [SEQ_W-1:0] skid_seq = count[OWED_W-1:1] + SEQ_W'(head_here && count[0]);
      wire here_alive = head_here && mask[count[OWED_W-1:1]];
      wire there_alive = skid_here && mask[skid_seq];
      wire [POS_W-1:0] skid_pos = land_pos[g] + POS_W'(here_alive);
      wire [OWED_W-1:0] owed = {note_count_reg[g], 1'b0} - arrive_reg[g];
      wire [POS_W-1:0] span = POS_W'(owed) + POS_W'(head_here) + POS_W'(skid_here);
      wire [LDQ_PTR_W-1:0] ldq_used = ldq_wptr[g*LDQ_PTR_W+:LDQ_PTR_W] -
          ldq_rptr[g*LDQ_PTR_W+:LDQ_PTR_W];
      wire [LAND_PTR_W-1:0] land_used = land_wptr[g*LAND_PTR_W+:LAND_PTR_W] -
          land_rptr[g*LAND_PTR_W+:LAND_PTR_W];
      reg [SEQ_N-1:0] design_window;
      reg [POS_W-1:0] owed_alive;
      reg [SEQ_W-1:0] offset;
      integer seq;

      always @* begin
        owed_alive = {POS_W{1'b0}};
        for (seq = 0; seq < SEQ_N; seq = seq + 1) begin
          offset = seq[SEQ_W-1:0] - count[OWED_W-1:1];
          design_window[seq] = {1'b0, offset, 1'b1} - POS_W'(count[0]) < span;
          offset = seq[SEQ_W-1:0] - arrive_reg[g][OWED_W-1:1];
          if ({1'b0, offset, 1'b1} - POS_W'(arrive_reg[g][0]) < POS_W'(owed) &&
              alive_reg[g][seq]) begin
            owed_alive = owed_alive + POS_W'(2);
          end
        end
        if (alive_reg[g][arrive_reg[g][OWED_W-1:1]] && arrive_reg[g][0]) begin
          owed_alive = owed_alive - 1'b1;
        end
      end

      a_arrival :
      assert property (@(posedge clk) disable iff (!rst_n)
          arrive_reg[g] == count + OWED_W'(head_here) + OWED_W'(skid_here));
      a_live_mask :
      assert property (@(posedge clk) disable iff (!rst_n) mask == (alive_reg[g] & design_window));
      a_next_pos :
      assert property (@(posedge clk) disable iff (!rst_n)
          next_pos_reg[g] == skid_pos + POS_W'(there_alive));
      a_owed_alive :
      assert property (@(posedge clk) disable iff (!rst_n)
          {live_seen_reg[g], 1'b0} - next_pos_reg[g] == owed_alive);
      a_ldq_half :
      assert property (@(posedge clk) disable iff (!rst_n) ldq_half[g] |-> ldq_used != '0);
      a_dispatch_span :
      assert property (@(posedge clk) disable iff (!rst_n)
          {dispatched_reg[g], 1'b0} - read_pos[g] <= {live_seen_reg[g], 1'b0} - read_pos[g]);
      a_buffer_span :
      assert property (@(posedge clk) disable iff (!rst_n)
          read_pos[g] - write_pos_reg[g] == POS_W'(held[g]));
      a_head_beat :
      assert property (@(posedge clk) disable iff (!rst_n)
          here_alive |-> head_data == pos_data_reg[g][land_pos[g]] &&
          head_user == pos_user_reg[g][land_pos[g]]);
      a_skid_beat :
      assert property (@(posedge clk) disable iff (!rst_n)
          there_alive |-> skid_data == pos_data_reg[g][skid_pos] &&
          skid_user == pos_user_reg[g][skid_pos]);

      genvar slot;
      for (slot = 0; slot < LAND_DEPTH; slot = slot + 1) begin : g_land
        localparam [LAND_IDX_W-1:0] SLOT = slot;
        wire [LAND_PTR_W-1:0] land_offset = {1'b0, SLOT - land_rptr[g*LAND_PTR_W+:LAND_IDX_W]};
        wire [POS_W-1:0] pos = read_pos[g] + POS_W'(land_offset);
        wire [LANE_N-1:0] user = pos_user_reg[g][pos];

        a_land_entry :
        assert property (@(posedge clk) disable iff (!rst_n)
            land_offset < land_used |->
            land_fault[g*LAND_DEPTH+slot] == (user != '0) &&
            land_lane[(g*LAND_DEPTH+slot)*LANE_W+:LANE_W] == lowest_lane(
            user
        ));
      end

      for (slot = 0; slot < LDQ_DEPTH; slot = slot + 1) begin : g_queue
        localparam [LDQ_IDX_W-1:0] SLOT = slot;
        wire [LDQ_PTR_W-1:0] queue_offset = {1'b0, SLOT - ldq_rptr[g*LDQ_PTR_W+:LDQ_IDX_W]};
        wire [  INDEX_W-1:0] index = read_pos[g][POS_W-1:1] + INDEX_W'(queue_offset);

        a_queue_entry :
        assert property (@(posedge clk) disable iff (!rst_n)
            queue_offset < ldq_used |->
            ldq_pd[(g*LDQ_DEPTH+slot)*PREG_W+:PREG_W] == index_pd_reg[g][index] &&
            ldq_rob[(g*LDQ_DEPTH+slot)*ROB_W+:ROB_W] == index_rob_reg[g][index]);
      end
    end

    for (g = 0; g < 3; g = g + 1) begin : g_buffer
      wire [ CTX_W-1:0] ctx = out_ctx[g*CTX_W+:CTX_W];
      wire [ POS_W-1:0] pos = write_pos_reg[ctx] + POS_W'(buffer_before[g]);
      wire [LANE_N-1:0] user = pos_user_reg[ctx][pos];

      a_buffer_entry :
      assert property (@(posedge clk) disable iff (!rst_n)
          out_valid[g] |->
          out_pd[g*PREG_W+:PREG_W] == index_pd_reg[ctx][pos[POS_W-1:1]] &&
          out_rob[g*ROB_W+:ROB_W] == index_rob_reg[ctx][pos[POS_W-1:1]] &&
          out_half[g] == pos[0] && out_data[g*HALF_W+:HALF_W] == pos_data_reg[ctx][pos] &&
          out_fault[g] == (user != '0) && out_lane[g*LANE_W+:LANE_W] == lowest_lane(
          user
      ));
    end
  endgenerate

  wire [ POS_W-1:0] inflight_pos = write_pos_reg[inflight_ctx] + POS_W'(inflight_before);
  wire [LANE_N-1:0] inflight_user = pos_user_reg[inflight_ctx][inflight_pos];

  a_inflight_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      inflight_valid |->
      inflight_pd == index_pd_reg[inflight_ctx][inflight_pos[POS_W-1:1]] &&
      inflight_rob == index_rob_reg[inflight_ctx][inflight_pos[POS_W-1:1]] &&
      inflight_half == inflight_pos[0] && land_rd_data == pos_data_reg[inflight_ctx][inflight_pos] &&
      inflight_fault == (inflight_user != '0) && inflight_lane == lowest_lane(
      inflight_user
  ));

endmodule

bind jv_vmem_load jv_vmem_load_place_twin u_vmem_load_place_twin (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axis_load_tvalid(s_axis_load_tvalid),
    .s_axis_load_tready(s_axis_load_tready),
    .s_axis_load_tdata (s_axis_load_tdata),
    .s_axis_load_tid   (s_axis_load_tid),
    .s_axis_load_tuser (s_axis_load_tuser),
    .ld_note_valid     (ld_note_valid),
    .ld_note_live      (ld_note_live),
    .disp_valid        (disp_valid),
    .disp_bus          (disp_bus),
    .flush             (flush),
    .ld_done_valid     (ld_done_valid),
    .ld_done           (ld_done),
    .arrive_count      (arrive_count_reg),
    .live_mask         (live_mask_reg),
    .head_valid        (head_valid_reg),
    .head_ctx          (head_ctx_reg),
    .head_data         (head_data_reg),
    .head_user         (head_user_reg),
    .skid_valid        (skid_valid_reg),
    .skid_ctx          (skid_ctx_reg),
    .skid_data         (skid_data_reg),
    .skid_user         (skid_user_reg),
    .land_wptr         (land_wptr_reg),
    .land_rptr         (land_rptr_reg),
    .land_fault        (land_fault_reg),
    .land_lane         (land_lane_reg),
    .land_rd_data      (land_rd_data),
    .ldq_wptr          (ldq_wptr_reg),
    .ldq_rptr          (ldq_rptr_reg),
    .ldq_half          (ldq_half_reg),
    .ldq_pd            (ldq_pd_reg),
    .ldq_rob           (ldq_rob_reg),
    .inflight_valid    (inflight_valid_reg),
    .inflight_ctx      (inflight_ctx_reg),
    .inflight_pd       (inflight_pd_reg),
    .inflight_half     (inflight_half_reg),
    .inflight_rob      (inflight_rob_reg),
    .inflight_fault    (inflight_fault_reg),
    .inflight_lane     (inflight_lane_reg),
    .out_valid         (out_valid_reg),
    .out_ctx           (out_ctx_reg),
    .out_pd            (out_pd_reg),
    .out_half          (out_half_reg),
    .out_rob           (out_rob_reg),
    .out_fault         (out_fault_reg),
    .out_lane          (out_lane_reg),
    .out_data          (out_data_reg)
);
