`include "jv_defs.vh"

module jv_top (
    input wire clk,
    input wire rst_n,

    input  wire [           `JV_CTX_N-1:0] issue_wr_en,
    input  wire [  `JV_CTX_N*`JV_OP_W-1:0] issue_op,
    output wire [           `JV_CTX_N-1:0] issue_afull,
    output wire [`JV_CTX_N*`JV_MARK_W-1:0] issue_mark,

    output wire [            `JV_CTX_N-1:0] trap_valid,
    output wire [`JV_CTX_N*`JV_CAUSE_W-1:0] trap_cause,
    output wire [  `JV_CTX_N*`JV_TAG_W-1:0] trap_tag,
    output wire [ `JV_CTX_N*`JV_ELEM_W-1:0] trap_element,
    output wire [ `JV_CTX_N*`JV_FLAG_W-1:0] trap_flags,
    input  wire [            `JV_CTX_N-1:0] trap_ack,

    output wire [           `JV_CTX_N-1:0] retire_valid,
    output wire [ `JV_CTX_N*`JV_TAG_W-1:0] retire_tag,
    output wire [`JV_CTX_N*`JV_FLAG_W-1:0] retire_flags,
    output wire [           `JV_CTX_N-1:0] retire_store,

    input  wire                  s_axis_load_tvalid,
    output wire                  s_axis_load_tready,
    input  wire [`JV_HALF_W-1:0] s_axis_load_tdata,
    input  wire [ `JV_CTX_W-1:0] s_axis_load_tid,
    input  wire                  s_axis_load_tlast,
    input  wire [`JV_LANE_N-1:0] s_axis_load_tuser,

    output wire                  m_axis_store_tvalid,
    input  wire                  m_axis_store_tready,
    output wire [`JV_HALF_W-1:0] m_axis_store_tdata,
    output wire [ `JV_CTX_W-1:0] m_axis_store_tid,
    output wire                  m_axis_store_tlast,

    output wire                  m_axis_index_tvalid,
    input  wire                  m_axis_index_tready,
    output wire [`JV_HALF_W-1:0] m_axis_index_tdata,
    output wire [ `JV_CTX_W-1:0] m_axis_index_tid,
    output wire                  m_axis_index_tlast,
    output wire                  m_axis_index_tuser,
    input  wire [ `JV_CTX_N-1:0] index_credit,

    input  wire                   s_axis_check_tvalid,
    output wire                   s_axis_check_tready,
    input  wire [`JV_CHECK_W-1:0] s_axis_check_tdata,
    input  wire [  `JV_CTX_W-1:0] s_axis_check_tid,

    input  wire                      s_apb_psel,
    input  wire                      s_apb_penable,
    input  wire                      s_apb_pwrite,
    input  wire [`JV_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [              31:0] s_apb_pwdata,
    input  wire [               3:0] s_apb_pstrb,
    input  wire [               2:0] s_apb_pprot,
    output wire [              31:0] s_apb_prdata,
    output wire                      s_apb_pready,
    output wire                      s_apb_pslverr
);

  // legal ranges of the primary counts, checked at elaboration
  jv_config_check u_config_check ();

  // configuration
  wire [    `JV_CTX_N*`JV_RM_W-1:0] csr_rm;
  wire [             `JV_CTX_N-1:0] csr_trap_en;
  wire [`JV_CTX_N*`JV_WEIGHT_W-1:0] csr_weight;
  wire [  `JV_CTX_N*`JV_TURN_W-1:0] csr_turn_limit;

  // issue queue heads
  wire [             `JV_CTX_N-1:0] iq_valid;
  wire [   `JV_CTX_N*`JV_UOP_W-1:0] iq_uop;
  wire [             `JV_CTX_N-1:0] iq_pop;

  // load order notes
  wire [             `JV_CTX_N-1:0] ld_note_valid;
  wire [ `JV_CTX_N*`JV_LDSEQ_W-1:0] ld_note_seq;
  wire [             `JV_CTX_N-1:0] ld_note_live;
  wire [             `JV_CTX_N-1:0] st_note_valid;
  wire [             `JV_CTX_N-1:0] st_note_live;
  wire [             `JV_CTX_N-1:0] ix_note_valid;
  wire [             `JV_CTX_N-1:0] ix_note_live;

  // dispatch
  wire                              disp_valid;
  wire [            `JV_DISP_W-1:0] disp_bus;
  wire [             `JV_CTX_N-1:0] fma_room;
  wire [             `JV_CTX_N-1:0] cvt_room;
  wire [             `JV_CTX_N-1:0] ld_room;
  wire [             `JV_CTX_N-1:0] st_room;
  wire [             `JV_CTX_N-1:0] ix_room;

  // completion
  wire                              fma_done_valid;
  wire [            `JV_DONE_W-1:0] fma_done;
  wire                              cvt_done_valid;
  wire [            `JV_DONE_W-1:0] cvt_done;
  wire                              ld_done_valid;
  wire [            `JV_DONE_W-1:0] ld_done;
  wire                              st_done_valid;
  wire [            `JV_DONE_W-1:0] st_done;

  // reorder state and rollback
  wire [   `JV_CTX_N*`JV_ROB_W-1:0] rob_head;
  wire [             `JV_CTX_N-1:0] rob_head_valid;
  wire [             `JV_CTX_N-1:0] rob_empty;
  wire [   `JV_CTX_N*`JV_ROB_W-1:0] rob_wait;
  wire [             `JV_CTX_N-1:0] rob_wait_valid;
  wire [            `JV_PREG_N-1:0] free_return;
  wire [             `JV_CTX_N-1:0] flush;

  // register file ports
  wire [            `JV_PORT_N-1:0] vrf_rd_en;
  wire [  `JV_PORT_N*`JV_ROW_W-1:0] vrf_rd_row;
  wire [ `JV_PORT_N*`JV_HALF_W-1:0] vrf_rd_data;
  wire [            `JV_PORT_N-1:0] vrf_wr_en;
  wire [  `JV_PORT_N*`JV_ROW_W-1:0] vrf_wr_row;
  wire [ `JV_PORT_N*`JV_HALF_W-1:0] vrf_wr_data;

  // fma pipeline
  wire                              fma_in_valid;
  wire [            `JV_XTAG_W-1:0] fma_in_tag;
  wire [              `JV_RM_W-1:0] fma_in_rm;
  wire [              `JV_VLEN-1:0] fma_in_a;
  wire [              `JV_VLEN-1:0] fma_in_b;
  wire [              `JV_VLEN-1:0] fma_in_c;
  wire                              fma_out_valid;
  wire [            `JV_XTAG_W-1:0] fma_out_tag;
  wire [              `JV_VLEN-1:0] fma_out_result;
  wire [            `JV_FLAG_W-1:0] fma_out_flags;
  wire                              fma_out_ovf;
  wire [            `JV_LANE_W-1:0] fma_out_ovf_lane;
  wire                              fma_mark;

  // convert pipeline
  wire                              cvt_in_valid;
  wire [            `JV_XTAG_W-1:0] cvt_in_tag;
  wire [            `JV_CVTK_W-1:0] cvt_in_kind;
  wire [              `JV_RM_W-1:0] cvt_in_rm;
  wire [              `JV_VLEN-1:0] cvt_in_data;
  wire                              cvt_out_valid;
  wire [            `JV_XTAG_W-1:0] cvt_out_tag;
  wire [            `JV_CVTK_W-1:0] cvt_out_kind;
  wire [              `JV_VLEN-1:0] cvt_out_result;
  wire [            `JV_FLAG_W-1:0] cvt_out_flags;
  wire                              cvt_out_ovf;
  wire [            `JV_LANE_W-1:0] cvt_out_ovf_lane;

  // memory path register access
  wire                              ld_wr_req;
  wire [            `JV_PREG_W-1:0] ld_wr_pd;
  wire                              ld_wr_half;
  wire [            `JV_HALF_W-1:0] ld_wr_data;
  wire                              ld_wr_aged;
  wire                              ld_wr_gnt;
  wire                              st_rd_req;
  wire [            `JV_PREG_W-1:0] st_rd_pd;
  wire                              st_rd_half;
  wire                              st_rd_aged;
  wire                              st_rd_gnt;
  wire [            `JV_HALF_W-1:0] st_rd_data;

  // counter events and error pulses
  wire [             `JV_CTX_N-1:0] ev_accept;
  wire [             `JV_CTX_N-1:0] ev_discard;
  wire [             `JV_CTX_N-1:0] ev_afull;
  wire [             `JV_CTX_N-1:0] err_overflow;
  wire [             `JV_CTX_N-1:0] ev_fma_slot;
  wire [             `JV_CTX_N-1:0] ev_cvt_group;
  wire [             `JV_CTX_N-1:0] ev_fma_lost;
  wire [             `JV_CTX_N-1:0] err_ldproto;
  wire [             `JV_CTX_N-1:0] err_chkproto;
  wire [             `JV_CTX_N-1:0] ctx_idle;

  assign ctx_idle = rob_empty & ~iq_valid & ~trap_valid;

  jv_issue u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue_wr_en  (issue_wr_en),
      .issue_op     (issue_op),
      .issue_afull  (issue_afull),
      .issue_mark   (issue_mark),
      .csr_rm       (csr_rm),
      .csr_trap_en  (csr_trap_en),
      .trap_valid   (trap_valid),
      .trap_ack     (trap_ack),
      .flush        (flush),
      .iq_valid     (iq_valid),
      .iq_uop       (iq_uop),
      .iq_pop       (iq_pop),
      .ld_note_valid(ld_note_valid),
      .ld_note_seq  (ld_note_seq),
      .ld_note_live (ld_note_live),
      .st_note_valid(st_note_valid),
      .st_note_live (st_note_live),
      .ix_note_valid(ix_note_valid),
      .ix_note_live (ix_note_live),
      .ev_accept    (ev_accept),
      .ev_discard   (ev_discard),
      .ev_afull     (ev_afull),
      .err_overflow (err_overflow)
  );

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
      .ix_room       (ix_room),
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
      .rob_wait      (rob_wait),
      .rob_wait_valid(rob_wait_valid),
      .flush         (flush),
      .free_return   (free_return),
      .trap_valid    (trap_valid),
      .trap_cause    (trap_cause),
      .trap_tag      (trap_tag),
      .trap_element  (trap_element),
      .trap_flags    (trap_flags),
      .trap_ack      (trap_ack),
      .retire_valid  (retire_valid),
      .retire_store  (retire_store),
      .retire_tag    (retire_tag),
      .retire_flags  (retire_flags)
  );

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

  jv_vrf u_vrf (
      .clk    (clk),
      .rd_en  (vrf_rd_en),
      .rd_row (vrf_rd_row),
      .rd_data(vrf_rd_data),
      .wr_en  (vrf_wr_en),
      .wr_row (vrf_wr_row),
      .wr_data(vrf_wr_data)
  );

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
      .out_ovf_lane(fma_out_ovf_lane),
      .mark        (fma_mark)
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

  jv_vmem u_vmem (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axis_load_tvalid (s_axis_load_tvalid),
      .s_axis_load_tready (s_axis_load_tready),
      .s_axis_load_tdata  (s_axis_load_tdata),
      .s_axis_load_tid    (s_axis_load_tid),
      .s_axis_load_tlast  (s_axis_load_tlast),
      .s_axis_load_tuser  (s_axis_load_tuser),
      .m_axis_store_tvalid(m_axis_store_tvalid),
      .m_axis_store_tready(m_axis_store_tready),
      .m_axis_store_tdata (m_axis_store_tdata),
      .m_axis_store_tid   (m_axis_store_tid),
      .m_axis_store_tlast (m_axis_store_tlast),
      .m_axis_index_tvalid(m_axis_index_tvalid),
      .m_axis_index_tready(m_axis_index_tready),
      .m_axis_index_tdata (m_axis_index_tdata),
      .m_axis_index_tid   (m_axis_index_tid),
      .m_axis_index_tlast (m_axis_index_tlast),
      .m_axis_index_tuser (m_axis_index_tuser),
      .index_credit       (index_credit),
      .s_axis_check_tvalid(s_axis_check_tvalid),
      .s_axis_check_tready(s_axis_check_tready),
      .s_axis_check_tdata (s_axis_check_tdata),
      .s_axis_check_tid   (s_axis_check_tid),
      .ld_note_valid      (ld_note_valid),
      .ld_note_seq        (ld_note_seq),
      .ld_note_live       (ld_note_live),
      .st_note_valid      (st_note_valid),
      .st_note_live       (st_note_live),
      .ix_note_valid      (ix_note_valid),
      .ix_note_live       (ix_note_live),
      .disp_valid         (disp_valid),
      .disp_bus           (disp_bus),
      .ld_room            (ld_room),
      .st_room            (st_room),
      .ix_room            (ix_room),
      .flush              (flush),
      .rob_head           (rob_head),
      .rob_head_valid     (rob_head_valid),
      .rob_wait           (rob_wait),
      .rob_wait_valid     (rob_wait_valid),
      .ld_wr_req          (ld_wr_req),
      .ld_wr_pd           (ld_wr_pd),
      .ld_wr_half         (ld_wr_half),
      .ld_wr_data         (ld_wr_data),
      .ld_wr_aged         (ld_wr_aged),
      .ld_wr_gnt          (ld_wr_gnt),
      .st_rd_req          (st_rd_req),
      .st_rd_pd           (st_rd_pd),
      .st_rd_half         (st_rd_half),
      .st_rd_aged         (st_rd_aged),
      .st_rd_gnt          (st_rd_gnt),
      .st_rd_data         (st_rd_data),
      .ld_done_valid      (ld_done_valid),
      .ld_done            (ld_done),
      .st_done_valid      (st_done_valid),
      .st_done            (st_done),
      .err_ldproto        (err_ldproto),
      .err_chkproto       (err_chkproto)
  );

  jv_csr u_csr (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_apb_psel    (s_apb_psel),
      .s_apb_penable (s_apb_penable),
      .s_apb_pwrite  (s_apb_pwrite),
      .s_apb_paddr   (s_apb_paddr),
      .s_apb_pwdata  (s_apb_pwdata),
      .s_apb_pstrb   (s_apb_pstrb),
      .s_apb_pprot   (s_apb_pprot),
      .s_apb_prdata  (s_apb_prdata),
      .s_apb_pready  (s_apb_pready),
      .s_apb_pslverr (s_apb_pslverr),
      .csr_rm        (csr_rm),
      .csr_trap_en   (csr_trap_en),
      .csr_weight    (csr_weight),
      .csr_turn_limit(csr_turn_limit),
      .retire_valid  (retire_valid),
      .retire_flags  (retire_flags),
      .flush         (flush),
      .trap_valid    (trap_valid),
      .trap_cause    (trap_cause),
      .trap_tag      (trap_tag),
      .trap_element  (trap_element),
      .trap_flags    (trap_flags),
      .ctx_idle      (ctx_idle),
      .ev_accept     (ev_accept),
      .ev_discard    (ev_discard),
      .ev_afull      (ev_afull),
      .err_overflow  (err_overflow),
      .ev_fma_slot   (ev_fma_slot),
      .ev_cvt_group  (ev_cvt_group),
      .ev_fma_lost   (ev_fma_lost),
      .err_ldproto   (err_ldproto),
      .err_chkproto  (err_chkproto)
  );

endmodule
