`include "jv_defs.vh"
`include "jv_sched_fma.vh"

module jv_sched_formal (
    input wire                              clk,
    input wire                              rst_n,
    input wire                              disp_valid,
    input wire [            `JV_DISP_W-1:0] disp_bus,
    input wire [             `JV_CTX_N-1:0] flush,
    input wire [`JV_CTX_N*`JV_WEIGHT_W-1:0] csr_weight,
    input wire [  `JV_CTX_N*`JV_TURN_W-1:0] csr_turn_limit,
    input wire [   `JV_CTX_N*`JV_ROB_W-1:0] rob_head,
    input wire [             `JV_CTX_N-1:0] rob_head_valid,
    input wire [            `JV_PREG_N-1:0] free_return,
    input wire [ `JV_PORT_N*`JV_HALF_W-1:0] vrf_rd_data,
    input wire                              ld_wr_req,
    input wire [            `JV_PREG_W-1:0] ld_wr_pd,
    input wire                              ld_wr_half,
    input wire [            `JV_HALF_W-1:0] ld_wr_data,
    input wire                              ld_wr_aged,
    input wire                              st_rd_req,
    input wire [            `JV_PREG_W-1:0] st_rd_pd,
    input wire                              st_rd_half,
    input wire                              st_rd_aged,
    input wire                              fma_mark
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam PORT_N = `JV_PORT_N;
  localparam ROW_W = `JV_ROW_W;
  localparam HALF_W = `JV_HALF_W;
  localparam PREG_W = `JV_PREG_W;
  localparam VLEN = `JV_VLEN;
  localparam XTAG_W = `JV_XTAG_W;
  localparam WEIGHT_W = `JV_WEIGHT_W;
  localparam WAIT_W = 5;
  localparam [WAIT_W-1:0] AGED_BOUND = 16;

  // outputs that these proofs do not read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        CTX_N-1:0] fma_room;
  wire [        CTX_N-1:0] cvt_room;
  wire [       PORT_N-1:0] vrf_rd_en;
  wire [ PORT_N*ROW_W-1:0] vrf_rd_row;
  wire [       PORT_N-1:0] vrf_wr_en;
  wire [ PORT_N*ROW_W-1:0] vrf_wr_row;
  wire [PORT_N*HALF_W-1:0] vrf_wr_data;
  wire                     fma_in_valid;
  wire [       XTAG_W-1:0] fma_in_tag;
  wire [     `JV_RM_W-1:0] fma_in_rm;
  wire [         VLEN-1:0] fma_in_a;
  wire [         VLEN-1:0] fma_in_b;
  wire [         VLEN-1:0] fma_in_c;
  wire                     fma_out_valid;
  wire [       XTAG_W-1:0] fma_out_tag;
  wire [         VLEN-1:0] fma_out_result;
  wire [   `JV_FLAG_W-1:0] fma_out_flags;
  wire                     fma_out_ovf;
  wire [   `JV_LANE_W-1:0] fma_out_ovf_lane;
  wire                     cvt_in_valid;
  wire [       XTAG_W-1:0] cvt_in_tag;
  wire [   `JV_CVTK_W-1:0] cvt_in_kind;
  wire [     `JV_RM_W-1:0] cvt_in_rm;
  wire [         VLEN-1:0] cvt_in_data;
  wire                     cvt_out_valid;
  wire [       XTAG_W-1:0] cvt_out_tag;
  wire [   `JV_CVTK_W-1:0] cvt_out_kind;
  wire [         VLEN-1:0] cvt_out_result;
  wire [   `JV_FLAG_W-1:0] cvt_out_flags;
  wire                     cvt_out_ovf;
  wire [   `JV_LANE_W-1:0] cvt_out_ovf_lane;
  wire                     ld_wr_gnt;
  wire                     st_rd_gnt;
  wire [       HALF_W-1:0] st_rd_data;
  wire                     fma_done_valid;
  wire [   `JV_DONE_W-1:0] fma_done;
  wire                     cvt_done_valid;
  wire [   `JV_DONE_W-1:0] cvt_done;
  wire [        CTX_N-1:0] ev_fma_slot;
  wire [        CTX_N-1:0] ev_cvt_group;
  wire [        CTX_N-1:0] ev_fma_lost;
  /* verilator lint_on UNUSEDSIGNAL */

  jv_sched u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .disp_valid      (disp_valid),
      .disp_bus        (disp_bus),
      .fma_room        (fma_room),
      .cvt_room        (cvt_room),
      .flush           (flush),
      .csr_weight      (csr_weight),
      .csr_turn_limit  (csr_turn_limit),
      .rob_head        (rob_head),
      .rob_head_valid  (rob_head_valid),
      .free_return     (free_return),
      .vrf_rd_en       (vrf_rd_en),
      .vrf_rd_row      (vrf_rd_row),
      .vrf_rd_data     (vrf_rd_data),
      .vrf_wr_en       (vrf_wr_en),
      .vrf_wr_row      (vrf_wr_row),
      .vrf_wr_data     (vrf_wr_data),
      .fma_in_valid    (fma_in_valid),
      .fma_in_tag      (fma_in_tag),
      .fma_in_rm       (fma_in_rm),
      .fma_in_a        (fma_in_a),
      .fma_in_b        (fma_in_b),
      .fma_in_c        (fma_in_c),
      .fma_mark        (fma_mark),
      .fma_out_valid   (fma_out_valid),
      .fma_out_tag     (fma_out_tag),
      .fma_out_result  (fma_out_result),
      .fma_out_flags   (fma_out_flags),
      .fma_out_ovf     (fma_out_ovf),
      .fma_out_ovf_lane(fma_out_ovf_lane),
      .cvt_in_valid    (cvt_in_valid),
      .cvt_in_tag      (cvt_in_tag),
      .cvt_in_kind     (cvt_in_kind),
      .cvt_in_rm       (cvt_in_rm),
      .cvt_in_data     (cvt_in_data),
      .cvt_out_valid   (cvt_out_valid),
      .cvt_out_tag     (cvt_out_tag),
      .cvt_out_kind    (cvt_out_kind),
      .cvt_out_result  (cvt_out_result),
      .cvt_out_flags   (cvt_out_flags),
      .cvt_out_ovf     (cvt_out_ovf),
      .cvt_out_ovf_lane(cvt_out_ovf_lane),
      .ld_wr_req       (ld_wr_req),
      .ld_wr_pd        (ld_wr_pd),
      .ld_wr_half      (ld_wr_half),
      .ld_wr_data      (ld_wr_data),
      .ld_wr_aged      (ld_wr_aged),
      .ld_wr_gnt       (ld_wr_gnt),
      .st_rd_req       (st_rd_req),
      .st_rd_pd        (st_rd_pd),
      .st_rd_half      (st_rd_half),
      .st_rd_aged      (st_rd_aged),
      .st_rd_gnt       (st_rd_gnt),
      .st_rd_data      (st_rd_data),
      .fma_done_valid  (fma_done_valid),
      .fma_done        (fma_done),
      .cvt_done_valid  (cvt_done_valid),
      .cvt_done        (cvt_done),
      .ev_fma_slot     (ev_fma_slot),
      .ev_cvt_group    (ev_cvt_group),
      .ev_fma_lost     (ev_fma_lost)
  );

  // the real pipelines, whose data the proof never reads
  jv_fma u_fma (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .in_valid    (fma_in_valid),
      .in_tag      (fma_in_tag),
      .in_rm       (fma_in_rm),
      .in_a        (fma_in_a),
      .in_b        (fma_in_b),
      .in_c        (fma_in_c),
      .out_valid   (fma_out_valid),
      .out_tag     (fma_out_tag),
      .out_result  (fma_out_result),
      .out_flags   (fma_out_flags),
      .out_ovf     (fma_out_ovf),
      .out_ovf_lane(fma_out_ovf_lane)
  );

  jv_cvt u_cvt (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .in_valid    (cvt_in_valid),
      .in_tag      (cvt_in_tag),
      .in_kind     (cvt_in_kind),
      .in_rm       (cvt_in_rm),
      .in_data     (cvt_in_data),
      .out_valid   (cvt_out_valid),
      .out_tag     (cvt_out_tag),
      .out_kind    (cvt_out_kind),
      .out_result  (cvt_out_result),
      .out_flags   (cvt_out_flags),
      .out_ovf     (cvt_out_ovf),
      .out_ovf_lane(cvt_out_ovf_lane)
  );

  // start in reset
  // the solver starts from this value, and the harness is never synthesized
  /* verilator lint_off PROCASSINIT */
  reg              init_reg = 1'b1;
  /* verilator lint_on PROCASSINIT */
  reg              ld_wait_reg;
  reg [PREG_W-1:0] ld_pd_reg;
  reg              ld_half_reg;
  reg              ld_aged_reg;
  reg              st_wait_reg;
  reg [PREG_W-1:0] st_pd_reg;
  reg              st_half_reg;
  reg              st_aged_reg;
  reg [ CTX_N-1:0] flush_reg;

  always @(posedge clk) begin
    init_reg    <= 1'b0;
    ld_wait_reg <= rst_n && ld_wr_req && !ld_wr_gnt;
    ld_pd_reg   <= ld_wr_pd;
    ld_half_reg <= ld_wr_half;
    ld_aged_reg <= ld_wr_aged;
    st_wait_reg <= rst_n && st_rd_req && !st_rd_gnt;
    st_pd_reg   <= st_rd_pd;
    st_half_reg <= st_rd_half;
    st_aged_reg <= st_rd_aged;
    flush_reg   <= flush;
  end

  // the memory path holds a request until its grant, and ages it while it waits;
  // a flush of the request's context may withdraw it
  wire [`JV_UOPC_W-1:0] disp_opc = disp_bus[`JV_DISP_OPC];
  wire [CTX_W-1:0] disp_ctx = disp_bus[`JV_DISP_CTX];
  wire                  disp_fma = (disp_opc == `JV_UOPC_FMAW_VV) ||
      (disp_opc == `JV_UOPC_FMAW_VF) || (disp_opc == `JV_UOPC_FMA_VV);
  wire                  disp_cvt = (disp_opc == `JV_UOPC_CVT_N) ||
      (disp_opc == `JV_UOPC_CVT_W) || (disp_opc == `JV_UOPC_MOV);

  integer ctx;

  always @* begin
    if (init_reg) assume (!rst_n);
    if (!rst_n) assume (!disp_valid && !ld_wr_req && !st_rd_req && flush == {CTX_N{1'b0}});
    if (ld_wr_aged) assume (ld_wr_req);
    if (st_rd_aged) assume (st_rd_req);
    if (!init_reg && rst_n && ld_wait_reg && ld_wr_req)
      assume (ld_wr_pd == ld_pd_reg && ld_wr_half == ld_half_reg && (ld_wr_aged || !ld_aged_reg));
    if (!init_reg && rst_n && st_wait_reg)
      assume (st_rd_req && st_rd_pd == st_pd_reg && st_rd_half == st_half_reg &&
              (st_rd_aged || !st_aged_reg));
    if (!init_reg && rst_n && ld_wait_reg && !ld_wr_req) assume (flush != {CTX_N{1'b0}});

    // rename dispatches into a queue with room, never in its context's flush cycle,
    // and a context traps at most once in two cycles
    if (disp_valid) begin
      assume (!flush[disp_ctx]);
      if (disp_fma) assume (fma_room[disp_ctx]);
      if (disp_cvt) assume (cvt_room[disp_ctx]);
    end
    assume ((flush & flush_reg) == {CTX_N{1'b0}});
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      assume (csr_weight[ctx*WEIGHT_W+:WEIGHT_W] != {WEIGHT_W{1'b0}});
    end
  end

  // an aged request is served within the bound
  reg [WAIT_W-1:0] ld_aged_wait_reg;
  reg [WAIT_W-1:0] st_aged_wait_reg;

  always @(posedge clk) begin
    if (!rst_n || !(ld_wr_req && ld_wr_aged) || ld_wr_gnt) begin
      ld_aged_wait_reg <= {WAIT_W{1'b0}};
    end else begin
      ld_aged_wait_reg <= ld_aged_wait_reg + {{(WAIT_W - 1) {1'b0}}, 1'b1};
    end
    if (!rst_n || !(st_rd_req && st_rd_aged) || st_rd_gnt) begin
      st_aged_wait_reg <= {WAIT_W{1'b0}};
    end else begin
      st_aged_wait_reg <= st_aged_wait_reg + {{(WAIT_W - 1) {1'b0}}, 1'b1};
    end
  end

  a_ld_aged_served :
  assert property (@(posedge clk) init_reg || !rst_n || ld_aged_wait_reg < AGED_BOUND);
  a_st_aged_served :
  assert property (@(posedge clk) init_reg || !rst_n || st_aged_wait_reg < AGED_BOUND);
  a_ld_gnt :
  assert property (@(posedge clk) init_reg || !ld_wr_gnt || ld_wr_req);
  a_st_gnt :
  assert property (@(posedge clk) init_reg || !st_rd_gnt || st_rd_req);

  // invariants that close the induction
  localparam BANK_W = `JV_BANK_W;
  localparam PORT_W = BANK_W + 1;
  localparam TAG_PD = `JV_XTAG_PD_LSB;
  localparam TAG_CTX = `JV_XTAG_CTX_LSB;
  localparam RESV_N = 7;
  localparam STAGE_N = 4;
  localparam KIND_W = `JV_FQ_KIND_W;
  localparam PHASE_W = `JV_PHASE_W;
  localparam [KIND_W-1:0] KIND_FMAW_VF = `JV_FQ_KIND_FMAW_VF;
  localparam [KIND_W-1:0] KIND_FMA_VV = `JV_FQ_KIND_FMA_VV;

  wire [BANK_W-1:0] ld_bank = ld_pd_reg[BANK_W-1:0];
  wire [PORT_W-1:0] ld_port = {ld_bank, ld_half_reg};
  wire [BANK_W-1:0] st_bank = st_pd_reg[BANK_W-1:0];
  wire [PORT_W-1:0] st_port = {st_bank, st_half_reg};
  wire ld_waiting = ld_aged_wait_reg != {WAIT_W{1'b0}};
  wire st_waiting = st_aged_wait_reg != {WAIT_W{1'b0}};

  // the op in the slot
  wire slot_busy = u_sched.u_fma.u_issue.slot_busy_reg;
  wire slot_group = u_sched.u_fma.u_issue.slot_group_reg;
  wire [PHASE_W-1:0] slot_phase = u_sched.u_fma.u_issue.slot_phase_reg;
  wire [PHASE_W-1:0] slot_last = u_sched.u_fma.u_issue.slot_last_phase;
  // only the kind and the banks are read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`JV_FQ_W-1:0] slot_entry = u_sched.u_fma.u_issue.slot_entry_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [KIND_W-1:0] slot_kind = slot_entry[`JV_FQ_KIND+:KIND_W];
  wire slot_fmaw = slot_kind != KIND_FMA_VV;
  wire [BANK_W-1:0] slot_bank_d0 = slot_entry[`JV_FQ_PD0+:BANK_W];
  wire [BANK_W-1:0] slot_bank_d1 = slot_entry[`JV_FQ_PD1+:BANK_W];
  wire [BANK_W-1:0] slot_bank_a = slot_entry[`JV_FQ_PA0+:BANK_W];
  wire [BANK_W-1:0] slot_bank_b = slot_entry[`JV_FQ_PB+:BANK_W];
  wire [BANK_W-1:0] slot_bank_c0 = slot_entry[`JV_FQ_PC0+:BANK_W];
  wire [BANK_W-1:0] slot_bank_c1 = slot_entry[`JV_FQ_PC1+:BANK_W];
  wire [PHASE_W-1:0] slot_last1;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] slot_plan1;
  wire [PORT_N-1:0] slot_ports1_a;
  wire [PORT_N-1:0] slot_ports1_b;
  wire [PORT_N-1:0] slot_ports1_c;
  /* verilator lint_on UNUSEDSIGNAL */

  jv_sched_fma_plan u_slot_plan1 (
      .kind      (slot_kind),
      .bank_a    (slot_bank_a),
      .bank_b    (slot_bank_b),
      .bank_c    (slot_bank_c1),
      .group     (1'b1),
      .phase     ({PHASE_W{1'b0}}),
      .plan      (slot_plan1),
      .last_phase(slot_last1),
      .ports_a   (slot_ports1_a),
      .ports_b   (slot_ports1_b),
      .ports_c   (slot_ports1_c)
  );

  wire [3:0] slot_left = !slot_busy ? 4'd0 :
      {2'b00, slot_last} - {2'b00, slot_phase} + 4'd1 +
      ((slot_fmaw && !slot_group) ? {2'b00, slot_last1} + 4'd1 : 4'd0);
  wire slot_reads_st = (slot_bank_a == st_bank) || (slot_bank_c0 == st_bank) ||
      (slot_kind != KIND_FMAW_VF && slot_bank_b == st_bank) || (slot_fmaw && slot_bank_c1 == st_bank);
  wire slot_writes_ld = (slot_bank_d0 == ld_bank) || (slot_fmaw && slot_bank_d1 == ld_bank);
  wire [1:0] slot_ld_groups = !slot_busy ? 2'd0 :
      slot_group ? {1'b0, slot_bank_d1 == ld_bank} :
      {1'b0, slot_bank_d0 == ld_bank} + {1'b0, slot_fmaw && slot_bank_d1 == ld_bank};

  a_slot_group :
  assert property (@(posedge clk) init_reg || !slot_busy || !slot_group || slot_fmaw);
  a_slot_phase :
  assert property (@(posedge clk) init_reg || !slot_busy || slot_phase <= slot_last);
  a_slot_started :
  assert property (@(posedge clk) init_reg || !slot_busy || slot_group ||
                   slot_phase != {PHASE_W{1'b0}});
  a_slot_left :
  assert property (@(posedge clk) init_reg || slot_left <= 4'd5);

  // one grant at a time
  wire [CTX_N-1:0] arb_waiting = u_sched.u_fma.u_arb.waiting_reg;
  wire [CTX_N*CTX_N-1:0] arb_ahead = u_sched.u_fma.u_arb.ahead_reg;

  genvar first;
  genvar second;
  genvar third;
  generate
    for (first = 0; first < CTX_N; first = first + 1) begin : g_first
      for (second = 0; second < CTX_N; second = second + 1) begin : g_second
        if (first != second) begin : g_pair
          a_ahead_pair :
          assert property (@(posedge clk) init_reg || !arb_waiting[first] || !arb_waiting[second] ||
                           arb_ahead[first*CTX_N+second] != arb_ahead[second*CTX_N+first]);
          for (third = 0; third < CTX_N; third = third + 1) begin : g_third
            if (third != first && third != second) begin : g_chain
              a_ahead_chain :
              assert property (@(posedge clk) init_reg || !arb_waiting[first] ||
                               !arb_waiting[second] || !arb_waiting[third] ||
                               !arb_ahead[first*CTX_N+second] || !arb_ahead[second*CTX_N+third] ||
                               arb_ahead[first*CTX_N+third]);
            end
          end
        end
      end
    end
  endgenerate

  a_grant_one :
  assert property (@(posedge clk) init_reg || (u_sched.fma_grant & (u_sched.fma_grant - 1'b1)) == '0);

  // fma bookings against the read, data and lane stages
  wire [RESV_N-1:0] resv_valid = u_sched.u_fma.u_issue.resv_valid_reg;
  wire [RESV_N*BANK_W-1:0] resv_bank = u_sched.u_fma.u_issue.resv_bank_reg;
  wire [RESV_N*CTX_W-1:0] resv_ctx = u_sched.u_fma.u_issue.resv_ctx_reg;
  wire [STAGE_N-1:0] stage_valid = u_fma.stage_valid_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [STAGE_N*XTAG_W-1:0] stage_tag = u_fma.stage_tag_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  a_resv_read :
  assert property (@(posedge clk) init_reg ||
                   resv_valid[6] == (u_sched.u_fma.u_issue.read_valid_reg &&
                   u_sched.u_fma.u_issue.read_last_reg) && (!resv_valid[6] ||
                   (resv_bank[6*BANK_W+:BANK_W] == u_sched.u_fma.u_issue.read_pd_reg[BANK_W-1:0] &&
                   resv_ctx[6*CTX_W+:CTX_W] == u_sched.u_fma.u_issue.read_ctx_reg)));
  a_resv_data :
  assert property (@(posedge clk) init_reg ||
                   resv_valid[5] == (u_sched.u_fma.u_issue.data_valid_reg &&
                   u_sched.u_fma.u_issue.data_last_reg) && (!resv_valid[5] ||
                   (resv_bank[5*BANK_W+:BANK_W] == u_sched.u_fma.u_issue.data_pd_reg[BANK_W-1:0] &&
                   resv_ctx[5*CTX_W+:CTX_W] == u_sched.u_fma.u_issue.data_ctx_reg)));

  genvar stage;
  generate
    for (stage = 0; stage < STAGE_N; stage = stage + 1) begin : g_stage
      a_resv_lane :
      assert property (@(posedge clk) init_reg ||
                       resv_valid[4-stage] == stage_valid[stage] && (!stage_valid[stage] ||
                       (resv_bank[(4-stage)*BANK_W+:BANK_W] ==
                       stage_tag[stage*XTAG_W+TAG_PD+:BANK_W] &&
                       resv_ctx[(4-stage)*CTX_W+:CTX_W] == stage_tag[stage*XTAG_W+TAG_CTX+:CTX_W])));
    end
  endgenerate

  a_resv_out :
  assert property (@(posedge clk) init_reg || resv_valid[0] == u_fma.out_valid_reg &&
                   (!resv_valid[0] || (resv_bank[0+:BANK_W] == u_fma.out_tag_reg[TAG_PD+:BANK_W] &&
                   resv_ctx[0+:CTX_W] == u_fma.out_tag_reg[TAG_CTX+:CTX_W])));

  // convert lanes against the scheduler's stages
  a_cvt_lane :
  assert property (@(posedge clk) init_reg || u_cvt.lane_valid_reg == u_sched.u_cvt.lane_valid_reg &&
                   (!u_cvt.lane_valid_reg ||
                   (u_cvt.lane_tag_reg[TAG_PD+:BANK_W] == u_sched.u_cvt.lane_bank_reg &&
                   u_cvt.lane_tag_reg[TAG_CTX+:CTX_W] == u_sched.u_cvt.lane_ctx_reg)));
  a_cvt_out :
  assert property (@(posedge clk) init_reg || u_cvt.out_valid_reg == u_sched.u_cvt.out_valid_reg &&
                   (!u_cvt.out_valid_reg ||
                   (u_cvt.out_tag_reg[TAG_PD+:BANK_W] == u_sched.u_cvt.out_bank_reg &&
                   u_cvt.out_tag_reg[TAG_CTX+:CTX_W] == u_sched.u_cvt.out_ctx_reg)));

  // ops granted during an aged wait
  reg  ld_fresh_reg;
  reg  st_fresh_reg;
  wire granted = |u_sched.fma_grant;

  always @(posedge clk) begin
    if (!rst_n || !(ld_wr_req && ld_wr_aged) || ld_wr_gnt) begin
      ld_fresh_reg <= 1'b0;
    end else begin
      ld_fresh_reg <= granted || (ld_waiting && ld_fresh_reg);
    end
    if (!rst_n || !(st_rd_req && st_rd_aged) || st_rd_gnt) begin
      st_fresh_reg <= 1'b0;
    end else begin
      st_fresh_reg <= granted || (st_waiting && st_fresh_reg);
    end
  end

  a_ld_wait :
  assert property (@(posedge clk) init_reg || !ld_waiting || (ld_wait_reg && ld_aged_reg));
  a_st_wait :
  assert property (@(posedge clk) init_reg || !st_waiting || (st_wait_reg && st_aged_reg));
  a_ld_fresh :
  assert property (@(posedge clk) init_reg || !ld_waiting || !slot_busy || !ld_fresh_reg ||
                   !slot_writes_ld);
  a_st_fresh :
  assert property (@(posedge clk) init_reg || !st_waiting || !slot_busy || !st_fresh_reg ||
                   !slot_reads_st);

  // aged load
  wire [PORT_N-1:0] drain_slot;

  genvar drain_port;
  generate
    for (drain_port = 0; drain_port < PORT_N; drain_port = drain_port + 1) begin : g_drain
      assign drain_slot[drain_port] = u_sched.u_wbuf.g_port[drain_port].drain_slot_reg;
    end
  endgenerate

  a_ld_drain :
  assert property (@(posedge clk) init_reg || !ld_waiting || !drain_slot[ld_port]);
  a_ld_cvt_read :
  assert property (@(posedge clk) init_reg || !ld_waiting || !(u_sched.u_cvt.read_valid_reg &&
                   u_sched.u_cvt.read_pd_reg[BANK_W-1:0] == ld_bank &&
                   u_sched.u_cvt.read_direct_reg[ld_half_reg]));
  a_ld_cvt_data :
  assert property (@(posedge clk) init_reg || ld_aged_wait_reg < 2 || !(u_sched.u_cvt.data_valid_reg &&
                   u_sched.u_cvt.data_pd_reg[BANK_W-1:0] == ld_bank &&
                   u_sched.u_cvt.data_direct_reg[ld_half_reg]));
  a_ld_cvt_lane :
  assert property (@(posedge clk) init_reg || ld_aged_wait_reg < 3 || !(u_sched.u_cvt.lane_valid_reg &&
                   u_sched.u_cvt.lane_bank_reg == ld_bank && u_sched.u_cvt.lane_direct_reg[ld_half_reg]));
  a_ld_cvt_out :
  assert property (@(posedge clk) init_reg || ld_aged_wait_reg < 4 || !(u_sched.u_cvt.out_valid_reg &&
                   u_sched.u_cvt.out_bank_reg == ld_bank && u_sched.u_cvt.out_direct_reg[ld_half_reg]));

  // only the op that held the slot when the wait began books the load's bank, and it has
  // two groups at most
  reg [3:0] ld_booked;
  integer entry;

  always @* begin
    ld_booked = ld_fresh_reg ? 4'd0 : {2'b00, slot_ld_groups};
    for (entry = 0; entry < RESV_N; entry = entry + 1) begin
      if (resv_valid[entry] && resv_bank[entry*BANK_W+:BANK_W] == ld_bank &&
          ld_aged_wait_reg >= WAIT_W'(RESV_N - entry)) begin
        ld_booked = ld_booked + 4'd1;
      end
    end
  end

  a_ld_booked :
  assert property (@(posedge clk) init_reg || !ld_waiting || ld_booked <= 4'd2);

  // aged store, whose port only the op that held the slot when the wait began reads, in at
  // most five read cycles after its grant
  wire st_read_busy = u_sched.rd_en_reg[st_port];

  a_st_reads :
  assert property (@(posedge clk) init_reg || !st_waiting || !st_read_busy ||
                   (st_aged_wait_reg <= 5 && (!slot_busy || st_fresh_reg ||
                   {1'b0, st_aged_wait_reg} + {2'b00, slot_left} <= 6'd5)));

  // reachability
  c_ld_aged_late :
  cover property (@(posedge clk) !init_reg && rst_n && ld_aged_wait_reg >= 2 && ld_wr_gnt);

endmodule
