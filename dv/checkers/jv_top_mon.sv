`include "jv_defs.vh"

module jv_top_mon (
    input wire                             clk,
    input wire                             rst_n,
    input wire [            `JV_CTX_N-1:0] issue_wr_en,
    input wire [            `JV_CTX_N-1:0] issue_afull,
    input wire [            `JV_CTX_N-1:0] trap_valid,
    input wire [`JV_CTX_N*`JV_CAUSE_W-1:0] trap_cause,
    input wire [  `JV_CTX_N*`JV_TAG_W-1:0] trap_tag,
    input wire [ `JV_CTX_N*`JV_ELEM_W-1:0] trap_element,
    input wire [ `JV_CTX_N*`JV_FLAG_W-1:0] trap_flags,
    input wire [            `JV_CTX_N-1:0] trap_ack,
    input wire [            `JV_CTX_N-1:0] retire_valid,
    input wire [  `JV_CTX_N*`JV_TAG_W-1:0] retire_tag,
    input wire [ `JV_CTX_N*`JV_FLAG_W-1:0] retire_flags,
    input wire                             s_axis_load_tready,
    input wire                             m_axis_store_tvalid,
    input wire                             m_axis_store_tready,
    input wire [           `JV_HALF_W-1:0] m_axis_store_tdata,
    input wire [            `JV_CTX_W-1:0] m_axis_store_tid,
    input wire                             m_axis_store_tlast,
    input wire                             s_apb_psel,
    input wire                             s_apb_penable,
    input wire                             s_apb_pready,
    input wire                             disp_valid,
    input wire [           `JV_DISP_W-1:0] disp_bus,
    input wire                             fma_in_valid,
    input wire [           `JV_XTAG_W-1:0] fma_in_tag,
    input wire                             fma_mark,
    input wire                             fma_out_valid,
    input wire [           `JV_XTAG_W-1:0] fma_out_tag,
    input wire                             cvt_in_valid,
    input wire [           `JV_XTAG_W-1:0] cvt_in_tag,
    input wire                             cvt_out_valid,
    input wire [           `JV_XTAG_W-1:0] cvt_out_tag,
    input wire [           `JV_CVTK_W-1:0] cvt_out_kind,
    input wire [             `JV_VLEN-1:0] cvt_out_result,
    input wire                             fma_done_valid,
    input wire [           `JV_DONE_W-1:0] fma_done,
    input wire                             cvt_done_valid,
    input wire [           `JV_DONE_W-1:0] cvt_done,
    input wire                             ld_done_valid,
    input wire [           `JV_DONE_W-1:0] ld_done,
    input wire                             st_done_valid,
    input wire [           `JV_DONE_W-1:0] st_done,
    input wire [  `JV_CTX_N*`JV_ROB_W-1:0] rob_head,
    input wire [            `JV_CTX_N-1:0] rob_head_valid,
    input wire [            `JV_CTX_N-1:0] flush,
    input wire [            `JV_CTX_N-1:0] ev_accept,
    input wire [            `JV_CTX_N-1:0] ev_cvt_group,
    input wire                             ld_wr_req,
    input wire [           `JV_PREG_W-1:0] ld_wr_pd,
    input wire                             ld_wr_half,
    input wire                             ld_wr_gnt,
    input wire [           `JV_PORT_N-1:0] vrf_rd_en,
    input wire [ `JV_PORT_N*`JV_ROW_W-1:0] vrf_rd_row,
    input wire [           `JV_PORT_N-1:0] vrf_wr_en,
    input wire [ `JV_PORT_N*`JV_ROW_W-1:0] vrf_wr_row,
    input wire [`JV_PORT_N*`JV_HALF_W-1:0] vrf_wr_data
);

  localparam integer TRAP_FIELDS_W = `JV_CAUSE_W + `JV_TAG_W + `JV_ELEM_W + `JV_FLAG_W;
  localparam integer DONE_PORT_N = 4;

  // events to the testbench
  import "DPI-C" function void jv_mon_disp(
    input int ctx,
    input int rob,
    input int opcode,
    input int rm,
    input int pd0,
    input int pd1,
    input int pa0,
    input int pa1,
    input int pb,
    input int pc0,
    input int pc1,
    input int ldseq,
    input int scalar,
    input int tag
  );
  import "DPI-C" function void jv_mon_xtag(
    input int unit_id,
    input int ctx,
    input int rob,
    input int group_id,
    input int pd
  );
  import "DPI-C" function void jv_mon_done(
    input int port,
    input int ctx,
    input int rob,
    input int group_id,
    input int flags,
    input int exc,
    input int lane
  );
  import "DPI-C" function void jv_mon_vrf_write(
    input int port,
    input int row,
    input bit [`JV_HALF_W-1:0] data
  );
  import "DPI-C" function void jv_mon_cvt_out(
    input int pd,
    input int group_id,
    input int kind,
    input bit [`JV_VLEN-1:0] data
  );
  import "DPI-C" function void jv_mon_vrf_read(
    input int port,
    input int row
  );
  import "DPI-C" function void jv_mon_state(
    input int head,
    input int head_valid,
    input int flush_mask,
    input int accept_mask,
    input int select_mask
  );
  import "DPI-C" function void jv_mon_mark(input int mark);
  import "DPI-C" function void jv_mon_ld_wr(
    input int pd,
    input int half,
    input int gnt
  );
  import "DPI-C" function void jv_mon_fail(
    input string what,
    input int ctx
  );

  // done ports in one array
  wire [DONE_PORT_N-1:0] done_valid;
  wire [ `JV_DONE_W-1:0] done_event [DONE_PORT_N];

  assign done_valid    = {st_done_valid, ld_done_valid, cvt_done_valid, fma_done_valid};
  assign done_event[0] = fma_done;
  assign done_event[1] = cvt_done;
  assign done_event[2] = ld_done;
  assign done_event[3] = st_done;

  // event export
  always @(posedge clk) begin
    if (rst_n) begin
      if (disp_valid) begin
        jv_mon_disp(int'(disp_bus[`JV_DISP_CTX]), int'(disp_bus[`JV_DISP_ROB]),
                    int'(disp_bus[`JV_DISP_OPC]), int'(disp_bus[`JV_DISP_RM]),
                    int'(disp_bus[`JV_DISP_PD0]), int'(disp_bus[`JV_DISP_PD1]),
                    int'(disp_bus[`JV_DISP_PA0]), int'(disp_bus[`JV_DISP_PA1]),
                    int'(disp_bus[`JV_DISP_PB]), int'(disp_bus[`JV_DISP_PC0]),
                    int'(disp_bus[`JV_DISP_PC1]), int'(disp_bus[`JV_DISP_LDSEQ]),
                    int'(disp_bus[`JV_DISP_SCALAR]), int'(disp_bus[`JV_DISP_TAG]));
      end
      if (fma_in_valid) begin
        jv_mon_xtag(0, int'(fma_in_tag[`JV_XTAG_CTX]), int'(fma_in_tag[`JV_XTAG_ROB]),
                    int'(fma_in_tag[`JV_XTAG_GRP]), int'(fma_in_tag[`JV_XTAG_PD]));
      end
      if (fma_out_valid) begin
        jv_mon_xtag(1, int'(fma_out_tag[`JV_XTAG_CTX]), int'(fma_out_tag[`JV_XTAG_ROB]),
                    int'(fma_out_tag[`JV_XTAG_GRP]), int'(fma_out_tag[`JV_XTAG_PD]));
      end
      if (cvt_in_valid) begin
        jv_mon_xtag(2, int'(cvt_in_tag[`JV_XTAG_CTX]), int'(cvt_in_tag[`JV_XTAG_ROB]),
                    int'(cvt_in_tag[`JV_XTAG_GRP]), int'(cvt_in_tag[`JV_XTAG_PD]));
      end
      if (cvt_out_valid && !flush[cvt_out_tag[`JV_XTAG_CTX]]) begin
        jv_mon_cvt_out(int'(cvt_out_tag[`JV_XTAG_PD]), int'(cvt_out_tag[`JV_XTAG_GRP]),
                       int'(cvt_out_kind), cvt_out_result);
      end
      for (int i = 0; i < DONE_PORT_N; i++) begin
        if (done_valid[i]) begin
          jv_mon_done(i, int'(done_event[i][`JV_DONE_CTX]), int'(done_event[i][`JV_DONE_ROB]),
                      int'(done_event[i][`JV_DONE_GRP]), int'(done_event[i][`JV_DONE_FLAGS]),
                      int'(done_event[i][`JV_DONE_EXC]), int'(done_event[i][`JV_DONE_LANE]));
        end
      end
      for (int i = 0; i < `JV_PORT_N; i++) begin
        if (vrf_rd_en[i]) begin
          jv_mon_vrf_read(i, int'(vrf_rd_row[i*`JV_ROW_W+:`JV_ROW_W]));
        end
        if (vrf_wr_en[i]) begin
          jv_mon_vrf_write(i, int'(vrf_wr_row[i*`JV_ROW_W+:`JV_ROW_W]),
                           vrf_wr_data[i*`JV_HALF_W+:`JV_HALF_W]);
        end
      end
      if (ld_wr_req) begin
        jv_mon_ld_wr(int'(ld_wr_pd), int'(ld_wr_half), int'(ld_wr_gnt));
      end
      jv_mon_state(int'(rob_head), int'(rob_head_valid), int'(flush), int'(ev_accept),
                   int'(ev_cvt_group));
      jv_mon_mark(int'(fma_mark));
    end
  end

  // history for the reset, store and trap rules
  reg rst_n_prev_reg;
  reg [`JV_CTX_N-1:0] trap_valid_prev_reg;
  reg [`JV_HALF_W+`JV_CTX_W:0] store_beat_prev_reg;

  always @(posedge clk) begin
    rst_n_prev_reg      <= rst_n;
    trap_valid_prev_reg <= rst_n ? trap_valid : {`JV_CTX_N{1'b0}};
    store_beat_prev_reg <= {m_axis_store_tlast, m_axis_store_tid, m_axis_store_tdata};
  end

  // the first reset cycle may still show old register values, so only the ready outputs are checked there
  reset_ready_low :
  assert property (@(posedge clk) !rst_n |-> !s_axis_load_tready && !s_apb_pready)
  else jv_mon_fail("reset_ready_low", 0);

  reset_outputs_quiet :
  assert property (@(posedge clk) !rst_n && !rst_n_prev_reg |->
      &issue_afull && !(|trap_valid) && !(|retire_valid) && !m_axis_store_tvalid &&
      !(|{trap_cause, trap_tag, trap_element, trap_flags, retire_tag, retire_flags}))
  else jv_mon_fail("reset_outputs_quiet", 0);

  reset_mark_low :
  assert property (@(posedge clk) !rst_n && !rst_n_prev_reg |-> !fma_mark)
  else jv_mon_fail("reset_mark_low", 0);

  first_cycle_accepts :
  assert property (@(posedge clk) rst_n && !rst_n_prev_reg |->
      !(|issue_afull) && s_axis_load_tready)
  else jv_mon_fail("first_cycle_accepts", 0);

  // apb has no wait states
  apb_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && s_apb_penable |-> s_apb_pready)
  else jv_mon_fail("apb_no_wait", 0);

  // store stream holds a stalled beat
  store_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_store_tvalid && !m_axis_store_tready |=> m_axis_store_tvalid &&
      store_beat_prev_reg == {m_axis_store_tlast, m_axis_store_tid, m_axis_store_tdata})
  else jv_mon_fail("store_hold", 0);

  // rows in range; a read and a write of one row in a cycle, allowed only for a drain, is checked by the
  // testbench, which follows the write buffers
  genvar p;
  for (p = 0; p < `JV_PORT_N; p = p + 1) begin : g_port
    vrf_row_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!vrf_rd_en[p] || vrf_rd_row[p*`JV_ROW_W+:`JV_ROW_W] < `JV_ROW_N) &&
        (!vrf_wr_en[p] || vrf_wr_row[p*`JV_ROW_W+:`JV_ROW_W] < `JV_ROW_N))
    else jv_mon_fail("vrf_row_range", p);
  end

  // per-context port rules
  reg [1:0] afull_writes_reg[`JV_CTX_N];

  genvar c;
  for (c = 0; c < `JV_CTX_N; c = c + 1) begin : g_ctx
    wire [TRAP_FIELDS_W-1:0] trap_fields;
    reg  [TRAP_FIELDS_W-1:0] trap_fields_prev_reg;

    assign trap_fields = {
      trap_cause[c*`JV_CAUSE_W+:`JV_CAUSE_W],
      trap_tag[c*`JV_TAG_W+:`JV_TAG_W],
      trap_element[c*`JV_ELEM_W+:`JV_ELEM_W],
      trap_flags[c*`JV_FLAG_W+:`JV_FLAG_W]
    };

    always @(posedge clk) begin
      trap_fields_prev_reg <= trap_fields;
    end

    // writes counted from the first cycle afull is high
    always @(posedge clk) begin
      if (!rst_n || !issue_afull[c]) begin
        afull_writes_reg[c] <= 2'd0;
      end else if (issue_wr_en[c] && afull_writes_reg[c] != 2'd3) begin
        afull_writes_reg[c] <= afull_writes_reg[c] + 2'd1;
      end
    end

    core_contract :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_wr_en[c] && issue_afull[c] |-> afull_writes_reg[c] != 2'd3)
    else jv_mon_fail("core_contract", c);

    trap_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        trap_valid[c] && !trap_ack[c] |=> trap_valid[c] && trap_fields == trap_fields_prev_reg)
    else jv_mon_fail("trap_hold", c);

    trap_release :
    assert property (@(posedge clk) disable iff (!rst_n)
        trap_valid[c] && trap_ack[c] |=> !trap_valid[c])
    else jv_mon_fail("trap_release", c);

    trap_afull :
    assert property (@(posedge clk) disable iff (!rst_n) trap_valid[c] |-> issue_afull[c])
    else jv_mon_fail("trap_afull", c);

    retire_before_trap :
    assert property (@(posedge clk) disable iff (!rst_n) retire_valid[c] |-> !trap_valid[c])
    else jv_mon_fail("retire_before_trap", c);

    flush_with_record :
    assert property (@(posedge clk) disable iff (!rst_n)
        flush[c] == (trap_valid[c] && !trap_valid_prev_reg[c]))
    else jv_mon_fail("flush_with_record", c);

    accept_needs_write :
    assert property (@(posedge clk) disable iff (!rst_n) ev_accept[c] |-> issue_wr_en[c])
    else jv_mon_fail("accept_needs_write", c);

    for (p = 0; p < DONE_PORT_N; p = p + 1) begin : g_done
      no_done_in_flush :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(done_valid[p] && done_event[p][`JV_DONE_CTX] == c && flush[c]))
      else jv_mon_fail("no_done_in_flush", c);
    end
  end

endmodule

bind jv_top jv_top_mon u_top_mon (
    .clk                (clk),
    .rst_n              (rst_n),
    .issue_wr_en        (issue_wr_en),
    .issue_afull        (issue_afull),
    .trap_valid         (trap_valid),
    .trap_cause         (trap_cause),
    .trap_tag           (trap_tag),
    .trap_element       (trap_element),
    .trap_flags         (trap_flags),
    .trap_ack           (trap_ack),
    .retire_valid       (retire_valid),
    .retire_tag         (retire_tag),
    .retire_flags       (retire_flags),
    .s_axis_load_tready (s_axis_load_tready),
    .m_axis_store_tvalid(m_axis_store_tvalid),
    .m_axis_store_tready(m_axis_store_tready),
    .m_axis_store_tdata (m_axis_store_tdata),
    .m_axis_store_tid   (m_axis_store_tid),
    .m_axis_store_tlast (m_axis_store_tlast),
    .s_apb_psel         (s_apb_psel),
    .s_apb_penable      (s_apb_penable),
    .s_apb_pready       (s_apb_pready),
    .disp_valid         (disp_valid),
    .disp_bus           (disp_bus),
    .fma_in_valid       (fma_in_valid),
    .fma_in_tag         (fma_in_tag),
    .fma_mark           (fma_mark),
    .fma_out_valid      (fma_out_valid),
    .fma_out_tag        (fma_out_tag),
    .cvt_in_valid       (cvt_in_valid),
    .cvt_in_tag         (cvt_in_tag),
    .cvt_out_valid      (cvt_out_valid),
    .cvt_out_tag        (cvt_out_tag),
    .cvt_out_kind       (cvt_out_kind),
    .cvt_out_result     (cvt_out_result),
    .fma_done_valid     (fma_done_valid),
    .fma_done           (fma_done),
    .cvt_done_valid     (cvt_done_valid),
    .cvt_done           (cvt_done),
    .ld_done_valid      (ld_done_valid),
    .ld_done            (ld_done),
    .st_done_valid      (st_done_valid),
    .st_done            (st_done),
    .rob_head           (rob_head),
    .rob_head_valid     (rob_head_valid),
    .flush              (flush),
    .ev_accept          (ev_accept),
    .ev_cvt_group       (ev_cvt_group),
    .ld_wr_req          (ld_wr_req),
    .ld_wr_pd           (ld_wr_pd),
    .ld_wr_half         (ld_wr_half),
    .ld_wr_gnt          (ld_wr_gnt),
    .vrf_rd_en          (vrf_rd_en),
    .vrf_rd_row         (vrf_rd_row),
    .vrf_wr_en          (vrf_wr_en),
    .vrf_wr_row         (vrf_wr_row),
    .vrf_wr_data        (vrf_wr_data)
);
