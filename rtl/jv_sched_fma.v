`include "jv_defs.vh"
`include "jv_sched_fma.vh"

module jv_sched_fma (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire [                         `JV_CTX_N-1:0] flush,
    input  wire [            `JV_CTX_N*`JV_WEIGHT_W-1:0] csr_weight,
    input  wire [              `JV_CTX_N*`JV_TURN_W-1:0] csr_turn_limit,
    input  wire [               `JV_CTX_N*`JV_ROB_W-1:0] rob_head,
    input  wire [                         `JV_CTX_N-1:0] rob_head_valid,
    input  wire                                          disp_valid,
    // fma queues keep every field but the load number, the tag and pa1
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                        `JV_DISP_W-1:0] disp_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [                         `JV_CTX_N-1:0] fma_room,
    input  wire [                      2*`JV_PREG_N-1:0] ready,
    input  wire [            `JV_SUM_W*2*`JV_PREG_N-1:0] summary,
    input  wire [                        `JV_BANK_N-1:0] block_rd_bank,
    input  wire [                        `JV_BANK_N-1:0] block_wr_bank,
    input  wire [                        `JV_BANK_N-1:0] cvt_wr_bank,
    input  wire [                        `JV_BANK_N-1:0] cvt_urgent_rd_bank,
    input  wire [                        `JV_BANK_N-1:0] cvt_urgent_wr_bank,
    input  wire [                         `JV_CTX_N-1:0] claim_select,
    input  wire [              `JV_CTX_N*`JV_PORT_N-1:0] claim_ports,
    input  wire [                                   3:0] cvt_pipe_valid,
    input  wire [                      4*`JV_PREG_W-1:0] cvt_pipe_pd,
    input  wire [                                   7:0] cvt_pipe_halves,
    input  wire [              `JV_CTX_N*`JV_PREG_W-1:0] cvt_head_pd,
    input  wire [                       `JV_CTX_N*2-1:0] cvt_head_halves,
    input  wire                                          fma_mark,
    input  wire                                          wb_overflow,
    input  wire [                        `JV_PORT_N-1:0] note,
    input  wire [              `JV_PORT_N*`JV_ROW_W-1:0] note_row,
    input  wire [                                   1:0] note_buffered,
    input  wire [                        `JV_PREG_W-1:0] note_buffered_pd,
    output wire [                        `JV_PORT_N-1:0] hold_port,
    output wire [                        `JV_PORT_N-1:0] urgent_hold_port,
    output wire [                        `JV_PORT_N-1:0] rd_en_next,
    output wire [              `JV_PORT_N*`JV_ROW_W-1:0] rd_row_next,
    input  wire [             `JV_PORT_N*`JV_HALF_W-1:0] rd_data,
    output wire                                          fma_in_valid,
    output wire [                        `JV_XTAG_W-1:0] fma_in_tag,
    output wire [                          `JV_RM_W-1:0] fma_in_rm,
    output wire [                          `JV_VLEN-1:0] fma_in_a,
    output wire [                          `JV_VLEN-1:0] fma_in_b,
    output wire [                          `JV_VLEN-1:0] fma_in_c,
    output wire [                                   6:0] resv_valid,
    output wire [                      7*`JV_BANK_W-1:0] resv_bank,
    output wire [                       7*`JV_CTX_W-1:0] resv_ctx,
    output wire [`JV_CTX_N*($clog2(`JV_UQ_DEPTH)+1)-1:0] queue_count,
    output wire [                         `JV_CTX_N-1:0] grant,
    output wire                                          slot_busy,
    output wire [                         `JV_CTX_W-1:0] slot_ctx,
    output wire [                                   1:0] pipe_valid,
    output wire [                       2*`JV_CTX_W-1:0] pipe_ctx,
    output wire [                         `JV_CTX_N-1:0] ev_fma_slot,
    output wire [                         `JV_CTX_N-1:0] ev_fma_lost,
    output wire [                         `JV_CTX_N-1:0] keep_turns,
    output wire [                         `JV_CTX_N-1:0] held,
    output wire [                         `JV_CTX_N-1:0] empty_grant,
    output wire [                         `JV_CTX_N-1:0] free_grant,
    output wire [                         `JV_CTX_N-1:0] head_eligible,
    output wire [              `JV_CTX_N*`JV_PORT_N-1:0] head_ports
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam ROB_W = `JV_ROB_W;
  localparam PREG_W = `JV_PREG_W;
  localparam PORT_N = `JV_PORT_N;
  localparam ROW_W = `JV_ROW_W;
  localparam DEPTH = `JV_UQ_DEPTH;
  localparam CNT_W = $clog2(DEPTH) + 1;
  localparam ENTRY_W = `JV_FQ_W;
  localparam KIND_W = `JV_FQ_KIND_W;
  localparam SLOTS_W = `JV_SLOTS_W;
  localparam PHASE_W = `JV_PHASE_W;
  localparam BANK_W = `JV_BANK_W;
  localparam AHEAD_N = `JV_AHEAD_N;
  localparam [KIND_W-1:0] KIND_FMA_VV = `JV_FQ_KIND_FMA_VV;
  localparam [CTX_N-1:0] CTX_ONE = 1;

  // capture at the end of the rename cycle
  wire [CTX_W-1:0] disp_ctx = disp_bus[`JV_DISP_CTX];
  wire [`JV_UOPC_W-1:0] disp_opc = disp_bus[`JV_DISP_OPC];
  wire                   disp_fma = disp_valid & (disp_opc == `JV_UOPC_FMAW_VV |
                                                  disp_opc == `JV_UOPC_FMAW_VF |
                                                  disp_opc == `JV_UOPC_FMA_VV);
  wire [ENTRY_W-1:0] disp_entry = {
    disp_bus[`JV_DISP_TRAP_EN],
    disp_bus[`JV_DISP_SCALAR],
    disp_bus[`JV_DISP_PC1],
    disp_bus[`JV_DISP_PC0],
    disp_bus[`JV_DISP_PB],
    disp_bus[`JV_DISP_PA0],
    disp_bus[`JV_DISP_PD1],
    disp_bus[`JV_DISP_PD0],
    disp_bus[`JV_DISP_RM],
    disp_opc[KIND_W-1:0],
    disp_bus[`JV_DISP_ROB]
  };

  wire [CTX_N-1:0] head_valid;
  wire [CTX_N*ENTRY_W-1:0] head_entry;
  wire [CTX_N-1:0] push;
  wire [CTX_N-1:0] arb_grant;
  wire [CTX_N-1:0] op_grant;
  wire [CTX_N-1:0] empty_turn;

  genvar gctx;
  generate
    for (gctx = 0; gctx < CTX_N; gctx = gctx + 1) begin : g_queue
      assign push[gctx] = disp_fma & (disp_ctx == gctx);

      jv_sched_queue #(
          .WIDTH(ENTRY_W),
          .DEPTH(DEPTH)
      ) u_queue (
          .clk       (clk),
          .rst_n     (rst_n),
          .clear     (flush[gctx]),
          .push      (push[gctx]),
          .push_entry(disp_entry),
          .pop       (op_grant[gctx]),
          .head_valid(head_valid[gctx]),
          .head_entry(head_entry[gctx*ENTRY_W+:ENTRY_W]),
          .room      (fma_room[gctx]),
          .count     (queue_count[gctx*CNT_W+:CNT_W])
      );
    end
  endgenerate

  // head readiness, blocking and first read cycle
  wire [CTX_N-1:0] op_ready;
  wire [CTX_N-1:0] op_soon;
  wire [CTX_N-1:0] op_later;
  wire [CTX_N-1:0] op_eligible;
  wire [CTX_N-1:0] op_oldest;
  wire [CTX_N-1:0] head_blocked;
  wire [CTX_N*SLOTS_W-1:0] head_slots;
  wire [PORT_N*CTX_N-1:0] first_ports;
  wire [4*CTX_N-1:0] first_plan;
  wire [PORT_N*CTX_N-1:0] first_ports_a;
  wire [PORT_N*CTX_N-1:0] first_ports_b;
  wire [PORT_N*CTX_N-1:0] first_ports_c;
  wire [PORT_N*ROW_W*CTX_N-1:0] first_rows;
  wire [CTX_N-1:0] first_claimed;
  wire [CTX_N-1:0] mark_hold;
  wire [CTX_N-1:0] op_urgent;
  wire [CTX_N-1:0] op_urgent_first;
  wire [ROB_W-1:0] slot_rob;
  wire [CTX_N-1:0] op_near;
  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CTX_N-1:0] head_mem_blocked;
  wire [CTX_N-1:0] head_cvt_claimed;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CTX_N-1:0] held_eligible;
  wire [CTX_N-1:0] trap_hold;
  wire [CTX_N-1:0] predict;
  wire [CTX_N-1:0] select_hold;
  reg [CTX_N-1:0] select_held;
  wire [2*PREG_W-1:0] resv_pd_near;
  wire [(AHEAD_N+1)*PREG_W-1:0] resv_pd_ahead;
  // read only by the notice checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CTX_N*AHEAD_N-1:0] ahead;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CTX_N-1:0] notice_soon;
  wire [CTX_N*(AHEAD_N-1)-1:0] notice_ahead;

  assign resv_pd_near = resv_pd_ahead[0+:2*PREG_W];

  generate
    for (gctx = 0; gctx < CTX_N; gctx = gctx + 1) begin : g_head
      jv_sched_fma_head u_head (
          .flush             (flush[gctx]),
          .push              (push[gctx]),
          .head_valid        (head_valid[gctx]),
          .hold              (held[gctx]),
          .note              (note),
          .note_row          (note_row),
          .note_buffered     (note_buffered),
          .note_buffered_pd  (note_buffered_pd),
          .head_entry        (head_entry[gctx*ENTRY_W+:ENTRY_W]),
          .ready             (ready),
          .summary           (summary),
          .resv_valid        (resv_valid[1:0]),
          .resv_pd           (resv_pd_near),
          .block_rd_bank     (block_rd_bank),
          .block_wr_bank     (block_wr_bank),
          .cvt_wr_bank       (cvt_wr_bank),
          .cvt_urgent_rd_bank(cvt_urgent_rd_bank),
          .cvt_urgent_wr_bank(cvt_urgent_wr_bank),
          .urgent            (op_urgent[gctx]),
          .claim_select      (claim_select),
          .claim_ports       (claim_ports),
          .rob_head          (rob_head[gctx*ROB_W+:ROB_W]),
          .rob_head_valid    (rob_head_valid[gctx]),
          .op_ready          (op_ready[gctx]),
          .op_soon           (op_soon[gctx]),
          .op_later          (op_later[gctx]),
          .op_eligible       (op_eligible[gctx]),
          .op_oldest         (op_oldest[gctx]),
          .blocked           (head_blocked[gctx]),
          .mem_blocked       (head_mem_blocked[gctx]),
          .cvt_claimed       (head_cvt_claimed[gctx]),
          .held_eligible     (held_eligible[gctx]),
          .slots             (head_slots[gctx*SLOTS_W+:SLOTS_W]),
          .first_ports       (first_ports[gctx*PORT_N+:PORT_N]),
          .first_plan        (first_plan[gctx*4+:4]),
          .first_ports_a     (first_ports_a[gctx*PORT_N+:PORT_N]),
          .first_ports_b     (first_ports_b[gctx*PORT_N+:PORT_N]),
          .first_ports_c     (first_ports_c[gctx*PORT_N+:PORT_N]),
          .first_rows        (first_rows[gctx*PORT_N*ROW_W+:PORT_N*ROW_W]),
          .first_claimed     (first_claimed[gctx]),
          .predict           (predict[gctx])
      );

      jv_sched_fma_notice u_notice (
          .clk              (clk),
          .rst_n            (rst_n),
          .flush            (flush[gctx]),
          .head_valid       (head_valid[gctx]),
          .head_entry       (head_entry[gctx*ENTRY_W+:ENTRY_W]),
          .ready            (ready),
          .resv_valid       (resv_valid[AHEAD_N:0]),
          .resv_pd          (resv_pd_ahead),
          .cvt_valid        (cvt_pipe_valid),
          .cvt_pd           (cvt_pipe_pd),
          .cvt_halves       (cvt_pipe_halves),
          .cvt_select       (claim_select[gctx]),
          .cvt_select_pd    (cvt_head_pd[gctx*PREG_W+:PREG_W]),
          .cvt_select_halves(cvt_head_halves[gctx*2+:2]),
          .soon             (op_soon[gctx]),
          .later            (op_later[gctx]),
          .ahead            (ahead[gctx*AHEAD_N+:AHEAD_N]),
          .notice_soon      (notice_soon[gctx]),
          .notice_ahead     (notice_ahead[gctx*(AHEAD_N-1)+:AHEAD_N-1])
      );
    end
  endgenerate

  // read cycles of an op dispatched into an empty queue, known a cycle before it is the head,
  // so that the registered urgent flags count it in the overrun from its first cycle there
  wire [PHASE_W-1:0] disp_last_phase0;
  wire [PHASE_W-1:0] disp_last_phase1;
  // only the last phase of each group is needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] disp_plan0;
  wire [3:0] disp_plan1;
  wire [PORT_N-1:0] disp_ports0_a;
  wire [PORT_N-1:0] disp_ports0_b;
  wire [PORT_N-1:0] disp_ports0_c;
  wire [PORT_N-1:0] disp_ports1_a;
  wire [PORT_N-1:0] disp_ports1_b;
  wire [PORT_N-1:0] disp_ports1_c;
  /* verilator lint_on UNUSEDSIGNAL */

  jv_sched_fma_plan u_disp_plan0 (
      .kind      (disp_opc[KIND_W-1:0]),
      .bank_a    (disp_bus[`JV_DISP_PA0_LSB+:BANK_W]),
      .bank_b    (disp_bus[`JV_DISP_PB_LSB+:BANK_W]),
      .bank_c    (disp_bus[`JV_DISP_PC0_LSB+:BANK_W]),
      .group     (1'b0),
      .phase     ({PHASE_W{1'b0}}),
      .plan      (disp_plan0),
      .last_phase(disp_last_phase0),
      .ports_a   (disp_ports0_a),
      .ports_b   (disp_ports0_b),
      .ports_c   (disp_ports0_c)
  );

  jv_sched_fma_plan u_disp_plan1 (
      .kind      (disp_opc[KIND_W-1:0]),
      .bank_a    (disp_bus[`JV_DISP_PA0_LSB+:BANK_W]),
      .bank_b    (disp_bus[`JV_DISP_PB_LSB+:BANK_W]),
      .bank_c    (disp_bus[`JV_DISP_PC1_LSB+:BANK_W]),
      .group     (1'b1),
      .phase     ({PHASE_W{1'b0}}),
      .plan      (disp_plan1),
      .last_phase(disp_last_phase1),
      .ports_a   (disp_ports1_a),
      .ports_b   (disp_ports1_b),
      .ports_c   (disp_ports1_c)
  );

  wire [SLOTS_W-1:0] disp_slots = (disp_opc[KIND_W-1:0] == KIND_FMA_VV) ?
      {1'b0, disp_last_phase0} + 3'd1 :
      {1'b0, disp_last_phase0} + {1'b0, disp_last_phase1} + 3'd2;
  reg [CTX_N*SLOTS_W-1:0] next_slots;
  integer entering;

  always @* begin
    next_slots = head_slots;
    for (entering = 0; entering < CTX_N; entering = entering + 1) begin
      if (push[entering] && !head_valid[entering]) begin
        next_slots[entering*SLOTS_W+:SLOTS_W] = disp_slots;
      end
    end
  end

  // kept turns while held or after a trap, and head ops due after convert reads held them off
  wire slot_go;
  wire slot_open;
  wire [CTX_N-1:0] first_turn;
  wire [PORT_N-1:0] first_hold_ports;
  wire [PORT_N-1:0] slot_hold_port;

  jv_sched_fma_turn u_turn (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .push            (push),
      .head_valid      (head_valid),
      .mark_hold       (mark_hold | select_held),
      .trap_hold       (trap_hold),
      .turn_limit      (csr_turn_limit),
      .head_slots      (head_slots),
      .held_eligible   (held_eligible),
      .head_blocked    (head_blocked),
      .op_eligible     (op_eligible),
      .first_claimed   (first_claimed),
      .first_ports     (first_ports),
      .slot_busy       (slot_busy),
      .slot_ctx        (slot_ctx),
      .slot_go         (slot_go),
      .arb_grant       (arb_grant),
      .free_grant      (free_grant),
      .slot_open       (slot_open),
      .empty_turn      (empty_turn),
      .op_grant        (op_grant),
      .keep_turns      (keep_turns),
      .first_turn      (first_turn),
      .first_hold_ports(first_hold_ports)
  );

  // converts keep off the slot's ports while another context's oldest op is near urgent or
  // the op in the slot is its context's oldest entry, and off the first ports of the urgent op
  // that goes first when the slot is free for it and no due op takes it
  reg [PORT_N-1:0] urgent_ports;
  reg slot_keep;
  integer urgent;

  always @* begin
    urgent_ports = {PORT_N{1'b0}};
    for (urgent = 0; urgent < CTX_N; urgent = urgent + 1) begin
      if (slot_open && first_turn == {CTX_N{1'b0}} && op_urgent_first[urgent]) begin
        urgent_ports = urgent_ports | first_ports[urgent*PORT_N+:PORT_N];
      end
    end
    slot_keep = (slot_busy & rob_head_valid[slot_ctx] &
                 (rob_head[slot_ctx*ROB_W+:ROB_W] == slot_rob)) | |(op_near & ~(CTX_ONE << slot_ctx));
  end

  assign hold_port = slot_hold_port | first_hold_ports | urgent_ports;

  // an urgent convert group keeps off only the slot's own ports and a due op's first ports
  assign urgent_hold_port = slot_hold_port | first_hold_ports;

  jv_sched_fma_arb u_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .csr_weight     (csr_weight),
      .slot_free      (slot_open),
      .op_ready       ((op_ready & ~flush) | empty_turn),
      .op_eligible    ((op_eligible & ~first_claimed) | empty_turn),
      .op_oldest      (op_oldest),
      .op_slots       (head_slots),
      .op_slots_next  (next_slots),
      .op_soon        (notice_soon),
      .op_ahead       (notice_ahead),
      .op_free        (op_eligible | empty_turn),
      .op_due         (first_turn),
      .empty_turn     (empty_turn),
      .op_urgent      (op_urgent),
      .op_urgent_first(op_urgent_first),
      .op_near        (op_near),
      .grant          (arb_grant),
      .free_grant     (free_grant)
  );

  // slot, read and data stages
  jv_sched_fma_issue u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .op_grant      (op_grant),
      .op_ready      (op_ready),
      .predict       (predict),
      .head_entry    (head_entry),
      .first_plan    (first_plan),
      .first_ports_a (first_ports_a),
      .first_ports_b (first_ports_b),
      .first_ports_c (first_ports_c),
      .first_rows    (first_rows),
      .claim_select  (claim_select),
      .claim_ports   (claim_ports),
      .fma_mark      (fma_mark),
      .slot_keep     (slot_keep),
      .wb_overflow   (wb_overflow),
      .mark_hold     (mark_hold),
      .trap_hold     (trap_hold),
      .select_hold   (select_hold),
      .slot_go       (slot_go),
      .slot_busy     (slot_busy),
      .slot_ctx      (slot_ctx),
      .slot_rob      (slot_rob),
      .slot_hold_port(slot_hold_port),
      .rd_en_next    (rd_en_next),
      .rd_row_next   (rd_row_next),
      .rd_data       (rd_data),
      .fma_in_valid  (fma_in_valid),
      .fma_in_tag    (fma_in_tag),
      .fma_in_rm     (fma_in_rm),
      .fma_in_a      (fma_in_a),
      .fma_in_b      (fma_in_b),
      .fma_in_c      (fma_in_c),
      .resv_valid    (resv_valid),
      .resv_bank     (resv_bank),
      .resv_ctx      (resv_ctx),
      .resv_pd       (resv_pd_ahead),
      .pipe_valid    (pipe_valid),
      .pipe_ctx      (pipe_ctx),
      .ev_fma_slot   (ev_fma_slot),
      .ev_fma_lost   (ev_fma_lost)
  );

  // the select hold stops the head op only while another context has an op that could take
  // the slot, so a context alone is never held by it
  integer holding;

  always @* begin
    for (holding = 0; holding < CTX_N; holding = holding + 1) begin
      select_held[holding] = select_hold[holding] & |(held_eligible & ~(CTX_ONE << holding));
    end
  end

  assign held          = mark_hold | trap_hold | select_held;
  assign grant         = op_grant;
  assign empty_grant   = arb_grant & empty_turn;
  assign head_eligible = op_eligible;
  assign head_ports    = first_ports;

endmodule
