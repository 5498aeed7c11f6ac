`include "jv_defs.vh"

module jv_lsu_store_write (
    input  wire                                  clk,
    input  wire                                  rst_n,
    output wire [`JV_CTX_N*`JV_STORE_PEND_W-1:0] cur_ptr,
    input  wire [                 `JV_CTX_N-1:0] cur_valid,
    input  wire [                 `JV_CTX_N-1:0] cur_dead,
    input  wire [                 `JV_CTX_N-1:0] cur_ready,
    input  wire [       `JV_CTX_N*`JV_REQ_W-1:0] cur_req,
    input  wire [               `JV_CTX_N*4-1:0] cur_pair,
    output wire [                 `JV_CTX_N-1:0] skip,
    output wire                                  pass_valid,
    output wire [                 `JV_CTX_W-1:0] pass_ctx,
    output wire [          `JV_STORE_PEND_W-1:0] pass_entry,
    output wire                                  push_valid,
    output wire [                 `JV_CTX_W-1:0] push_ctx,
    output wire [          `JV_STORE_PEND_W-1:0] push_entry,
    output wire                                  wdone_valid,
    output wire [                 `JV_CTX_W-1:0] wdone_ctx,
    output wire [          `JV_STORE_PEND_W-1:0] wdone_entry,
    output wire                                  bdone_valid,
    output wire [                 `JV_CTX_W-1:0] bdone_ctx,
    output wire [          `JV_STORE_PEND_W-1:0] bdone_entry,
    output wire                                  ram_rd_en,
    output wire [               `JV_CTX_W+4-1:0] ram_rd_addr,
    input  wire [                  `JV_VLEN-1:0] ram_rd_data,
    output wire                                  tlb_w_valid,
    output wire [                 `JV_CTX_W-1:0] tlb_w_ctx,
    output wire [                 `JV_VPN_W-1:0] tlb_w_vpn,
    // the result is taken in the cycle after the lookup, as tlb_w_done promises
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                                  tlb_w_done,
    input  wire                                  tlb_w_read,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                  tlb_w_hit,
    input  wire                                  tlb_w_map,
    input  wire [                 `JV_PPN_W-1:0] tlb_w_ppn,
    input  wire                                  tlb_w_write,
    input  wire [                 `JV_CTX_N-1:0] tlb_w_walk_done,
    output wire                                  m_axi_awvalid,
    input  wire                                  m_axi_awready,
    output wire [              `JV_AXI_ID_W-1:0] m_axi_awid,
    output wire [            `JV_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [             `JV_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [                           2:0] m_axi_awsize,
    output wire [                           1:0] m_axi_awburst,
    output wire                                  m_axi_awlock,
    output wire [                           3:0] m_axi_awcache,
    output wire [                           2:0] m_axi_awprot,
    output wire                                  m_axi_wvalid,
    input  wire                                  m_axi_wready,
    output wire [            `JV_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [            `JV_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                                  m_axi_wlast,
    input  wire                                  m_axi_bvalid,
    output wire                                  m_axi_bready,
    input  wire [              `JV_AXI_ID_W-1:0] m_axi_bid,
    // bit 1 alone tells a failed write
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                           1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                  err_write_valid,
    output wire [                 `JV_CTX_W-1:0] err_write_ctx,
    output wire [                  `JV_PA_W-1:0] err_write_addr,
    output wire [                 `JV_TAG_W-1:0] err_write_tag,
    output wire                                  err_lookup_valid,
    output wire [                 `JV_CTX_W-1:0] err_lookup_ctx,
    output wire [                  `JV_VA_W-1:0] err_lookup_addr,
    output wire [                 `JV_TAG_W-1:0] err_lookup_tag,
    output wire [                 `JV_CTX_N-1:0] ev_write_beat,
    output wire [                 `JV_CTX_N-1:0] write_idle
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam PEND_N = `JV_STORE_PEND_N;
  localparam PEND_W = `JV_STORE_PEND_W;
  localparam REQ_W = `JV_REQ_W;
  localparam VA_W = `JV_VA_W;
  localparam PA_W = `JV_PA_W;
  localparam PAGE_W = `JV_PAGE_W;
  localparam BLOCK_W = `JV_BLOCK_W;
  localparam BADDR_W = PA_W - BLOCK_W;
  localparam DATA_W = `JV_HALF_W;
  localparam VLEN = `JV_VLEN;
  localparam STRB_W = `JV_AXI_STRB_W;
  localparam ELEMS = `JV_ACCESS_ELEMS;
  localparam ELEM_W = `JV_ELEM_W;
  localparam TAG_W = `JV_TAG_W;
  localparam PAIR_W = 4;
  localparam INDEX_W = `JV_INDEX_W;

  // write queue, W beats in flight and write responses per context
  localparam WQ_N = 4;
  localparam WQ_W = 2;
  localparam WF_N = 4;
  localparam WF_W = 2;
  localparam BQ_N = 16;
  localparam BQ_W = 4;

  localparam [PEND_W-1:0] PEND_LAST = PEND_N - 1;

  function automatic [PEND_W-1:0] next_ptr;
    input [PEND_W-1:0] ptr;
    begin
      next_ptr = (ptr == PEND_LAST) ? {PEND_W{1'b0}} : ptr + 1'b1;
    end
  endfunction

  // cursor per context
  reg [CTX_N*PEND_W-1:0] cur_ptr_reg;
  reg [CTX_N*PEND_W-1:0] cur_ptr_next;
  reg [CTX_N-1:0] cur_started_reg;
  reg [CTX_N-1:0] cur_started_next;
  reg [CTX_N-1:0] cur_loaded_reg;
  reg [CTX_N-1:0] cur_loaded_next;
  reg [CTX_N*ELEM_W-1:0] cur_elem_reg;
  reg [CTX_N*ELEM_W-1:0] cur_elem_next;
  reg [CTX_N-1:0] cur_part_reg;
  reg [CTX_N-1:0] cur_part_next;
  reg [CTX_N*VA_W-1:0] cur_va_reg;
  reg [CTX_N*VA_W-1:0] cur_va_next;
  reg [CTX_N*REQ_W-1:0] cur_req_reg;
  reg [CTX_N*REQ_W-1:0] cur_req_next;
  reg [CTX_N*PAIR_W-1:0] cur_pair_reg;
  reg [CTX_N*PAIR_W-1:0] cur_pair_next;
  reg [CTX_N-1:0] wait_walk_reg;
  reg [CTX_N-1:0] wait_walk_next;
  reg [CTX_N-1:0] pick_rr_reg;
  reg [CTX_N-1:0] pick_rr_next;

  // index window of an indexed store, sixteen indices per context
  reg [2*CTX_N*VLEN-1:0] win_data_reg;
  reg [CTX_N-1:0] win_low_reg;
  reg [CTX_N-1:0] win_low_next;
  reg [CTX_N-1:0] win_high_reg;
  reg [CTX_N-1:0] win_high_next;
  reg [CTX_N*PEND_W-1:0] win_entry_reg;
  reg [CTX_N*PEND_W-1:0] win_entry_next;
  reg fetch_half_reg;
  reg [CTX_N-1:0] fetch_pend_reg;
  reg [CTX_N-1:0] fetch_pend_next;
  reg fetch_reg;
  reg [CTX_W-1:0] fetch_ctx_reg;

  // access stages: lookup (s1) and lookup result (s2)
  reg s1_valid_reg;
  reg s1_valid_next;
  reg s2_valid_reg;
  reg s2_valid_next;
  reg [CTX_W-1:0] s1_ctx_reg;
  reg [CTX_W-1:0] s2_ctx_reg;
  reg [PEND_W-1:0] s1_entry_reg;
  reg [PEND_W-1:0] s2_entry_reg;
  reg s1_last_reg;
  reg s2_last_reg;
  reg s1_unit_reg;
  reg s2_unit_reg;
  reg [1:0] s1_len_reg;
  reg [1:0] s2_len_reg;
  reg [1:0] s1_k0_reg;
  reg [1:0] s2_k0_reg;
  reg [2:0] s1_count_reg;
  reg [2:0] s2_count_reg;
  reg [ELEMS*ELEM_W-1:0] s1_elems_reg;
  reg [ELEMS*ELEM_W-1:0] s2_elems_reg;
  reg [ELEMS*BLOCK_W-1:0] s1_offs_reg;
  reg [ELEMS*BLOCK_W-1:0] s2_offs_reg;
  reg [VA_W-1:0] s1_va_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [VA_W-1:0] s2_va_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [VA_W-1:0] s1_err_va_reg;
  reg [VA_W-1:0] s2_err_va_reg;
  reg [PAIR_W-1:0] s1_pair_reg;
  reg [PAIR_W-1:0] s2_pair_reg;
  reg [REQ_W-1:0] s1_req_reg;
  reg [REQ_W-1:0] s2_req_reg;
  reg [ELEM_W-1:0] s1_at_elem_reg;
  reg [ELEM_W-1:0] s2_at_elem_reg;
  reg s1_at_part_reg;
  reg s2_at_part_reg;
  reg [VA_W-1:0] s1_at_va_reg;
  reg [VA_W-1:0] s2_at_va_reg;

  // write queue
  reg [WQ_N-1:0] wq_busy_reg;
  reg [WQ_N-1:0] wq_busy_next;
  reg [WQ_N-1:0] wq_aw_done_reg;
  reg [WQ_N-1:0] wq_aw_done_next;
  reg [WQ_N-1:0] wq_w_done_reg;
  reg [WQ_N-1:0] wq_w_done_next;
  reg [WQ_N*CTX_W-1:0] wq_ctx_reg;
  reg [WQ_N*PEND_W-1:0] wq_entry_reg;
  reg [WQ_N*BADDR_W-1:0] wq_addr_reg;
  reg [WQ_N*2-1:0] wq_len_reg;
  reg [WQ_N-1:0] wq_unit_reg;
  reg [WQ_N*2-1:0] wq_k0_reg;
  reg [WQ_N*BLOCK_W-1:0] wq_shift_reg;
  reg [WQ_N-1:0] wq_size_reg;
  reg [WQ_N*3-1:0] wq_count_reg;
  reg [WQ_N*ELEMS*ELEM_W-1:0] wq_elems_reg;
  reg [WQ_N*ELEMS*BLOCK_W-1:0] wq_offs_reg;
  reg [WQ_N*PAIR_W-1:0] wq_pair_reg;
  reg [WQ_W-1:0] wq_push_ptr_reg;
  reg [WQ_W-1:0] wq_aw_ptr_reg;
  reg [WQ_W-1:0] wq_w_ptr_reg;
  reg [WQ_W-1:0] wq_free_ptr_reg;
  reg [WQ_W:0] wq_used_reg;
  reg [1:0] w_beat_reg;

  // ram read for a W beat (r stage)
  reg r_valid_reg;
  reg [CTX_W-1:0] r_ctx_reg;
  reg [PEND_W-1:0] r_entry_reg;
  reg r_unit_reg;
  reg [1:0] r_block_reg;
  reg [BLOCK_W-1:0] r_shift_reg;
  reg r_size_reg;
  reg [2:0] r_count_reg;
  reg [ELEMS*ELEM_W-1:0] r_elems_reg;
  reg [ELEMS*BLOCK_W-1:0] r_offs_reg;
  reg r_last_reg;

  // W beats ready to leave
  reg [WF_N*DATA_W-1:0] wf_data_reg;
  reg [WF_N*STRB_W-1:0] wf_strb_reg;
  reg [WF_N-1:0] wf_last_reg;
  reg [WF_N*CTX_W-1:0] wf_ctx_reg;
  reg [WF_N*PEND_W-1:0] wf_entry_reg;
  reg [WF_W-1:0] wf_head_reg;
  reg [WF_W-1:0] wf_tail_reg;
  reg [WF_W:0] wf_count_reg;

  // write responses owed, per context in issue order
  reg [CTX_N*BQ_N*PEND_W-1:0] bq_entry_reg;
  reg [CTX_N*BQ_N*BADDR_W-1:0] bq_addr_reg;
  reg [CTX_N*BQ_N*TAG_W-1:0] bq_tag_reg;
  reg [CTX_N*BQ_W-1:0] bq_head_reg;
  reg [CTX_N*BQ_W-1:0] bq_tail_reg;
  reg [CTX_N*(BQ_W+1)-1:0] bq_count_reg;

  reg err_write_valid_reg;
  reg [CTX_W-1:0] err_write_ctx_reg;
  reg [PA_W-1:0] err_write_addr_reg;
  reg [TAG_W-1:0] err_write_tag_reg;
  reg err_lookup_valid_reg;
  reg [CTX_W-1:0] err_lookup_ctx_reg;
  reg [VA_W-1:0] err_lookup_addr_reg;
  reg [TAG_W-1:0] err_lookup_tag_reg;
  reg [CTX_N-1:0] ev_write_beat_reg;

  reg [CTX_N*BQ_W-1:0] bq_head_next;
  reg [CTX_N*BQ_W-1:0] bq_tail_next;
  reg [CTX_N*(BQ_W+1)-1:0] bq_count_next;
  reg [CTX_N-1:0] idle;

  wire wq_free = wq_busy_reg[wq_free_ptr_reg] && wq_aw_done_reg[wq_free_ptr_reg] &&
      wq_w_done_reg[wq_free_ptr_reg];

  // lookup result
  wire s2_ok = s2_valid_reg && tlb_w_hit && tlb_w_map && tlb_w_write;
  wire s2_fail = s2_valid_reg && tlb_w_hit && !(tlb_w_map && tlb_w_write);
  wire s2_miss = s2_valid_reg && !tlb_w_hit;

  // per-context readiness
  reg [CTX_N-1:0] indexed;
  reg [CTX_N-1:0] win_ok;
  reg [CTX_N-1:0] credit_ok;
  reg [CTX_N-1:0] ready;
  reg [CTX_N-1:0] need_fetch;
  reg [CTX_N-1:0] restore;
  wire wq_ok;

  assign wq_ok = ({1'b0, wq_used_reg} + {2'b0, s1_valid_reg} + {2'b0, s2_valid_reg}) < WQ_N;

  always @* begin : readiness
    integer c;
    reg [BQ_W+1:0] owed;
    reg half;
    for (c = 0; c < CTX_N; c = c + 1) begin
      indexed[c] = cur_req_reg[c*REQ_W+`JV_REQ_MODE_LSB+:`JV_MODE_W] == `JV_MODE_INDEXED;
      half = cur_req_reg[c*REQ_W+`JV_REQ_SIZE] == `JV_SIZE_HALF;
      win_ok[c] = !indexed[c] ||
          ((win_entry_reg[c*PEND_W+:PEND_W] == cur_ptr_reg[c*PEND_W+:PEND_W]) && win_low_reg[c] &&
           (win_high_reg[c] || !half));
      owed = {1'b0, bq_count_reg[c*(BQ_W+1)+:BQ_W+1]} +
          {{(BQ_W + 1) {1'b0}}, s1_valid_reg && (s1_ctx_reg == c[CTX_W-1:0])} +
          {{(BQ_W + 1) {1'b0}}, s2_valid_reg && (s2_ctx_reg == c[CTX_W-1:0])};
      credit_ok[c] = owed < BQ_N;
      restore[c] = s2_miss && (s2_ctx_reg == c[CTX_W-1:0]);
      ready[c] = rst_n && cur_loaded_reg[c] && cur_valid[c] && cur_ready[c] && !wait_walk_reg[c] &&
          !restore[c] && win_ok[c] && credit_ok[c] && wq_ok;
      need_fetch[c] = rst_n && cur_loaded_reg[c] && cur_valid[c] && cur_ready[c] && !win_ok[c] &&
          !fetch_pend_reg[c];
    end
  end

  assign skip = cur_valid & cur_dead & ~cur_started_reg & ~restore & {CTX_N{rst_n}};

  // round robin pick
  reg             pick_valid;
  reg [CTX_W-1:0] pick_ctx;

  always @* begin : pick_select
    integer k;
    pick_valid = 1'b0;
    pick_ctx   = {CTX_W{1'b0}};
    for (k = 2 * CTX_N - 1; k >= 0; k = k - 1) begin
      if (ready[k%CTX_N] && ((k >= CTX_N) || pick_rr_reg[k%CTX_N])) begin
        pick_valid = 1'b1;
        pick_ctx   = k[CTX_W-1:0];
      end
    end
  end

  // access of the picked cursor
  wire [REQ_W-1:0] p_req = cur_req_reg[pick_ctx*REQ_W+:REQ_W];
  wire [VA_W-1:0] p_base = p_req[`JV_REQ_BASE];
  wire [VA_W-1:0] p_stride = {
    {(VA_W - `JV_STRIDE_W) {p_req[`JV_REQ_STRIDE_LSB+`JV_STRIDE_W-1]}}, p_req[`JV_REQ_STRIDE]
  };
  wire p_unit = p_req[`JV_REQ_MODE] == `JV_MODE_UNIT;
  wire p_indexed = p_req[`JV_REQ_MODE] == `JV_MODE_INDEXED;
  wire p_size = p_req[`JV_REQ_SIZE];
  wire [ELEM_W-1:0] p_elem = cur_elem_reg[pick_ctx*ELEM_W+:ELEM_W];
  wire p_part = cur_part_reg[pick_ctx];
  wire [VA_W-1:0] p_va = cur_va_reg[pick_ctx*VA_W+:VA_W];
  wire [2*VLEN-1:0] p_win = win_data_reg[pick_ctx*2*VLEN+:2*VLEN];

  // unit stride: one burst per page part
  wire [BLOCK_W-1:0] u_shift = p_base[BLOCK_W-1:0];
  wire u_cross = p_base[PAGE_W-1:0] > 12'd4032;
  wire [1:0] u_blocks_m1 = (u_shift != 0) ? 2'd2 : 2'd1;
  wire [1:0] u_part0_n = u_cross ? ((p_base[PAGE_W-1:BLOCK_W] == 7'd126) ? 2'd2 : 2'd1) :
      (u_blocks_m1 + 2'd1);
  wire [VA_W-1:0] u_page1 = {p_base[VA_W-1:PAGE_W] + 1'b1, {PAGE_W{1'b0}}};

  // strided and indexed: the current element and those after it in its block
  reg [ELEMS*VA_W-1:0] e_va;
  reg [2:0] e_count;
  reg [VA_W-1:0] e_next_va;
  reg [ELEMS*ELEM_W-1:0] e_elems;
  reg [ELEMS*BLOCK_W-1:0] e_offs;
  reg e_last;

  always @* begin : element_group
    integer k;
    reg [ELEM_W:0] total;
    reg [ELEM_W:0] remain;
    reg [ELEM_W:0] limit;
    reg [ELEM_W-1:0] slot;
    reg same;
    reg [VA_W-1:0] va4;
    total  = p_size ? 6'd16 : 6'd32;
    remain = total - {1'b0, p_elem};
    limit  = (remain > 6'd4) ? 6'd4 : remain;
    for (k = 0; k < ELEMS; k = k + 1) begin
      slot = p_elem + k[ELEM_W-1:0];
      if (p_indexed) begin
        e_va[k*VA_W+:VA_W] = p_base + {{(VA_W - INDEX_W) {1'b0}}, p_win[slot*INDEX_W+:INDEX_W]};
      end else begin
        case (k)
          0: e_va[k*VA_W+:VA_W] = p_va;
          1: e_va[k*VA_W+:VA_W] = p_va + p_stride;
          2: e_va[k*VA_W+:VA_W] = p_va + {p_stride[VA_W-2:0], 1'b0};
          default: e_va[k*VA_W+:VA_W] = p_va + p_stride + {p_stride[VA_W-2:0], 1'b0};
        endcase
      end
      e_elems[k*ELEM_W+:ELEM_W]  = p_elem + k[ELEM_W-1:0];
      e_offs[k*BLOCK_W+:BLOCK_W] = e_va[k*VA_W+:BLOCK_W];
    end
    va4 = p_va + {p_stride[VA_W-3:0], 2'b00};
    e_count = 3'd1;
    same = 1'b1;
    for (k = 1; k < ELEMS; k = k + 1) begin
      same = same && (e_va[k*VA_W+BLOCK_W+:VA_W-BLOCK_W] == e_va[VA_W-1:BLOCK_W]) && (k < limit);
      if (same) e_count = e_count + 3'd1;
    end
    case (e_count)
      3'd1: e_next_va = e_va[1*VA_W+:VA_W];
      3'd2: e_next_va = e_va[2*VA_W+:VA_W];
      3'd3: e_next_va = e_va[3*VA_W+:VA_W];
      default: e_next_va = va4;
    endcase
    e_last = ({1'b0, p_elem} + {3'b0, e_count}) == total;
  end

  wire p_last = p_unit ? (p_part || !u_cross) : e_last;
  wire [VA_W-1:0] p_acc_va = p_unit ? (p_part ? u_page1 : {p_base[VA_W-1:BLOCK_W], {BLOCK_W{1'b0}}}) :
      e_va[VA_W-1:0];
  wire [VA_W-1:0] p_err_va = p_unit ? (p_part ? u_page1 : p_base) : e_va[VA_W-1:0];
  wire [1:0] p_len = p_unit ? (p_part ? (u_blocks_m1 - u_part0_n) : (u_part0_n - 2'd1)) : 2'd0;
  wire [1:0] p_k0 = (p_unit && p_part) ? u_part0_n : 2'd0;

  // index fetch has the ram read port before W beats
  reg fetch_valid;
  reg [CTX_W-1:0] fetch_ctx;

  always @* begin : fetch_select
    integer c;
    fetch_valid = 1'b0;
    fetch_ctx   = {CTX_W{1'b0}};
    for (c = CTX_N - 1; c >= 0; c = c - 1) begin
      if (need_fetch[c]) begin
        fetch_valid = 1'b1;
        fetch_ctx   = c[CTX_W-1:0];
      end
    end
  end

  // the low sixteen indices come first, then the high ones of a 16-bit op
  wire fetch_half = win_low_reg[fetch_ctx] &&
      (win_entry_reg[fetch_ctx*PEND_W+:PEND_W] == cur_ptr_reg[fetch_ctx*PEND_W+:PEND_W]);
  wire [PAIR_W-1:0] fetch_pair = cur_pair_reg[fetch_ctx*PAIR_W+:PAIR_W] + 4'd1 + {3'd0, fetch_half};

  // W beat reads
  wire [WQ_W-1:0] w_slot = wq_w_ptr_reg;
  wire w_slot_go = wq_busy_reg[w_slot] && !wq_w_done_reg[w_slot] &&
      (wq_aw_done_reg[w_slot] || (w_slot == wq_aw_ptr_reg));
  wire w_room = ({1'b0, wf_count_reg} + {{WF_W{1'b0}}, r_valid_reg}) < WF_N;
  wire read_go = rst_n && w_slot_go && w_room && !fetch_valid;
  wire read_last = w_beat_reg == wq_len_reg[w_slot*2+:2];

  assign ram_rd_en = fetch_valid || read_go;
  assign ram_rd_addr = fetch_valid ? {fetch_ctx, fetch_pair} :
      {wq_ctx_reg[w_slot*CTX_W+:CTX_W], wq_pair_reg[w_slot*PAIR_W+:PAIR_W]};

  // W beat from the two rows of the store
  reg [DATA_W-1:0] f_data;
  reg [STRB_W-1:0] f_strb;

  always @* begin : beat_format
    integer k;
    integer b;
    reg [2*VLEN-1:0] wide;
    reg [4*STRB_W-1:0] wide_strb;
    reg [6:0] start;
    reg [ELEM_W-1:0] elem;
    reg [31:0] value;
    reg [BLOCK_W-1:0] at;
    f_data = {DATA_W{1'b0}};
    f_strb = {STRB_W{1'b0}};
    // byte j of a unit-stride beat is op byte 32 x block - shift + j
    wide = {{DATA_W{1'b0}}, ram_rd_data, {DATA_W{1'b0}}};
    wide_strb = {{STRB_W{1'b0}}, {(2 * STRB_W) {1'b1}}, {STRB_W{1'b0}}};
    start = 7'd32 + {r_block_reg, 5'd0} - {2'b0, r_shift_reg};
    elem = {ELEM_W{1'b0}};
    value = 32'd0;
    at = {BLOCK_W{1'b0}};
    if (r_unit_reg) begin
      f_data = wide[{start, 3'b000}+:DATA_W];
      f_strb = wide_strb[start+:STRB_W];
    end else begin
      // later elements go last, so the higher element wins a shared byte
      for (k = 0; k < ELEMS; k = k + 1) begin
        if (k < r_count_reg) begin
          elem = r_elems_reg[k*ELEM_W+:ELEM_W];
          value = r_size_reg ? ram_rd_data[elem[ELEM_W-2:0]*32+:32] :
              {16'd0, ram_rd_data[elem*16+:16]};
          for (b = 0; b < 4; b = b + 1) begin
            if ((b < 2) || r_size_reg) begin
              at = r_offs_reg[k*BLOCK_W+:BLOCK_W] + b[BLOCK_W-1:0];
              f_data[at*8+:8] = value[b*8+:8];
              f_strb[at] = 1'b1;
            end
          end
        end
      end
    end
  end

  // AW from the write queue
  wire [WQ_W-1:0] aw_slot = wq_aw_ptr_reg;
  assign m_axi_awvalid = wq_busy_reg[aw_slot] && !wq_aw_done_reg[aw_slot] && rst_n;
  assign m_axi_awid = wq_ctx_reg[aw_slot*CTX_W+:CTX_W];
  assign m_axi_awaddr = {wq_addr_reg[aw_slot*BADDR_W+:BADDR_W], {BLOCK_W{1'b0}}};
  assign m_axi_awlen = {{(`JV_AXI_LEN_W - 2) {1'b0}}, wq_len_reg[aw_slot*2+:2]};
  assign m_axi_awsize = `JV_AXI_SIZE;
  assign m_axi_awburst = `JV_AXI_BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = `JV_AXI_CACHE;
  assign m_axi_awprot = `JV_AXI_PROT;
  wire aw_fire = m_axi_awvalid && m_axi_awready;

  // W from the beat queue
  assign m_axi_wvalid = (wf_count_reg != 0) && rst_n;
  assign m_axi_wdata  = wf_data_reg[wf_head_reg*DATA_W+:DATA_W];
  assign m_axi_wstrb  = wf_strb_reg[wf_head_reg*STRB_W+:STRB_W];
  assign m_axi_wlast  = wf_last_reg[wf_head_reg];
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire [CTX_W-1:0] w_ctx = wf_ctx_reg[wf_head_reg*CTX_W+:CTX_W];

  // write responses
  assign m_axi_bready = rst_n;
  wire b_fire = m_axi_bvalid && rst_n && (bq_count_reg[m_axi_bid*(BQ_W+1)+:BQ_W+1] != 0);
  wire [BQ_W-1:0] b_head = bq_head_reg[m_axi_bid*BQ_W+:BQ_W];
  wire [CTX_W+BQ_W-1:0] b_index = {m_axi_bid, b_head};
  wire [CTX_W+BQ_W-1:0] push_index = {s2_ctx_reg, bq_tail_reg[s2_ctx_reg*BQ_W+:BQ_W]};

  assign pass_valid = (s2_ok || s2_fail) && s2_last_reg;
  assign pass_ctx = s2_ctx_reg;
  assign pass_entry = s2_entry_reg;
  assign push_valid = s2_ok;
  assign push_ctx = s2_ctx_reg;
  assign push_entry = s2_entry_reg;
  assign wdone_valid = w_fire && m_axi_wlast;
  assign wdone_ctx = w_ctx;
  assign wdone_entry = wf_entry_reg[wf_head_reg*PEND_W+:PEND_W];
  assign bdone_valid = b_fire;
  assign bdone_ctx = m_axi_bid;
  assign bdone_entry = bq_entry_reg[b_index*PEND_W+:PEND_W];

  assign tlb_w_valid = s1_valid_reg;
  assign tlb_w_ctx = s1_ctx_reg;
  assign tlb_w_vpn = s1_va_reg[VA_W-1:PAGE_W];

  // cursor and stage updates
  always @* begin : cursor_update
    integer c;
    reg [PEND_W-1:0] ptr;
    cur_ptr_next = cur_ptr_reg;
    cur_started_next = cur_started_reg;
    cur_loaded_next = cur_loaded_reg;
    cur_elem_next = cur_elem_reg;
    cur_part_next = cur_part_reg;
    cur_va_next = cur_va_reg;
    cur_req_next = cur_req_reg;
    cur_pair_next = cur_pair_reg;
    wait_walk_next = wait_walk_reg & ~tlb_w_walk_done;
    win_low_next = win_low_reg;
    win_high_next = win_high_reg;
    win_entry_next = win_entry_reg;
    fetch_pend_next = fetch_pend_reg;
    pick_rr_next = pick_rr_reg;

    for (c = 0; c < CTX_N; c = c + 1) begin
      ptr = cur_ptr_reg[c*PEND_W+:PEND_W];

      // an idle cursor follows its entry's fields
      if (!cur_started_reg[c]) begin
        cur_loaded_next[c] = cur_valid[c];
        cur_req_next[c*REQ_W+:REQ_W] = cur_req[c*REQ_W+:REQ_W];
        cur_pair_next[c*PAIR_W+:PAIR_W] = cur_pair[c*PAIR_W+:PAIR_W];
        cur_va_next[c*VA_W+:VA_W] = cur_req[c*REQ_W+`JV_REQ_BASE_LSB+:VA_W];
        cur_elem_next[c*ELEM_W+:ELEM_W] = {ELEM_W{1'b0}};
        cur_part_next[c] = 1'b0;
      end

      if (skip[c]) begin
        cur_ptr_next[c*PEND_W+:PEND_W] = next_ptr(ptr);
        cur_loaded_next[c] = 1'b0;
        win_low_next[c] = 1'b0;
        win_high_next[c] = 1'b0;
      end

      if (pick_valid && (pick_ctx == c[CTX_W-1:0])) begin
        pick_rr_next = {CTX_N{1'b1}} << (c + 1);
        if (p_last) begin
          cur_ptr_next[c*PEND_W+:PEND_W] = next_ptr(ptr);
          cur_started_next[c] = 1'b0;
          cur_loaded_next[c] = 1'b0;
          win_low_next[c] = 1'b0;
          win_high_next[c] = 1'b0;
        end else begin
          cur_started_next[c] = 1'b1;
          cur_loaded_next[c] = 1'b1;
          cur_req_next[c*REQ_W+:REQ_W] = cur_req_reg[c*REQ_W+:REQ_W];
          cur_pair_next[c*PAIR_W+:PAIR_W] = cur_pair_reg[c*PAIR_W+:PAIR_W];
          cur_part_next[c] = 1'b1;
          cur_elem_next[c*ELEM_W+:ELEM_W] = p_elem + {{(ELEM_W - 3) {1'b0}}, e_count};
          cur_va_next[c*VA_W+:VA_W] = e_next_va;
        end
      end

      // a miss sends the cursor back to the access that missed
      if (restore[c]) begin
        cur_ptr_next[c*PEND_W+:PEND_W] = s2_entry_reg;
        cur_started_next[c] = 1'b1;
        cur_loaded_next[c] = 1'b1;
        cur_req_next[c*REQ_W+:REQ_W] = s2_req_reg;
        cur_pair_next[c*PAIR_W+:PAIR_W] = s2_pair_reg;
        cur_elem_next[c*ELEM_W+:ELEM_W] = s2_at_elem_reg;
        cur_part_next[c] = s2_at_part_reg;
        cur_va_next[c*VA_W+:VA_W] = s2_at_va_reg;
        wait_walk_next[c] = !tlb_w_walk_done[c];
      end

      if (fetch_valid && (fetch_ctx == c[CTX_W-1:0])) begin
        fetch_pend_next[c] = 1'b1;
        if (!fetch_half) begin
          win_low_next[c] = 1'b0;
          win_high_next[c] = 1'b0;
          win_entry_next[c*PEND_W+:PEND_W] = ptr;
        end
      end
      if (fetch_reg && (fetch_ctx_reg == c[CTX_W-1:0])) begin
        fetch_pend_next[c] = 1'b0;
        if (fetch_half_reg) win_high_next[c] = 1'b1;
        else win_low_next[c] = 1'b1;
      end
    end

    s1_valid_next = pick_valid;
    s2_valid_next = s1_valid_reg && !(s2_miss && (s1_ctx_reg == s2_ctx_reg));
  end

  // write queue, beat queue and response queue updates
  always @(posedge clk) begin
    if (!rst_n) begin
      cur_ptr_reg <= {(CTX_N * PEND_W) {1'b0}};
      cur_started_reg <= {CTX_N{1'b0}};
      cur_loaded_reg <= {CTX_N{1'b0}};
      wait_walk_reg <= {CTX_N{1'b0}};
      pick_rr_reg <= {CTX_N{1'b0}};
      win_low_reg <= {CTX_N{1'b0}};
      win_high_reg <= {CTX_N{1'b0}};
      fetch_pend_reg <= {CTX_N{1'b0}};
      fetch_reg <= 1'b0;
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      r_valid_reg <= 1'b0;
      wq_busy_reg <= {WQ_N{1'b0}};
      wq_aw_done_reg <= {WQ_N{1'b0}};
      wq_w_done_reg <= {WQ_N{1'b0}};
      wq_push_ptr_reg <= {WQ_W{1'b0}};
      wq_aw_ptr_reg <= {WQ_W{1'b0}};
      wq_w_ptr_reg <= {WQ_W{1'b0}};
      wq_free_ptr_reg <= {WQ_W{1'b0}};
      wq_used_reg <= {(WQ_W + 1) {1'b0}};
      w_beat_reg <= 2'd0;
      wf_head_reg <= {WF_W{1'b0}};
      wf_tail_reg <= {WF_W{1'b0}};
      wf_count_reg <= {(WF_W + 1) {1'b0}};
      bq_head_reg <= {(CTX_N * BQ_W) {1'b0}};
      bq_tail_reg <= {(CTX_N * BQ_W) {1'b0}};
      bq_count_reg <= {(CTX_N * (BQ_W + 1)) {1'b0}};
      err_write_valid_reg <= 1'b0;
      err_lookup_valid_reg <= 1'b0;
      ev_write_beat_reg <= {CTX_N{1'b0}};
    end else begin
      cur_ptr_reg <= cur_ptr_next;
      cur_started_reg <= cur_started_next;
      cur_loaded_reg <= cur_loaded_next;
      wait_walk_reg <= wait_walk_next;
      pick_rr_reg <= pick_rr_next;
      win_low_reg <= win_low_next;
      win_high_reg <= win_high_next;
      fetch_pend_reg <= fetch_pend_next;
      fetch_reg <= fetch_valid;
      s1_valid_reg <= s1_valid_next;
      s2_valid_reg <= s2_valid_next;
      r_valid_reg <= read_go;

      // write queue
      wq_busy_reg <= wq_busy_next;
      wq_aw_done_reg <= wq_aw_done_next;
      wq_w_done_reg <= wq_w_done_next;
      if (s2_ok) wq_push_ptr_reg <= wq_push_ptr_reg + 1'b1;
      if (aw_fire) wq_aw_ptr_reg <= wq_aw_ptr_reg + 1'b1;
      if (read_go) begin
        w_beat_reg <= read_last ? 2'd0 : w_beat_reg + 2'd1;
        if (read_last) wq_w_ptr_reg <= wq_w_ptr_reg + 1'b1;
      end
      if (wq_free) wq_free_ptr_reg <= wq_free_ptr_reg + 1'b1;
      wq_used_reg <= wq_used_reg + {{WQ_W{1'b0}}, s2_ok} - {{WQ_W{1'b0}}, wq_free};

      // beat queue
      if (r_valid_reg) wf_tail_reg <= wf_tail_reg + 1'b1;
      if (w_fire) wf_head_reg <= wf_head_reg + 1'b1;
      wf_count_reg <= wf_count_reg + {{WF_W{1'b0}}, r_valid_reg} - {{WF_W{1'b0}}, w_fire};

      // response queues
      bq_head_reg <= bq_head_next;
      bq_tail_reg <= bq_tail_next;
      bq_count_reg <= bq_count_next;

      err_write_valid_reg <= b_fire && m_axi_bresp[1];
      err_lookup_valid_reg <= s2_fail;
      ev_write_beat_reg <= w_fire ? ({{(CTX_N - 1) {1'b0}}, 1'b1} << w_ctx) : {CTX_N{1'b0}};
    end
  end

  // write queue flags

  always @* begin : write_queue_flags
    wq_busy_next = wq_busy_reg;
    wq_aw_done_next = wq_aw_done_reg;
    wq_w_done_next = wq_w_done_reg;
    if (wq_free) wq_busy_next[wq_free_ptr_reg] = 1'b0;
    if (aw_fire) wq_aw_done_next[aw_slot] = 1'b1;
    if (read_go && read_last) wq_w_done_next[w_slot] = 1'b1;
    if (s2_ok) begin
      wq_busy_next[wq_push_ptr_reg] = 1'b1;
      wq_aw_done_next[wq_push_ptr_reg] = 1'b0;
      wq_w_done_next[wq_push_ptr_reg] = 1'b0;
    end
  end

  // response queue pointers

  always @* begin : response_queue
    integer c;
    reg push;
    reg pop;
    bq_head_next  = bq_head_reg;
    bq_tail_next  = bq_tail_reg;
    bq_count_next = bq_count_reg;
    for (c = 0; c < CTX_N; c = c + 1) begin
      push = s2_ok && (s2_ctx_reg == c[CTX_W-1:0]);
      pop  = b_fire && (m_axi_bid == c[CTX_W-1:0]);
      if (push) bq_tail_next[c*BQ_W+:BQ_W] = bq_tail_reg[c*BQ_W+:BQ_W] + 1'b1;
      if (pop) bq_head_next[c*BQ_W+:BQ_W] = bq_head_reg[c*BQ_W+:BQ_W] + 1'b1;
      bq_count_next[c*(BQ_W+1)+:BQ_W+1] = bq_count_reg[c*(BQ_W+1)+:BQ_W+1] +
          {{BQ_W{1'b0}}, push} - {{BQ_W{1'b0}}, pop};
    end
  end

  // data path state, not reset
  always @(posedge clk) begin
    cur_elem_reg <= cur_elem_next;
    cur_part_reg <= cur_part_next;
    cur_va_reg <= cur_va_next;
    cur_req_reg <= cur_req_next;
    cur_pair_reg <= cur_pair_next;
    win_entry_reg <= win_entry_next;
    fetch_half_reg <= fetch_half;
    fetch_ctx_reg <= fetch_ctx;
    if (fetch_reg) win_data_reg[{fetch_ctx_reg, fetch_half_reg}*VLEN+:VLEN] <= ram_rd_data;

    s1_ctx_reg <= pick_ctx;
    s1_entry_reg <= cur_ptr_reg[pick_ctx*PEND_W+:PEND_W];
    s1_last_reg <= p_last;
    s1_unit_reg <= p_unit;
    s1_len_reg <= p_len;
    s1_k0_reg <= p_k0;
    s1_count_reg <= e_count;
    s1_elems_reg <= e_elems;
    s1_offs_reg <= e_offs;
    s1_va_reg <= p_acc_va;
    s1_err_va_reg <= p_err_va;
    s1_pair_reg <= cur_pair_reg[pick_ctx*PAIR_W+:PAIR_W];
    s1_req_reg <= p_req;
    s1_at_elem_reg <= p_elem;
    s1_at_part_reg <= p_part;
    s1_at_va_reg <= p_va;

    s2_ctx_reg <= s1_ctx_reg;
    s2_entry_reg <= s1_entry_reg;
    s2_last_reg <= s1_last_reg;
    s2_unit_reg <= s1_unit_reg;
    s2_len_reg <= s1_len_reg;
    s2_k0_reg <= s1_k0_reg;
    s2_count_reg <= s1_count_reg;
    s2_elems_reg <= s1_elems_reg;
    s2_offs_reg <= s1_offs_reg;
    s2_va_reg <= s1_va_reg;
    s2_err_va_reg <= s1_err_va_reg;
    s2_pair_reg <= s1_pair_reg;
    s2_req_reg <= s1_req_reg;
    s2_at_elem_reg <= s1_at_elem_reg;
    s2_at_part_reg <= s1_at_part_reg;
    s2_at_va_reg <= s1_at_va_reg;

    if (s2_ok) begin
      wq_ctx_reg[wq_push_ptr_reg*CTX_W+:CTX_W] <= s2_ctx_reg;
      wq_entry_reg[wq_push_ptr_reg*PEND_W+:PEND_W] <= s2_entry_reg;
      wq_addr_reg[wq_push_ptr_reg*BADDR_W+:BADDR_W] <= {tlb_w_ppn, s2_va_reg[PAGE_W-1:BLOCK_W]};
      wq_len_reg[wq_push_ptr_reg*2+:2] <= s2_len_reg;
      wq_unit_reg[wq_push_ptr_reg] <= s2_unit_reg;
      wq_k0_reg[wq_push_ptr_reg*2+:2] <= s2_k0_reg;
      wq_shift_reg[wq_push_ptr_reg*BLOCK_W+:BLOCK_W] <= s2_req_reg[`JV_REQ_BASE_LSB+:BLOCK_W];
      wq_size_reg[wq_push_ptr_reg] <= s2_req_reg[`JV_REQ_SIZE];
      wq_count_reg[wq_push_ptr_reg*3+:3] <= s2_count_reg;
      wq_elems_reg[wq_push_ptr_reg*ELEMS*ELEM_W+:ELEMS*ELEM_W] <= s2_elems_reg;
      wq_offs_reg[wq_push_ptr_reg*ELEMS*BLOCK_W+:ELEMS*BLOCK_W] <= s2_offs_reg;
      wq_pair_reg[wq_push_ptr_reg*PAIR_W+:PAIR_W] <= s2_pair_reg;
      bq_entry_reg[push_index*PEND_W+:PEND_W] <= s2_entry_reg;
      bq_addr_reg[push_index*BADDR_W+:BADDR_W] <= {tlb_w_ppn, s2_va_reg[PAGE_W-1:BLOCK_W]};
      bq_tag_reg[push_index*TAG_W+:TAG_W] <= s2_req_reg[`JV_REQ_TAG];
    end

    r_ctx_reg   <= wq_ctx_reg[w_slot*CTX_W+:CTX_W];
    r_entry_reg <= wq_entry_reg[w_slot*PEND_W+:PEND_W];
    r_unit_reg  <= wq_unit_reg[w_slot];
    r_block_reg <= wq_k0_reg[w_slot*2+:2] + w_beat_reg;
    r_shift_reg <= wq_shift_reg[w_slot*BLOCK_W+:BLOCK_W];
    r_size_reg  <= wq_size_reg[w_slot];
    r_count_reg <= wq_count_reg[w_slot*3+:3];
    r_elems_reg <= wq_elems_reg[w_slot*ELEMS*ELEM_W+:ELEMS*ELEM_W];
    r_offs_reg  <= wq_offs_reg[w_slot*ELEMS*BLOCK_W+:ELEMS*BLOCK_W];
    r_last_reg  <= read_last;

    if (r_valid_reg) begin
      wf_data_reg[wf_tail_reg*DATA_W+:DATA_W] <= f_data;
      wf_strb_reg[wf_tail_reg*STRB_W+:STRB_W] <= f_strb;
      wf_last_reg[wf_tail_reg] <= r_last_reg;
      wf_ctx_reg[wf_tail_reg*CTX_W+:CTX_W] <= r_ctx_reg;
      wf_entry_reg[wf_tail_reg*PEND_W+:PEND_W] <= r_entry_reg;
    end

    err_write_ctx_reg   <= m_axi_bid;
    err_write_addr_reg  <= {bq_addr_reg[b_index*BADDR_W+:BADDR_W], {BLOCK_W{1'b0}}};
    err_write_tag_reg   <= bq_tag_reg[b_index*TAG_W+:TAG_W];
    err_lookup_ctx_reg  <= s2_ctx_reg;
    err_lookup_addr_reg <= s2_err_va_reg;
    err_lookup_tag_reg  <= s2_req_reg[`JV_REQ_TAG];
  end

  assign cur_ptr = cur_ptr_reg;
  assign err_write_valid = err_write_valid_reg;
  assign err_write_ctx = err_write_ctx_reg;
  assign err_write_addr = err_write_addr_reg;
  assign err_write_tag = err_write_tag_reg;
  assign err_lookup_valid = err_lookup_valid_reg;
  assign err_lookup_ctx = err_lookup_ctx_reg;
  assign err_lookup_addr = err_lookup_addr_reg;
  assign err_lookup_tag = err_lookup_tag_reg;
  assign ev_write_beat = ev_write_beat_reg;
  assign write_idle = idle;

  always @* begin : idle_flags
    integer c;
    for (c = 0; c < CTX_N; c = c + 1) begin
      idle[c] = (bq_count_reg[c*(BQ_W+1)+:BQ_W+1] == 0);
    end
  end

endmodule
