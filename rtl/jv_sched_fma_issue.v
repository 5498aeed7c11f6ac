`include "jv_defs.vh"
`include "jv_sched_fma.vh"

module jv_sched_fma_issue (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire [                     `JV_CTX_N-1:0] flush,
    input  wire [                     `JV_CTX_N-1:0] op_grant,
    input  wire [                     `JV_CTX_N-1:0] op_ready,
    input  wire [                     `JV_CTX_N-1:0] predict,
    input  wire [            `JV_CTX_N*`JV_FQ_W-1:0] head_entry,
    input  wire [                   4*`JV_CTX_N-1:0] first_plan,
    input  wire [          `JV_CTX_N*`JV_PORT_N-1:0] first_ports_a,
    input  wire [          `JV_CTX_N*`JV_PORT_N-1:0] first_ports_b,
    input  wire [          `JV_CTX_N*`JV_PORT_N-1:0] first_ports_c,
    input  wire [`JV_CTX_N*`JV_PORT_N*`JV_ROW_W-1:0] first_rows,
    input  wire [                     `JV_CTX_N-1:0] claim_select,
    input  wire [          `JV_CTX_N*`JV_PORT_N-1:0] claim_ports,
    input  wire                                      fma_mark,
    input  wire                                      slot_keep,
    input  wire                                      wb_overflow,
    output reg  [                     `JV_CTX_N-1:0] mark_hold,
    output wire [                     `JV_CTX_N-1:0] trap_hold,
    output wire [                     `JV_CTX_N-1:0] select_hold,
    output wire                                      slot_go,
    output wire                                      slot_busy,
    output wire [                     `JV_CTX_W-1:0] slot_ctx,
    output wire [                     `JV_ROB_W-1:0] slot_rob,
    output wire [                    `JV_PORT_N-1:0] slot_hold_port,
    output reg  [                    `JV_PORT_N-1:0] rd_en_next,
    output reg  [          `JV_PORT_N*`JV_ROW_W-1:0] rd_row_next,
    input  wire [         `JV_PORT_N*`JV_HALF_W-1:0] rd_data,
    output wire                                      fma_in_valid,
    output wire [                    `JV_XTAG_W-1:0] fma_in_tag,
    output wire [                      `JV_RM_W-1:0] fma_in_rm,
    output wire [                      `JV_VLEN-1:0] fma_in_a,
    output wire [                      `JV_VLEN-1:0] fma_in_b,
    output wire [                      `JV_VLEN-1:0] fma_in_c,
    output wire [                               6:0] resv_valid,
    output wire [                  7*`JV_BANK_W-1:0] resv_bank,
    output wire [                   7*`JV_CTX_W-1:0] resv_ctx,
    output wire [    (`JV_AHEAD_N+1)*`JV_PREG_W-1:0] resv_pd,
    output wire [                               1:0] pipe_valid,
    output wire [                   2*`JV_CTX_W-1:0] pipe_ctx,
    output wire [                     `JV_CTX_N-1:0] ev_fma_slot,
    output wire [                     `JV_CTX_N-1:0] ev_fma_lost
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam ROB_W = `JV_ROB_W;
  localparam PREG_W = `JV_PREG_W;
  localparam BANK_W = `JV_BANK_W;
  localparam PORT_N = `JV_PORT_N;
  localparam ROW_W = `JV_ROW_W;
  localparam RM_W = `JV_RM_W;
  localparam SCALAR_W = `JV_SCALAR_W;
  localparam ENTRY_W = `JV_FQ_W;
  localparam KIND_W = `JV_FQ_KIND_W;
  localparam PHASE_W = `JV_PHASE_W;
  localparam RESV_N = 7;
  localparam MARK_AT = 4;
  localparam [KIND_W-1:0] KIND_FMAW_VF = `JV_FQ_KIND_FMAW_VF;
  localparam [KIND_W-1:0] KIND_FMA_VV = `JV_FQ_KIND_FMA_VV;

  // slot held by the op whose read cycles are being issued
  reg               slot_busy_reg;
  reg               slot_busy_next;
  reg [  CTX_W-1:0] slot_ctx_reg;
  reg [  CTX_W-1:0] slot_ctx_next;
  reg               slot_group_reg;
  reg               slot_group_next;
  reg [PHASE_W-1:0] slot_phase_reg;
  reg [PHASE_W-1:0] slot_phase_next;
  reg [ENTRY_W-1:0] slot_entry_reg;
  reg               issue;

  assign slot_go = slot_busy_reg & ~flush[slot_ctx_reg];

  // a read cycle of the slot waits while the convert reads its ports, but only for a
  // few cycles, after which the convert keeps off them
  localparam STALL_W = 2;
  localparam [STALL_W-1:0] STALL_LIMIT = 2;
  reg [STALL_W-1:0] stall_reg;
  reg [STALL_W-1:0] stall_next;
  wire [ BANK_W-1:0] slot_bank_c = slot_group_reg ? slot_entry_reg[`JV_FQ_PC1+:BANK_W] :
                                                    slot_entry_reg[`JV_FQ_PC0+:BANK_W];
  wire [3:0] slot_plan;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PHASE_W-1:0] slot_last_phase;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PORT_N-1:0] slot_ports_a;
  wire [PORT_N-1:0] slot_ports_b;
  wire [PORT_N-1:0] slot_ports_c;

  jv_sched_fma_plan u_slot_plan (
      .kind      (slot_entry_reg[`JV_FQ_KIND+:KIND_W]),
      .bank_a    (slot_entry_reg[`JV_FQ_PA0+:BANK_W]),
      .bank_b    (slot_entry_reg[`JV_FQ_PB+:BANK_W]),
      .bank_c    (slot_bank_c),
      .group     (slot_group_reg),
      .phase     (slot_phase_reg),
      .plan      (slot_plan),
      .last_phase(slot_last_phase),
      .ports_a   (slot_ports_a),
      .ports_b   (slot_ports_b),
      .ports_c   (slot_ports_c)
  );

  wire [PORT_N-1:0] slot_ports = slot_ports_a | slot_ports_b | slot_ports_c;

  // slot's ports against every convert head's
  reg [CTX_N-1:0] slot_claims;
  integer claimer;

  always @* begin
    for (claimer = 0; claimer < CTX_N; claimer = claimer + 1) begin
      slot_claims[claimer] = |(slot_ports & claim_ports[claimer*PORT_N+:PORT_N]);
    end
  end

  wire slot_clear = ~|(claim_select & slot_claims);

  // converts keep off the slot's ports after two held cycles, and at once while the op in the
  // slot is its context's oldest entry or another context's oldest op is near urgent
  assign slot_hold_port = (slot_go && (stall_reg == STALL_LIMIT || slot_keep)) ? slot_ports :
                                                                                {PORT_N{1'b0}};

  // writeback reservations, entry k for the cycle k ahead
  reg     [       RESV_N-1:0] resv_valid_reg;
  reg     [       RESV_N-1:0] resv_valid_next;
  reg     [RESV_N*BANK_W-1:0] resv_bank_reg;
  reg     [RESV_N*BANK_W-1:0] resv_bank_next;
  reg     [ RESV_N*CTX_W-1:0] resv_ctx_reg;
  reg     [ RESV_N*CTX_W-1:0] resv_ctx_next;
  reg     [RESV_N*PREG_W-1:0] resv_pd_reg;
  reg     [RESV_N*PREG_W-1:0] resv_pd_next;

  // trap enable of each booked group, and the marks that arrive four cycles before writeback
  reg     [       RESV_N-1:0] resv_trap_reg;
  reg     [       RESV_N-1:0] resv_trap_next;
  reg     [      MARK_AT-1:0] resv_mark_reg;
  reg     [      MARK_AT-1:0] resv_mark_next;
  reg     [        CTX_N-1:0] trap_hold_reg;
  // contexts with a marked group among the next four writebacks, kept a cycle ahead
  reg     [        CTX_N-1:0] marked_reg;
  reg     [        CTX_N-1:0] marked_next;
  reg     [        CTX_N-1:0] trap_hold_next;
  reg                         mark_now;

  // read stage and data stage
  reg                         read_valid_reg;
  reg     [        CTX_W-1:0] read_ctx_reg;
  reg     [        ROB_W-1:0] read_rob_reg;
  reg                         read_group_reg;
  reg     [       PREG_W-1:0] read_pd_reg;
  reg     [         RM_W-1:0] read_rm_reg;
  reg     [       KIND_W-1:0] read_kind_reg;
  reg     [     SCALAR_W-1:0] read_scalar_reg;
  reg     [       BANK_W-1:0] read_bank_a_reg;
  reg     [       BANK_W-1:0] read_bank_b_reg;
  reg     [       BANK_W-1:0] read_bank_c_reg;
  reg     [              2:0] read_arrive_reg;
  reg                         read_last_reg;

  reg                         data_valid_reg;
  reg     [        CTX_W-1:0] data_ctx_reg;
  reg     [        ROB_W-1:0] data_rob_reg;
  reg                         data_group_reg;
  reg     [       PREG_W-1:0] data_pd_reg;
  reg     [         RM_W-1:0] data_rm_reg;
  reg     [       KIND_W-1:0] data_kind_reg;
  reg     [     SCALAR_W-1:0] data_scalar_reg;
  reg     [       BANK_W-1:0] data_bank_a_reg;
  reg     [       BANK_W-1:0] data_bank_b_reg;
  reg     [       BANK_W-1:0] data_bank_c_reg;
  reg     [              2:0] data_arrive_reg;
  reg                         data_last_reg;

  // issue of one read cycle
  reg     [      ENTRY_W-1:0] grant_entry;
  reg     [        CTX_W-1:0] grant_ctx;
  reg     [              3:0] grant_plan;
  reg     [       PORT_N-1:0] grant_ports_a;
  reg     [       PORT_N-1:0] grant_ports_b;
  reg     [       PORT_N-1:0] grant_ports_c;
  reg     [ PORT_N*ROW_W-1:0] grant_rows;
  reg     [      ENTRY_W-1:0] cur;
  reg     [        CTX_W-1:0] cur_ctx;
  reg                         cur_group;
  reg     [      PHASE_W-1:0] cur_phase;
  reg     [       KIND_W-1:0] cur_kind;
  reg                         cur_fmaw;
  reg     [       BANK_W-1:0] cur_bank_c;
  reg     [       PREG_W-1:0] cur_pd;
  reg     [              3:0] cur_plan;
  reg     [       PORT_N-1:0] ports_a;
  reg     [       PORT_N-1:0] ports_b;
  reg     [       PORT_N-1:0] ports_c;
  integer                     port;
  integer                     offset;
  integer                     picked;
  integer                     owner;
  integer                     held;

  // counter events leave through registers
  reg     [        CTX_N-1:0] slot_event;
  reg                         last_read;
  reg     [        CTX_N-1:0] select_wait_reg;
  reg     [        CTX_N-1:0] select_wait_next;
  reg     [      2*CTX_N-1:0] select_tail_reg;
  reg     [      2*CTX_N-1:0] select_tail_next;
  reg     [        CTX_N-1:0] select_hold_out;
  reg     [        CTX_N-1:0] lost_event;
  reg     [        CTX_N-1:0] slot_event_reg;
  reg     [        CTX_N-1:0] lost_event_reg;

  // a granted op's first read cycle is planned at the head, so the grant only selects its plan
  always @* begin
    grant_entry   = {ENTRY_W{1'b0}};
    grant_ctx     = {CTX_W{1'b0}};
    grant_plan    = 4'd0;
    grant_ports_a = {PORT_N{1'b0}};
    grant_ports_b = {PORT_N{1'b0}};
    grant_ports_c = {PORT_N{1'b0}};
    grant_rows    = {(PORT_N * ROW_W) {1'b0}};
    for (picked = 0; picked < CTX_N; picked = picked + 1) begin
      if (op_grant[picked]) begin
        grant_entry   = grant_entry | head_entry[picked*ENTRY_W+:ENTRY_W];
        grant_ctx     = grant_ctx | picked[CTX_W-1:0];
        grant_plan    = grant_plan | first_plan[picked*4+:4];
        grant_ports_a = grant_ports_a | first_ports_a[picked*PORT_N+:PORT_N];
        grant_ports_b = grant_ports_b | first_ports_b[picked*PORT_N+:PORT_N];
        grant_ports_c = grant_ports_c | first_ports_c[picked*PORT_N+:PORT_N];
        grant_rows    = grant_rows | first_rows[picked*PORT_N*ROW_W+:PORT_N*ROW_W];
      end
    end

    issue = (slot_go & slot_clear) | (|op_grant);
    cur = slot_go ? slot_entry_reg : grant_entry;
    cur_ctx = slot_go ? slot_ctx_reg : grant_ctx;
    cur_group = slot_go & slot_group_reg;
    cur_phase = slot_go ? slot_phase_reg : {PHASE_W{1'b0}};
    cur_kind = cur[`JV_FQ_KIND+:KIND_W];
    cur_fmaw = cur_kind != KIND_FMA_VV;
    cur_bank_c = cur_group ? cur[`JV_FQ_PC1+:BANK_W] : cur[`JV_FQ_PC0+:BANK_W];
    cur_pd = cur_group ? cur[`JV_FQ_PD1+:PREG_W] : cur[`JV_FQ_PD0+:PREG_W];
    cur_plan = slot_go ? slot_plan : grant_plan;
    ports_a = slot_go ? slot_ports_a : grant_ports_a;
    ports_b = slot_go ? slot_ports_b : grant_ports_b;
    ports_c = slot_go ? slot_ports_c : grant_ports_c;
  end

  always @* begin
    if (!issue) begin
      rd_en_next = {PORT_N{1'b0}};
    end else if (slot_go) begin
      rd_en_next = ports_a | ports_b | ports_c;
    end else begin
      rd_en_next = grant_ports_a | grant_ports_b | grant_ports_c;
    end
    for (port = 0; port < PORT_N; port = port + 1) begin
      if (!slot_go) begin
        rd_row_next[port*ROW_W+:ROW_W] = grant_rows[port*ROW_W+:ROW_W];
      end else if (slot_ports_a[port]) begin
        rd_row_next[port*ROW_W+:ROW_W] = slot_entry_reg[`JV_FQ_PA0+BANK_W+:ROW_W];
      end else if (slot_ports_b[port]) begin
        rd_row_next[port*ROW_W+:ROW_W] = slot_entry_reg[`JV_FQ_PB+BANK_W+:ROW_W];
      end else begin
        rd_row_next[port*ROW_W+:ROW_W] = slot_group_reg ? slot_entry_reg[`JV_FQ_PC1+BANK_W+:ROW_W] :
                                                          slot_entry_reg[`JV_FQ_PC0+BANK_W+:ROW_W];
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
      if (!cur_plan[`JV_PLAN_LAST]) begin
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
    resv_valid_next[RESV_N-1] = issue & cur_plan[`JV_PLAN_LAST];
    resv_bank_next[(RESV_N-1)*BANK_W+:BANK_W] = cur_pd[BANK_W-1:0];
    resv_ctx_next[(RESV_N-1)*CTX_W+:CTX_W] = cur_ctx;
    resv_pd_next[(RESV_N-1)*PREG_W+:PREG_W] = cur_pd;
    for (offset = 0; offset < RESV_N - 1; offset = offset + 1) begin
      resv_trap_next[offset] = resv_trap_reg[offset+1];
    end
    resv_trap_next[RESV_N-1] = cur[`JV_FQ_TRAP_EN];

    // a mark belongs to the group booked four cycles before its writeback
    mark_now = fma_mark & resv_valid_reg[MARK_AT] & resv_trap_reg[MARK_AT];
    for (offset = 0; offset < MARK_AT - 1; offset = offset + 1) begin
      resv_mark_next[offset] = resv_mark_reg[offset+1];
    end
    resv_mark_next[MARK_AT-1] = mark_now;

    // a marked group holds its context until its writeback, and an overflow until the flush
    for (held = 0; held < CTX_N; held = held + 1) begin
      trap_hold_next[held] = ~flush[held] & (trap_hold_reg[held] | (wb_overflow & resv_valid_reg[0] &
                             resv_trap_reg[0] & (resv_ctx_reg[0+:CTX_W] == held[CTX_W-1:0])));
      mark_hold[held] = marked_reg[held] |
          (mark_now & (resv_ctx_reg[MARK_AT*CTX_W+:CTX_W] == held[CTX_W-1:0]));
      marked_next[held] = 1'b0;
      for (offset = 0; offset < MARK_AT; offset = offset + 1) begin
        if (resv_valid_next[offset] && resv_mark_next[offset] &&
            resv_ctx_next[offset*CTX_W+:CTX_W] == held[CTX_W-1:0]) begin
          marked_next[held] = 1'b1;
        end
      end
    end

    // a predicted op holds its context from the cycle after its grant until two cycles after
    // its last read cycle, when the marks of all its groups have arrived
    last_read = issue & cur_plan[`JV_PLAN_LAST] & (~cur_fmaw | cur_group);
    for (held = 0; held < CTX_N; held = held + 1) begin
      select_wait_next[held] = ~flush[held] & ((op_grant[held] & predict[held]) |
          (select_wait_reg[held] & ~(last_read & (cur_ctx == held[CTX_W-1:0]))));
      if (flush[held]) begin
        select_tail_next[held*2+:2] = 2'd0;
      end else if (select_wait_reg[held] && last_read && cur_ctx == held[CTX_W-1:0]) begin
        select_tail_next[held*2+:2] = 2'd2;
      end else if (select_tail_reg[held*2+:2] != 2'd0) begin
        select_tail_next[held*2+:2] = select_tail_reg[held*2+:2] - 2'd1;
      end else begin
        select_tail_next[held*2+:2] = 2'd0;
      end
      select_hold_out[held] = select_wait_reg[held] | (select_tail_reg[held*2+:2] != 2'd0);
    end

    // counter events
    for (owner = 0; owner < CTX_N; owner = owner + 1) begin
      slot_event[owner] = (issue | slot_go) & (cur_ctx == owner[CTX_W-1:0]);
      lost_event[owner] = (issue | slot_go) & (cur_ctx != owner[CTX_W-1:0]) & op_ready[owner];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      select_wait_reg <= {CTX_N{1'b0}};
      select_tail_reg <= {(2 * CTX_N) {1'b0}};
    end else begin
      select_wait_reg <= select_wait_next;
      select_tail_reg <= select_tail_next;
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
      resv_trap_reg  <= {RESV_N{1'b0}};
      resv_mark_reg  <= {MARK_AT{1'b0}};
      marked_reg     <= {CTX_N{1'b0}};
      trap_hold_reg  <= {CTX_N{1'b0}};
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
      resv_trap_reg  <= resv_trap_next;
      resv_mark_reg  <= resv_mark_next;
      marked_reg     <= marked_next;
      trap_hold_reg  <= trap_hold_next;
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

    read_rob_reg    <= cur[`JV_FQ_ROB+:ROB_W];
    read_group_reg  <= cur_group;
    read_pd_reg     <= cur_pd;
    read_rm_reg     <= cur[`JV_FQ_RM+:RM_W];
    read_kind_reg   <= cur_kind;
    read_scalar_reg <= cur[`JV_FQ_SCALAR+:SCALAR_W];
    read_bank_a_reg <= cur[`JV_FQ_PA0+:BANK_W];
    read_bank_b_reg <= cur[`JV_FQ_PB+:BANK_W];
    read_bank_c_reg <= cur_bank_c;
    read_arrive_reg <= cur_plan[2:0];
    read_last_reg   <= cur_plan[`JV_PLAN_LAST];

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

  assign fma_in_valid = data_valid_reg & data_last_reg & ~flush[data_ctx_reg];
  assign fma_in_tag   = {data_pd_reg, data_group_reg, data_rob_reg, data_ctx_reg};
  assign fma_in_rm    = data_rm_reg;

  assign ev_fma_slot  = slot_event_reg;
  assign ev_fma_lost  = lost_event_reg;
  assign resv_valid   = resv_valid_reg;
  assign resv_bank    = resv_bank_reg;
  assign resv_ctx     = resv_ctx_reg;
  assign resv_pd      = resv_pd_reg[0+:(`JV_AHEAD_N+1)*PREG_W];
  assign trap_hold    = trap_hold_reg;
  assign select_hold  = select_hold_out;
  assign slot_busy    = slot_busy_reg;
  assign slot_ctx     = slot_ctx_reg;
  assign slot_rob     = slot_entry_reg[`JV_FQ_ROB+:ROB_W];
  assign pipe_valid   = {data_valid_reg, read_valid_reg};
  assign pipe_ctx     = {data_ctx_reg, read_ctx_reg};

endmodule
