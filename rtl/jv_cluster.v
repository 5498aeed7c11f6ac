`include "jv_defs.vh"

module jv_cluster (
    input wire clk,
    input wire rst_n,

    input  wire [             `JV_CTX_N-1:0] issue_wr_en,
    input  wire [    `JV_CTX_N*`JV_OP_W-1:0] issue_op,
    input  wire [    `JV_CTX_N*`JV_VA_W-1:0] issue_base,
    input  wire [`JV_CTX_N*`JV_STRIDE_W-1:0] issue_stride,
    output wire [             `JV_CTX_N-1:0] issue_afull,

    output wire [            `JV_CTX_N-1:0] trap_valid,
    output wire [`JV_CTX_N*`JV_CAUSE_W-1:0] trap_cause,
    output wire [  `JV_CTX_N*`JV_TAG_W-1:0] trap_tag,
    output wire [ `JV_CTX_N*`JV_ELEM_W-1:0] trap_element,
    output wire [ `JV_CTX_N*`JV_FLAG_W-1:0] trap_flags,
    input  wire [            `JV_CTX_N-1:0] trap_ack,

    output wire [           `JV_CTX_N-1:0] retire_valid,
    output wire [ `JV_CTX_N*`JV_TAG_W-1:0] retire_tag,
    output wire [`JV_CTX_N*`JV_FLAG_W-1:0] retire_flags,

    output wire                      m_axi_awvalid,
    input  wire                      m_axi_awready,
    output wire [  `JV_AXI_ID_W-1:0] m_axi_awid,
    output wire [`JV_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [ `JV_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [               2:0] m_axi_awsize,
    output wire [               1:0] m_axi_awburst,
    output wire                      m_axi_awlock,
    output wire [               3:0] m_axi_awcache,
    output wire [               2:0] m_axi_awprot,
    output wire                      m_axi_wvalid,
    input  wire                      m_axi_wready,
    output wire [`JV_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`JV_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                      m_axi_wlast,
    input  wire                      m_axi_bvalid,
    output wire                      m_axi_bready,
    input  wire [  `JV_AXI_ID_W-1:0] m_axi_bid,
    input  wire [               1:0] m_axi_bresp,
    output wire                      m_axi_arvalid,
    input  wire                      m_axi_arready,
    output wire [  `JV_AXI_ID_W-1:0] m_axi_arid,
    output wire [`JV_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [ `JV_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [               2:0] m_axi_arsize,
    output wire [               1:0] m_axi_arburst,
    output wire                      m_axi_arlock,
    output wire [               3:0] m_axi_arcache,
    output wire [               2:0] m_axi_arprot,
    input  wire                      m_axi_rvalid,
    output wire                      m_axi_rready,
    input  wire [  `JV_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`JV_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [               1:0] m_axi_rresp,
    input  wire                      m_axi_rlast,

    output wire                      walk_req_valid,
    input  wire                      walk_req_ready,
    output wire [`JV_WALK_TAG_W-1:0] walk_req_tag,
    output wire [     `JV_VPN_W-1:0] walk_req_vpn,
    input  wire                      walk_rsp_valid,
    input  wire [`JV_WALK_TAG_W-1:0] walk_rsp_tag,
    input  wire [     `JV_PPN_W-1:0] walk_rsp_ppn,
    input  wire                      walk_rsp_read,
    input  wire                      walk_rsp_write,
    input  wire                      walk_rsp_nomap,

    input  wire                              s_apb_psel,
    input  wire                              s_apb_penable,
    input  wire                              s_apb_pwrite,
    input  wire [`JV_CLUSTER_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [                      31:0] s_apb_pwdata,
    input  wire [                       3:0] s_apb_pstrb,
    input  wire [                       2:0] s_apb_pprot,
    output wire [                      31:0] s_apb_prdata,
    output wire                              s_apb_pready,
    output wire                              s_apb_pslverr,

    output wire irq
);

  localparam CTX_N = `JV_CTX_N;
  localparam OP_W = `JV_OP_W;
  localparam OPC_W = `JV_OPC_W;
  localparam TAG_W = `JV_TAG_W;
  localparam APB_ADDR_W = `JV_APB_ADDR_W;

  // issue split
  wire [           CTX_N-1:0] mem_op;
  wire [           CTX_N-1:0] top_wr_en;
  wire [           CTX_N-1:0] req_wr_en;
  wire [           CTX_N-1:0] top_afull;
  wire [     CTX_N*OPC_W-1:0] req_opcode;
  wire [     CTX_N*TAG_W-1:0] req_tag;
  wire [CTX_N*`JV_MARK_W-1:0] issue_mark;
  wire [           CTX_N-1:0] req_afull;
  wire [           CTX_N-1:0] req_full;
  wire [           CTX_N-1:0] retire_store;

  // streams between the vector unit and the load-store unit
  wire                        index_tvalid;
  wire                        index_tready;
  wire [      `JV_HALF_W-1:0] index_tdata;
  wire [       `JV_CTX_W-1:0] index_tid;
  wire                        index_tlast;
  wire                        index_tuser;
  wire [           CTX_N-1:0] index_credit;
  wire                        check_tvalid;
  wire                        check_tready;
  wire [     `JV_CHECK_W-1:0] check_tdata;
  wire [       `JV_CTX_W-1:0] check_tid;
  wire                        load_tvalid;
  wire                        load_tready;
  wire [      `JV_HALF_W-1:0] load_tdata;
  wire [       `JV_CTX_W-1:0] load_tid;
  wire                        load_tlast;
  wire [      `JV_LANE_N-1:0] load_tuser;
  wire                        store_tvalid;
  wire                        store_tready;
  wire [      `JV_HALF_W-1:0] store_tdata;
  wire [       `JV_CTX_W-1:0] store_tid;
  wire                        store_tlast;

  // apb windows
  wire                        apb_lsu;
  wire                        top_psel;
  wire                        lsu_psel;
  wire                        top_penable;
  wire                        lsu_penable;
  wire [                31:0] top_prdata;
  wire                        top_pready;
  wire                        top_pslverr;
  wire [                31:0] lsu_prdata;
  wire                        lsu_pready;
  wire                        lsu_pslverr;

  // a memory op meeting a full request queue goes to neither block; the load-store
  // unit still sees the write, so that it raises its overflow error
  genvar c;
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_split
      wire [OPC_W-1:0] opcode = issue_op[c*OP_W+`JV_OP_OPC_LSB+:OPC_W];

      assign mem_op[c] = (opcode == `JV_OPC_LD) || (opcode == `JV_OPC_ST) ||
          (opcode[OPC_W-1:`JV_OPC_MEM_BIT] == 2'b01);
      assign top_wr_en[c] = issue_wr_en[c] && !(mem_op[c] && req_full[c]);
      assign req_opcode[c*OPC_W+:OPC_W] = opcode;
      assign req_tag[c*TAG_W+:TAG_W] = issue_op[c*OP_W+`JV_OP_TAG_LSB+:TAG_W];
    end
  endgenerate

  assign req_wr_en = issue_wr_en & mem_op;
  assign issue_afull = top_afull | req_afull;

  // the vector unit's window at 0x0000 and the load-store unit's at 0x1000
  assign apb_lsu = s_apb_paddr[APB_ADDR_W];
  assign top_psel = s_apb_psel & ~apb_lsu;
  assign lsu_psel = s_apb_psel & apb_lsu;
  assign top_penable = s_apb_penable & top_psel;
  assign lsu_penable = s_apb_penable & lsu_psel;
  assign s_apb_prdata = apb_lsu ? lsu_prdata : top_prdata;
  assign s_apb_pready = apb_lsu ? lsu_pready : top_pready;
  assign s_apb_pslverr = apb_lsu ? lsu_pslverr : top_pslverr;

  jv_top u_top (
      .clk                (clk),
      .rst_n              (rst_n),
      .issue_wr_en        (top_wr_en),
      .issue_op           (issue_op),
      .issue_afull        (top_afull),
      .issue_mark         (issue_mark),
      .trap_valid         (trap_valid),
      .trap_cause         (trap_cause),
      .trap_tag           (trap_tag),
      .trap_element       (trap_element),
      .trap_flags         (trap_flags),
      .trap_ack           (trap_ack),
      .retire_valid       (retire_valid),
      .retire_tag         (retire_tag),
      .retire_flags       (retire_flags),
      .retire_store       (retire_store),
      .s_axis_load_tvalid (load_tvalid),
      .s_axis_load_tready (load_tready),
      .s_axis_load_tdata  (load_tdata),
      .s_axis_load_tid    (load_tid),
      .s_axis_load_tlast  (load_tlast),
      .s_axis_load_tuser  (load_tuser),
      .m_axis_store_tvalid(store_tvalid),
      .m_axis_store_tready(store_tready),
      .m_axis_store_tdata (store_tdata),
      .m_axis_store_tid   (store_tid),
      .m_axis_store_tlast (store_tlast),
      .m_axis_index_tvalid(index_tvalid),
      .m_axis_index_tready(index_tready),
      .m_axis_index_tdata (index_tdata),
      .m_axis_index_tid   (index_tid),
      .m_axis_index_tlast (index_tlast),
      .m_axis_index_tuser (index_tuser),
      .index_credit       (index_credit),
      .s_axis_check_tvalid(check_tvalid),
      .s_axis_check_tready(check_tready),
      .s_axis_check_tdata (check_tdata),
      .s_axis_check_tid   (check_tid),
      .s_apb_psel         (top_psel),
      .s_apb_penable      (top_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr[APB_ADDR_W-1:0]),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_pprot        (s_apb_pprot),
      .s_apb_prdata       (top_prdata),
      .s_apb_pready       (top_pready),
      .s_apb_pslverr      (top_pslverr)
  );

  jv_lsu u_lsu (
      .clk                (clk),
      .rst_n              (rst_n),
      .req_wr_en          (req_wr_en),
      .req_opcode         (req_opcode),
      .req_tag            (req_tag),
      .req_base           (issue_base),
      .req_stride         (issue_stride),
      .req_mark           (issue_mark),
      .req_afull          (req_afull),
      .req_full           (req_full),
      .retire_valid       (retire_valid),
      .retire_store       (retire_store),
      .trap_valid         (trap_valid),
      .trap_ack           (trap_ack),
      .s_axis_index_tvalid(index_tvalid),
      .s_axis_index_tready(index_tready),
      .s_axis_index_tdata (index_tdata),
      .s_axis_index_tid   (index_tid),
      .s_axis_index_tlast (index_tlast),
      .s_axis_index_tuser (index_tuser),
      .index_credit       (index_credit),
      .m_axis_check_tvalid(check_tvalid),
      .m_axis_check_tready(check_tready),
      .m_axis_check_tdata (check_tdata),
      .m_axis_check_tid   (check_tid),
      .m_axis_load_tvalid (load_tvalid),
      .m_axis_load_tready (load_tready),
      .m_axis_load_tdata  (load_tdata),
      .m_axis_load_tid    (load_tid),
      .m_axis_load_tlast  (load_tlast),
      .m_axis_load_tuser  (load_tuser),
      .s_axis_store_tvalid(store_tvalid),
      .s_axis_store_tready(store_tready),
      .s_axis_store_tdata (store_tdata),
      .s_axis_store_tid   (store_tid),
      .s_axis_store_tlast (store_tlast),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awlock       (m_axi_awlock),
      .m_axi_awcache      (m_axi_awcache),
      .m_axi_awprot       (m_axi_awprot),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arlock       (m_axi_arlock),
      .m_axi_arcache      (m_axi_arcache),
      .m_axi_arprot       (m_axi_arprot),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .walk_req_valid     (walk_req_valid),
      .walk_req_ready     (walk_req_ready),
      .walk_req_tag       (walk_req_tag),
      .walk_req_vpn       (walk_req_vpn),
      .walk_rsp_valid     (walk_rsp_valid),
      .walk_rsp_tag       (walk_rsp_tag),
      .walk_rsp_ppn       (walk_rsp_ppn),
      .walk_rsp_read      (walk_rsp_read),
      .walk_rsp_write     (walk_rsp_write),
      .walk_rsp_nomap     (walk_rsp_nomap),
      .s_apb_psel         (lsu_psel),
      .s_apb_penable      (lsu_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr[APB_ADDR_W-1:0]),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_pprot        (s_apb_pprot),
      .s_apb_prdata       (lsu_prdata),
      .s_apb_pready       (lsu_pready),
      .s_apb_pslverr      (lsu_pslverr),
      .irq                (irq)
  );

endmodule
