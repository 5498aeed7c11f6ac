`include "jv_defs.vh"

module jv_lsu (
    input wire clk,
    input wire rst_n,
    input wire [`JV_CTX_N-1:0] req_wr_en,
    input wire [`JV_CTX_N*`JV_OPC_W-1:0] req_opcode,
    input wire [`JV_CTX_N*`JV_TAG_W-1:0] req_tag,
    input wire [`JV_CTX_N*`JV_VA_W-1:0] req_base,
    input wire [`JV_CTX_N*`JV_STRIDE_W-1:0] req_stride,
    input wire [`JV_CTX_N*`JV_MARK_W-1:0] req_mark,
    output wire [`JV_CTX_N-1:0] req_afull,
    output wire [`JV_CTX_N-1:0] req_full,
    input wire [`JV_CTX_N-1:0] retire_valid,
    input wire [`JV_CTX_N-1:0] retire_store,
    input wire [`JV_CTX_N-1:0] trap_valid,
    input wire [`JV_CTX_N-1:0] trap_ack,
    input wire s_axis_index_tvalid,
    output wire s_axis_index_tready,
    input wire [`JV_HALF_W-1:0] s_axis_index_tdata,
    input wire [`JV_CTX_W-1:0] s_axis_index_tid,
    input wire s_axis_index_tlast,
    input wire s_axis_index_tuser,
    output wire [`JV_CTX_N-1:0] index_credit,
    output wire m_axis_check_tvalid,
    input wire m_axis_check_tready,
    output wire [`JV_CHECK_W-1:0] m_axis_check_tdata,
    output wire [`JV_CTX_W-1:0] m_axis_check_tid,
    output wire m_axis_load_tvalid,
    input wire m_axis_load_tready,
    output wire [`JV_HALF_W-1:0] m_axis_load_tdata,
    output wire [`JV_CTX_W-1:0] m_axis_load_tid,
    output wire m_axis_load_tlast,
    output wire [`JV_LANE_N-1:0] m_axis_load_tuser,
    input wire s_axis_store_tvalid,
    output wire s_axis_store_tready,
    input wire [`JV_HALF_W-1:0] s_axis_store_tdata,
    input wire [`JV_CTX_W-1:0] s_axis_store_tid,
    input wire s_axis_store_tlast,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [`JV_AXI_ID_W-1:0] m_axi_awid,
    output wire [`JV_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [`JV_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [3-1:0] m_axi_awsize,
    output wire [2-1:0] m_axi_awburst,
    output wire m_axi_awlock,
    output wire [4-1:0] m_axi_awcache,
    output wire [3-1:0] m_axi_awprot,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    output wire [`JV_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`JV_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire m_axi_wlast,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    input wire [`JV_AXI_ID_W-1:0] m_axi_bid,
    input wire [2-1:0] m_axi_bresp,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    output wire [`JV_AXI_ID_W-1:0] m_axi_arid,
    output wire [`JV_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [`JV_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [3-1:0] m_axi_arsize,
    output wire [2-1:0] m_axi_arburst,
    output wire m_axi_arlock,
    output wire [4-1:0] m_axi_arcache,
    output wire [3-1:0] m_axi_arprot,
    input wire m_axi_rvalid,
    output wire m_axi_rready,
    input wire [`JV_AXI_ID_W-1:0] m_axi_rid,
    input wire [`JV_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [2-1:0] m_axi_rresp,
    input wire m_axi_rlast,
    output wire walk_req_valid,
    input wire walk_req_ready,
    output wire [`JV_WALK_TAG_W-1:0] walk_req_tag,
    output wire [`JV_VPN_W-1:0] walk_req_vpn,
    input wire walk_rsp_valid,
    input wire [`JV_WALK_TAG_W-1:0] walk_rsp_tag,
    input wire [`JV_PPN_W-1:0] walk_rsp_ppn,
    input wire walk_rsp_read,
    input wire walk_rsp_write,
    input wire walk_rsp_nomap,
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [`JV_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [32-1:0] s_apb_pwdata,
    input wire [4-1:0] s_apb_pstrb,
    input wire [3-1:0] s_apb_pprot,
    output wire [32-1:0] s_apb_prdata,
    output wire s_apb_pready,
    output wire s_apb_pslverr,
    output wire irq
);

  // requests
  wire [`JV_CTX_N-1:0] kill;
  wire [`JV_CTX_N-1:0] head_valid;
  wire [`JV_CTX_N*`JV_REQ_W-1:0] head_req;
  wire [`JV_CTX_N-1:0] head_pop;
  wire [`JV_CTX_N-1:0] index_wr;
  wire [`JV_CTX_N-1:0] index_wr_word;
  wire [`JV_CTX_N-1:0] index_wr_live;

  // access-port lookups
  wire tlb_a_valid;
  wire [`JV_CTX_W-1:0] tlb_a_ctx;
  wire [`JV_VPN_W-1:0] tlb_a_vpn;
  wire tlb_a_done;
  wire tlb_a_hit;
  wire tlb_a_map;
  wire [`JV_PPN_W-1:0] tlb_a_ppn;
  wire tlb_a_read;
  wire tlb_a_write;
  wire [`JV_CTX_N-1:0] tlb_a_walk_done;

  // write-port lookups
  wire tlb_w_valid;
  wire [`JV_CTX_W-1:0] tlb_w_ctx;
  wire [`JV_VPN_W-1:0] tlb_w_vpn;
  wire tlb_w_done;
  wire tlb_w_hit;
  wire tlb_w_map;
  wire [`JV_PPN_W-1:0] tlb_w_ppn;
  wire tlb_w_read;
  wire tlb_w_write;
  wire [`JV_CTX_N-1:0] tlb_w_walk_done;

  // invalidation
  wire inval_valid;
  wire [`JV_CTX_N-1:0] inval_ctx;
  wire inval_page;
  wire [`JV_VPN_W-1:0] inval_vpn;

  // load ops
  wire [`JV_CTX_N-1:0] ld_room;
  wire ld_open_valid;
  wire [`JV_CTX_W-1:0] ld_open_ctx;
  wire [`JV_CTX_N-1:0] rd_room;
  wire rd_valid;
  wire [`JV_CTX_W-1:0] rd_ctx;
  wire [`JV_PA_W-1:0] rd_addr;
  wire [2-1:0] rd_len;
  wire rd_unit;
  wire [2-1:0] rd_block;
  wire [`JV_BLOCK_W-1:0] rd_shift;
  wire rd_size;
  wire [3-1:0] rd_count;
  wire [`JV_ACCESS_ELEMS*`JV_ELEM_W-1:0] rd_elem;
  wire [`JV_ACCESS_ELEMS*`JV_BLOCK_W-1:0] rd_offset;
  wire ld_close_valid;
  wire [`JV_CTX_W-1:0] ld_close_ctx;
  wire [`JV_CHECK_W-1:0] ld_close_fault;
  wire ld_close_dead;

  // store ops
  wire [`JV_CTX_N-1:0] st_room;
  wire [`JV_CTX_N-1:0] st_room_index;
  wire st_open_valid;
  wire [`JV_CTX_W-1:0] st_open_ctx;
  wire [`JV_REQ_W-1:0] st_open_req;
  wire st_index_valid;
  wire [`JV_CTX_W-1:0] st_index_ctx;
  wire [`JV_HALF_W-1:0] st_index_data;
  wire st_close_valid;
  wire [`JV_CTX_W-1:0] st_close_ctx;
  wire [`JV_CHECK_W-1:0] st_close_fault;
  wire [`JV_PA_W-1:0] st_close_lo0;
  wire [`JV_PA_W-1:0] st_close_hi0;
  wire st_close_two;
  wire [`JV_PA_W-1:0] st_close_lo1;
  wire [`JV_PA_W-1:0] st_close_hi1;

  // hazards
  wire hazard_valid;
  wire [`JV_CTX_W-1:0] hazard_ctx;
  wire [`JV_PA_W-1:0] hazard_lo;
  wire [`JV_PA_W-1:0] hazard_hi;
  wire hazard_wait;
  wire [`JV_CTX_N-1:0] range_freed;

  // errors, events and status
  wire [`JV_CTX_N-1:0] err_overflow;
  wire [`JV_CTX_N-1:0] err_index;
  wire err_write_valid;
  wire [`JV_CTX_W-1:0] err_write_ctx;
  wire [`JV_PA_W-1:0] err_write_addr;
  wire [`JV_TAG_W-1:0] err_write_tag;
  wire err_lookup_valid;
  wire [`JV_CTX_W-1:0] err_lookup_ctx;
  wire [`JV_VA_W-1:0] err_lookup_addr;
  wire [`JV_TAG_W-1:0] err_lookup_tag;
  wire [`JV_CTX_N-1:0] err_store_proto;
  wire [`JV_CTX_N-1:0] ev_load_op;
  wire [`JV_CTX_N-1:0] ev_read_beat;
  wire [`JV_CTX_N-1:0] ev_store_op;
  wire [`JV_CTX_N-1:0] ev_write_beat;
  wire [`JV_CTX_N-1:0] ev_tlb_miss;
  wire [`JV_CTX_N-1:0] ev_hazard;
  wire [`JV_CTX_N-1:0] req_idle;
  wire [`JV_CTX_N-1:0] agen_idle;
  wire [`JV_CTX_N-1:0] load_idle;
  wire [`JV_CTX_N-1:0] store_idle;

  jv_lsu_req u_req (
      .clk(clk),
      .rst_n(rst_n),
      .req_wr_en(req_wr_en),
      .req_opcode(req_opcode),
      .req_tag(req_tag),
      .req_base(req_base),
      .req_stride(req_stride),
      .req_mark(req_mark),
      .req_afull(req_afull),
      .req_full(req_full),
      .trap_valid(trap_valid),
      .trap_ack(trap_ack),
      .kill(kill),
      .head_valid(head_valid),
      .head_req(head_req),
      .head_pop(head_pop),
      .index_wr(index_wr),
      .index_wr_word(index_wr_word),
      .index_wr_live(index_wr_live),
      .err_overflow(err_overflow),
      .req_idle(req_idle)
  );

  jv_lsu_agen u_agen (
      .clk(clk),
      .rst_n(rst_n),
      .head_valid(head_valid),
      .head_req(head_req),
      .head_pop(head_pop),
      .index_wr(index_wr),
      .index_wr_word(index_wr_word),
      .index_wr_live(index_wr_live),
      .kill(kill),
      .s_axis_index_tvalid(s_axis_index_tvalid),
      .s_axis_index_tready(s_axis_index_tready),
      .s_axis_index_tdata(s_axis_index_tdata),
      .s_axis_index_tid(s_axis_index_tid),
      .s_axis_index_tlast(s_axis_index_tlast),
      .s_axis_index_tuser(s_axis_index_tuser),
      .index_credit(index_credit),
      .tlb_a_valid(tlb_a_valid),
      .tlb_a_ctx(tlb_a_ctx),
      .tlb_a_vpn(tlb_a_vpn),
      .tlb_a_done(tlb_a_done),
      .tlb_a_hit(tlb_a_hit),
      .tlb_a_map(tlb_a_map),
      .tlb_a_ppn(tlb_a_ppn),
      .tlb_a_read(tlb_a_read),
      .tlb_a_write(tlb_a_write),
      .tlb_a_walk_done(tlb_a_walk_done),
      .ld_room(ld_room),
      .ld_open_valid(ld_open_valid),
      .ld_open_ctx(ld_open_ctx),
      .rd_room(rd_room),
      .rd_valid(rd_valid),
      .rd_ctx(rd_ctx),
      .rd_addr(rd_addr),
      .rd_len(rd_len),
      .rd_unit(rd_unit),
      .rd_block(rd_block),
      .rd_shift(rd_shift),
      .rd_size(rd_size),
      .rd_count(rd_count),
      .rd_elem(rd_elem),
      .rd_offset(rd_offset),
      .ld_close_valid(ld_close_valid),
      .ld_close_ctx(ld_close_ctx),
      .ld_close_fault(ld_close_fault),
      .ld_close_dead(ld_close_dead),
      .st_room(st_room),
      .st_room_index(st_room_index),
      .st_open_valid(st_open_valid),
      .st_open_ctx(st_open_ctx),
      .st_open_req(st_open_req),
      .st_index_valid(st_index_valid),
      .st_index_ctx(st_index_ctx),
      .st_index_data(st_index_data),
      .st_close_valid(st_close_valid),
      .st_close_ctx(st_close_ctx),
      .st_close_fault(st_close_fault),
      .st_close_lo0(st_close_lo0),
      .st_close_hi0(st_close_hi0),
      .st_close_two(st_close_two),
      .st_close_lo1(st_close_lo1),
      .st_close_hi1(st_close_hi1),
      .hazard_valid(hazard_valid),
      .hazard_ctx(hazard_ctx),
      .hazard_lo(hazard_lo),
      .hazard_hi(hazard_hi),
      .hazard_wait(hazard_wait),
      .range_freed(range_freed),
      .err_index(err_index),
      .ev_hazard(ev_hazard),
      .agen_idle(agen_idle)
  );

  jv_lsu_tlb u_tlb (
      .clk(clk),
      .rst_n(rst_n),
      .kill(kill),
      .tlb_a_valid(tlb_a_valid),
      .tlb_a_ctx(tlb_a_ctx),
      .tlb_a_vpn(tlb_a_vpn),
      .tlb_a_done(tlb_a_done),
      .tlb_a_hit(tlb_a_hit),
      .tlb_a_map(tlb_a_map),
      .tlb_a_ppn(tlb_a_ppn),
      .tlb_a_read(tlb_a_read),
      .tlb_a_write(tlb_a_write),
      .tlb_a_walk_done(tlb_a_walk_done),
      .tlb_w_valid(tlb_w_valid),
      .tlb_w_ctx(tlb_w_ctx),
      .tlb_w_vpn(tlb_w_vpn),
      .tlb_w_done(tlb_w_done),
      .tlb_w_hit(tlb_w_hit),
      .tlb_w_map(tlb_w_map),
      .tlb_w_ppn(tlb_w_ppn),
      .tlb_w_read(tlb_w_read),
      .tlb_w_write(tlb_w_write),
      .tlb_w_walk_done(tlb_w_walk_done),
      .inval_valid(inval_valid),
      .inval_ctx(inval_ctx),
      .inval_page(inval_page),
      .inval_vpn(inval_vpn),
      .walk_req_valid(walk_req_valid),
      .walk_req_ready(walk_req_ready),
      .walk_req_tag(walk_req_tag),
      .walk_req_vpn(walk_req_vpn),
      .walk_rsp_valid(walk_rsp_valid),
      .walk_rsp_tag(walk_rsp_tag),
      .walk_rsp_ppn(walk_rsp_ppn),
      .walk_rsp_read(walk_rsp_read),
      .walk_rsp_write(walk_rsp_write),
      .walk_rsp_nomap(walk_rsp_nomap),
      .ev_tlb_miss(ev_tlb_miss)
  );

  jv_lsu_load u_load (
      .clk(clk),
      .rst_n(rst_n),
      .ld_room(ld_room),
      .ld_open_valid(ld_open_valid),
      .ld_open_ctx(ld_open_ctx),
      .rd_room(rd_room),
      .rd_valid(rd_valid),
      .rd_ctx(rd_ctx),
      .rd_addr(rd_addr),
      .rd_len(rd_len),
      .rd_unit(rd_unit),
      .rd_block(rd_block),
      .rd_shift(rd_shift),
      .rd_size(rd_size),
      .rd_count(rd_count),
      .rd_elem(rd_elem),
      .rd_offset(rd_offset),
      .ld_close_valid(ld_close_valid),
      .ld_close_ctx(ld_close_ctx),
      .ld_close_fault(ld_close_fault),
      .ld_close_dead(ld_close_dead),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axis_load_tvalid(m_axis_load_tvalid),
      .m_axis_load_tready(m_axis_load_tready),
      .m_axis_load_tdata(m_axis_load_tdata),
      .m_axis_load_tid(m_axis_load_tid),
      .m_axis_load_tlast(m_axis_load_tlast),
      .m_axis_load_tuser(m_axis_load_tuser),
      .ev_load_op(ev_load_op),
      .ev_read_beat(ev_read_beat),
      .load_idle(load_idle)
  );

  jv_lsu_store u_store (
      .clk(clk),
      .rst_n(rst_n),
      .kill(kill),
      .st_room(st_room),
      .st_room_index(st_room_index),
      .st_open_valid(st_open_valid),
      .st_open_ctx(st_open_ctx),
      .st_open_req(st_open_req),
      .st_index_valid(st_index_valid),
      .st_index_ctx(st_index_ctx),
      .st_index_data(st_index_data),
      .st_close_valid(st_close_valid),
      .st_close_ctx(st_close_ctx),
      .st_close_fault(st_close_fault),
      .st_close_lo0(st_close_lo0),
      .st_close_hi0(st_close_hi0),
      .st_close_two(st_close_two),
      .st_close_lo1(st_close_lo1),
      .st_close_hi1(st_close_hi1),
      .hazard_valid(hazard_valid),
      .hazard_ctx(hazard_ctx),
      .hazard_lo(hazard_lo),
      .hazard_hi(hazard_hi),
      .hazard_wait(hazard_wait),
      .range_freed(range_freed),
      .m_axis_check_tvalid(m_axis_check_tvalid),
      .m_axis_check_tready(m_axis_check_tready),
      .m_axis_check_tdata(m_axis_check_tdata),
      .m_axis_check_tid(m_axis_check_tid),
      .s_axis_store_tvalid(s_axis_store_tvalid),
      .s_axis_store_tready(s_axis_store_tready),
      .s_axis_store_tdata(s_axis_store_tdata),
      .s_axis_store_tid(s_axis_store_tid),
      .s_axis_store_tlast(s_axis_store_tlast),
      .retire_valid(retire_valid),
      .retire_store(retire_store),
      .tlb_w_valid(tlb_w_valid),
      .tlb_w_ctx(tlb_w_ctx),
      .tlb_w_vpn(tlb_w_vpn),
      .tlb_w_done(tlb_w_done),
      .tlb_w_hit(tlb_w_hit),
      .tlb_w_map(tlb_w_map),
      .tlb_w_ppn(tlb_w_ppn),
      .tlb_w_read(tlb_w_read),
      .tlb_w_write(tlb_w_write),
      .tlb_w_walk_done(tlb_w_walk_done),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .err_write_valid(err_write_valid),
      .err_write_ctx(err_write_ctx),
      .err_write_addr(err_write_addr),
      .err_write_tag(err_write_tag),
      .err_lookup_valid(err_lookup_valid),
      .err_lookup_ctx(err_lookup_ctx),
      .err_lookup_addr(err_lookup_addr),
      .err_lookup_tag(err_lookup_tag),
      .err_store_proto(err_store_proto),
      .ev_store_op(ev_store_op),
      .ev_write_beat(ev_write_beat),
      .store_idle(store_idle)
  );

  jv_lsu_csr u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
      .inval_valid(inval_valid),
      .inval_ctx(inval_ctx),
      .inval_page(inval_page),
      .inval_vpn(inval_vpn),
      .err_overflow(err_overflow),
      .err_index(err_index),
      .err_write_valid(err_write_valid),
      .err_write_ctx(err_write_ctx),
      .err_write_addr(err_write_addr),
      .err_write_tag(err_write_tag),
      .err_lookup_valid(err_lookup_valid),
      .err_lookup_ctx(err_lookup_ctx),
      .err_lookup_addr(err_lookup_addr),
      .err_lookup_tag(err_lookup_tag),
      .err_store_proto(err_store_proto),
      .ev_load_op(ev_load_op),
      .ev_read_beat(ev_read_beat),
      .ev_store_op(ev_store_op),
      .ev_write_beat(ev_write_beat),
      .ev_tlb_miss(ev_tlb_miss),
      .ev_hazard(ev_hazard),
      .req_idle(req_idle),
      .agen_idle(agen_idle),
      .load_idle(load_idle),
      .store_idle(store_idle)
  );

endmodule
