`include "jv_defs.vh"

module jv_rename_formal (
    input wire                              clk,
    input wire                              rst_n,
    input wire [             `JV_CTX_N-1:0] iq_valid,
    input wire [   `JV_CTX_N*`JV_UOP_W-1:0] iq_uop,
    input wire [`JV_CTX_N*`JV_WEIGHT_W-1:0] csr_weight,
    input wire [             `JV_CTX_N-1:0] fma_room,
    input wire [             `JV_CTX_N-1:0] cvt_room,
    input wire [             `JV_CTX_N-1:0] ld_room,
    input wire [             `JV_CTX_N-1:0] st_room,
    input wire                              fma_done_valid,
    input wire [            `JV_DONE_W-1:0] fma_done,
    input wire                              cvt_done_valid,
    input wire [            `JV_DONE_W-1:0] cvt_done,
    input wire                              ld_done_valid,
    input wire [            `JV_DONE_W-1:0] ld_done,
    input wire                              st_done_valid,
    input wire [            `JV_DONE_W-1:0] st_done,
    input wire [             `JV_CTX_N-1:0] trap_ack,
    input wire [            `JV_PREG_W-1:0] probe_preg
);

  localparam CTX_N = `JV_CTX_N;
  localparam AREG_N = `JV_AREG_N;
  localparam PREG_N = `JV_PREG_N;
  localparam PREG_W = `JV_PREG_W;
  localparam UOP_W = `JV_UOP_W;
  localparam ROB_W = `JV_ROB_W;
  localparam WEIGHT_W = `JV_WEIGHT_W;
  localparam TAG_W = `JV_TAG_W;
  localparam FLAG_W = `JV_FLAG_W;
  localparam ELEM_W = `JV_ELEM_W;
  localparam CAUSE_W = `JV_CAUSE_W;
  localparam MAP_W = AREG_N * PREG_W;
  localparam COUNT_W = `JV_FREE_W;
  localparam RECORD_W = CAUSE_W + TAG_W + ELEM_W + FLAG_W;

  // outputs that these proofs do not read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        CTX_N-1:0] iq_pop;
  wire                     disp_valid;
  wire [   `JV_DISP_W-1:0] disp_bus;
  wire [  CTX_N*ROB_W-1:0] rob_head;
  wire [        CTX_N-1:0] rob_head_valid;
  wire [        CTX_N-1:0] rob_empty;
  wire [        CTX_N-1:0] flush;
  wire [       PREG_N-1:0] free_return;
  wire [        CTX_N-1:0] trap_valid;
  wire [CTX_N*CAUSE_W-1:0] trap_cause;
  wire [  CTX_N*TAG_W-1:0] trap_tag;
  wire [ CTX_N*ELEM_W-1:0] trap_element;
  wire [ CTX_N*FLAG_W-1:0] trap_flags;
  wire [        CTX_N-1:0] retire_valid;
  wire [  CTX_N*TAG_W-1:0] retire_tag;
  wire [ CTX_N*FLAG_W-1:0] retire_flags;
  /* verilator lint_on UNUSEDSIGNAL */

  jv_rename u_rename (
      .clk           (clk),
      .rst_n         (rst_n),
      .iq_valid      (iq_valid),
      .iq_uop        (iq_uop),
      .iq_pop        (iq_pop),
      .csr_weight    (csr_weight),
      .fma_room      (fma_room),
      .cvt_room      (cvt_room),
      .ld_room       (ld_room),
      .st_room       (st_room),
      .disp_valid    (disp_valid),
      .disp_bus      (disp_bus),
      .fma_done_valid(fma_done_valid),
      .fma_done      (fma_done),
      .cvt_done_valid(cvt_done_valid),
      .cvt_done      (cvt_done),
      .ld_done_valid (ld_done_valid),
      .ld_done       (ld_done),
      .st_done_valid (st_done_valid),
      .st_done       (st_done),
      .rob_head      (rob_head),
      .rob_head_valid(rob_head_valid),
      .rob_empty     (rob_empty),
      .flush         (flush),
      .free_return   (free_return),
      .trap_valid    (trap_valid),
      .trap_cause    (trap_cause),
      .trap_tag      (trap_tag),
      .trap_element  (trap_element),
      .trap_flags    (trap_flags),
      .trap_ack      (trap_ack),
      .retire_valid  (retire_valid),
      .retire_tag    (retire_tag),
      .retire_flags  (retire_flags)
  );

  // start in reset, and keep the probed register fixed
  // the solver starts from this value, and the harness is never synthesized
  /* verilator lint_off PROCASSINIT */
  reg              init_reg = 1'b1;
  /* verilator lint_on PROCASSINIT */
  reg [PREG_W-1:0] probe_preg_reg;

  always @(posedge clk) begin
    init_reg       <= 1'b0;
    probe_preg_reg <= probe_preg;
  end

  always @* begin
    if (init_reg) assume (!rst_n);
    if (!init_reg) assume (probe_preg == probe_preg_reg);
    assume (probe_preg < PREG_N);
  end

  // issue decodes pair bases, and a written weight of 0 is stored as 1
  genvar c;
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_env
      // only the opcode, the illegal bit and the pair bases are checked
      /* verilator lint_off UNUSEDSIGNAL */
      wire [UOP_W-1:0] uop = iq_uop[c*UOP_W+:UOP_W];
      wire [2:0] opcode = uop[`JV_UOP_OPC];
      wire fmaw = (opcode == `JV_UOPC_FMAW_VV) || (opcode == `JV_UOPC_FMAW_VF);
      wire [`JV_AREG_W-1:0] vd = uop[`JV_UOP_VD];
      wire [`JV_AREG_W-1:0] va = uop[`JV_UOP_VA];
      wire [`JV_AREG_W-1:0] vc = uop[`JV_UOP_VC];
      /* verilator lint_on UNUSEDSIGNAL */
      wire pair_odd = (fmaw && (vd[0] || vc[0])) || ((opcode == `JV_UOPC_CVT_N) && va[0]) ||
          ((opcode == `JV_UOPC_CVT_W) && vd[0]);

      always @* begin
        assume (csr_weight[c*WEIGHT_W+:WEIGHT_W] != {WEIGHT_W{1'b0}});
        if (!uop[`JV_UOP_ILLEGAL]) assume (!pair_odd);
      end
    end
  endgenerate

  wire [PREG_N-1:0] free_vec = u_rename.free_vec;

  integer ctx;
  integer areg;
  integer preg;

`ifdef PARTITION
  // owners of the probed register: the free list, allocation masks and committed maps
  reg owned_once;
  reg owned_twice;
  reg owner;

  always @* begin
    owned_once  = free_vec[probe_preg];
    owned_twice = 1'b0;
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      owner = u_rename.alloc_mask_reg[PREG_N*ctx+{24'd0, probe_preg}];
      owned_twice = owned_twice | (owned_once & owner);
      owned_once = owned_once | owner;
      for (areg = 0; areg < AREG_N; areg = areg + 1) begin
        owner = u_rename.committed_map_reg[MAP_W*ctx+PREG_W*areg+:PREG_W] == probe_preg;
        owned_twice = owned_twice | (owned_once & owner);
        owned_once = owned_once | owner;
      end
    end
  end

  a_partition :
  assert property (@(posedge clk) init_reg || !rst_n || (owned_once && !owned_twice));
`endif

`ifdef COUNTERS
  // free and held counts against the vectors they count
  reg [COUNT_W+2-1:0] free_ones;
  reg [CTX_N*(COUNT_W+2)-1:0] held_ones;

  always @* begin
    free_ones = {(COUNT_W + 2) {1'b0}};
    held_ones = {(CTX_N * (COUNT_W + 2)) {1'b0}};
    for (preg = 0; preg < PREG_N; preg = preg + 1) begin
      free_ones = free_ones + {{(COUNT_W + 1) {1'b0}}, free_vec[preg]};
      for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
        held_ones[(COUNT_W+2)*ctx+:COUNT_W+2] = held_ones[(COUNT_W+2)*ctx+:COUNT_W+2] +
            {{(COUNT_W + 1) {1'b0}}, u_rename.alloc_mask_reg[PREG_N*ctx+preg]};
      end
    end
  end

  a_free_count :
  assert property (@(posedge clk) init_reg || !rst_n || {2'b00, u_rename.free_count} == free_ones);

  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_held
      a_held :
      assert property (@(posedge clk) init_reg || !rst_n ||
                       {2'b00, u_rename.held_reg[COUNT_W*c+:COUNT_W]} ==
                       held_ones[(COUNT_W+2)*c+:COUNT_W+2]);
    end
  endgenerate
`endif

`ifdef CHAIN
  // invariants for an induction on the partition: the reorder-buffer chain and the free-list
  // counting
  localparam ROB_N = `JV_ROB_N;
  localparam AREG_W = `JV_AREG_W;
  localparam NEED_N = 3;
  localparam PAIR_NEED = 2;
  localparam RESERVE = `JV_RESERVE;
  localparam FREE_N = `JV_FREE_N;
  localparam SUM_W = COUNT_W + 2;
  localparam P_VD = TAG_W;
  localparam P_NEW0 = P_VD + AREG_W;
  localparam P_NEW1 = P_NEW0 + PREG_W;
  localparam P_OLD0 = P_NEW1 + PREG_W;
  localparam P_OLD1 = P_OLD0 + PREG_W;
  localparam P_USED = P_OLD1 + PREG_W;
  localparam MAPPED_N = CTX_N * AREG_N;

  function automatic [1:0] op_need;
    input [2:0] opcode;
    input illegal;
    begin
      case (opcode)
        `JV_UOPC_FMAW_VV, `JV_UOPC_FMAW_VF, `JV_UOPC_CVT_W: op_need = 2'd2;
        `JV_UOPC_ST: op_need = 2'd0;
        default: op_need = 2'd1;
      endcase
      if (illegal) op_need = 2'd0;
    end
  endfunction

  // unused reserves and the total held
  reg [CTX_N*SUM_W-1:0] reserve_left;
  reg [SUM_W-1:0] reserve_sum;
  reg [SUM_W-1:0] held_sum;
  reg [COUNT_W-1:0] held_count;

  always @* begin
    reserve_sum = {SUM_W{1'b0}};
    held_sum = {SUM_W{1'b0}};
    for (int i = 0; i < CTX_N; i = i + 1) begin
      held_count = u_rename.held_reg[COUNT_W*i+:COUNT_W];
      reserve_left[SUM_W*i+:SUM_W] = (held_count >= RESERVE) ? {SUM_W{1'b0}} :
          RESERVE - {2'b00, held_count};
      reserve_sum = reserve_sum + reserve_left[SUM_W*i+:SUM_W];
      held_sum = held_sum + {2'b00, held_count};
    end
  end

  a_total :
  assert property (@(posedge clk) init_reg || !rst_n ||
                   {2'b00, u_rename.free_count} + held_sum == FREE_N);
  a_reserve_cover :
  assert property (@(posedge clk) init_reg || !rst_n || {2'b00, u_rename.free_count} >= reserve_sum);

  // every register owned once: disjoint vectors, and committed entries in range, owned by
  // nothing else and pairwise distinct
  wire [CTX_N*PREG_N-1:0] alloc_mask = u_rename.alloc_mask_reg;
  wire [CTX_N*MAP_W-1:0] committed_map = u_rename.committed_map_reg;
  reg vectors_disjoint;
  reg mapped_alone;
  reg [PREG_N-1:0] pending_any;
  reg [PREG_W-1:0] mapped;

  always @* begin
    vectors_disjoint = 1'b1;
    pending_any = {PREG_N{1'b0}};
    for (int i = 0; i < CTX_N; i = i + 1) begin
      vectors_disjoint = vectors_disjoint &&
          ((free_vec | pending_any) & alloc_mask[PREG_N*i+:PREG_N]) == {PREG_N{1'b0}};
      pending_any = pending_any | alloc_mask[PREG_N*i+:PREG_N];
    end

    mapped_alone = 1'b1;
    for (int i = 0; i < MAPPED_N; i = i + 1) begin
      mapped = committed_map[PREG_W*i+:PREG_W];
      mapped_alone = mapped_alone && mapped < PREG_N && !free_vec[mapped] && !pending_any[mapped];
    end
  end

  // pairs of committed entries, unrolled at elaboration
  wire [MAPPED_N*MAPPED_N-1:0] mapped_clash;
  wire mapped_distinct = mapped_clash == {(MAPPED_N * MAPPED_N) {1'b0}};
  genvar first;
  genvar second;
  generate
    for (first = 0; first < MAPPED_N; first = first + 1) begin : g_first
      for (second = 0; second < MAPPED_N; second = second + 1) begin : g_second
        if (second > first) begin : g_pair
          assign mapped_clash[MAPPED_N*first+second] =
              committed_map[PREG_W*first+:PREG_W] == committed_map[PREG_W*second+:PREG_W];
        end else begin : g_none
          assign mapped_clash[MAPPED_N*first+second] = 1'b0;
        end
      end
    end
  endgenerate

  a_vectors_disjoint :
  assert property (@(posedge clk) init_reg || !rst_n || vectors_disjoint);
  a_mapped_alone :
  assert property (@(posedge clk) init_reg || !rst_n || mapped_alone);
  a_mapped_distinct :
  assert property (@(posedge clk) init_reg || !rst_n || mapped_distinct);

  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_chain
      wire [ROB_W-1:0] head = u_rename.g_rob[c].u_rob.head_reg;
      wire [ROB_W-1:0] tail = u_rename.g_rob[c].u_rob.tail_reg;
      wire [ROB_W:0] count = u_rename.g_rob[c].u_rob.count_reg;
      wire [ROB_N-1:0] valid = u_rename.g_rob[c].u_rob.valid_reg;
      wire [ROB_N*3-1:0] opcodes = u_rename.g_rob[c].u_rob.opc_reg;
      wire [ROB_N-1:0] illegal = u_rename.g_rob[c].u_rob.illegal_reg;
      wire head_trap = u_rename.g_rob[c].u_rob.head_trap_reg;
      wire head_ready = u_rename.g_rob[c].u_rob.head_ready_reg;
      wire [P_USED-1:0] head_payload = u_rename.g_rob[c].u_rob.head_payload;
      wire [MAP_W-1:0] spec = u_rename.spec_map_reg[MAP_W*c+:MAP_W];
      wire [MAP_W-1:0] committed = committed_map[MAP_W*c+:MAP_W];
      wire [PREG_N-1:0] mask = alloc_mask[PREG_N*c+:PREG_N];
      wire [COUNT_W-1:0] held = u_rename.held_reg[COUNT_W*c+:COUNT_W];
      wire [NEED_N-1:0] rule1 = u_rename.rule1_reg[NEED_N*c+:NEED_N];
      wire [NEED_N-1:0] rule2 = u_rename.rule2_reg[NEED_N*c+:NEED_N];

      // payload rows as the macro holds them
      wire [ROB_N*P_USED-1:0] rows;
      genvar e;
      for (e = 0; e < ROB_N; e = e + 1) begin : g_row
        wire [63:0] word = u_rename.g_rob[c].u_rob.u_payload.g_column[0].u_macro.mem[e];
        assign rows[P_USED*e+:P_USED] = word[P_USED-1:0];
      end

      // entry fields by slot, and the age of each slot behind the head
      reg [ROB_N-1:0] window;
      reg [ROB_N*ROB_W-1:0] age;
      reg [ROB_N*2-1:0] need;
      reg [ROB_N*2*AREG_W-1:0] name;
      reg [ROB_N*2*PREG_W-1:0] fresh;
      reg [ROB_N*2*PREG_W-1:0] replaced;
      reg [ROB_N*2-1:0] writes;
      reg [P_USED-1:0] row;
      reg [AREG_W-1:0] base;

      always @* begin
        for (int slot = 0; slot < ROB_N; slot = slot + 1) begin
          row = rows[P_USED*slot+:P_USED];
          base = row[P_VD+:AREG_W];
          age[ROB_W*slot+:ROB_W] = slot[ROB_W-1:0] - head;
          window[slot] = {1'b0, age[ROB_W*slot+:ROB_W]} < count;
          need[2*slot+:2] = op_need(opcodes[3*slot+:3], illegal[slot]);
          writes[2*slot] = valid[slot] && need[2*slot+:2] != 2'd0;
          writes[2*slot+1] = valid[slot] && need[2*slot+:2] == PAIR_NEED;
          name[2*AREG_W*slot+:2*AREG_W] = {base[AREG_W-1:1], 1'b1, base};
          fresh[2*PREG_W*slot+:2*PREG_W] = row[P_NEW0+:2*PREG_W];
          replaced[2*PREG_W*slot+:2*PREG_W] = row[P_OLD0+:2*PREG_W];
        end
      end

      // pointers, valid bits and the head verdicts
      a_rob_window :
      assert property (@(posedge clk) init_reg || !rst_n ||
                       (count <= ROB_N && tail == head + count[ROB_W-1:0] && valid == window));
      a_rob_head :
      assert property (@(posedge clk) init_reg || !rst_n ||
                       ((!head_ready || (count != 0 && !illegal[head] && !head_trap)) &&
                        (!head_trap || count != 0)));
      a_rob_payload :
      assert property (@(posedge clk) init_reg || !rst_n || count == 0 ||
                       head_payload == rows[P_USED*head+:P_USED]);

      // record of the writer each written half follows, and of the youngest writer of each name
      reg [2*ROB_N-1:0] link_valid_reg;
      reg [2*ROB_N*ROB_W-1:0] link_slot_reg;
      reg [2*ROB_N-1:0] link_half_reg;
      reg [AREG_N-1:0] last_valid_reg;
      reg [AREG_N*ROB_W-1:0] last_slot_reg;
      reg [AREG_N-1:0] last_half_reg;
      reg [2*ROB_N-1:0] link_valid_next;
      reg [AREG_N-1:0] last_valid_next;
      wire commit = u_rename.commit_now[c];
      wire rename = iq_pop[c];
      wire [UOP_W-1:0] rename_uop = iq_uop[UOP_W*c+:UOP_W];
      wire [AREG_W-1:0] rename_vd = rename_uop[`JV_UOP_VD];
      wire [1:0] rename_need = op_need(rename_uop[`JV_UOP_OPC], rename_uop[`JV_UOP_ILLEGAL]);
      reg [AREG_W-1:0] rename_name;
      reg rename_writes;

      always @* begin
        link_valid_next = link_valid_reg;
        last_valid_next = last_valid_reg;
        for (int link = 0; link < 2 * ROB_N; link = link + 1) begin
          if (commit && link_slot_reg[ROB_W*link+:ROB_W] == head) link_valid_next[link] = 1'b0;
        end
        for (int areg = 0; areg < AREG_N; areg = areg + 1) begin
          if (commit && last_slot_reg[ROB_W*areg+:ROB_W] == head) last_valid_next[areg] = 1'b0;
        end
      end

      always @(posedge clk) begin
        if (!rst_n || u_rename.trap_now[c]) begin
          link_valid_reg <= {(2 * ROB_N) {1'b0}};
          last_valid_reg <= {AREG_N{1'b0}};
        end else begin
          link_valid_reg <= link_valid_next;
          last_valid_reg <= last_valid_next;
          if (rename) begin
            for (int half = 0; half < 2; half = half + 1) begin
              rename_name   = half ? {rename_vd[AREG_W-1:1], 1'b1} : rename_vd;
              rename_writes = half ? rename_need == PAIR_NEED : rename_need != 2'd0;
              link_valid_reg[2*tail+half] <= rename_writes && last_valid_next[rename_name];
              link_slot_reg[ROB_W*(2*tail+half)+:ROB_W] <= last_slot_reg[ROB_W*rename_name+:ROB_W];
              link_half_reg[2*tail+half] <= last_half_reg[rename_name];
              if (rename_writes) begin
                last_valid_reg[rename_name] <= 1'b1;
                last_slot_reg[ROB_W*rename_name+:ROB_W] <= tail;
                last_half_reg[rename_name] <= half[0];
              end
            end
          end
        end
      end

      // each written half replaces the register of the writer it follows, or the committed
      // mapping if it is the oldest writer, no writer of the name lies between the two, and the
      // speculative map holds the register of the youngest writer or the committed one
      localparam HALF_N = 2 * ROB_N;
      wire [HALF_N-1:0] link_broken;
      wire [HALF_N*HALF_N-1:0] link_skipped;
      wire [HALF_N*HALF_N-1:0] owed_twice;
      wire [AREG_N-1:0] last_broken;
      wire [AREG_N*HALF_N-1:0] last_passed;
      wire [ROB_N-1:0] pair_odd;
      wire [HALF_N*PREG_N-1:0] owed_bits;
      wire [HALF_N-1:0] owed_range;
      genvar this_half;
      genvar that_half;
      genvar areg;

      for (this_half = 0; this_half < HALF_N; this_half = this_half + 1) begin : g_half
        wire [AREG_W-1:0] this_name = name[AREG_W*this_half+:AREG_W];
        wire [ROB_W-1:0] this_age = age[ROB_W*(this_half/2)+:ROB_W];
        wire [PREG_W-1:0] this_fresh = fresh[PREG_W*this_half+:PREG_W];
        wire [PREG_W-1:0] this_replaced = replaced[PREG_W*this_half+:PREG_W];
        wire linked = link_valid_reg[this_half];
        wire [ROB_W-1:0] from_slot = link_slot_reg[ROB_W*this_half+:ROB_W];
        wire [ROB_W:0] from = {from_slot, link_half_reg[this_half]};
        wire [ROB_W-1:0] from_age = age[ROB_W*from_slot+:ROB_W];

        assign link_broken[this_half] = writes[this_half] && (linked ?
            (!writes[from] || name[AREG_W*from+:AREG_W] != this_name || from_age >= this_age ||
             this_replaced != fresh[PREG_W*from+:PREG_W]) :
            this_replaced != committed[PREG_W*this_name+:PREG_W]);
        assign owed_range[this_half] = writes[this_half] && this_fresh >= PREG_N;
        assign owed_bits[PREG_N*this_half+:PREG_N] =
            {{(PREG_N - 1) {1'b0}}, writes[this_half]} << this_fresh;

        for (that_half = 0; that_half < HALF_N; that_half = that_half + 1) begin : g_other
          wire [ROB_W-1:0] that_age = age[ROB_W*(that_half/2)+:ROB_W];
          assign link_skipped[HALF_N*this_half+that_half] = writes[this_half] &&
              writes[that_half] && name[AREG_W*that_half+:AREG_W] == this_name &&
              that_age < this_age && (!linked || that_age > from_age);
          if (that_half > this_half) begin : g_later
            assign owed_twice[HALF_N*this_half+that_half] = writes[this_half] &&
                writes[that_half] && this_fresh == fresh[PREG_W*that_half+:PREG_W];
          end else begin : g_earlier
            assign owed_twice[HALF_N*this_half+that_half] = 1'b0;
          end
        end
      end

      for (e = 0; e < ROB_N; e = e + 1) begin : g_pair
        assign pair_odd[e] = writes[2*e+1] && name[2*AREG_W*e];
      end

      for (areg = 0; areg < AREG_N; areg = areg + 1) begin : g_name
        wire [ROB_W-1:0] last_slot = last_slot_reg[ROB_W*areg+:ROB_W];
        wire [ROB_W:0] last = {last_slot, last_half_reg[areg]};
        wire [ROB_W-1:0] last_age = age[ROB_W*last_slot+:ROB_W];
        wire [PREG_W-1:0] spec_preg = spec[PREG_W*areg+:PREG_W];

        assign last_broken[areg] = last_valid_reg[areg] ?
            (!writes[last] || name[AREG_W*last+:AREG_W] != areg ||
             spec_preg != fresh[PREG_W*last+:PREG_W]) :
            spec_preg != committed[PREG_W*areg+:PREG_W];
        for (that_half = 0; that_half < HALF_N; that_half = that_half + 1) begin : g_writer
          assign last_passed[HALF_N*areg+that_half] = writes[that_half] &&
              name[AREG_W*that_half+:AREG_W] == areg &&
              (!last_valid_reg[areg] || age[ROB_W*(that_half/2)+:ROB_W] > last_age);
        end
      end

      a_chain :
      assert property (@(posedge clk) init_reg || !rst_n ||
                       (link_broken == {HALF_N{1'b0}} && link_skipped == {(HALF_N * HALF_N) {1'b0}} &&
                        pair_odd == {ROB_N{1'b0}}));
      a_spec_map :
      assert property (@(posedge clk) init_reg || !rst_n ||
                       (last_broken == {AREG_N{1'b0}} && last_passed == {(AREG_N * HALF_N) {1'b0}}));

      // the allocation mask holds exactly the new registers of the entries, each once
      reg [ PREG_N-1:0] owed;
      reg [COUNT_W-1:0] need_sum;

      always @* begin
        owed = {PREG_N{1'b0}};
        need_sum = {COUNT_W{1'b0}};
        for (int half = 0; half < HALF_N; half = half + 1) begin
          owed = owed | owed_bits[PREG_N*half+:PREG_N];
        end
        for (int slot = 0; slot < ROB_N; slot = slot + 1) begin
          if (valid[slot]) need_sum = need_sum + {{(COUNT_W - 2) {1'b0}}, need[2*slot+:2]};
        end
      end

      a_alloc_mask :
      assert property (@(posedge clk) init_reg || !rst_n || (mask == owed && held == need_sum));
      a_owed_distinct :
      assert property (@(posedge clk) init_reg || !rst_n ||
                       (owed_range == {HALF_N{1'b0}} && owed_twice == {(HALF_N * HALF_N) {1'b0}}));

      // the registered allocation tests against the counts they were computed for
      reg [NEED_N-1:0] rule1_expected;
      reg [NEED_N-1:0] rule2_bound;

      always @* begin
        for (int n = 0; n < NEED_N; n = n + 1) begin
          rule1_expected[n] = {2'b00, held} + n <= RESERVE;
          rule2_bound[n] = {2'b00, u_rename.free_count} >= reserve_sum - reserve_left[SUM_W*c+:SUM_W] + n;
        end
      end

      a_rule1 :
      assert property (@(posedge clk) init_reg || !rst_n || rule1 == rule1_expected);
      a_rule2 :
      assert property (@(posedge clk) init_reg || !rst_n || (rule2 & ~rule2_bound) == {NEED_N{1'b0}});
    end
  endgenerate
`endif

  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_ctx
      wire [RECORD_W-1:0] record = {
        trap_cause[c*CAUSE_W+:CAUSE_W],
        trap_tag[c*TAG_W+:TAG_W],
        trap_element[c*ELEM_W+:ELEM_W],
        trap_flags[c*FLAG_W+:FLAG_W]
      };
      reg pending_reg;
      reg [RECORD_W-1:0] record_reg;

      always @(posedge clk) begin
        pending_reg <= rst_n && trap_valid[c] && !trap_ack[c];
        record_reg  <= record;
      end

`ifdef HOLD
      // inductive strengthening: a trapped context holds nothing in its reorder buffer
      a_trap_rob_empty :
      assert property (@(posedge clk) init_reg || !rst_n || !trap_valid[c] ||
                       (u_rename.g_rob[c].u_rob.count_reg == {(ROB_W + 1) {1'b0}} &&
                        u_rename.g_rob[c].u_rob.valid_reg == {`JV_ROB_N{1'b0}} &&
                        !u_rename.g_rob[c].u_rob.head_trap_reg &&
                        !u_rename.g_rob[c].u_rob.head_ready_reg));
`endif

      // the trap record stays on the port, unchanged, until the acknowledge
      a_trap_hold :
      assert property (@(posedge clk) init_reg || !rst_n || !pending_reg ||
                       (trap_valid[c] && record == record_reg));
      a_trap_quiet :
      assert property (@(posedge clk) init_reg || !rst_n || !trap_valid[c] ||
                       (!iq_pop[c] && !retire_valid[c]));
    end
  endgenerate

  // reachability
  c_commit_rename :
  cover property (@(posedge clk) !init_reg && rst_n && u_rename.commit_now != {CTX_N{1'b0}} &&
                  iq_pop != {CTX_N{1'b0}});
  c_rollback :
  cover property (@(posedge clk) !init_reg && rst_n && flush != {CTX_N{1'b0}} &&
                  retire_valid != {CTX_N{1'b0}});

endmodule
