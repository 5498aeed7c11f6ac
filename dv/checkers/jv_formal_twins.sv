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
      wire    [           3:0] opcode = op[`JV_OP_OPC];
      wire    [      RM_W-1:0] rm_field = op[`JV_OP_RM];
      // a pair base is checked on its low bit only
      /* verilator lint_off UNUSEDSIGNAL */
      wire    [`JV_AREG_W-1:0] vd = op[`JV_OP_VD];
      wire    [`JV_AREG_W-1:0] va = op[`JV_OP_VA];
      wire    [`JV_AREG_W-1:0] vc = op[`JV_OP_VC];
      /* verilator lint_on UNUSEDSIGNAL */
      wire                     write = rst_n && issue_wr_en[c];
      wire                     is_load = opcode == `JV_OPC_LD;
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
          ((opcode == `JV_OPC_CVT_W) && vd[0]);
      assign illegal = (opcode >= 4'd8) || (rm_field == 3'd5) || (rm_field == 3'd6) || pair_odd;

      always @* begin
        uop                  = {UOP_W{1'b0}};
        uop[`JV_UOP_OPC]     = opcode[2:0];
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

  wire beat_fire = s_axis_load_tvalid && s_axis_load_tready;
  wire [CTX_W-1:0] disp_ctx = disp_bus[`JV_DISP_CTX];
  wire disp_load = disp_valid && (disp_bus[`JV_DISP_OPC] == `JV_UOPC_LD);
  wire [CTX_W-1:0] write_ctx = ld_done[`JV_DONE_CTX];

  // reference per context: live loads by number, dispatches and writes by live index
  reg [SEQ_W-1:0] index_seq_reg[0:CTX_N-1][0:INDEX_N-1];
  reg [PREG_W-1:0] index_pd_reg[0:CTX_N-1][0:INDEX_N-1];
  reg [ROB_W-1:0] index_rob_reg[0:CTX_N-1][0:INDEX_N-1];
  reg [1:0] arrived_reg[0:CTX_N-1][0:SEQ_N-1];
  reg [HALF_W-1:0] beat_data_reg[0:CTX_N-1][0:SEQ_N-1][0:1];
  reg [LANE_N-1:0] beat_user_reg[0:CTX_N-1][0:SEQ_N-1][0:1];
  reg [INDEX_W-1:0] arrive_reg[0:CTX_N-1];
  reg [INDEX_W-1:0] live_seen_reg[0:CTX_N-1];
  reg [INDEX_W-1:0] dispatched_reg[0:CTX_N-1];
  reg [INDEX_W-1:0] write_index_reg[0:CTX_N-1];
  reg [CTX_N-1:0] write_half_reg;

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
          arrived_reg[c][ld_note_seq[c*SEQ_W+:SEQ_W]] <= 2'b00;
          if (ld_note_live[c]) begin
            index_seq_reg[c][live_seen_reg[c]] <= ld_note_seq[c*SEQ_W+:SEQ_W];
            live_seen_reg[c] <= live_seen_reg[c] + 1'b1;
          end
        end
        if (beat_fire && s_axis_load_tid == c[CTX_W-1:0]) begin
          arrive_reg[c] <= arrive_reg[c] + 1'b1;
          arrived_reg[c][arrive_reg[c][INDEX_W-1:1]][arrive_reg[c][0]] <= 1'b1;
          beat_data_reg[c][arrive_reg[c][INDEX_W-1:1]][arrive_reg[c][0]] <= s_axis_load_tdata;
          beat_user_reg[c][arrive_reg[c][INDEX_W-1:1]][arrive_reg[c][0]] <= s_axis_load_tuser;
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
  wire    [  SEQ_W-1:0] expect_seq = index_seq_reg[write_ctx][expect_index];
  wire    [ LANE_N-1:0] expect_user = beat_user_reg[write_ctx][expect_seq][expect_half];
  reg     [ LANE_W-1:0] expect_lane;

  integer               slot;

  always @* begin
    expect_lane = {LANE_W{1'b0}};
    for (slot = LANE_N - 1; slot >= 0; slot = slot - 1) begin
      if (expect_user[slot]) expect_lane = slot[LANE_W-1:0];
    end
  end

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
      ld_done_valid |-> arrived_reg[write_ctx][expect_seq][expect_half] &&
      ld_wr_data == beat_data_reg[write_ctx][expect_seq][expect_half]);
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
