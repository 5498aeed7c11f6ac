`include "jv_defs.vh"

module jv_issue_formal (
    input wire                          clk,
    input wire                          rst_n,
    input wire [         `JV_CTX_N-1:0] issue_wr_en,
    input wire [`JV_CTX_N*`JV_OP_W-1:0] issue_op,
    input wire [`JV_CTX_N*`JV_RM_W-1:0] csr_rm,
    input wire [         `JV_CTX_N-1:0] csr_trap_en,
    input wire [         `JV_CTX_N-1:0] trap_valid,
    input wire [         `JV_CTX_N-1:0] trap_ack,
    input wire [         `JV_CTX_N-1:0] flush,
    input wire [         `JV_CTX_N-1:0] iq_pop,
    input wire [         `JV_CTX_W-1:0] track_ctx,
    input wire                          track_pick
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam OP_W = `JV_OP_W;
  localparam UOP_W = `JV_UOP_W;
  localparam RM_W = `JV_RM_W;
  localparam CNT_W = `JV_IQ_CNT_W;
  localparam PTR_W = $clog2(`JV_IQ_DEPTH);
  localparam LDSEQ_W = `JV_LDSEQ_W;
  localparam [CNT_W-1:0] DEPTH = `JV_IQ_DEPTH;
  localparam [CNT_W-1:0] AFULL_COUNT = `JV_IQ_DEPTH - `JV_IQ_AFULL_FREE;

  wire [        CTX_N-1:0] issue_afull;
  wire [        CTX_N-1:0] iq_valid;
  wire [  CTX_N*UOP_W-1:0] iq_uop;
  wire [        CTX_N-1:0] ld_note_valid;
  wire [CTX_N*LDSEQ_W-1:0] ld_note_seq;
  wire [        CTX_N-1:0] ld_note_live;
  wire [        CTX_N-1:0] ev_accept;
  wire [        CTX_N-1:0] ev_discard;
  wire [        CTX_N-1:0] ev_afull;
  wire [        CTX_N-1:0] err_overflow;
  // the mark and the store and index notes are checked in simulation
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CTX_N*`JV_MARK_W-1:0] issue_mark;
  wire [        CTX_N-1:0] st_note_valid;
  wire [        CTX_N-1:0] st_note_live;
  wire [        CTX_N-1:0] ix_note_valid;
  wire [        CTX_N-1:0] ix_note_live;
  /* verilator lint_on UNUSEDSIGNAL */

  jv_issue u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue_wr_en  (issue_wr_en),
      .issue_op     (issue_op),
      .issue_afull  (issue_afull),
      .issue_mark   (issue_mark),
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
      .st_note_valid(st_note_valid),
      .st_note_live (st_note_live),
      .ix_note_valid(ix_note_valid),
      .ix_note_live (ix_note_live),
      .ev_accept    (ev_accept),
      .ev_discard   (ev_discard),
      .ev_afull     (ev_afull),
      .err_overflow (err_overflow)
  );

  // the solver starts from this value, and the harness is never synthesized
  /* verilator lint_off PROCASSINIT */
  reg             init_reg = 1'b1;
  /* verilator lint_on PROCASSINIT */
  reg [CTX_W-1:0] track_ctx_reg;
  reg [CTX_N-1:0] trap_valid_reg;
  reg [CTX_N-1:0] trap_ack_reg;

  always @(posedge clk) begin
    init_reg       <= 1'b0;
    track_ctx_reg  <= track_ctx;
    trap_valid_reg <= trap_valid;
    trap_ack_reg   <= trap_ack;
  end

  // start in reset, and keep the tracked context fixed
  always @* begin
    if (init_reg) assume (!rst_n);
    if (!init_reg) assume (track_ctx == track_ctx_reg);
  end

  // reference queue state, written from the core contract
  wire [      CTX_N-1:0] accepted;
  wire [      CTX_N-1:0] popped;
  wire [CTX_N*CNT_W-1:0] model_count;
  wire [CTX_N*UOP_W-1:0] expected_uop;
  wire [CTX_N*UOP_W-1:0] expected_mask;

  genvar c;
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_ctx
      wire [      OP_W-1:0] op = issue_op[c*OP_W+:OP_W];
      wire [ `JV_OPC_W-1:0] opcode = op[`JV_OP_OPC];
      wire [      RM_W-1:0] rm_field = op[`JV_OP_RM];
      // a pair base is checked on its low bit only
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`JV_AREG_W-1:0] vd = op[`JV_OP_VD];
      wire [`JV_AREG_W-1:0] va = op[`JV_OP_VA];
      wire [`JV_AREG_W-1:0] vb = op[`JV_OP_VB];
      wire [`JV_AREG_W-1:0] vc = op[`JV_OP_VC];
      /* verilator lint_on UNUSEDSIGNAL */
      wire                  write = rst_n && issue_wr_en[c];
      wire                  mem_ext = opcode >= 5'd8 && opcode <= 5'd15;
      wire                  is_load = opcode == `JV_OPC_LD || (mem_ext && !opcode[1]);
      wire                  is_pair = mem_ext && opcode[2] && !opcode[0];
      wire                  pair_odd;
      wire                  illegal;
      reg  [     CNT_W-1:0] count_reg;
      reg  [   LDSEQ_W-1:0] seq_reg;
      reg  [     UOP_W-1:0] uop;
      reg  [     UOP_W-1:0] mask;

      // rename raises trap_valid with flush and holds it until the ack cycle
      always @* begin
        assume (csr_rm[c*RM_W+:RM_W] <= `JV_RM_RMM);
        if (!rst_n) assume (!flush[c] && !trap_valid[c]);
        if (flush[c]) assume (trap_valid[c]);
        if (!init_reg && trap_valid[c] && !trap_valid_reg[c]) assume (flush[c]);
        if (!init_reg && rst_n && trap_valid_reg[c] && !trap_ack_reg[c])
          assume (trap_valid[c] && !flush[c]);
        if (!init_reg && trap_valid_reg[c] && trap_ack_reg[c]) assume (!trap_valid[c] || flush[c]);
      end

`ifdef CORE_CONTRACT
      // at most three writes from the first cycle of almost-full
      reg [2:0] contract_writes_reg;

      always @(posedge clk) begin
        if (!rst_n || !issue_afull[c]) begin
          contract_writes_reg <= 3'd0;
        end else if (write) begin
          contract_writes_reg <= contract_writes_reg + 3'd1;
        end
      end

      always @* begin
        if (write && issue_afull[c]) assume (contract_writes_reg < 3'd3);
      end
`endif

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

      assign expected_uop[c*UOP_W+:UOP_W] = uop;
      assign expected_mask[c*UOP_W+:UOP_W] = mask;

      // queue occupancy and load numbers
      assign accepted[c] = write && !trap_valid[c] && (count_reg != DEPTH);
      assign popped[c] = rst_n && iq_pop[c] && (count_reg != {CNT_W{1'b0}});
      assign model_count[c*CNT_W+:CNT_W] = count_reg;

      always @(posedge clk) begin
        if (!rst_n || flush[c]) begin
          count_reg <= {CNT_W{1'b0}};
        end else begin
          count_reg <= count_reg + {{(CNT_W - 1) {1'b0}}, accepted[c]} -
              {{(CNT_W - 1) {1'b0}}, popped[c]};
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          seq_reg <= {LDSEQ_W{1'b0}};
        end else begin
          seq_reg <= seq_reg + {{(LDSEQ_W - 1) {1'b0}}, write && is_load};
        end
      end

      // port behaviour
      a_valid :
      assert property (@(posedge clk) init_reg || iq_valid[c] == (rst_n && count_reg != {CNT_W{1'b0}}));
      a_accept :
      assert property (@(posedge clk) init_reg || ev_accept[c] == accepted[c]);
      a_discard :
      assert property (@(posedge clk) init_reg || ev_discard[c] == (write && trap_valid[c]));
      a_drop :
      assert property (@(posedge clk) init_reg || err_overflow[c] == (write && !trap_valid[c] &&
                                                          count_reg == DEPTH));
      a_afull :
      assert property (@(posedge clk) init_reg || issue_afull[c] == (!rst_n || count_reg >= AFULL_COUNT ||
                                                         trap_valid[c]));
      a_afull_event :
      assert property (@(posedge clk) init_reg || ev_afull[c] == (rst_n && issue_afull[c]));
      a_note_valid :
      assert property (@(posedge clk) init_reg || ld_note_valid[c] == (write && is_load));
      a_note_seq :
      assert property (@(posedge clk) init_reg || ld_note_seq[c*LDSEQ_W+:LDSEQ_W] == seq_reg);
      a_note_live :
      assert property (@(posedge clk) init_reg || ld_note_live[c] == (write && is_load && accepted[c] &&
                                                          !illegal));

`ifdef CORE_CONTRACT
      a_no_overflow :
      assert property (@(posedge clk) init_reg || !err_overflow[c]);
      a_contract_room :
      assert property (@(posedge clk) init_reg || !rst_n || !issue_afull[c] ||
                       ({2'b0, count_reg} <= {2'b0, AFULL_COUNT} + {3'b0, contract_writes_reg}));
`endif

      // the queue stays empty from the flush to the end of the ack cycle
      a_trap_empty :
      assert property (@(posedge clk) init_reg || !trap_valid[c] || flush[c] ||
                       count_reg == {CNT_W{1'b0}});
      a_count_bound :
      assert property (@(posedge clk) init_reg || count_reg <= DEPTH);

      // reachability
      c_full :
      cover property (@(posedge clk) !init_reg && rst_n && count_reg == DEPTH && popped[c]);
      c_discard :
      cover property (@(posedge clk) !init_reg && ev_discard[c] && trap_ack[c]);
`ifndef CORE_CONTRACT
      c_drop :
      cover property (@(posedge clk) !init_reg && err_overflow[c]);
`endif

      // inductive strengthening on the queue registers
      a_count_reg :
      assert property (@(posedge clk) init_reg || u_issue.count_reg[c*CNT_W+:CNT_W] == count_reg);
      a_pointers :
      assert property (@(posedge clk) init_reg || u_issue.wr_ptr_reg[c*PTR_W+:PTR_W] ==
                       u_issue.rd_ptr_reg[c*PTR_W+:PTR_W] + count_reg[PTR_W-1:0]);
      a_hold :
      assert property (@(posedge clk) init_reg || !rst_n || !u_issue.trap_hold_reg[c] || trap_valid[c]);
    end
  endgenerate

  // one op, chosen by the solver, followed from its write to its pop
  reg track_active_reg;
  reg [CNT_W-1:0] track_ahead_reg;
  reg [UOP_W-1:0] track_uop_reg;
  reg [UOP_W-1:0] track_mask_reg;
  wire [CNT_W-1:0] track_count = model_count[track_ctx*CNT_W+:CNT_W];
  wire track_popped = popped[track_ctx];
  wire [UOP_W-1:0] track_head = iq_uop[track_ctx*UOP_W+:UOP_W];
  wire [PTR_W-1:0] track_slot = u_issue.rd_ptr_reg[track_ctx*PTR_W+:PTR_W] +
      track_ahead_reg[PTR_W-1:0];

  always @(posedge clk) begin
    if (!rst_n || flush[track_ctx]) begin
      track_active_reg <= 1'b0;
    end else if (!track_active_reg) begin
      if (track_pick && accepted[track_ctx]) begin
        track_active_reg <= 1'b1;
        track_ahead_reg <= track_count - {{(CNT_W - 1) {1'b0}}, track_popped};
        track_uop_reg    <= expected_uop[track_ctx*UOP_W+:UOP_W] &
            expected_mask[track_ctx*UOP_W+:UOP_W];
        track_mask_reg <= expected_mask[track_ctx*UOP_W+:UOP_W];
      end
    end else if (track_popped) begin
      if (track_ahead_reg == {CNT_W{1'b0}}) begin
        track_active_reg <= 1'b0;
      end else begin
        track_ahead_reg <= track_ahead_reg - {{(CNT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // the op is at the head exactly when every op ahead of it has been popped
  a_order :
  assert property (@(posedge clk) init_reg || !rst_n || !track_active_reg || track_ahead_reg != {CNT_W{1'b0}} ||
                   (iq_valid[track_ctx] && (track_head & track_mask_reg) == track_uop_reg));
  c_track_deep :
  cover property (@(posedge clk) !init_reg && track_active_reg && track_ahead_reg == DEPTH - 1);
  a_track_position :
  assert property (@(posedge clk) init_reg || !track_active_reg || track_ahead_reg < track_count);

  // inductive strengthening on the tracked entry
  wire [UOP_W-1:0] track_stored;

  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_stored
      wire [UOP_W-1:0] stored = u_issue.g_ctx[c].entry_reg[track_slot];
    end
  endgenerate

  assign track_stored = (track_ctx == 2'd0) ? g_stored[0].stored :
      (track_ctx == 2'd1) ? g_stored[1].stored :
      (track_ctx == 2'd2) ? g_stored[2].stored : g_stored[3].stored;

  a_track_stored :
  assert property (@(posedge clk) init_reg || !track_active_reg ||
                   (track_stored & track_mask_reg) == track_uop_reg);

endmodule
