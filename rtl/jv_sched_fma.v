`include "jv_defs.vh"

module jv_sched_fma (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire [                         `JV_CTX_N-1:0] flush,
    input  wire [            `JV_CTX_N*`JV_WEIGHT_W-1:0] csr_weight,
    input  wire [               `JV_CTX_N*`JV_ROB_W-1:0] rob_head,
    input  wire [                         `JV_CTX_N-1:0] rob_head_valid,
    input  wire                                          disp_valid,
    // fma queues keep every field but the load number, the tag and pa1
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                        `JV_DISP_W-1:0] disp_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [                         `JV_CTX_N-1:0] fma_room,
    input  wire [                      2*`JV_PREG_N-1:0] ready,
    input  wire [                        `JV_BANK_N-1:0] block_rd_bank,
    input  wire [                        `JV_BANK_N-1:0] block_wr_bank,
    input  wire [                        `JV_PORT_N-1:0] claim_port,
    output wire [                        `JV_PORT_N-1:0] hold_port,
    output reg  [                        `JV_PORT_N-1:0] rd_en_next,
    output reg  [              `JV_PORT_N*`JV_ROW_W-1:0] rd_row_next,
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
    output wire [                         `JV_CTX_N-1:0] empty_grant,
    output wire [                         `JV_CTX_N-1:0] free_grant,
    output wire [                         `JV_CTX_N-1:0] head_eligible,
    output wire [              `JV_CTX_N*`JV_PORT_N-1:0] head_ports
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam ROB_W = `JV_ROB_W;
  localparam PREG_W = `JV_PREG_W;
  localparam BANK_N = `JV_BANK_N;
  localparam BANK_W = `JV_BANK_W;
  localparam PORT_N = `JV_PORT_N;
  localparam ROW_W = `JV_ROW_W;
  localparam RM_W = `JV_RM_W;
  localparam SCALAR_W = `JV_SCALAR_W;
  localparam DEPTH = `JV_UQ_DEPTH;
  localparam CNT_W = $clog2(DEPTH) + 1;
  localparam RESV_N = 7;
  localparam PHASE_W = 2;
  localparam SLOTS_W = 3;

  // op kinds, the low bits of the decoded opcode
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_FMAW_VF = 2'd1;
  localparam [KIND_W-1:0] KIND_FMA_VV = 2'd2;

  // queue entry fields
  localparam E_ROB = 0;
  localparam E_KIND = E_ROB + ROB_W;
  localparam E_RM = E_KIND + KIND_W;
  localparam E_PD0 = E_RM + RM_W;
  localparam E_PD1 = E_PD0 + PREG_W;
  localparam E_PA0 = E_PD1 + PREG_W;
  localparam E_PB = E_PA0 + PREG_W;
  localparam E_PC0 = E_PB + PREG_W;
  localparam E_PC1 = E_PC0 + PREG_W;
  localparam E_SCALAR = E_PC1 + PREG_W;
  localparam ENTRY_W = E_SCALAR + SCALAR_W;

  // phase plan: the read cycle in which each operand is read
  localparam PLAN_A = 0;
  localparam PLAN_B = 1;
  localparam PLAN_C = 2;
  localparam PLAN_LAST = 3;

  function automatic [4*PHASE_W-1:0] phase_map;
    input [KIND_W-1:0] kind;
    input [BANK_W-1:0] bank_a;
    input [BANK_W-1:0] bank_b;
    input [BANK_W-1:0] bank_c;
    reg [PHASE_W-1:0] phase_a;
    reg [PHASE_W-1:0] phase_b;
    reg [PHASE_W-1:0] phase_c;
    reg [PHASE_W-1:0] phase_last;
    reg conflict_ab;
    reg conflict_ac;
    reg conflict_bc;
    begin
      conflict_ab = bank_a == bank_b;
      conflict_ac = bank_a == bank_c;
      conflict_bc = bank_b == bank_c;
      if (kind == KIND_FMA_VV) begin
        // 1,536 bits never fit one read cycle
        phase_a    = 2'd0;
        phase_b    = conflict_ab ? 2'd1 : 2'd0;
        phase_c    = (conflict_ab && conflict_bc) ? 2'd2 : 2'd1;
        phase_last = phase_c;
      end else begin
        phase_c = 2'd0;
        phase_a = conflict_ac ? 2'd1 : 2'd0;
        if (kind == KIND_FMAW_VF) begin
          phase_b = 2'd3;
        end else if (!conflict_bc && !(phase_a == 2'd0 && conflict_ab)) begin
          phase_b = 2'd0;
        end else if (!(phase_a == 2'd1 && conflict_ab)) begin
          phase_b = 2'd1;
        end else begin
          phase_b = 2'd2;
        end
        phase_last = (kind == KIND_FMAW_VF || phase_a > phase_b) ? phase_a : phase_b;
      end
      phase_map = {phase_last, phase_c, phase_b, phase_a};
    end
  endfunction

  function automatic [3:0] phase_plan;
    input [KIND_W-1:0] kind;
    input [BANK_W-1:0] bank_a;
    input [BANK_W-1:0] bank_b;
    input [BANK_W-1:0] bank_c;
    input [PHASE_W-1:0] phase;
    reg [4*PHASE_W-1:0] map;
    integer operand;
    begin
      map = phase_map(kind, bank_a, bank_b, bank_c);
      for (operand = 0; operand < 4; operand = operand + 1) begin
        phase_plan[operand] = map[operand*PHASE_W+:PHASE_W] == phase;
      end
    end
  endfunction

  // read cycles an op holds the slot for, two to six
  function automatic [SLOTS_W-1:0] op_slots;
    input [KIND_W-1:0] kind;
    input [BANK_W-1:0] bank_a;
    input [BANK_W-1:0] bank_b;
    input [BANK_W-1:0] bank_c0;
    input [BANK_W-1:0] bank_c1;
    // only the last phase of each map counts here
    /* verilator lint_off UNUSEDSIGNAL */
    reg [4*PHASE_W-1:0] map0;
    reg [4*PHASE_W-1:0] map1;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [  PHASE_W-1:0] last0;
    reg [  PHASE_W-1:0] last1;
    begin
      map0  = phase_map(kind, bank_a, bank_b, bank_c0);
      map1  = phase_map(kind, bank_a, bank_b, bank_c1);
      last0 = map0[3*PHASE_W+:PHASE_W];
      last1 = map1[3*PHASE_W+:PHASE_W];
      if (kind == KIND_FMA_VV) begin
        op_slots = {1'b0, last0} + 3'd1;
      end else begin
        op_slots = {1'b0, last0} + {1'b0, last1} + 3'd2;
      end
    end
  endfunction

  // read ports of each operand in one phase
  function automatic [PORT_N-1:0] operand_ports;
    input wide;
    input half;
    input [BANK_W-1:0] bank;
    reg [PORT_N-1:0] ports;
    begin
      ports = {PORT_N{1'b0}};
      if (wide) begin
        ports[{bank, 1'b0}] = 1'b1;
        ports[{bank, 1'b1}] = 1'b1;
      end else begin
        ports[{bank, half}] = 1'b1;
      end
      operand_ports = ports;
    end
  endfunction

  function automatic [BANK_N-1:0] bank_bit;
    input [BANK_W-1:0] bank;
    begin
      bank_bit = {{(BANK_N - 1) {1'b0}}, 1'b1} << bank;
    end
  endfunction

  function automatic [1:0] halves_ready;
    input [2*`JV_PREG_N-1:0] bits;
    input [PREG_W-1:0] preg;
    begin
      halves_ready = bits[{preg, 1'b0}+:2];
    end
  endfunction

  // capture at the end of the rename cycle
  wire [CTX_W-1:0] disp_ctx = disp_bus[`JV_DISP_CTX];
  wire [`JV_UOPC_W-1:0] disp_opc = disp_bus[`JV_DISP_OPC];
  wire                   disp_fma = disp_valid & (disp_opc == `JV_UOPC_FMAW_VV |
                                                  disp_opc == `JV_UOPC_FMAW_VF |
                                                  disp_opc == `JV_UOPC_FMA_VV);
  wire [ENTRY_W-1:0] disp_entry = {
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

  // slot held by the op whose read cycles are being issued
  reg slot_busy_reg;
  reg slot_busy_next;
  reg [CTX_W-1:0] slot_ctx_reg;
  reg [CTX_W-1:0] slot_ctx_next;
  reg slot_group_reg;
  reg slot_group_next;
  reg [PHASE_W-1:0] slot_phase_reg;
  reg [PHASE_W-1:0] slot_phase_next;
  reg [ENTRY_W-1:0] slot_entry_reg;
  wire slot_go = slot_busy_reg & ~flush[slot_ctx_reg];
  reg issue;

  // a read cycle of the slot waits while the convert reads its ports, but only for a
  // few cycles, after which the convert keeps off them
  localparam STALL_W = 2;
  localparam [STALL_W-1:0] STALL_LIMIT = 2;
  reg [STALL_W-1:0] stall_reg;
  reg [STALL_W-1:0] stall_next;
  reg [3:0] slot_plan;
  reg [PORT_N-1:0] slot_ports;
  reg slot_fmaw;
  reg [BANK_W-1:0] slot_bank_c;
  wire slot_clear = ~|(slot_ports & claim_port);

  always @* begin
    slot_fmaw = slot_entry_reg[E_KIND+:KIND_W] != KIND_FMA_VV;
    slot_bank_c = slot_group_reg ? slot_entry_reg[E_PC1+:BANK_W] : slot_entry_reg[E_PC0+:BANK_W];
    slot_plan = phase_plan(
      slot_entry_reg[E_KIND+:KIND_W],
      slot_entry_reg[E_PA0+:BANK_W],
      slot_entry_reg[E_PB+:BANK_W],
      slot_bank_c,
      slot_phase_reg
    );
    slot_ports = (slot_plan[PLAN_A] ? operand_ports(
                  ~slot_fmaw, slot_group_reg, slot_entry_reg[E_PA0+:BANK_W]) : {PORT_N{1'b0}}) |
        ((slot_plan[PLAN_B] && slot_entry_reg[E_KIND+:KIND_W] != KIND_FMAW_VF) ?
         operand_ports(~slot_fmaw, slot_group_reg, slot_entry_reg[E_PB+:BANK_W]) : {PORT_N{1'b0}}) |
        (slot_plan[PLAN_C] ? operand_ports(1'b1, 1'b0, slot_bank_c) : {PORT_N{1'b0}});
  end

  // a trapped context keeps its turns, left empty, until its handler's next FMA op is
  // captured, so that the trap gives no other context a slot it would not have had
  localparam KEEP_W = 5;
  localparam [KEEP_W-1:0] KEEP_LIMIT = 5'd31;
  reg     [ CTX_N-1:0] keep_reg;
  reg     [ CTX_N-1:0] keep_next;
  reg     [KEEP_W-1:0] keep_count_reg [0:CTX_N-1];
  reg     [KEEP_W-1:0] keep_count_next[0:CTX_N-1];
  reg     [ CTX_N-1:0] keep_start;
  reg     [ CTX_N-1:0] empty_turn;
  reg                  empty_hold_reg;
  integer              kept;
  integer              kept_entry;

  always @* begin
    for (kept = 0; kept < CTX_N; kept = kept + 1) begin
      // only a context that had younger FMA work waiting or issuing keeps its turns
      keep_start[kept] = flush[kept] &
                         (head_valid[kept] | (slot_busy_reg & (slot_ctx_reg == kept[CTX_W-1:0])));
      empty_turn[kept] = keep_start[kept] | (keep_reg[kept] & ~head_valid[kept]);

      keep_next[kept] = keep_reg[kept];
      keep_count_next[kept] = keep_count_reg[kept];
      if (flush[kept]) begin
        keep_next[kept] = keep_start[kept];
        keep_count_next[kept] = {KEEP_W{1'b0}};
      end else if (push[kept] || keep_count_reg[kept] == KEEP_LIMIT) begin
        keep_next[kept] = 1'b0;
      end else if (keep_reg[kept]) begin
        keep_count_next[kept] = keep_count_reg[kept] + {{(KEEP_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      keep_reg       <= {CTX_N{1'b0}};
      empty_hold_reg <= 1'b0;
      for (kept_entry = 0; kept_entry < CTX_N; kept_entry = kept_entry + 1) begin
        keep_count_reg[kept_entry] <= {KEEP_W{1'b0}};
      end
    end else begin
      keep_reg       <= keep_next;
      empty_hold_reg <= |(arb_grant & empty_turn);
      for (kept_entry = 0; kept_entry < CTX_N; kept_entry = kept_entry + 1) begin
        keep_count_reg[kept_entry] <= keep_count_next[kept_entry];
      end
    end
  end

  // an empty turn holds the slot for two cycles and issues nothing
  wire [CTX_N-1:0] op_grant = arb_grant & ~empty_turn;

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

  // writeback reservations, entry k for the cycle k ahead
  reg     [       RESV_N-1:0] resv_valid_reg;
  reg     [       RESV_N-1:0] resv_valid_next;
  reg     [RESV_N*BANK_W-1:0] resv_bank_reg;
  reg     [RESV_N*BANK_W-1:0] resv_bank_next;
  reg     [ RESV_N*CTX_W-1:0] resv_ctx_reg;
  reg     [ RESV_N*CTX_W-1:0] resv_ctx_next;
  reg     [RESV_N*PREG_W-1:0] resv_pd_reg;
  reg     [RESV_N*PREG_W-1:0] resv_pd_next;

  // head readiness, blocking and first read cycle
  reg     [        CTX_N-1:0] op_ready;
  reg     [        CTX_N-1:0] op_eligible;
  reg     [        CTX_N-1:0] op_oldest;
  reg     [ PORT_N*CTX_N-1:0] first_ports;
  reg     [CTX_N*SLOTS_W-1:0] head_slots;
  // a whole head entry, of which each test reads a few fields
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [      ENTRY_W-1:0] head;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [       KIND_W-1:0] head_kind;
  reg                         head_fmaw;
  reg                         head_vf;
  reg     [       BANK_N-1:0] read_banks;
  reg     [       BANK_N-1:0] write_banks;
  reg     [              3:0] head_plan;
  reg     [     4*PREG_W-1:0] sources;
  reg     [              3:0] source_used;
  reg     [              3:0] source_soon;
  reg     [              3:0] source_later;
  reg     [        CTX_N-1:0] op_soon;
  reg     [        CTX_N-1:0] op_later;
  reg     [        CTX_N-1:0] head_blocked;

  integer                     ctx;
  integer                     source;

  always @* begin
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      head = head_entry[ctx*ENTRY_W+:ENTRY_W];
      head_kind = head[E_KIND+:KIND_W];
      head_fmaw = head_kind != KIND_FMA_VV;
      head_vf = head_kind == KIND_FMAW_VF;

      op_ready[ctx] = head_valid[ctx] & (&halves_ready(ready, head[E_PA0+:PREG_W])) &
          (&halves_ready(ready, head[E_PC0+:PREG_W])) &
          (head_vf | (&halves_ready(ready, head[E_PB+:PREG_W]))) &
          (~head_fmaw | (&halves_ready(ready, head[E_PC1+:PREG_W])));

      read_banks = bank_bit(head[E_PA0+:BANK_W]) | bank_bit(head[E_PC0+:BANK_W]) |
          (head_vf ? {BANK_N{1'b0}} : bank_bit(head[E_PB+:BANK_W])) |
          (head_fmaw ? bank_bit(head[E_PC1+:BANK_W]) : {BANK_N{1'b0}});
      write_banks = bank_bit(head[E_PD0+:BANK_W]) |
          (head_fmaw ? bank_bit(head[E_PD1+:BANK_W]) : {BANK_N{1'b0}});

      // ready in one or two cycles, from the writebacks of this and the next cycle and from
      // a dispatch into an empty queue
      sources = {head[E_PC1+:PREG_W], head[E_PC0+:PREG_W], head[E_PB+:PREG_W], head[E_PA0+:PREG_W]};
      source_used = {head_fmaw, 1'b1, ~head_vf, 1'b1};
      for (source = 0; source < 4; source = source + 1) begin
        source_soon[source] = ~source_used[source] |
            (&halves_ready(ready, sources[source*PREG_W+:PREG_W])) |
            (resv_valid_reg[0] & (resv_pd_reg[0+:PREG_W] == sources[source*PREG_W+:PREG_W]));
        source_later[source] = source_soon[source] |
            (resv_valid_reg[1] & (resv_pd_reg[PREG_W+:PREG_W] == sources[source*PREG_W+:PREG_W]));
      end
      op_soon[ctx] = ~flush[ctx] & ((head_valid[ctx] & ~op_ready[ctx] & (&source_soon)) |
                                    (push[ctx] & ~head_valid[ctx]));
      op_later[ctx] = ~flush[ctx] & head_valid[ctx] & ~op_ready[ctx] & (&source_later);

      head_blocked[ctx] = |(read_banks & block_rd_bank) | |(write_banks & block_wr_bank);
      op_eligible[ctx] = op_ready[ctx] & ~flush[ctx] & ~head_blocked[ctx];
      op_oldest[ctx] = head_valid[ctx] & rob_head_valid[ctx] &
                       (rob_head[ctx*ROB_W+:ROB_W] == head[E_ROB+:ROB_W]);
      head_slots[ctx*SLOTS_W+:SLOTS_W] = head_valid[ctx] ?
          op_slots(head_kind, head[E_PA0+:BANK_W], head[E_PB+:BANK_W], head[E_PC0+:BANK_W],
                   head[E_PC1+:BANK_W]) : 3'd2;

      head_plan = phase_plan(head_kind, head[E_PA0+:BANK_W], head[E_PB+:BANK_W],
                             head[E_PC0+:BANK_W], {PHASE_W{1'b0}});
      first_ports[ctx*PORT_N+:PORT_N] = (head_plan[PLAN_A] ? operand_ports(
                                         ~head_fmaw, 1'b0, head[E_PA0+:BANK_W]) : {PORT_N{1'b0}}) |
          ((head_plan[PLAN_B] && !head_vf) ?
           operand_ports(~head_fmaw, 1'b0, head[E_PB+:BANK_W]) : {PORT_N{1'b0}}) |
          (head_plan[PLAN_C] ? operand_ports(1'b1, 1'b0, head[E_PC0+:BANK_W]) : {PORT_N{1'b0}});
    end
  end

  // a new op whose first read cycle meets the convert's ports waits a cycle
  reg [CTX_N-1:0] first_claimed;
  integer claimed;

  always @* begin
    for (claimed = 0; claimed < CTX_N; claimed = claimed + 1) begin
      first_claimed[claimed] = |(first_ports[claimed*PORT_N+:PORT_N] & claim_port);
    end
  end

  // a head op that the arbiter would pick but for convert reads of its first ports counts
  // those cycles, and at the limit it is due: granted ahead of the arbitration once the slot
  // is free, with its first ports held against the convert as the slot's are
  wire slot_open = ~slot_go & ~empty_hold_reg;
  reg [STALL_W-1:0] first_stall_reg[0:CTX_N-1];
  reg [STALL_W-1:0] first_stall_next[0:CTX_N-1];
  reg [CTX_N-1:0] first_blocked;
  reg [CTX_N-1:0] first_due;
  reg [CTX_N-1:0] first_turn;
  reg [PORT_N-1:0] first_hold_ports;
  integer first;
  integer first_entry;

  // a counted op was ready and stays ready, so the due test needs no ready bits
  always @* begin
    first_turn       = {CTX_N{1'b0}};
    first_hold_ports = {PORT_N{1'b0}};
    for (first = 0; first < CTX_N; first = first + 1) begin
      first_due[first] = slot_open & (first_stall_reg[first] == STALL_LIMIT) & ~flush[first] &
                         ~head_blocked[first];
      if (first_due[first] && first_turn == {CTX_N{1'b0}}) begin
        first_turn[first] = 1'b1;
        first_hold_ports  = first_ports[first*PORT_N+:PORT_N];
      end

      first_blocked[first] = free_grant[first] & op_eligible[first] & first_claimed[first];
      if (flush[first] || op_grant[first]) begin
        first_stall_next[first] = {STALL_W{1'b0}};
      end else if (first_blocked[first] && first_stall_reg[first] != STALL_LIMIT) begin
        first_stall_next[first] = first_stall_reg[first] + {{(STALL_W - 1) {1'b0}}, 1'b1};
      end else begin
        first_stall_next[first] = first_stall_reg[first];
      end
    end
  end

  always @(posedge clk) begin
    for (first_entry = 0; first_entry < CTX_N; first_entry = first_entry + 1) begin
      if (!rst_n) begin
        first_stall_reg[first_entry] <= {STALL_W{1'b0}};
      end else begin
        first_stall_reg[first_entry] <= first_stall_next[first_entry];
      end
    end
  end

  assign hold_port = ((slot_go && stall_reg == STALL_LIMIT) ? slot_ports : {PORT_N{1'b0}}) |
                     first_hold_ports;

  jv_sched_fma_arb u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .csr_weight (csr_weight),
      .slot_free  (slot_open),
      .op_ready   ((op_ready & ~flush) | empty_turn),
      .op_eligible((op_eligible & ~first_claimed) | empty_turn),
      .op_oldest  (op_oldest),
      .op_slots   (head_slots),
      .op_soon    (op_soon),
      .op_later   (op_later),
      .op_free    (op_eligible | empty_turn),
      .op_due     (first_turn),
      .grant      (arb_grant),
      .free_grant (free_grant)
  );

  // read stage and data stage
  reg                    read_valid_reg;
  reg     [   CTX_W-1:0] read_ctx_reg;
  reg     [   ROB_W-1:0] read_rob_reg;
  reg                    read_group_reg;
  reg     [  PREG_W-1:0] read_pd_reg;
  reg     [    RM_W-1:0] read_rm_reg;
  reg     [  KIND_W-1:0] read_kind_reg;
  reg     [SCALAR_W-1:0] read_scalar_reg;
  reg     [  BANK_W-1:0] read_bank_a_reg;
  reg     [  BANK_W-1:0] read_bank_b_reg;
  reg     [  BANK_W-1:0] read_bank_c_reg;
  reg     [         2:0] read_arrive_reg;
  reg                    read_last_reg;

  reg                    data_valid_reg;
  reg     [   CTX_W-1:0] data_ctx_reg;
  reg     [   ROB_W-1:0] data_rob_reg;
  reg                    data_group_reg;
  reg     [  PREG_W-1:0] data_pd_reg;
  reg     [    RM_W-1:0] data_rm_reg;
  reg     [  KIND_W-1:0] data_kind_reg;
  reg     [SCALAR_W-1:0] data_scalar_reg;
  reg     [  BANK_W-1:0] data_bank_a_reg;
  reg     [  BANK_W-1:0] data_bank_b_reg;
  reg     [  BANK_W-1:0] data_bank_c_reg;
  reg     [         2:0] data_arrive_reg;
  reg                    data_last_reg;

  // issue of one read cycle
  reg     [ ENTRY_W-1:0] grant_entry;
  reg     [   CTX_W-1:0] grant_ctx;
  reg     [  PORT_N-1:0] grant_ports;
  reg     [ ENTRY_W-1:0] cur;
  reg     [   CTX_W-1:0] cur_ctx;
  reg                    cur_group;
  reg     [ PHASE_W-1:0] cur_phase;
  reg     [  KIND_W-1:0] cur_kind;
  reg                    cur_fmaw;
  reg     [  PREG_W-1:0] cur_pc;
  reg     [  PREG_W-1:0] cur_pd;
  reg     [         3:0] cur_plan;
  reg     [  PORT_N-1:0] ports_a;
  reg     [  PORT_N-1:0] ports_b;
  reg     [  PORT_N-1:0] ports_c;
  integer                port;
  integer                offset;
  integer                owner;

  // counter events leave through registers
  reg     [   CTX_N-1:0] slot_event;
  reg     [   CTX_N-1:0] lost_event;
  reg     [   CTX_N-1:0] slot_event_reg;
  reg     [   CTX_N-1:0] lost_event_reg;

  always @* begin

    grant_entry = {ENTRY_W{1'b0}};
    grant_ctx   = {CTX_W{1'b0}};
    grant_ports = {PORT_N{1'b0}};
    for (owner = 0; owner < CTX_N; owner = owner + 1) begin
      if (op_grant[owner]) begin
        grant_entry = grant_entry | head_entry[owner*ENTRY_W+:ENTRY_W];
        grant_ctx   = grant_ctx | owner[CTX_W-1:0];
        grant_ports = grant_ports | first_ports[owner*PORT_N+:PORT_N];
      end
    end

    issue = (slot_go & slot_clear) | (|op_grant);
    cur = slot_go ? slot_entry_reg : grant_entry;
    cur_ctx = slot_go ? slot_ctx_reg : grant_ctx;
    cur_group = slot_go & slot_group_reg;
    cur_phase = slot_go ? slot_phase_reg : {PHASE_W{1'b0}};
    cur_kind = cur[E_KIND+:KIND_W];
    cur_fmaw = cur_kind != KIND_FMA_VV;
    cur_pc = cur_group ? cur[E_PC1+:PREG_W] : cur[E_PC0+:PREG_W];
    cur_pd = cur_group ? cur[E_PD1+:PREG_W] : cur[E_PD0+:PREG_W];
    cur_plan =
        phase_plan(cur_kind, cur[E_PA0+:BANK_W], cur[E_PB+:BANK_W], cur_pc[BANK_W-1:0], cur_phase);

    ports_a = cur_plan[PLAN_A] ?
        operand_ports(~cur_fmaw, cur_group, cur[E_PA0+:BANK_W]) : {PORT_N{1'b0}};
    ports_b = (cur_plan[PLAN_B] && cur_kind != KIND_FMAW_VF) ?
        operand_ports(~cur_fmaw, cur_group, cur[E_PB+:BANK_W]) : {PORT_N{1'b0}};
    ports_c = cur_plan[PLAN_C] ? operand_ports(1'b1, 1'b0, cur_pc[BANK_W-1:0]) : {PORT_N{1'b0}};

    // a granted op's first ports come from the per-context copy, ahead of the grant mux
    if (!issue) begin
      rd_en_next = {PORT_N{1'b0}};
    end else if (slot_go) begin
      rd_en_next = ports_a | ports_b | ports_c;
    end else begin
      rd_en_next = grant_ports;
    end
    for (port = 0; port < PORT_N; port = port + 1) begin
      if (ports_a[port]) begin
        rd_row_next[port*ROW_W+:ROW_W] = cur[E_PA0+BANK_W+:ROW_W];
      end else if (ports_b[port]) begin
        rd_row_next[port*ROW_W+:ROW_W] = cur[E_PB+BANK_W+:ROW_W];
      end else begin
        rd_row_next[port*ROW_W+:ROW_W] = cur_pc[PREG_W-1:BANK_W];
      end
    end

    // next read cycle of the slot
    slot_busy_next  = 1'b0;
    slot_group_next = cur_group;
    slot_phase_next = cur_phase + {{(PHASE_W - 1) {1'b0}}, 1'b1};
    slot_ctx_next   = cur_ctx;
    stall_next      = {STALL_W{1'b0}};
    if (slot_go && !slot_clear) begin
      slot_busy_next  = 1'b1;
      slot_phase_next = cur_phase;
      stall_next      = stall_reg + {{(STALL_W - 1) {1'b0}}, 1'b1};
    end else if (issue) begin
      if (!cur_plan[PLAN_LAST]) begin
        slot_busy_next = 1'b1;
      end else if (cur_fmaw && !cur_group) begin
        slot_busy_next  = 1'b1;
        slot_group_next = 1'b1;
        slot_phase_next = {PHASE_W{1'b0}};
      end
    end

    // the last read cycle of a group books its writeback seven cycles ahead
    for (offset = 0; offset < RESV_N - 1; offset = offset + 1) begin
      resv_valid_next[offset] = resv_valid_reg[offset+1] &
                                ~flush[resv_ctx_reg[(offset+1)*CTX_W+:CTX_W]];
      resv_bank_next[offset*BANK_W+:BANK_W] = resv_bank_reg[(offset+1)*BANK_W+:BANK_W];
      resv_ctx_next[offset*CTX_W+:CTX_W] = resv_ctx_reg[(offset+1)*CTX_W+:CTX_W];
      resv_pd_next[offset*PREG_W+:PREG_W] = resv_pd_reg[(offset+1)*PREG_W+:PREG_W];
    end
    resv_valid_next[RESV_N-1] = issue & cur_plan[PLAN_LAST];
    resv_bank_next[(RESV_N-1)*BANK_W+:BANK_W] = cur_pd[BANK_W-1:0];
    resv_ctx_next[(RESV_N-1)*CTX_W+:CTX_W] = cur_ctx;
    resv_pd_next[(RESV_N-1)*PREG_W+:PREG_W] = cur_pd;

    // counter events
    for (owner = 0; owner < CTX_N; owner = owner + 1) begin
      slot_event[owner] = (issue | slot_go) & (cur_ctx == owner[CTX_W-1:0]);
      lost_event[owner] = (issue | slot_go) & (cur_ctx != owner[CTX_W-1:0]) & op_ready[owner];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_busy_reg  <= 1'b0;
      slot_ctx_reg   <= {CTX_W{1'b0}};
      slot_group_reg <= 1'b0;
      slot_phase_reg <= {PHASE_W{1'b0}};
      stall_reg      <= {STALL_W{1'b0}};
      read_valid_reg <= 1'b0;
      read_ctx_reg   <= {CTX_W{1'b0}};
      data_valid_reg <= 1'b0;
      data_ctx_reg   <= {CTX_W{1'b0}};
      resv_valid_reg <= {RESV_N{1'b0}};
      slot_event_reg <= {CTX_N{1'b0}};
      lost_event_reg <= {CTX_N{1'b0}};
      resv_bank_reg  <= {(RESV_N * BANK_W) {1'b0}};
      resv_ctx_reg   <= {(RESV_N * CTX_W) {1'b0}};
    end else begin
      slot_busy_reg  <= slot_busy_next;
      slot_ctx_reg   <= slot_ctx_next;
      slot_group_reg <= slot_group_next;
      slot_phase_reg <= slot_phase_next;
      stall_reg      <= stall_next;
      read_valid_reg <= issue;
      read_ctx_reg   <= cur_ctx;
      data_valid_reg <= read_valid_reg & ~flush[read_ctx_reg];
      data_ctx_reg   <= read_ctx_reg;
      resv_valid_reg <= resv_valid_next;
      slot_event_reg <= slot_event;
      lost_event_reg <= lost_event;
      resv_bank_reg  <= resv_bank_next;
      resv_ctx_reg   <= resv_ctx_next;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      slot_entry_reg <= cur;
    end
    resv_pd_reg     <= resv_pd_next;

    read_rob_reg    <= cur[E_ROB+:ROB_W];
    read_group_reg  <= cur_group;
    read_pd_reg     <= cur_pd;
    read_rm_reg     <= cur[E_RM+:RM_W];
    read_kind_reg   <= cur_kind;
    read_scalar_reg <= cur[E_SCALAR+:SCALAR_W];
    read_bank_a_reg <= cur[E_PA0+:BANK_W];
    read_bank_b_reg <= cur[E_PB+:BANK_W];
    read_bank_c_reg <= cur_pc[BANK_W-1:0];
    read_arrive_reg <= cur_plan[2:0];
    read_last_reg   <= cur_plan[PLAN_LAST];

    data_rob_reg    <= read_rob_reg;
    data_group_reg  <= read_group_reg;
    data_pd_reg     <= read_pd_reg;
    data_rm_reg     <= read_rm_reg;
    data_kind_reg   <= read_kind_reg;
    data_scalar_reg <= read_scalar_reg;
    data_bank_a_reg <= read_bank_a_reg;
    data_bank_b_reg <= read_bank_b_reg;
    data_bank_c_reg <= read_bank_c_reg;
    data_arrive_reg <= read_arrive_reg;
    data_last_reg   <= read_last_reg;
  end

  // operand crossbar and holding registers
  jv_sched_fma_opnd u_opnd (
      .clk           (clk),
      .valid         (data_valid_reg),
      .last          (data_last_reg),
      .fmaw          (data_kind_reg != KIND_FMA_VV),
      .scalar_operand(data_kind_reg == KIND_FMAW_VF),
      .group         (data_group_reg),
      .bank_a        (data_bank_a_reg),
      .bank_b        (data_bank_b_reg),
      .bank_c        (data_bank_c_reg),
      .arrive        (data_arrive_reg),
      .scalar        (data_scalar_reg),
      .rd_data       (rd_data),
      .a             (fma_in_a),
      .b             (fma_in_b),
      .c             (fma_in_c)
  );

  assign fma_in_valid  = data_valid_reg & data_last_reg & ~flush[data_ctx_reg];
  assign fma_in_tag    = {data_pd_reg, data_group_reg, data_rob_reg, data_ctx_reg};
  assign fma_in_rm     = data_rm_reg;

  assign ev_fma_slot   = slot_event_reg;
  assign ev_fma_lost   = lost_event_reg;
  assign resv_valid    = resv_valid_reg;
  assign resv_bank     = resv_bank_reg;
  assign resv_ctx      = resv_ctx_reg;
  assign grant         = op_grant;
  assign keep_turns    = keep_reg;
  assign empty_grant   = arb_grant & empty_turn;
  assign head_eligible = op_eligible;
  assign head_ports    = first_ports;
  assign slot_busy     = slot_busy_reg;
  assign slot_ctx      = slot_ctx_reg;
  assign pipe_valid    = {data_valid_reg, read_valid_reg};
  assign pipe_ctx      = {data_ctx_reg, read_ctx_reg};

endmodule
