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
    input wire [             `JV_CTX_N-1:0] cvt_pending,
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
      .cvt_pending   (cvt_pending),
      .rob_head      (rob_head),
      .rob_head_valid(rob_head_valid),
      .rob_empty     (rob_empty),
      .flush         (flush),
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
