`include "jv_defs.vh"

module jv_rename (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [             `JV_CTX_N-1:0] iq_valid,
    input  wire [   `JV_CTX_N*`JV_UOP_W-1:0] iq_uop,
    output wire [             `JV_CTX_N-1:0] iq_pop,
    input  wire [`JV_CTX_N*`JV_WEIGHT_W-1:0] csr_weight,
    input  wire [             `JV_CTX_N-1:0] fma_room,
    input  wire [             `JV_CTX_N-1:0] cvt_room,
    input  wire [             `JV_CTX_N-1:0] ld_room,
    input  wire [             `JV_CTX_N-1:0] st_room,
    input  wire [             `JV_CTX_N-1:0] ix_room,
    output wire                              disp_valid,
    output wire [            `JV_DISP_W-1:0] disp_bus,
    input  wire                              fma_done_valid,
    input  wire [            `JV_DONE_W-1:0] fma_done,
    input  wire                              cvt_done_valid,
    input  wire [            `JV_DONE_W-1:0] cvt_done,
    input  wire                              ld_done_valid,
    input  wire [            `JV_DONE_W-1:0] ld_done,
    input  wire                              st_done_valid,
    input  wire [            `JV_DONE_W-1:0] st_done,
    output wire [   `JV_CTX_N*`JV_ROB_W-1:0] rob_head,
    output wire [             `JV_CTX_N-1:0] rob_head_valid,
    output wire [             `JV_CTX_N-1:0] rob_empty,
    output wire [   `JV_CTX_N*`JV_ROB_W-1:0] rob_wait,
    output wire [             `JV_CTX_N-1:0] rob_wait_valid,
    output wire [             `JV_CTX_N-1:0] flush,
    output wire [            `JV_PREG_N-1:0] free_return,
    output wire [             `JV_CTX_N-1:0] trap_valid,
    output wire [ `JV_CTX_N*`JV_CAUSE_W-1:0] trap_cause,
    output wire [   `JV_CTX_N*`JV_TAG_W-1:0] trap_tag,
    output wire [  `JV_CTX_N*`JV_ELEM_W-1:0] trap_element,
    output wire [  `JV_CTX_N*`JV_FLAG_W-1:0] trap_flags,
    input  wire [             `JV_CTX_N-1:0] trap_ack,
    output wire [             `JV_CTX_N-1:0] retire_valid,
    output wire [             `JV_CTX_N-1:0] retire_store,
    output wire [   `JV_CTX_N*`JV_TAG_W-1:0] retire_tag,
    output wire [  `JV_CTX_N*`JV_FLAG_W-1:0] retire_flags
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam AREG_N = `JV_AREG_N;
  localparam AREG_W = `JV_AREG_W;
  localparam PREG_N = `JV_PREG_N;
  localparam PREG_W = `JV_PREG_W;
  localparam BANK_N = `JV_BANK_N;
  localparam BANK_W = `JV_BANK_W;
  localparam UOP_W = `JV_UOP_W;
  localparam ROB_W = `JV_ROB_W;
  localparam WEIGHT_W = `JV_WEIGHT_W;
  localparam DISP_W = `JV_DISP_W;
  localparam MAP_W = AREG_N * PREG_W;
  localparam PAIR_N = BANK_N / 2;
  localparam RESERVE_W = $clog2(`JV_RESERVE + 1);
  localparam [RESERVE_W-1:0] RESERVE = `JV_RESERVE;
  localparam SHARED_REGS = `JV_SHARED_REGS;

  // held and free counts never pass the registers free at reset
  localparam COUNT_W = `JV_FREE_W;
  localparam NEED_W = 2;
  localparam NEED_N = 3;
  localparam FIT_N = 5;
  localparam STEP_N = 7;
  localparam WSUM_W = WEIGHT_W + CTX_W;
  localparam SHARE_W = $clog2((`JV_FREE_N + STEP_N) * CTX_N * ((1 << WEIGHT_W) - 1));
  localparam DECODE_W = PREG_W / 2;
  localparam DECODE_N = 1 << DECODE_W;
  localparam UPPER_W = PREG_W - DECODE_W;
  localparam UPPER_N = 1 << UPPER_W;

  // map reads per head op: sources, then the mappings a destination replaces
  localparam READ_PA0 = 0;
  localparam READ_PA1 = 1;
  localparam READ_PB = 2;
  localparam READ_PC0 = 3;
  localparam READ_PC1 = 4;
  localparam READ_OLD0 = 5;
  localparam READ_OLD1 = 6;
  localparam READ_W = 7 * PREG_W;

  // the share test is indexed by taken minus released registers, which starts at -2
  localparam [2:0] STEP_OFFSET = 3'd2;
  localparam LIMIT_N = 2 + `JV_RESERVE;
  localparam [SHARE_W-1:0] LIMIT_STEPS = LIMIT_N[SHARE_W-1:0];
  localparam [SHARE_W-1:0] SHARED_WIDE = SHARED_REGS[SHARE_W-1:0];
  localparam [COUNT_W-1:0] RESERVE_WIDE = {{(COUNT_W - RESERVE_W) {1'b0}}, RESERVE};
  localparam [PREG_W-1:0] AREG_STRIDE = AREG_N;

  // head ops
  reg     [   CTX_N*NEED_W-1:0] head_need;
  reg     [          CTX_N-1:0] head_room;
  reg     [          CTX_N-1:0] alloc_ok;
  reg     [          CTX_N-1:0] eligible;
  // the remaining fields go to dispatch from the picked op
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [          UOP_W-1:0] head_uop;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [         NEED_W-1:0] need;
  reg     [          MAP_W-1:0] head_map;
  reg     [         AREG_W-1:0] head_vd;
  reg     [         AREG_W-1:0] head_va;
  reg     [         AREG_W-1:0] head_vc;
  reg     [   CTX_N*READ_W-1:0] head_reads;
  reg     [   CTX_N*PREG_W-1:0] head_pd0;
  reg     [   CTX_N*PREG_W-1:0] head_pd1;
  reg                           room;
  reg     [         NEED_N-1:0] rule1_slice;
  reg     [         NEED_N-1:0] rule2_slice;

  // pick
  reg     [          CTX_W-1:0] rr_reg;
  reg     [          CTX_W-1:0] candidate;
  reg     [          CTX_W-1:0] pick_ctx;
  reg                           pick_valid;
  reg     [          CTX_N-1:0] pick;

  // picked op
  // sources were read per head op
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [          UOP_W-1:0] sel_uop;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [         READ_W-1:0] sel_reads;
  reg     [         NEED_W-1:0] sel_need;
  reg                           sel_pair;
  reg     [          ROB_W-1:0] sel_tail;
  reg     [         AREG_W-1:0] sel_vd;
  reg     [         PREG_W-1:0] pd0;
  reg     [         PREG_W-1:0] pd1;
  reg     [         PREG_W-1:0] old0;
  reg     [         PREG_W-1:0] old1;
  reg     [         DISP_W-1:0] disp_word;
  reg     [         PREG_N-1:0] take_vec;

  // maps, allocation masks and held counts
  reg     [    CTX_N*MAP_W-1:0] spec_map_reg;
  reg     [    CTX_N*MAP_W-1:0] spec_map_next;
  reg     [    CTX_N*MAP_W-1:0] committed_map_reg;
  reg     [    CTX_N*MAP_W-1:0] committed_map_next;
  reg     [   CTX_N*PREG_N-1:0] alloc_mask_reg;
  reg     [   CTX_N*PREG_N-1:0] alloc_mask_next;
  reg     [  CTX_N*COUNT_W-1:0] held_reg;
  reg     [  CTX_N*COUNT_W-1:0] held_next;
  reg     [  CTX_N*COUNT_W-1:0] held_base;
  reg     [         PREG_N-1:0] return_vec;
  reg     [        COUNT_W-1:0] return_count;
  reg     [         NEED_W-1:0] map_need;
  reg     [         NEED_W-1:0] release_need;
  reg     [         NEED_W-1:0] test_release;
  reg     [         PREG_N-1:0] commit_take;
  reg     [         PREG_N-1:0] commit_give;
  reg     [         AREG_W-1:0] map_vd;
  reg     [         AREG_W-1:0] map_name;
  reg                           spec_restore;
  reg                           spec_write0;
  reg                           spec_write1;
  reg                           spec_keep;
  reg                           committed_write0;
  reg                           committed_write1;
  reg                           committed_keep;

  // reorder buffers
  wire    [    CTX_N*ROB_W-1:0] rob_tail;
  // observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [CTX_N*(ROB_W+1)-1:0] rob_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [          CTX_N-1:0] rob_full;
  wire    [          CTX_N-1:0] commit_now;
  wire    [          CTX_N-1:0] trap_now;
  wire    [   CTX_N*AREG_W-1:0] commit_vd;
  wire    [   CTX_N*NEED_W-1:0] commit_need;
  wire    [   CTX_N*PREG_W-1:0] commit_new0;
  wire    [   CTX_N*PREG_W-1:0] commit_new1;
  wire    [   CTX_N*PREG_W-1:0] commit_old0;
  wire    [   CTX_N*PREG_W-1:0] commit_old1;

  // free list
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [         PREG_N-1:0] free_vec;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [        COUNT_W-1:0] free_count;
  wire    [  BANK_N*PREG_W-1:0] single_pd;
  wire    [  PAIR_N*PREG_W-1:0] pair_pd0;
  wire    [  PAIR_N*PREG_W-1:0] pair_pd1;

  // allocation tests for the next cycle
  reg     [   CTX_N*NEED_N-1:0] rule1_reg;
  reg     [   CTX_N*NEED_N-1:0] rule1_next;
  reg     [   CTX_N*NEED_N-1:0] rule2_reg;
  reg     [   CTX_N*NEED_N-1:0] rule2_next;
  reg     [          CTX_N-1:0] counted_reg;
  reg     [          CTX_N-1:0] counted_next;
  reg     [ CTX_N*WEIGHT_W-1:0] weight_reg;
  reg                           stale;
  reg     [         WSUM_W-1:0] weight_sum;
  reg     [       WEIGHT_W-1:0] weight;
  reg     [        SHARE_W-1:0] held_product;
  reg     [        SHARE_W-1:0] share_limit;
  reg     [        SHARE_W-1:0] step_weight;
  reg                           share_over;
  reg     [        SHARE_W-1:0] share_room;
  reg     [   CTX_N*STEP_N-1:0] share_fit;
  reg     [    CTX_N*FIT_N-1:0] reserve_fit;
  reg     [    CTX_N*FIT_N-1:0] free_fit;
  reg     [CTX_N*RESERVE_W-1:0] reserve_left;
  reg     [        COUNT_W-1:0] reserve_others;
  reg     [        COUNT_W-1:0] free_after;
  reg     [         NEED_W-1:0] excess;
  reg     [         NEED_W-1:0] own_take;
  reg     [         NEED_W-1:0] other_take;
  reg     [                2:0] fit_index;
  reg     [                2:0] step_index;
  reg     [          FIT_N-1:0] reserve_slice;
  reg     [         STEP_N-1:0] share_slice;
  reg     [          FIT_N-1:0] free_slice;
  reg     [        SHARE_W-1:0] weight_sum_wide;
  reg     [        COUNT_W-1:0] held_now;

  integer                       head_ctx;
  integer                       offset;
  integer                       map_ctx;
  integer                       map_areg;
  integer                       mask_ctx;
  // an index below 1024, so its upper bits stay zero
  /* verilator lint_off UNUSEDSIGNAL */
  integer                       map_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  integer                       test_ctx;
  integer                       test_other;
  integer                       test_step;
  integer                       next_ctx;
  integer                       next_need;
  integer                       reset_ctx;
  integer                       reset_areg;

  // two predecoded halves, with the enable folded into the upper one
  function automatic [PREG_N-1:0] preg_onehot;
    input enable;
    input [PREG_W-1:0] preg_number;
    reg [UPPER_N-1:0] upper;
    reg [DECODE_N-1:0] lower;
    integer i;
    begin
      for (i = 0; i < UPPER_N; i = i + 1) begin
        upper[i] = enable & (preg_number[PREG_W-1:DECODE_W] == i[UPPER_W-1:0]);
      end
      for (i = 0; i < DECODE_N; i = i + 1) begin
        lower[i] = preg_number[DECODE_W-1:0] == i[DECODE_W-1:0];
      end
      for (i = 0; i < PREG_N; i = i + 1) begin
        preg_onehot[i] = upper[i[PREG_W-1:DECODE_W]] & lower[i[DECODE_W-1:0]];
      end
    end
  endfunction

  // eligibility of each head op
  always @* begin
    for (head_ctx = 0; head_ctx < CTX_N; head_ctx = head_ctx + 1) begin
      head_uop = iq_uop[UOP_W*head_ctx+:UOP_W];
      case (head_uop[`JV_UOP_OPC])
        `JV_UOPC_FMAW_VV, `JV_UOPC_FMAW_VF: begin
          need = 2'd2;
          room = fma_room[head_ctx];
        end
        `JV_UOPC_FMA_VV: begin
          need = 2'd1;
          room = fma_room[head_ctx];
        end
        `JV_UOPC_CVT_N, `JV_UOPC_MOV: begin
          need = 2'd1;
          room = cvt_room[head_ctx];
        end
        `JV_UOPC_CVT_W: begin
          need = 2'd2;
          room = cvt_room[head_ctx];
        end
        `JV_UOPC_LD: begin
          need = 2'd1;
          room = ld_room[head_ctx];
        end
        default: begin
          need = 2'd0;
          room = st_room[head_ctx];
        end
      endcase
      // an indexed op also takes an entry of the index queue
      if (head_uop[`JV_UOP_INDEXED]) begin
        room = room & ix_room[head_ctx];
      end
      if (head_uop[`JV_UOP_ILLEGAL]) begin
        need = 2'd0;
        room = 1'b1;
      end
      head_need[NEED_W*head_ctx+:NEED_W] = need;
      head_room[head_ctx] = room;

      // map reads of every head op, ahead of the pick
      head_map = spec_map_reg[MAP_W*head_ctx+:MAP_W];
      head_vd = head_uop[`JV_UOP_VD];
      head_va = head_uop[`JV_UOP_VA];
      // an indexed op reads its index pair through the accumulator reads, which it does not use
      head_vc = head_uop[`JV_UOP_INDEXED] ? head_uop[`JV_UOP_VB] : head_uop[`JV_UOP_VC];
      // new registers by the bank rule, also ahead of the pick
      if (need == 2'd2) begin
        head_pd0[PREG_W*head_ctx+:PREG_W] = pair_pd0[PREG_W*head_vd[BANK_W-1:1]+:PREG_W];
        head_pd1[PREG_W*head_ctx+:PREG_W] = pair_pd1[PREG_W*head_vd[BANK_W-1:1]+:PREG_W];
      end else begin
        head_pd0[PREG_W*head_ctx+:PREG_W] = single_pd[PREG_W*head_vd[BANK_W-1:0]+:PREG_W];
        head_pd1[PREG_W*head_ctx+:PREG_W] = single_pd[PREG_W*head_vd[BANK_W-1:0]+:PREG_W];
      end

      head_reads[READ_W*head_ctx+:READ_W] = {
        head_map[PREG_W*{head_vd[AREG_W-1:1], 1'b1}+:PREG_W],
        head_map[PREG_W*head_vd+:PREG_W],
        head_map[PREG_W*{head_vc[AREG_W-1:1], 1'b1}+:PREG_W],
        head_map[PREG_W*head_vc+:PREG_W],
        head_map[PREG_W*head_uop[`JV_UOP_VB]+:PREG_W],
        head_map[PREG_W*{head_va[AREG_W-1:1], 1'b1}+:PREG_W],
        head_map[PREG_W*head_va+:PREG_W]
      };

      rule1_slice = rule1_reg[NEED_N*head_ctx+:NEED_N];
      rule2_slice = rule2_reg[NEED_N*head_ctx+:NEED_N];
      alloc_ok[head_ctx] = rule1_slice[need] | (rule2_slice[need] & ~stale);
      eligible[head_ctx] = iq_valid[head_ctx] & ~trap_valid[head_ctx] & ~flush[head_ctx] &
          ~trap_now[head_ctx] & (~rob_full[head_ctx] | commit_now[head_ctx]) &
          head_room[head_ctx] & alloc_ok[head_ctx];
    end
  end

  // round robin, starting after the last context renamed
  always @* begin
    pick_ctx = rr_reg;
    for (offset = CTX_N; offset > 0; offset = offset - 1) begin
      candidate = rr_reg + offset[CTX_W-1:0];
      if (eligible[candidate]) pick_ctx = candidate;
    end
    pick_valid = |eligible;
    pick = {CTX_N{1'b0}};
    pick[pick_ctx] = pick_valid;
  end

  assign iq_pop = pick;

  // picked op, its registers and the dispatch word
  always @* begin
    sel_uop = iq_uop[UOP_W*pick_ctx+:UOP_W];
    sel_reads = head_reads[READ_W*pick_ctx+:READ_W];
    sel_tail = rob_tail[ROB_W*pick_ctx+:ROB_W];
    sel_need = pick_valid ? head_need[NEED_W*pick_ctx+:NEED_W] : 2'd0;
    sel_pair = (sel_need == 2'd2);
    sel_vd = sel_uop[`JV_UOP_VD];

    pd0 = head_pd0[PREG_W*pick_ctx+:PREG_W];
    pd1 = head_pd1[PREG_W*pick_ctx+:PREG_W];
    old0 = sel_reads[PREG_W*READ_OLD0+:PREG_W];
    old1 = sel_reads[PREG_W*READ_OLD1+:PREG_W];

    take_vec = preg_onehot(sel_need != 2'd0, pd0) | preg_onehot(sel_pair, pd1);

    disp_word = {DISP_W{1'b0}};
    disp_word[`JV_DISP_CTX] = pick_ctx;
    disp_word[`JV_DISP_ROB] = sel_tail;
    disp_word[`JV_DISP_OPC] = sel_uop[`JV_UOP_OPC];
    disp_word[`JV_DISP_RM] = sel_uop[`JV_UOP_RM];
    disp_word[`JV_DISP_PD0] = pd0;
    disp_word[`JV_DISP_PD1] = pd1;
    disp_word[`JV_DISP_PA0] = sel_reads[PREG_W*READ_PA0+:PREG_W];
    disp_word[`JV_DISP_PA1] = sel_reads[PREG_W*READ_PA1+:PREG_W];
    disp_word[`JV_DISP_PB] = sel_reads[PREG_W*READ_PB+:PREG_W];
    disp_word[`JV_DISP_PC0] = sel_reads[PREG_W*READ_PC0+:PREG_W];
    disp_word[`JV_DISP_PC1] = sel_reads[PREG_W*READ_PC1+:PREG_W];
    disp_word[`JV_DISP_SCALAR] = sel_uop[`JV_UOP_SCALAR];
    disp_word[`JV_DISP_LDSEQ] = sel_uop[`JV_UOP_LDSEQ];
    disp_word[`JV_DISP_TAG] = sel_uop[`JV_UOP_TAG];
    disp_word[`JV_DISP_TRAP_EN] = sel_uop[`JV_UOP_TRAP_EN];
    disp_word[`JV_DISP_INDEXED] = sel_uop[`JV_UOP_INDEXED];
    disp_word[`JV_DISP_PAIR] = sel_uop[`JV_UOP_PAIR];
  end

  assign disp_valid = pick_valid & ~sel_uop[`JV_UOP_ILLEGAL];
  assign disp_bus   = disp_word;

  // maps
  always @* begin
    for (map_ctx = 0; map_ctx < CTX_N; map_ctx = map_ctx + 1) begin
      map_need = commit_now[map_ctx] ? commit_need[NEED_W*map_ctx+:NEED_W] : 2'd0;
      map_vd   = commit_vd[AREG_W*map_ctx+:AREG_W];
      for (map_areg = 0; map_areg < AREG_N; map_areg = map_areg + 1) begin
        map_slot = MAP_W * map_ctx + PREG_W * map_areg;
        map_name = map_areg[AREG_W-1:0];

        // each entry is an and-or of one-hot sources
        spec_restore = trap_now[map_ctx];
        spec_write0 = ~spec_restore & pick[map_ctx] & (sel_need != 2'd0) & (sel_vd == map_name);
        spec_write1 = ~spec_restore & ~spec_write0 & pick[map_ctx] & sel_pair &
            ({sel_vd[AREG_W-1:1], 1'b1} == map_name);
        spec_keep = ~spec_restore & ~spec_write0 & ~spec_write1;
        spec_map_next[map_slot+:PREG_W] =
            ({PREG_W{spec_keep}} & spec_map_reg[map_slot+:PREG_W]) |
            ({PREG_W{spec_restore}} & committed_map_reg[map_slot+:PREG_W]) |
            ({PREG_W{spec_write0}} & pd0) | ({PREG_W{spec_write1}} & pd1);

        committed_write0 = (map_need != 2'd0) & (map_vd == map_name);
        committed_write1 = ~committed_write0 & (map_need == 2'd2) &
            ({map_vd[AREG_W-1:1], 1'b1} == map_name);
        committed_keep = ~committed_write0 & ~committed_write1;
        committed_map_next[map_slot+:PREG_W] =
            ({PREG_W{committed_keep}} & committed_map_reg[map_slot+:PREG_W]) |
            ({PREG_W{committed_write0}} & commit_new0[PREG_W*map_ctx+:PREG_W]) |
            ({PREG_W{committed_write1}} & commit_new1[PREG_W*map_ctx+:PREG_W]);
      end
    end
  end

  // allocation masks, held counts and returns to the free list
  always @* begin
    return_vec   = {PREG_N{1'b0}};
    return_count = {COUNT_W{1'b0}};
    for (mask_ctx = 0; mask_ctx < CTX_N; mask_ctx = mask_ctx + 1) begin
      release_need = commit_now[mask_ctx] ? commit_need[NEED_W*mask_ctx+:NEED_W] : 2'd0;
      commit_take = preg_onehot(release_need != 2'd0, commit_new0[PREG_W*mask_ctx+:PREG_W]) |
          preg_onehot(release_need == 2'd2, commit_new1[PREG_W*mask_ctx+:PREG_W]);
      commit_give = preg_onehot(release_need != 2'd0, commit_old0[PREG_W*mask_ctx+:PREG_W]) |
          preg_onehot(release_need == 2'd2, commit_old1[PREG_W*mask_ctx+:PREG_W]);

      if (trap_now[mask_ctx]) begin
        alloc_mask_next[PREG_N*mask_ctx+:PREG_N] = {PREG_N{1'b0}};
        return_vec = return_vec | alloc_mask_reg[PREG_N*mask_ctx+:PREG_N];
        held_base[COUNT_W*mask_ctx+:COUNT_W] = {COUNT_W{1'b0}};
        return_count = return_count + held_reg[COUNT_W*mask_ctx+:COUNT_W];
      end else begin
        alloc_mask_next[PREG_N*mask_ctx+:PREG_N] =
            (alloc_mask_reg[PREG_N*mask_ctx+:PREG_N] & ~commit_take) |
            (pick[mask_ctx] ? take_vec : {PREG_N{1'b0}});
        return_vec = return_vec | commit_give;
        held_base[COUNT_W*mask_ctx+:COUNT_W] = held_reg[COUNT_W*mask_ctx+:COUNT_W] -
            {{(COUNT_W - NEED_W) {1'b0}}, release_need};
        return_count = return_count + {{(COUNT_W - NEED_W) {1'b0}}, release_need};
      end
      held_next[COUNT_W*mask_ctx+:COUNT_W] = held_base[COUNT_W*mask_ctx+:COUNT_W] +
          {{(COUNT_W - NEED_W) {1'b0}}, pick[mask_ctx] ? sel_need : 2'd0};
    end
  end

  // register tests for the next cycle, before the pick is known
  always @* begin
    counted_next = (iq_valid & ~flush) | ~rob_empty | trap_valid;
    weight_sum   = {WSUM_W{1'b0}};
    for (test_ctx = 0; test_ctx < CTX_N; test_ctx = test_ctx + 1) begin
      if (counted_next[test_ctx]) begin
        weight_sum = weight_sum + {{CTX_W{1'b0}}, csr_weight[WEIGHT_W*test_ctx+:WEIGHT_W]};
      end
    end
    weight_sum_wide = {{(SHARE_W - WSUM_W) {1'b0}}, weight_sum};

    for (test_ctx = 0; test_ctx < CTX_N; test_ctx = test_ctx + 1) begin
      weight = csr_weight[WEIGHT_W*test_ctx+:WEIGHT_W];
      held_now = held_reg[COUNT_W*test_ctx+:COUNT_W];
      held_product = {{(SHARE_W - COUNT_W) {1'b0}}, held_now} * weight_sum_wide;
      share_limit = SHARED_WIDE * {{(SHARE_W - WEIGHT_W) {1'b0}}, weight} +
          LIMIT_STEPS * weight_sum_wide;
      // each step is compared with the room left above the held registers
      share_over = held_product > share_limit;
      share_room = share_limit - held_product;
      for (test_step = 0; test_step < STEP_N; test_step = test_step + 1) begin
        step_weight = {{(SHARE_W - 3) {1'b0}}, test_step[2:0]} * weight_sum_wide;
        share_fit[STEP_N*test_ctx+test_step] = ~share_over & (step_weight <= share_room);
      end

      held_now = held_base[COUNT_W*test_ctx+:COUNT_W];
      for (test_step = 0; test_step < FIT_N; test_step = test_step + 1) begin
        reserve_fit[FIT_N*test_ctx+test_step] =
            (held_now + {{(COUNT_W - 3) {1'b0}}, test_step[2:0]}) <= RESERVE_WIDE;
      end
      reserve_left[RESERVE_W*test_ctx+:RESERVE_W] = (held_now >= RESERVE_WIDE) ?
          {RESERVE_W{1'b0}} : RESERVE - held_now[RESERVE_W-1:0];
    end

    free_after = free_count + return_count;
    for (test_ctx = 0; test_ctx < CTX_N; test_ctx = test_ctx + 1) begin
      reserve_others = {COUNT_W{1'b0}};
      for (test_other = 0; test_other < CTX_N; test_other = test_other + 1) begin
        if (test_other != test_ctx)
          reserve_others = reserve_others +
              {{(COUNT_W - RESERVE_W) {1'b0}}, reserve_left[RESERVE_W*test_other+:RESERVE_W]};
      end
      for (test_step = 0; test_step < FIT_N; test_step = test_step + 1) begin
        free_fit[FIT_N*test_ctx+test_step] =
            free_after >= (reserve_others + {{(COUNT_W - 3) {1'b0}}, test_step[2:0]});
      end
    end
  end

  // the pick selects which precomputed test each context sees next cycle
  always @* begin
    excess = (sel_need > reserve_left[RESERVE_W*pick_ctx+:RESERVE_W]) ?
        sel_need - reserve_left[RESERVE_W*pick_ctx+:RESERVE_W] : 2'd0;
    for (next_ctx = 0; next_ctx < CTX_N; next_ctx = next_ctx + 1) begin
      own_take = pick[next_ctx] ? sel_need : 2'd0;
      other_take = pick[next_ctx] ? sel_need : excess;
      test_release = commit_now[next_ctx] ? commit_need[NEED_W*next_ctx+:NEED_W] : 2'd0;
      for (next_need = 0; next_need < NEED_N; next_need = next_need + 1) begin
        fit_index = {1'b0, own_take} + next_need[2:0];
        step_index = {1'b0, own_take} + next_need[2:0] + STEP_OFFSET - {1'b0, test_release};
        reserve_slice = reserve_fit[FIT_N*next_ctx+:FIT_N];
        share_slice = share_fit[STEP_N*next_ctx+:STEP_N];
        free_slice = free_fit[FIT_N*next_ctx+:FIT_N];
        rule1_next[NEED_N*next_ctx+next_need] = reserve_slice[fit_index];
        fit_index = {1'b0, other_take} + next_need[2:0];
        rule2_next[NEED_N*next_ctx+next_need] = share_slice[step_index] & free_slice[fit_index];
      end
    end

    // a context that just became active, or a weight write, is not in the precomputed share test
    stale = |(iq_valid & ~counted_reg) | (csr_weight != weight_reg);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_reg <= {CTX_W{1'b0}};
      rule1_reg <= {(CTX_N * NEED_N) {1'b1}};
      rule2_reg <= {(CTX_N * NEED_N) {1'b1}};
      counted_reg <= {CTX_N{1'b0}};
      alloc_mask_reg <= {(CTX_N * PREG_N) {1'b0}};
      held_reg <= {(CTX_N * COUNT_W) {1'b0}};
      for (reset_ctx = 0; reset_ctx < CTX_N; reset_ctx = reset_ctx + 1) begin
        for (reset_areg = 0; reset_areg < AREG_N; reset_areg = reset_areg + 1) begin
          spec_map_reg[MAP_W*reset_ctx+PREG_W*reset_areg+:PREG_W] <=
              reset_ctx[PREG_W-1:0] * AREG_STRIDE + reset_areg[PREG_W-1:0];
          committed_map_reg[MAP_W*reset_ctx+PREG_W*reset_areg+:PREG_W] <=
              reset_ctx[PREG_W-1:0] * AREG_STRIDE + reset_areg[PREG_W-1:0];
        end
      end
    end else begin
      if (pick_valid) rr_reg <= pick_ctx;
      rule1_reg <= rule1_next;
      rule2_reg <= rule2_next;
      counted_reg <= counted_next;
      alloc_mask_reg <= alloc_mask_next;
      held_reg <= held_next;
      spec_map_reg <= spec_map_next;
      committed_map_reg <= committed_map_next;
    end
  end

  // a copy, not control state: it is loaded in every cycle, reset included
  always @(posedge clk) begin
    weight_reg <= csr_weight;
  end

  jv_rename_free #(
      .COUNT_W(COUNT_W)
  ) u_free (
      .clk         (clk),
      .rst_n       (rst_n),
      .take_vec    (take_vec),
      .take_count  (sel_need),
      .return_vec  (return_vec),
      .return_count(return_count),
      .free_vec    (free_vec),
      .free_count  (free_count),
      .single_pd   (single_pd),
      .pair_pd0    (pair_pd0),
      .pair_pd1    (pair_pd1)
  );

  genvar rob_index;
  generate
    for (rob_index = 0; rob_index < CTX_N; rob_index = rob_index + 1) begin : g_rob
      jv_rename_rob #(
          .CTX(rob_index)
      ) u_rob (
          .clk           (clk),
          .rst_n         (rst_n),
          .ren_valid     (pick[rob_index]),
          .ren_uop       (iq_uop[UOP_W*rob_index+:UOP_W]),
          .ren_pd0       (pd0),
          .ren_pd1       (pd1),
          .ren_old0      (old0),
          .ren_old1      (old1),
          .fma_done_valid(fma_done_valid),
          .fma_done      (fma_done),
          .cvt_done_valid(cvt_done_valid),
          .cvt_done      (cvt_done),
          .ld_done_valid (ld_done_valid),
          .ld_done       (ld_done),
          .st_done_valid (st_done_valid),
          .st_done       (st_done),
          .trap_ack      (trap_ack[rob_index]),
          .head          (rob_head[ROB_W*rob_index+:ROB_W]),
          .tail          (rob_tail[ROB_W*rob_index+:ROB_W]),
          .count         (rob_count[(ROB_W+1)*rob_index+:ROB_W+1]),
          .empty         (rob_empty[rob_index]),
          .full          (rob_full[rob_index]),
          .commit_now    (commit_now[rob_index]),
          .trap_now      (trap_now[rob_index]),
          .commit_vd     (commit_vd[AREG_W*rob_index+:AREG_W]),
          .commit_need   (commit_need[NEED_W*rob_index+:NEED_W]),
          .commit_new0   (commit_new0[PREG_W*rob_index+:PREG_W]),
          .commit_new1   (commit_new1[PREG_W*rob_index+:PREG_W]),
          .commit_old0   (commit_old0[PREG_W*rob_index+:PREG_W]),
          .commit_old1   (commit_old1[PREG_W*rob_index+:PREG_W]),
          .flush         (flush[rob_index]),
          .trap_valid    (trap_valid[rob_index]),
          .trap_cause    (trap_cause[`JV_CAUSE_W*rob_index+:`JV_CAUSE_W]),
          .trap_tag      (trap_tag[`JV_TAG_W*rob_index+:`JV_TAG_W]),
          .trap_element  (trap_element[`JV_ELEM_W*rob_index+:`JV_ELEM_W]),
          .trap_flags    (trap_flags[`JV_FLAG_W*rob_index+:`JV_FLAG_W]),
          .retire_valid  (retire_valid[rob_index]),
          .retire_store  (retire_store[rob_index]),
          .wait_rob      (rob_wait[ROB_W*rob_index+:ROB_W]),
          .wait_valid    (rob_wait_valid[rob_index]),
          .retire_tag    (retire_tag[`JV_TAG_W*rob_index+:`JV_TAG_W]),
          .retire_flags  (retire_flags[`JV_FLAG_W*rob_index+:`JV_FLAG_W])
      );
    end
  endgenerate

  assign rob_head_valid = ~rob_empty;
  assign free_return    = return_vec;

endmodule
