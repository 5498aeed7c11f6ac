`include "jv_defs.vh"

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
  wire [        CTX_N-1:0] cvt_pending;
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
      .cvt_pending     (cvt_pending),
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

  // reachability
  c_ld_aged_late :
  cover property (@(posedge clk) !init_reg && rst_n && ld_aged_wait_reg >= 2 && ld_wr_gnt);

endmodule
