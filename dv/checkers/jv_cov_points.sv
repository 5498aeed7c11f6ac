`include "jv_defs.vh"

// the points read single fields of wide buses
/* verilator lint_off UNUSEDSIGNAL */
module jv_cov_points (
    input wire                             clk,
    input wire                             rst_n,
    input wire [            `JV_CTX_N-1:0] issue_wr_en,
    input wire [   `JV_CTX_N*`JV_OP_W-1:0] issue_op,
    input wire [            `JV_CTX_N-1:0] issue_afull,
    input wire [            `JV_CTX_N-1:0] trap_valid,
    input wire [`JV_CTX_N*`JV_CAUSE_W-1:0] trap_cause,
    input wire [            `JV_CTX_N-1:0] trap_ack,
    input wire [            `JV_CTX_N-1:0] retire_valid,
    input wire [ `JV_CTX_N*`JV_FLAG_W-1:0] retire_flags,
    input wire                             s_axis_load_tvalid,
    input wire                             s_axis_load_tready,
    input wire [            `JV_CTX_W-1:0] s_axis_load_tid,
    input wire                             s_axis_load_tlast,
    input wire                             m_axis_store_tvalid,
    input wire                             m_axis_store_tready,
    input wire [            `JV_CTX_W-1:0] m_axis_store_tid,
    input wire                             m_axis_store_tlast,
    input wire                             s_apb_psel,
    input wire                             s_apb_penable,
    input wire                             s_apb_pwrite,
    input wire [       `JV_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [                     31:0] s_apb_pwdata,
    input wire [                      3:0] s_apb_pstrb,
    input wire                             s_apb_pready,
    input wire                             s_apb_pslverr,
    input wire                             disp_valid,
    input wire [           `JV_DISP_W-1:0] disp_bus,
    input wire                             fma_in_valid,
    input wire [           `JV_XTAG_W-1:0] fma_in_tag,
    input wire                             fma_out_valid,
    input wire [           `JV_XTAG_W-1:0] fma_out_tag,
    input wire                             cvt_in_valid,
    input wire [           `JV_XTAG_W-1:0] cvt_in_tag,
    input wire                             fma_done_valid,
    input wire [           `JV_DONE_W-1:0] fma_done,
    input wire                             cvt_done_valid,
    input wire [           `JV_DONE_W-1:0] cvt_done,
    input wire                             st_done_valid,
    input wire [           `JV_DONE_W-1:0] st_done,
    input wire [         2*`JV_PORT_N-1:0] buffer_valid,
    input wire [  `JV_CTX_N*`JV_ROB_W-1:0] rob_head,
    input wire [            `JV_CTX_N-1:0] rob_head_valid,
    input wire [            `JV_CTX_N-1:0] flush,
    input wire [             `JV_VLEN-1:0] fma_in_a,
    input wire [             `JV_VLEN-1:0] fma_in_b,
    input wire [             `JV_VLEN-1:0] fma_in_c,
    input wire [           `JV_FLAG_W-1:0] fma_out_flags,
    input wire [           `JV_CVTK_W-1:0] cvt_in_kind,
    input wire [             `JV_RM_W-1:0] cvt_in_rm,
    input wire [             `JV_VLEN-1:0] cvt_in_data,
    input wire                             ld_wr_req,
    input wire                             ld_wr_aged,
    input wire                             ld_wr_gnt,
    input wire                             st_rd_req,
    input wire                             st_rd_aged,
    input wire                             st_rd_gnt,
    input wire [            `JV_CTX_N-1:0] ev_accept,
    input wire [            `JV_CTX_N-1:0] iq_pop,
    input wire [            `JV_CTX_N-1:0] err_overflow,
    input wire [            `JV_CTX_N-1:0] err_ldproto
);

  localparam integer ENTRY_W = `JV_CTX_W + `JV_ROB_W;
  localparam integer ENTRY_N = 1 << ENTRY_W;
  localparam integer GROUP_N = 2 * ENTRY_N;
  localparam integer HELD_W = 8;
  localparam integer REGS_W = 2;
  localparam integer QCOUNT_W = `JV_IQ_CNT_W + 1;
  localparam integer FREE_REGS = `JV_PREG_N - `JV_CTX_N * `JV_AREG_N;
  localparam integer CTX_REG_N = 11;
  localparam integer ARITH_N = 4;
  localparam integer RM_N = 5;
  localparam integer CAUSE_N = 3;
  localparam integer OPC_N = 8;
  localparam [`JV_APB_ADDR_W-1:0] REG_CTRL = {6'd0, `JV_REG_CTRL};
  localparam [`JV_APB_ADDR_W-1:0] REG_FLAGS = {6'd0, `JV_REG_FLAGS};
  localparam [`JV_APB_ADDR_W-1:0] REG_ERROR = {6'd0, `JV_REG_ERROR};
  localparam [`JV_FLAG_W-1:0] FLAG_OF = 1 << `JV_FLAG_OF;

  import "DPI-C" function void jv_cov_write(input string file);

  // coverage data goes out only when the run names a file
  string cov_file;
  final begin
    if ($value$plusargs("jv_cov_file=%s", cov_file)) jv_cov_write(cov_file);
  end

  function automatic [REGS_W-1:0] dest_regs(input [`JV_UOPC_W-1:0] opcode);
    case (opcode)
      `JV_UOPC_FMAW_VV, `JV_UOPC_FMAW_VF, `JV_UOPC_CVT_W: dest_regs = 2'd2;
      `JV_UOPC_ST: dest_regs = 2'd0;
      default: dest_regs = 2'd1;
    endcase
  endfunction

  // apb transfer phase
  wire apb_done = s_apb_psel && s_apb_penable && s_apb_pready;
  wire apb_write = apb_done && s_apb_pwrite;
  wire apb_read = apb_done && !s_apb_pwrite;

  // dispatch bus fields
  wire [ENTRY_W-1:0] disp_entry = {disp_bus[`JV_DISP_CTX], disp_bus[`JV_DISP_ROB]};
  wire [`JV_UOPC_W-1:0] disp_opc = disp_bus[`JV_DISP_OPC];
  wire [`JV_CTX_W-1:0] disp_ctx = disp_bus[`JV_DISP_CTX];

  // execution tags
  wire [ENTRY_W:0] fma_in_group = {
    fma_in_tag[`JV_XTAG_CTX], fma_in_tag[`JV_XTAG_ROB], fma_in_tag[`JV_XTAG_GRP]
  };
  wire [ENTRY_W:0] fma_out_group = {
    fma_out_tag[`JV_XTAG_CTX], fma_out_tag[`JV_XTAG_ROB], fma_out_tag[`JV_XTAG_GRP]
  };
  wire [ENTRY_W:0] cvt_in_group = {
    cvt_in_tag[`JV_XTAG_CTX], cvt_in_tag[`JV_XTAG_ROB], cvt_in_tag[`JV_XTAG_GRP]
  };
  wire [ENTRY_W-1:0] cvt_in_entry = {cvt_in_tag[`JV_XTAG_CTX], cvt_in_tag[`JV_XTAG_ROB]};
  wire [ENTRY_W:0] cvt_done_group = {
    cvt_done[`JV_DONE_CTX], cvt_done[`JV_DONE_ROB], cvt_done[`JV_DONE_GRP]
  };
  wire [ENTRY_W-1:0] fma_done_entry = {fma_done[`JV_DONE_CTX], fma_done[`JV_DONE_ROB]};

  // reorder entry mirror
  reg [`JV_UOPC_W-1:0] entry_opc_reg[ENTRY_N];
  reg [`JV_RM_W-1:0] entry_rm_reg[ENTRY_N];
  reg [`JV_PREG_W-1:0] entry_pa0_reg[ENTRY_N];
  reg [`JV_PREG_W-1:0] entry_pd0_reg[ENTRY_N];
  reg [`JV_PREG_W-1:0] group_cvt_pd_reg[GROUP_N];
  reg [GROUP_N-1:0] group_big_product_reg;
  reg [`JV_PREG_N-1:0] convert_read_reg;

  always @(posedge clk) begin
    if (disp_valid) begin
      entry_opc_reg[disp_entry] <= disp_opc;
      entry_rm_reg[disp_entry]  <= disp_bus[`JV_DISP_RM];
      entry_pa0_reg[disp_entry] <= disp_bus[`JV_DISP_PA0];
      entry_pd0_reg[disp_entry] <= disp_bus[`JV_DISP_PD0];
    end
    if (cvt_in_valid) begin
      group_cvt_pd_reg[cvt_in_group] <= cvt_in_tag[`JV_XTAG_PD];
    end
  end

  // operand classes per lane
  wire [`JV_LANE_N-1:0] lane_big_product;
  wire [`JV_LANE_N-1:0] lane_near_bf16_max;

  genvar l;
  for (l = 0; l < `JV_LANE_N; l = l + 1) begin : g_lane
    wire [ 7:0] exp_a = fma_in_a[32*l+23+:8];
    wire [ 7:0] exp_b = fma_in_b[32*l+23+:8];
    wire [ 7:0] exp_c = fma_in_c[32*l+23+:8];
    wire [30:0] narrow_mag = cvt_in_data[32*l+:31];

    assign lane_big_product[l] = exp_a != 8'hff && exp_b != 8'hff && exp_c != 8'hff &&
        ({1'b0, exp_a} + {1'b0, exp_b}) >= 9'd382;
    assign lane_near_bf16_max[l] = narrow_mag > 31'h7f7f0000 && narrow_mag < 31'h7f800000;
  end

  // group history; a convert that read a register marks it until the next producer of it is dispatched
  always @(posedge clk) begin
    if (!rst_n) begin
      group_big_product_reg <= {GROUP_N{1'b0}};
      convert_read_reg <= {`JV_PREG_N{1'b0}};
    end else begin
      if (fma_in_valid) begin
        group_big_product_reg[fma_in_group] <= |lane_big_product;
      end
      if (cvt_in_valid && !cvt_in_tag[`JV_XTAG_GRP] && entry_opc_reg[cvt_in_entry] == `JV_UOPC_CVT_N) begin
        convert_read_reg[entry_pa0_reg[cvt_in_entry]] <= 1'b1;
      end
      if (disp_valid && dest_regs(disp_opc) != 2'd0) begin
        convert_read_reg[disp_bus[`JV_DISP_PD0]] <= 1'b0;
        if (dest_regs(disp_opc) == 2'd2) begin
          convert_read_reg[disp_bus[`JV_DISP_PD1]] <= 1'b0;
        end
      end
    end
  end

  // the first reset follows random initial state, so only later resets count; these two
  // testbench registers start from a known value for that reason
  /* verilator lint_off PROCASSINIT */
  reg rst_n_prev_reg = 1'b0;
  reg reset_seen_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  reg [`JV_CTX_N-1:0] issue_wr_en_prev_reg;
  reg free_empty_prev_reg;
  reg [`JV_CTX_N-1:0] load_odd_reg;
  reg store_open_reg;
  reg store_last_prev_reg;
  reg [`JV_CTX_W-1:0] store_tid_prev_reg;

  wire load_beat = s_axis_load_tvalid && s_axis_load_tready;
  wire store_beat = m_axis_store_tvalid && m_axis_store_tready;

  always @(posedge clk) begin
    rst_n_prev_reg <= rst_n;
    reset_seen_reg <= reset_seen_reg || !rst_n;
    issue_wr_en_prev_reg <= issue_wr_en;
    store_last_prev_reg <= rst_n && store_beat && m_axis_store_tlast;
    store_tid_prev_reg <= m_axis_store_tid;
    if (!rst_n) begin
      load_odd_reg   <= {`JV_CTX_N{1'b0}};
      store_open_reg <= 1'b0;
    end else begin
      if (load_beat) begin
        load_odd_reg[s_axis_load_tid] <= !load_odd_reg[s_axis_load_tid];
      end
      if (store_beat) begin
        store_open_reg <= !m_axis_store_tlast;
      end
    end
  end

  // per-context mirrors
  wire [`JV_CTX_N-1:0] ctx_commit_rm_hit[ARITH_N*RM_N];
  wire [HELD_W-1:0] held_now[`JV_CTX_N];
  wire [`JV_CTX_N-1:0] queue_full;
  wire [`JV_CTX_N-1:0] load_dropped;
  wire [`JV_CTX_N-1:0] afull_third_write;
  wire [`JV_CTX_N-1:0] flags_clear_merge;
  wire [`JV_CTX_N-1:0] ctrl_write_issue;
  wire [`JV_CTX_N-1:0] error_clear_new;
  wire [`JV_CTX_N-1:0] ctrl_weight_write;
  wire [`JV_CTX_N-1:0] illegal_opcode;
  wire [`JV_CTX_N-1:0] illegal_rm;
  wire [`JV_CTX_N-1:0] illegal_odd;
  wire [`JV_CTX_N-1:0] dyn_written;

  genvar c;
  genvar k;
  genvar m;
  for (c = 0; c < `JV_CTX_N; c = c + 1) begin : g_ctx
    localparam [`JV_APB_ADDR_W-1:0] BASE = `JV_REG_CTX_BASE + c * `JV_REG_CTX_STRIDE;
    localparam [`JV_CTX_W-1:0] CTX = c;

    wire [`JV_OP_W-1:0] op = issue_op[c*`JV_OP_W+:`JV_OP_W];
    wire [`JV_OPC_W-1:0] op_opc = op[`JV_OP_OPC];
    wire [`JV_RM_W-1:0] op_rm = op[`JV_OP_RM];
    wire [`JV_AREG_W-1:0] op_vd = op[`JV_OP_VD];
    wire [`JV_AREG_W-1:0] op_va = op[`JV_OP_VA];
    wire [`JV_AREG_W-1:0] op_vc = op[`JV_OP_VC];
    wire [ENTRY_W-1:0] head_entry = {CTX, rob_head[c*`JV_ROB_W+:`JV_ROB_W]};
    reg [`JV_UOPC_W-1:0] commit_opc_reg;
    reg [`JV_RM_W-1:0] commit_rm_reg;
    wire [REGS_W-1:0] retire_regs = retire_valid[c] ? dest_regs(commit_opc_reg) : 2'd0;
    wire [REGS_W-1:0] disp_regs = disp_valid && disp_ctx == c ? dest_regs(disp_opc) : 2'd0;

    reg [HELD_W-1:0] held_reg;
    reg [QCOUNT_W-1:0] queue_count_reg;
    reg [1:0] afull_writes_reg;

    // the head entry is read in its commit cycle, because rename may reuse it in that cycle
    always @(posedge clk) begin
      commit_opc_reg <= entry_opc_reg[head_entry];
      commit_rm_reg  <= entry_rm_reg[head_entry];
    end

    // registers held by renamed, uncommitted ops
    always @(posedge clk) begin
      if (!rst_n || flush[c]) begin
        held_reg <= {HELD_W{1'b0}};
      end else begin
        held_reg <= held_reg + HELD_W'(disp_regs) - HELD_W'(retire_regs);
      end
    end

    assign held_now[c] = flush[c] ? {HELD_W{1'b0}} : held_reg - HELD_W'(retire_regs);

    // issue queue fill
    always @(posedge clk) begin
      if (!rst_n || flush[c]) begin
        queue_count_reg <= {QCOUNT_W{1'b0}};
      end else begin
        queue_count_reg <= queue_count_reg + QCOUNT_W'(ev_accept[c]) - QCOUNT_W'(iq_pop[c]);
      end
    end

    // the mirrors stay in range, so the points built on them mean what they say
    mirror_queue_range :
    assert property (@(posedge clk) disable iff (!rst_n) queue_count_reg <= QCOUNT_W'(`JV_IQ_DEPTH))
    else $error("cover mirror: ctx %0d issue queue count %0d past depth", c, queue_count_reg);

    assign queue_full[c] = queue_count_reg == QCOUNT_W'(`JV_IQ_DEPTH);
    assign load_dropped[c] = issue_wr_en[c] && !trap_valid[c] && op_opc == `JV_OPC_LD && queue_full[c] &&
        !iq_pop[c];

    // writes counted from the first cycle almost-full is high
    always @(posedge clk) begin
      if (!rst_n || !issue_afull[c] || trap_valid[c]) begin
        afull_writes_reg <= 2'd0;
      end else if (issue_wr_en[c] && afull_writes_reg != 2'd3) begin
        afull_writes_reg <= afull_writes_reg + 2'd1;
      end
    end

    assign afull_third_write[c] = issue_wr_en[c] && issue_afull[c] && !trap_valid[c] && afull_writes_reg == 2'd2;

    // ops written on the port
    assign illegal_opcode[c] = issue_wr_en[c] && op_opc[`JV_OPC_W-1];
    assign illegal_rm[c] = issue_wr_en[c] && (op_rm == 3'd5 || op_rm == 3'd6);
    assign illegal_odd[c] = issue_wr_en[c] && (
        ((op_opc == `JV_OPC_FMAW_VV || op_opc == `JV_OPC_FMAW_VF) && (op_vd[0] || op_vc[0])) ||
        (op_opc == `JV_OPC_CVT_N && op_va[0]) || (op_opc == `JV_OPC_CVT_W && op_vd[0]));
    assign dyn_written[c] = issue_wr_en[c] && !op_opc[`JV_OPC_W-1] && op_rm == `JV_RM_DYN;

    // requests that meet in one cycle
    assign flags_clear_merge[c] = apb_write && s_apb_paddr == BASE + REG_FLAGS && s_apb_pstrb[0] &&
        retire_valid[c] && |(s_apb_pwdata[`JV_FLAG_W-1:0] & retire_flags[c*`JV_FLAG_W+:`JV_FLAG_W]);
    assign ctrl_write_issue[c] = apb_write && s_apb_paddr == BASE + REG_CTRL && issue_wr_en[c];
    assign error_clear_new[c] = apb_write && s_apb_paddr == BASE + REG_ERROR &&
        (err_overflow[c] || err_ldproto[c]);
    assign ctrl_weight_write[c] = apb_write && s_apb_paddr == BASE + REG_CTRL && s_apb_pstrb[0];

    for (k = 0; k < OPC_N; k = k + 1) begin : g_opc
      cp_commit_op :
      cover property (@(posedge clk) rst_n && retire_valid[c] && commit_opc_reg == k);
    end

    for (k = 0; k < ARITH_N; k = k + 1) begin : g_arith
      for (m = 0; m < RM_N; m = m + 1) begin : g_rm
        assign ctx_commit_rm_hit[k*RM_N+m][c] = retire_valid[c] && commit_opc_reg == k && commit_rm_reg == m;
      end
    end

    for (k = 1; k <= CAUSE_N; k = k + 1) begin : g_cause
      cp_trap_cause :
      cover property (@(posedge clk) rst_n && flush[c] && trap_cause[c*`JV_CAUSE_W+:`JV_CAUSE_W] == k);
    end

    cp_queue_full :
    cover property (@(posedge clk) rst_n && queue_full[c]);

    cp_dyn_written :
    cover property (@(posedge clk) rst_n && dyn_written[c]);

    for (k = 0; k < CTX_REG_N; k = k + 1) begin : g_reg
      cp_apb_write_ctx :
      cover property (@(posedge clk) apb_write && s_apb_paddr == BASE + 4 * k);

      cp_apb_read_ctx :
      cover property (@(posedge clk) apb_read && s_apb_paddr == BASE + 4 * k);
    end
  end

  // free registers at the trap, one cycle before the flush
  logic [HELD_W-1:0] held_total;

  always_comb begin
    held_total = '0;
    for (int i = 0; i < `JV_CTX_N; i++) held_total += held_now[i];
  end

  always @(posedge clk) begin
    free_empty_prev_reg <= rst_n && held_total == HELD_W'(FREE_REGS);
  end

  mirror_held_range :
  assert property (@(posedge clk) disable iff (!rst_n) held_total <= HELD_W'(FREE_REGS))
  else $error("cover mirror: %0d registers held, more than the %0d spare", held_total, FREE_REGS);

  // commits
  for (k = 0; k < ARITH_N; k = k + 1) begin : g_arith
    for (m = 0; m < RM_N; m = m + 1) begin : g_rm
      cp_commit_rm :
      cover property (@(posedge clk) rst_n && |ctx_commit_rm_hit[k*RM_N+m]);
    end
  end

  cp_four_commits :
  cover property (@(posedge clk) rst_n && &retire_valid);

  // traps
  cp_two_traps :
  cover property (@(posedge clk) rst_n && $countones(flush) >= 2);

  cp_two_traps_commit :
  cover property (@(posedge clk) rst_n && $countones(flush) >= 2 && |(retire_valid & ~flush));

  cp_rollback_free_empty :
  cover property (@(posedge clk) rst_n && |flush && free_empty_prev_reg);

  cp_trap_cycle_write :
  cover property (@(posedge clk) rst_n && |(flush & issue_wr_en_prev_reg));

  cp_discard_pending :
  cover property (@(posedge clk) rst_n && |(issue_wr_en & trap_valid & ~trap_ack));

  cp_discard_ack :
  cover property (@(posedge clk) rst_n && |(issue_wr_en & trap_valid & trap_ack));

  cp_group1_overflow_after_convert :
  cover property (@(posedge clk) rst_n && fma_done_valid && fma_done[`JV_DONE_GRP] && fma_done[`JV_DONE_EXC] &&
      convert_read_reg[entry_pd0_reg[fma_done_entry]]);

  cp_product_overflow_finite :
  cover property (@(posedge clk) rst_n && fma_out_valid && group_big_product_reg[fma_out_group] &&
      (fma_out_flags & FLAG_OF) == {`JV_FLAG_W{1'b0}});

  // issue ports
  cp_afull_third_write :
  cover property (@(posedge clk) rst_n && |afull_third_write);

  cp_overflow_drop :
  cover property (@(posedge clk) rst_n && |err_overflow);

  cp_load_dropped :
  cover property (@(posedge clk) rst_n && |load_dropped);

  cp_illegal_opcode :
  cover property (@(posedge clk) rst_n && |illegal_opcode);

  cp_illegal_rm :
  cover property (@(posedge clk) rst_n && |illegal_rm);

  cp_illegal_odd :
  cover property (@(posedge clk) rst_n && |illegal_odd);

  cp_first_cycle_write :
  cover property (@(posedge clk) rst_n && !rst_n_prev_reg && |issue_wr_en);

  // scheduler
  wire [`JV_PREG_W-1:0] cvt_done_pd = group_cvt_pd_reg[cvt_done_group];
  wire [`JV_PREG_W-1:0] fma_out_pd = fma_out_tag[`JV_XTAG_PD];

  cp_convert_write_delayed :
  cover property (@(posedge clk) rst_n && cvt_done_valid && fma_out_valid &&
      cvt_done_pd[`JV_BANK_W-1:0] == fma_out_pd[`JV_BANK_W-1:0]);

  cp_convert_pending :
  cover property (@(posedge clk) rst_n && |buffer_valid);

  for (m = 0; m < RM_N; m = m + 1) begin : g_narrow
    cp_bf16_boundary :
    cover property (@(posedge clk) rst_n && cvt_in_valid && cvt_in_kind == `JV_CVTK_NARROW && cvt_in_rm == m &&
        |lane_near_bf16_max);
  end

  cp_weight_write_loaded :
  cover property (@(posedge clk) rst_n && |ctrl_weight_write && &rob_head_valid);

  // memory path
  cp_load_backpressure :
  cover property (@(posedge clk) rst_n && s_axis_load_tvalid && !s_axis_load_tready);

  cp_store_backpressure :
  cover property (@(posedge clk) rst_n && m_axis_store_tvalid && !m_axis_store_tready);

  cp_tlast_early :
  cover property (@(posedge clk) rst_n && load_beat && s_axis_load_tlast && !load_odd_reg[s_axis_load_tid]);

  cp_tlast_missing :
  cover property (@(posedge clk) rst_n && load_beat && !s_axis_load_tlast && load_odd_reg[s_axis_load_tid]);

  cp_load_beat_in_trap :
  cover property (@(posedge clk) rst_n && load_beat && trap_valid[s_axis_load_tid]);

  cp_load_write_aged :
  cover property (@(posedge clk) rst_n && ld_wr_req && ld_wr_aged && ld_wr_gnt);

  cp_store_read_aged :
  cover property (@(posedge clk) rst_n && st_rd_req && st_rd_aged && st_rd_gnt);

  // a store packet of a context starts in the cycle after the last beat of its previous store
  cp_store_behind_store :
  cover property (@(posedge clk) rst_n && store_beat && !m_axis_store_tlast &&
      store_last_prev_reg && (m_axis_store_tid == store_tid_prev_reg));

  cp_reset_load_packet :
  cover property (@(posedge clk) !rst_n && rst_n_prev_reg && reset_seen_reg && |load_odd_reg);

  cp_reset_store_packet :
  cover property (@(posedge clk) !rst_n && rst_n_prev_reg && reset_seen_reg && store_open_reg);

  // apb
  cp_apb_write_id :
  cover property (@(posedge clk) apb_write && s_apb_paddr == `JV_REG_ID);

  cp_apb_read_id :
  cover property (@(posedge clk) apb_read && s_apb_paddr == `JV_REG_ID);

  cp_apb_write_status :
  cover property (@(posedge clk) apb_write && s_apb_paddr == `JV_REG_STATUS);

  cp_apb_read_status :
  cover property (@(posedge clk) apb_read && s_apb_paddr == `JV_REG_STATUS);

  cp_apb_error_write :
  cover property (@(posedge clk) apb_write && s_apb_pslverr);

  cp_apb_error_read :
  cover property (@(posedge clk) apb_read && s_apb_pslverr);

  cp_apb_first_cycle :
  cover property (@(posedge clk) rst_n && !rst_n_prev_reg && apb_done);

  cp_flags_clear_merge :
  cover property (@(posedge clk) rst_n && |flags_clear_merge);

  cp_ctrl_write_issue :
  cover property (@(posedge clk) rst_n && |ctrl_write_issue);

  cp_error_clear_new :
  cover property (@(posedge clk) rst_n && |error_clear_new);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind jv_top jv_cov_points u_cov_points (
    .clk                (clk),
    .rst_n              (rst_n),
    .issue_wr_en        (issue_wr_en),
    .issue_op           (issue_op),
    .issue_afull        (issue_afull),
    .trap_valid         (trap_valid),
    .trap_cause         (trap_cause),
    .trap_ack           (trap_ack),
    .retire_valid       (retire_valid),
    .retire_flags       (retire_flags),
    .s_axis_load_tvalid (s_axis_load_tvalid),
    .s_axis_load_tready (s_axis_load_tready),
    .s_axis_load_tid    (s_axis_load_tid),
    .s_axis_load_tlast  (s_axis_load_tlast),
    .m_axis_store_tvalid(m_axis_store_tvalid),
    .m_axis_store_tready(m_axis_store_tready),
    .m_axis_store_tid   (m_axis_store_tid),
    .m_axis_store_tlast (m_axis_store_tlast),
    .s_apb_psel         (s_apb_psel),
    .s_apb_penable      (s_apb_penable),
    .s_apb_pwrite       (s_apb_pwrite),
    .s_apb_paddr        (s_apb_paddr),
    .s_apb_pwdata       (s_apb_pwdata),
    .s_apb_pstrb        (s_apb_pstrb),
    .s_apb_pready       (s_apb_pready),
    .s_apb_pslverr      (s_apb_pslverr),
    .disp_valid         (disp_valid),
    .disp_bus           (disp_bus),
    .fma_in_valid       (fma_in_valid),
    .fma_in_tag         (fma_in_tag),
    .fma_out_valid      (fma_out_valid),
    .fma_out_tag        (fma_out_tag),
    .cvt_in_valid       (cvt_in_valid),
    .cvt_in_tag         (cvt_in_tag),
    .fma_done_valid     (fma_done_valid),
    .fma_done           (fma_done),
    .cvt_done_valid     (cvt_done_valid),
    .cvt_done           (cvt_done),
    .st_done_valid      (st_done_valid),
    .st_done            (st_done),
    .buffer_valid       (u_sched.buffer_valid),
    .rob_head           (rob_head),
    .rob_head_valid     (rob_head_valid),
    .flush              (flush),
    .fma_in_a           (fma_in_a),
    .fma_in_b           (fma_in_b),
    .fma_in_c           (fma_in_c),
    .fma_out_flags      (fma_out_flags),
    .cvt_in_kind        (cvt_in_kind),
    .cvt_in_rm          (cvt_in_rm),
    .cvt_in_data        (cvt_in_data),
    .ld_wr_req          (ld_wr_req),
    .ld_wr_aged         (ld_wr_aged),
    .ld_wr_gnt          (ld_wr_gnt),
    .st_rd_req          (st_rd_req),
    .st_rd_aged         (st_rd_aged),
    .st_rd_gnt          (st_rd_gnt),
    .ev_accept          (ev_accept),
    .iq_pop             (iq_pop),
    .err_overflow       (err_overflow),
    .err_ldproto        (err_ldproto)
);
