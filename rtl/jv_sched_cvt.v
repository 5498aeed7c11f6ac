`include "jv_defs.vh"

module jv_sched_cvt (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire [                         `JV_CTX_N-1:0] flush,
    input  wire                                          disp_valid,
    // convert queues keep the context, reorder index, opcode, rounding mode and registers
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                        `JV_DISP_W-1:0] disp_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [                         `JV_CTX_N-1:0] cvt_room,
    input  wire [                      2*`JV_PREG_N-1:0] ready_next,
    input  wire [            `JV_SUM_W*2*`JV_PREG_N-1:0] summary,
    input  wire [               `JV_CTX_N*`JV_ROB_W-1:0] rob_head,
    input  wire [                         `JV_CTX_N-1:0] rob_head_valid,
    input  wire [                        `JV_PORT_N-1:0] hold_port,
    input  wire [                        `JV_PORT_N-1:0] urgent_hold_port,
    input  wire [                        `JV_PORT_N-1:0] block_rd_port,
    input  wire [                        `JV_PORT_N-1:0] block_wr_port,
    input  wire                                          resv_ahead_valid,
    input  wire [                        `JV_BANK_W-1:0] resv_ahead_bank,
    input  wire [                      2*`JV_PORT_N-1:0] buffer_count,
    input  wire [                        `JV_PORT_N-1:0] buffer_aged,
    input  wire                                          wb_valid,
    input  wire [                        `JV_PREG_W-1:0] wb_pd,
    input  wire [                         `JV_CTX_W-1:0] wb_ctx,
    input  wire [                          `JV_VLEN-1:0] wb_result,
    input  wire [             `JV_PORT_N*`JV_HALF_W-1:0] rd_data,
    output reg  [                        `JV_PORT_N-1:0] rd_en_next,
    output reg  [              `JV_CTX_N*`JV_PORT_N-1:0] claim_ports,
    output reg  [              `JV_PORT_N*`JV_ROW_W-1:0] rd_row_next,
    output wire                                          cvt_in_valid,
    output wire [                        `JV_XTAG_W-1:0] cvt_in_tag,
    output wire [                        `JV_CVTK_W-1:0] cvt_in_kind,
    output wire [                          `JV_RM_W-1:0] cvt_in_rm,
    output wire [                          `JV_VLEN-1:0] cvt_in_data,
    input  wire                                          cvt_out_valid,
    output wire                                          arrive_valid,
    output wire                                          arrive_due,
    output wire [                                   1:0] arrive_halves,
    output wire [                                   1:0] arrive_direct,
    output reg  [                        `JV_PORT_N-1:0] direct_next,
    output reg  [                        `JV_BANK_N-1:0] block_wr_bank,
    output reg  [                        `JV_BANK_N-1:0] urgent_rd_bank,
    output reg  [                        `JV_BANK_N-1:0] urgent_wr_bank,
    output wire [`JV_CTX_N*($clog2(`JV_UQ_DEPTH)+1)-1:0] queue_count,
    output wire [                         `JV_CTX_N-1:0] grant,
    output wire [                                   3:0] pipe_valid,
    output wire [                       4*`JV_CTX_W-1:0] pipe_ctx,
    output wire [                      4*`JV_PREG_W-1:0] pipe_pd,
    output wire [                                   7:0] pipe_halves,
    output wire [              `JV_CTX_N*`JV_PREG_W-1:0] head_pd,
    output wire [                       `JV_CTX_N*2-1:0] head_halves,
    output wire [                         `JV_CTX_N-1:0] ev_cvt_group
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
  localparam HALF_W = `JV_HALF_W;
  localparam VLEN = `JV_VLEN;
  localparam KIND_W = `JV_CVTK_W;
  localparam DEPTH = `JV_UQ_DEPTH;
  localparam FWD_N = 3;
  localparam WAIT_W = 4;
  localparam [WAIT_W-1:0] AGED_WAIT = 8;

  // queue entry fields
  localparam E_ROB = 0;
  localparam E_KIND = E_ROB + ROB_W;
  localparam E_RM = E_KIND + KIND_W;
  localparam E_PD0 = E_RM + RM_W;
  localparam E_PD1 = E_PD0 + PREG_W;
  localparam E_PA0 = E_PD1 + PREG_W;
  localparam E_PA1 = E_PA0 + PREG_W;
  localparam E_TRAP = E_PA1 + PREG_W;
  localparam ENTRY_W = E_TRAP + 1;
  localparam SUM_W = `JV_SUM_W;

  function automatic [1:0] halves_ready;
    input [2*`JV_PREG_N-1:0] bits;
    input [PREG_W-1:0] preg;
    begin
      halves_ready = bits[{preg, 1'b0}+:2];
    end
  endfunction

  // O254 of either half: an fp32 element of the register may narrow to an overflow
  function automatic may_overflow;
    input [SUM_W*2*`JV_PREG_N-1:0] bits;
    input [PREG_W-1:0] preg;
    begin
      may_overflow = bits[SUM_W*{preg, 1'b0}+`JV_SUM_O254] | bits[SUM_W*{preg, 1'b1}+`JV_SUM_O254];
    end
  endfunction

  function automatic [PORT_N-1:0] bank_ports;
    input [BANK_W-1:0] bank;
    input [1:0] halves;
    begin
      bank_ports = {{(PORT_N - 2) {1'b0}}, halves} << {bank, 1'b0};
    end
  endfunction

  function automatic [BANK_N-1:0] bank_bit;
    input [BANK_W-1:0] bank;
    begin
      bank_bit = {{(BANK_N - 1) {1'b0}}, 1'b1} << bank;
    end
  endfunction

  function automatic [HALF_W-1:0] port_data;
    input [PORT_N*HALF_W-1:0] data;
    input [BANK_W-1:0] bank;
    input half;
    begin
      port_data = data[{bank, half}*HALF_W+:HALF_W];
    end
  endfunction

  // capture at the end of the rename cycle
  wire [     CTX_W-1:0] disp_ctx = disp_bus[`JV_DISP_CTX];
  wire [`JV_UOPC_W-1:0] disp_opc = disp_bus[`JV_DISP_OPC];
  reg  [    KIND_W-1:0] disp_kind;
  reg                   disp_cvt;

  always @* begin
    disp_cvt = disp_valid;
    case (disp_opc)
      `JV_UOPC_CVT_N: disp_kind = `JV_CVTK_NARROW;
      `JV_UOPC_CVT_W: disp_kind = `JV_CVTK_WIDEN;
      `JV_UOPC_MOV:   disp_kind = `JV_CVTK_MOVE;
      default: begin
        disp_kind = `JV_CVTK_MOVE;
        disp_cvt  = 1'b0;
      end
    endcase
  end

  wire [ENTRY_W-1:0] disp_entry = {
    disp_bus[`JV_DISP_TRAP_EN],
    disp_bus[`JV_DISP_PA1],
    disp_bus[`JV_DISP_PA0],
    disp_bus[`JV_DISP_PD1],
    disp_bus[`JV_DISP_PD0],
    disp_bus[`JV_DISP_RM],
    disp_kind,
    disp_bus[`JV_DISP_ROB]
  };

  wire [CTX_N-1:0] head_valid;
  wire [CTX_N*ENTRY_W-1:0] head_entry;
  wire [CTX_N*ENTRY_W-1:0] follow_entry;
  wire [CTX_N-1:0] pop;
  reg [CTX_N-1:0] select;

  // one op is dispatched and one popped per cycle, so the four queues share one macro
  jv_sched_shared_queue #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (flush),
      .push        (disp_cvt ? ({{(CTX_N - 1) {1'b0}}, 1'b1} << disp_ctx) : {CTX_N{1'b0}}),
      .push_entry  (disp_entry),
      .pop         (pop),
      .head_valid  (head_valid),
      .head_entry  (head_entry),
      .follow_entry(follow_entry),
      .room        (cvt_room),
      .count       (queue_count)
  );

  // recent fma writebacks, newest first
  reg     [       FWD_N-1:0] fwd_valid_reg;
  reg     [FWD_N*PREG_W-1:0] fwd_pd_reg;
  reg     [ FWD_N*CTX_W-1:0] fwd_ctx_reg;
  reg     [  FWD_N*VLEN-1:0] fwd_data_reg;

  // per-context group and wait state
  reg     [       CTX_N-1:0] group_reg;
  reg     [       CTX_N-1:0] group_next;

  // ready halves of the source of each head group, looked up a cycle ahead for the head and
  // group that the context has then, because the pick feeds the fma grant
  reg     [     CTX_N*2-1:0] src_halves_reg;
  reg     [     CTX_N*2-1:0] src_halves_next;

  // an oldest trap-enabled narrowing op that may overflow goes first, from the cycle after
  // it turns oldest
  reg     [       CTX_N-1:0] urgent_reg;
  reg     [       CTX_N-1:0] urgent_next;
  reg     [CTX_N*WAIT_W-1:0] wait_reg;
  reg     [CTX_N*WAIT_W-1:0] wait_next;
  reg     [       CTX_W-1:0] pointer_reg;
  reg     [       CTX_W-1:0] pointer_next;

  // select, read, data, lane and out stages
  reg                        read_valid_reg;
  reg     [       CTX_W-1:0] read_ctx_reg;
  reg     [       ROB_W-1:0] read_rob_reg;
  reg                        read_group_reg;
  reg     [      KIND_W-1:0] read_kind_reg;
  reg     [        RM_W-1:0] read_rm_reg;
  reg     [      PREG_W-1:0] read_pd_reg;
  reg     [             1:0] read_halves_reg;
  reg     [             1:0] read_direct_reg;
  reg                        read_bypass_reg;
  reg                        read_bypass_old_reg;
  reg     [      BANK_W-1:0] read_src_bank_reg;
  reg                        read_shift_reg;

  reg                        data_valid_reg;
  reg     [       CTX_W-1:0] data_ctx_reg;
  reg     [       ROB_W-1:0] data_rob_reg;
  reg                        data_group_reg;
  reg     [      KIND_W-1:0] data_kind_reg;
  reg     [        RM_W-1:0] data_rm_reg;
  reg     [      PREG_W-1:0] data_pd_reg;
  reg     [             1:0] data_halves_reg;
  reg     [             1:0] data_direct_reg;
  reg                        data_bypass_reg;
  reg     [      BANK_W-1:0] data_src_bank_reg;
  reg                        data_shift_reg;
  reg     [        VLEN-1:0] data_source_reg;

  reg                        lane_valid_reg;
  reg     [       CTX_W-1:0] lane_ctx_reg;
  reg     [      PREG_W-1:0] lane_pd_reg;
  reg     [      BANK_W-1:0] lane_bank_reg;
  reg     [             1:0] lane_halves_reg;
  reg     [             1:0] lane_direct_reg;

  reg                        out_valid_reg;
  reg     [       CTX_W-1:0] out_ctx_reg;
  reg     [      PREG_W-1:0] out_pd_reg;
  reg     [      BANK_W-1:0] out_bank_reg;
  reg     [             1:0] out_halves_reg;
  reg     [             1:0] out_direct_reg;

  integer                    ctx;
  integer                    step;
  integer                    port;
  integer                    half;
  integer                    entry;
  integer                    cand;
  integer                    pick;
  integer                    row_port;
  integer                    aged_port;

  // results owed to each write buffer: held entries and buffered groups in flight
  reg     [      PORT_N-1:0] buffer_full;
  reg     [             2:0] owed;

  always @* begin
    for (port = 0; port < PORT_N; port = port + 1) begin
      owed = {1'b0, buffer_count[port*2+:2]};
      owed = owed + {2'b00, read_valid_reg & (read_pd_reg[BANK_W-1:0] == port[BANK_W:1]) &
                            read_halves_reg[port[0]] & ~read_direct_reg[port[0]]};
      owed = owed + {2'b00, data_valid_reg & (data_pd_reg[BANK_W-1:0] == port[BANK_W:1]) &
                            data_halves_reg[port[0]] & ~data_direct_reg[port[0]]};
      owed = owed + {2'b00, lane_valid_reg & (lane_bank_reg == port[BANK_W:1]) &
                            lane_halves_reg[port[0]] & ~lane_direct_reg[port[0]]};
      owed = owed + {2'b00, out_valid_reg & (out_bank_reg == port[BANK_W:1]) &
                            out_halves_reg[port[0]] & ~out_direct_reg[port[0]]};
      buffer_full[port] = owed >= 3'd2;

      direct_next[port] = lane_valid_reg & (lane_bank_reg == port[BANK_W:1]) &
                          lane_halves_reg[port[0]] & lane_direct_reg[port[0]];
    end
  end

  // head groups
  // a whole head entry, of which each test reads a few fields
  /* verilator lint_off UNUSEDSIGNAL */
  reg [     ENTRY_W-1:0] head;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [      KIND_W-1:0] head_kind;
  reg                    head_group;
  reg [      PREG_W-1:0] head_src;
  reg [             1:0] head_need;
  reg [CTX_N*PREG_W-1:0] cand_pd;
  reg [CTX_N*PREG_W-1:0] cand_src;
  reg [     CTX_N*2-1:0] cand_halves;
  reg [     CTX_N*2-1:0] cand_direct;
  reg [       CTX_N-1:0] cand_bypass;
  reg [       CTX_N-1:0] cand_bypass_old;
  reg [       CTX_N-1:0] cand_last;
  reg [CTX_N*PORT_N-1:0] cand_ports;
  reg [       CTX_N-1:0] src_ready;
  reg [       CTX_N-1:0] eligible;
  reg [       CTX_N-1:0] candidate;
  reg                    hit_new;
  reg                    hit_old;
  reg                    fma_ahead;
  reg [             1:0] buffered;
  reg [      BANK_W-1:0] dest_bank;
  reg                    found;
  reg [       CTX_W-1:0] index;

  always @* begin
    block_wr_bank  = {BANK_N{1'b0}};
    urgent_rd_bank = {BANK_N{1'b0}};
    urgent_wr_bank = {BANK_N{1'b0}};

    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      head = head_entry[ctx*ENTRY_W+:ENTRY_W];
      head_kind = head[E_KIND+:KIND_W];
      head_group = group_reg[ctx];

      // group g of a narrowing op reads register g of the pair, a widening op half g
      head_src = (head_kind == `JV_CVTK_NARROW && head_group) ? head[E_PA1+:PREG_W] :
                                                               head[E_PA0+:PREG_W];
      if (head_kind == `JV_CVTK_WIDEN) begin
        head_need = head_group ? 2'b10 : 2'b01;
      end else begin
        head_need = 2'b11;
      end
      cand_src[ctx*PREG_W+:PREG_W] = head_src;
      cand_pd[ctx*PREG_W+:PREG_W] = (head_kind == `JV_CVTK_WIDEN && head_group) ?
                                    head[E_PD1+:PREG_W] : head[E_PD0+:PREG_W];
      if (head_kind == `JV_CVTK_NARROW) begin
        cand_halves[ctx*2+:2] = head_group ? 2'b10 : 2'b01;
      end else begin
        cand_halves[ctx*2+:2] = 2'b11;
      end
      cand_last[ctx] = (head_kind == `JV_CVTK_MOVE) | head_group;
      src_ready[ctx] = head_valid[ctx] & ((src_halves_reg[ctx*2+:2] & head_need) == head_need);

      // source from the bypass, or from read ports the fma leaves free
      hit_new = fwd_valid_reg[0] & (fwd_pd_reg[0+:PREG_W] == head_src);
      hit_old = fwd_valid_reg[1] & (fwd_pd_reg[PREG_W+:PREG_W] == head_src);
      cand_bypass[ctx] = hit_new | hit_old;
      cand_bypass_old[ctx] = ~hit_new;
      cand_ports[ctx*PORT_N+:PORT_N] = bank_ports(head_src[BANK_W-1:0], head_need);
      claim_ports[ctx*PORT_N+:PORT_N] = cand_bypass[ctx] ? {PORT_N{1'b0}} :
                                                          cand_ports[ctx*PORT_N+:PORT_N];

      // an urgent op keeps new fma ops off its destination bank, and off the source banks of
      // its remaining groups while the next one has its source ready
      if (urgent_reg[ctx]) begin
        urgent_wr_bank = urgent_wr_bank | bank_bit(head[E_PD0+:BANK_W]);
        if (src_ready[ctx]) begin
          urgent_rd_bank = urgent_rd_bank | bank_bit(head[E_PA1+:BANK_W]) |
              (head_group ? {BANK_N{1'b0}} : bank_bit(head[E_PA0+:BANK_W]));
        end
      end

      // a head group kept waiting for its write buffer holds new fma writebacks off its bank
      if (wait_reg[ctx*WAIT_W+:WAIT_W] == AGED_WAIT) begin
        block_wr_bank = block_wr_bank | bank_bit(cand_pd[ctx*PREG_W+:BANK_W]);
      end
    end

    // so does a result that has waited in a write buffer
    for (aged_port = 0; aged_port < PORT_N; aged_port = aged_port + 1) begin
      if (buffer_aged[aged_port]) begin
        block_wr_bank = block_wr_bank | bank_bit(aged_port[BANK_W:1]);
      end
    end
  end

  always @* begin
    for (cand = 0; cand < CTX_N; cand = cand + 1) begin
      // a write slot taken by an fma writeback or an aged load sends the half to its buffer,
      // and so does a result that has waited long in that buffer, so that it drains
      dest_bank = cand_pd[cand*PREG_W+:BANK_W];
      fma_ahead = resv_ahead_valid & (resv_ahead_bank == dest_bank);
      for (half = 0; half < 2; half = half + 1) begin
        cand_direct[cand*2+half] = cand_halves[cand*2+half] & ~fma_ahead &
                                  ~block_wr_port[{dest_bank, half[0]}] &
                                  ~buffer_aged[{dest_bank, half[0]}];
        buffered[half] = cand_halves[cand*2+half] & ~cand_direct[cand*2+half] &
                         buffer_full[{dest_bank, half[0]}];
      end

      // an urgent group gives way only to the read cycles that the slot holds, to a due op's
      // first read cycle and to an aged store read
      eligible[cand] = src_ready[cand] & ~flush[cand] & ~|buffered &
                      (cand_bypass[cand] |
                       ~|(cand_ports[cand*PORT_N+:PORT_N] &
                          ((urgent_reg[cand] ? urgent_hold_port : hold_port) | block_rd_port)));
    end

    // an urgent group goes first, then a group in the last cycle of its bypass window, then
    // round robin from the pointer, which stays on a context until its op's last group goes
    // so that a chained group 1 follows its group 0
    candidate = |(eligible & urgent_reg) ? eligible & urgent_reg :
        |(eligible & cand_bypass & cand_bypass_old) ?
        eligible & cand_bypass & cand_bypass_old : eligible;
    select = {CTX_N{1'b0}};
    found = 1'b0;
    pointer_next = pointer_reg;
    for (step = 0; step < CTX_N; step = step + 1) begin
      index = pointer_reg + step[CTX_W-1:0];
      if (!found && candidate[index]) begin
        select[index] = 1'b1;
        found = 1'b1;
        pointer_next = cand_last[index] ? index + {{(CTX_W - 1) {1'b0}}, 1'b1} : index;
      end
    end

    for (cand = 0; cand < CTX_N; cand = cand + 1) begin
      if (flush[cand]) begin
        group_next[cand] = 1'b0;
      end else if (select[cand]) begin
        group_next[cand] = ~cand_last[cand];
      end else begin
        group_next[cand] = group_reg[cand];
      end

      if (flush[cand] || select[cand] || !src_ready[cand]) begin
        wait_next[cand*WAIT_W+:WAIT_W] = {WAIT_W{1'b0}};
      end else if (wait_reg[cand*WAIT_W+:WAIT_W] != AGED_WAIT) begin
        wait_next[cand*WAIT_W+:WAIT_W] = wait_reg[cand*WAIT_W+:WAIT_W] + {{(WAIT_W - 1) {1'b0}}, 1'b1};
      end else begin
        wait_next[cand*WAIT_W+:WAIT_W] = wait_reg[cand*WAIT_W+:WAIT_W];
      end
    end
  end

  assign pop = select & cand_last;

  // the next group's source: group 1 of the head after its group 0 goes, the next entry's
  // group 0 after a pop or a push into the empty queue, otherwise the same
  integer next_ctx;
  reg next_narrow;
  reg [1:0] next_pa0;
  reg [1:0] next_pa1;
  reg [1:0] next_follow;

  always @* begin
    for (next_ctx = 0; next_ctx < CTX_N; next_ctx = next_ctx + 1) begin
      next_narrow = head_entry[next_ctx*ENTRY_W+E_KIND+:KIND_W] == `JV_CVTK_NARROW;
      next_pa0 = halves_ready(ready_next, head_entry[next_ctx*ENTRY_W+E_PA0+:PREG_W]);
      next_pa1 = halves_ready(ready_next, head_entry[next_ctx*ENTRY_W+E_PA1+:PREG_W]);
      next_follow = halves_ready(ready_next, follow_entry[next_ctx*ENTRY_W+E_PA0+:PREG_W]);
      if (select[next_ctx] && !cand_last[next_ctx]) begin
        src_halves_next[next_ctx*2+:2] = next_narrow ? next_pa1 : next_pa0;
      end else if (pop[next_ctx] || !head_valid[next_ctx]) begin
        src_halves_next[next_ctx*2+:2] = next_follow;
      end else begin
        src_halves_next[next_ctx*2+:2] = (next_narrow && group_reg[next_ctx]) ? next_pa1 : next_pa0;
      end
    end
  end

  integer urgent_ctx;
  reg [ENTRY_W-1:0] urgent_head;
  reg urgent_pa0;
  reg urgent_pa1;

  always @* begin
    for (urgent_ctx = 0; urgent_ctx < CTX_N; urgent_ctx = urgent_ctx + 1) begin
      urgent_head = head_entry[urgent_ctx*ENTRY_W+:ENTRY_W];
      urgent_pa0 = may_overflow(summary, urgent_head[E_PA0+:PREG_W]);
      urgent_pa1 = may_overflow(summary, urgent_head[E_PA1+:PREG_W]);
      urgent_next[urgent_ctx] = head_valid[urgent_ctx] & ~flush[urgent_ctx] & ~pop[urgent_ctx] &
          (urgent_head[E_KIND+:KIND_W] == `JV_CVTK_NARROW) & urgent_head[E_TRAP] &
          rob_head_valid[urgent_ctx] &
          (rob_head[urgent_ctx*ROB_W+:ROB_W] == urgent_head[E_ROB+:ROB_W]) & (urgent_pa0 | urgent_pa1);
    end
  end

  // selected group into the read stage
  reg [ENTRY_W-1:0] sel_entry;
  reg [  CTX_W-1:0] sel_ctx;
  reg               sel_group;
  reg [ PREG_W-1:0] sel_pd;
  reg [ PREG_W-1:0] sel_src;
  reg [        1:0] sel_halves;
  reg [        1:0] sel_direct;
  reg               sel_bypass;
  reg               sel_bypass_old;
  reg [ PORT_N-1:0] sel_ports;

  always @* begin
    sel_entry      = {ENTRY_W{1'b0}};
    sel_ctx        = {CTX_W{1'b0}};
    sel_group      = 1'b0;
    sel_pd         = {PREG_W{1'b0}};
    sel_src        = {PREG_W{1'b0}};
    sel_halves     = 2'b00;
    sel_direct     = 2'b00;
    sel_bypass     = 1'b0;
    sel_bypass_old = 1'b0;
    sel_ports      = {PORT_N{1'b0}};
    for (pick = 0; pick < CTX_N; pick = pick + 1) begin
      if (select[pick]) begin
        sel_entry      = sel_entry | head_entry[pick*ENTRY_W+:ENTRY_W];
        sel_ctx        = sel_ctx | pick[CTX_W-1:0];
        sel_group      = sel_group | group_reg[pick];
        sel_pd         = sel_pd | cand_pd[pick*PREG_W+:PREG_W];
        sel_src        = sel_src | cand_src[pick*PREG_W+:PREG_W];
        sel_halves     = sel_halves | cand_halves[pick*2+:2];
        sel_direct     = sel_direct | cand_direct[pick*2+:2];
        sel_bypass     = sel_bypass | cand_bypass[pick];
        sel_bypass_old = sel_bypass_old | cand_bypass_old[pick];
        sel_ports      = sel_ports | cand_ports[pick*PORT_N+:PORT_N];
      end
    end

    rd_en_next = sel_bypass ? {PORT_N{1'b0}} : sel_ports;
    for (row_port = 0; row_port < PORT_N; row_port = row_port + 1) begin
      rd_row_next[row_port*ROW_W+:ROW_W] = sel_src[PREG_W-1:BANK_W];
    end
  end

  // bypass data leaves the shift register in the read cycle
  wire [VLEN-1:0] fwd_pick = read_bypass_old_reg ? fwd_data_reg[2*VLEN+:VLEN] :
                                                  fwd_data_reg[VLEN+:VLEN];

  always @(posedge clk) begin
    if (!rst_n) begin
      fwd_valid_reg   <= {FWD_N{1'b0}};
      fwd_pd_reg      <= {(FWD_N * PREG_W) {1'b0}};
      fwd_ctx_reg     <= {(FWD_N * CTX_W) {1'b0}};
      group_reg       <= {CTX_N{1'b0}};
      src_halves_reg  <= {(CTX_N * 2) {1'b0}};
      urgent_reg      <= {CTX_N{1'b0}};
      wait_reg        <= {(CTX_N * WAIT_W) {1'b0}};
      pointer_reg     <= {CTX_W{1'b0}};
      read_valid_reg  <= 1'b0;
      read_ctx_reg    <= {CTX_W{1'b0}};
      data_valid_reg  <= 1'b0;
      data_ctx_reg    <= {CTX_W{1'b0}};
      lane_valid_reg  <= 1'b0;
      lane_ctx_reg    <= {CTX_W{1'b0}};
      lane_bank_reg   <= {BANK_W{1'b0}};
      lane_halves_reg <= 2'b00;
      lane_direct_reg <= 2'b00;
      out_valid_reg   <= 1'b0;
      out_ctx_reg     <= {CTX_W{1'b0}};
      out_bank_reg    <= {BANK_W{1'b0}};
      out_halves_reg  <= 2'b00;
      out_direct_reg  <= 2'b00;
      read_pd_reg     <= {PREG_W{1'b0}};
      read_halves_reg <= 2'b00;
      read_direct_reg <= 2'b00;
      data_pd_reg     <= {PREG_W{1'b0}};
      data_halves_reg <= 2'b00;
      data_direct_reg <= 2'b00;
    end else begin
      fwd_valid_reg[0] <= wb_valid;
      fwd_pd_reg[0+:PREG_W] <= wb_pd;
      fwd_ctx_reg[0+:CTX_W] <= wb_ctx;
      for (entry = 1; entry < FWD_N; entry = entry + 1) begin
        fwd_valid_reg[entry] <= fwd_valid_reg[entry-1] &
                                ~flush[fwd_ctx_reg[(entry-1)*CTX_W+:CTX_W]];
        fwd_pd_reg[entry*PREG_W+:PREG_W] <= fwd_pd_reg[(entry-1)*PREG_W+:PREG_W];
        fwd_ctx_reg[entry*CTX_W+:CTX_W] <= fwd_ctx_reg[(entry-1)*CTX_W+:CTX_W];
      end

      group_reg       <= group_next;
      src_halves_reg  <= src_halves_next;
      urgent_reg      <= urgent_next;
      wait_reg        <= wait_next;
      pointer_reg     <= pointer_next;

      read_valid_reg  <= |select;
      read_ctx_reg    <= sel_ctx;
      read_pd_reg     <= sel_pd;
      read_halves_reg <= sel_halves;
      read_direct_reg <= sel_direct;

      data_valid_reg  <= read_valid_reg & ~flush[read_ctx_reg];
      data_ctx_reg    <= read_ctx_reg;
      data_pd_reg     <= read_pd_reg;
      data_halves_reg <= read_halves_reg;
      data_direct_reg <= read_direct_reg;

      lane_valid_reg  <= data_valid_reg & ~flush[data_ctx_reg];
      lane_ctx_reg    <= data_ctx_reg;
      lane_bank_reg   <= data_pd_reg[BANK_W-1:0];
      lane_halves_reg <= data_halves_reg;
      lane_direct_reg <= data_direct_reg;

      out_valid_reg   <= lane_valid_reg & ~flush[lane_ctx_reg];
      out_ctx_reg     <= lane_ctx_reg;
      out_bank_reg    <= lane_bank_reg;
      out_halves_reg  <= lane_halves_reg;
      out_direct_reg  <= lane_direct_reg;
    end
  end

  always @(posedge clk) begin
    fwd_data_reg <= {fwd_data_reg[0+:(FWD_N-1)*VLEN], wb_result};

    read_rob_reg <= sel_entry[E_ROB+:ROB_W];
    read_group_reg <= sel_group;
    read_kind_reg <= sel_entry[E_KIND+:KIND_W];
    read_rm_reg <= sel_entry[E_RM+:RM_W];
    read_bypass_reg <= sel_bypass;
    read_bypass_old_reg <= sel_bypass_old;
    read_src_bank_reg <= sel_src[BANK_W-1:0];
    read_shift_reg <= (sel_entry[E_KIND+:KIND_W] == `JV_CVTK_WIDEN) & sel_group;

    data_rob_reg <= read_rob_reg;
    data_group_reg <= read_group_reg;
    data_kind_reg <= read_kind_reg;
    data_rm_reg <= read_rm_reg;
    data_bypass_reg <= read_bypass_reg;
    data_src_bank_reg <= read_src_bank_reg;
    data_shift_reg <= read_shift_reg;
    data_source_reg     <= read_shift_reg ? {fwd_pick[HALF_W+:HALF_W], fwd_pick[HALF_W+:HALF_W]} :
                                            fwd_pick;
    lane_pd_reg <= data_pd_reg;
    out_pd_reg <= lane_pd_reg;
  end

  // operand from the bypass or from the register file
  wire [HALF_W-1:0] rf_low = port_data(rd_data, data_src_bank_reg, 1'b0);
  wire [HALF_W-1:0] rf_high = port_data(rd_data, data_src_bank_reg, 1'b1);

  assign cvt_in_valid = data_valid_reg & ~flush[data_ctx_reg];
  assign cvt_in_tag = {data_pd_reg, data_group_reg, data_rob_reg, data_ctx_reg};
  assign cvt_in_rm = data_rm_reg;
  assign cvt_in_data  = data_bypass_reg ? data_source_reg :
                                          {rf_high, data_shift_reg ? rf_high : rf_low};

  assign cvt_in_kind = data_kind_reg;

  // the group leaves the convert unit
  assign arrive_valid = out_valid_reg & cvt_out_valid & ~flush[out_ctx_reg];
  assign arrive_due = out_valid_reg & ~flush[out_ctx_reg];
  assign arrive_halves = out_halves_reg;
  assign arrive_direct = out_direct_reg;

  assign grant = select;
  assign pipe_valid = {out_valid_reg, lane_valid_reg, data_valid_reg, read_valid_reg};
  assign pipe_ctx = {out_ctx_reg, lane_ctx_reg, data_ctx_reg, read_ctx_reg};

  // registers that the groups in flight and each head group will write, for the fma readiness
  // predictions; every group sets its ready bits as it leaves the unit, direct or buffered
  assign pipe_pd = {out_pd_reg, lane_pd_reg, data_pd_reg, read_pd_reg};
  assign pipe_halves = {out_halves_reg, lane_halves_reg, data_halves_reg, read_halves_reg};
  assign head_pd = cand_pd;
  assign head_halves = cand_halves;
  assign ev_cvt_group = read_valid_reg ? ({{(CTX_N - 1) {1'b0}}, 1'b1} << read_ctx_reg) :
                                         {CTX_N{1'b0}};

endmodule
