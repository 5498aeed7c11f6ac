`include "jv_defs.vh"

module jv_lsu_store (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [     `JV_CTX_N-1:0] kill,
    output wire [     `JV_CTX_N-1:0] st_room,
    output wire [     `JV_CTX_N-1:0] st_room_index,
    input  wire                      st_open_valid,
    input  wire [     `JV_CTX_W-1:0] st_open_ctx,
    input  wire [     `JV_REQ_W-1:0] st_open_req,
    input  wire                      st_index_valid,
    input  wire [     `JV_CTX_W-1:0] st_index_ctx,
    input  wire [    `JV_HALF_W-1:0] st_index_data,
    input  wire                      st_close_valid,
    input  wire [     `JV_CTX_W-1:0] st_close_ctx,
    input  wire [   `JV_CHECK_W-1:0] st_close_fault,
    input  wire [      `JV_PA_W-1:0] st_close_lo0,
    input  wire [      `JV_PA_W-1:0] st_close_hi0,
    input  wire                      st_close_two,
    input  wire [      `JV_PA_W-1:0] st_close_lo1,
    input  wire [      `JV_PA_W-1:0] st_close_hi1,
    input  wire                      hazard_valid,
    input  wire [     `JV_CTX_W-1:0] hazard_ctx,
    input  wire [      `JV_PA_W-1:0] hazard_lo,
    input  wire [      `JV_PA_W-1:0] hazard_hi,
    output wire                      hazard_wait,
    output wire [     `JV_CTX_N-1:0] range_freed,
    output wire                      m_axis_check_tvalid,
    input  wire                      m_axis_check_tready,
    output wire [   `JV_CHECK_W-1:0] m_axis_check_tdata,
    output wire [     `JV_CTX_W-1:0] m_axis_check_tid,
    input  wire                      s_axis_store_tvalid,
    output wire                      s_axis_store_tready,
    input  wire [    `JV_HALF_W-1:0] s_axis_store_tdata,
    input  wire [     `JV_CTX_W-1:0] s_axis_store_tid,
    input  wire                      s_axis_store_tlast,
    input  wire [     `JV_CTX_N-1:0] retire_valid,
    input  wire [     `JV_CTX_N-1:0] retire_store,
    output wire                      tlb_w_valid,
    output wire [     `JV_CTX_W-1:0] tlb_w_ctx,
    output wire [     `JV_VPN_W-1:0] tlb_w_vpn,
    input  wire                      tlb_w_done,
    input  wire                      tlb_w_hit,
    input  wire                      tlb_w_map,
    input  wire [     `JV_PPN_W-1:0] tlb_w_ppn,
    input  wire                      tlb_w_read,
    input  wire                      tlb_w_write,
    input  wire [     `JV_CTX_N-1:0] tlb_w_walk_done,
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
    output wire                      err_write_valid,
    output wire [     `JV_CTX_W-1:0] err_write_ctx,
    output wire [      `JV_PA_W-1:0] err_write_addr,
    output wire [     `JV_TAG_W-1:0] err_write_tag,
    output wire                      err_lookup_valid,
    output wire [     `JV_CTX_W-1:0] err_lookup_ctx,
    output wire [      `JV_VA_W-1:0] err_lookup_addr,
    output wire [     `JV_TAG_W-1:0] err_lookup_tag,
    output wire [     `JV_CTX_N-1:0] err_store_proto,
    output wire [     `JV_CTX_N-1:0] ev_store_op,
    output wire [     `JV_CTX_N-1:0] ev_write_beat,
    output wire [     `JV_CTX_N-1:0] store_idle
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam PEND_N = `JV_STORE_PEND_N;
  localparam PEND_W = `JV_STORE_PEND_W;
  localparam ENT_N = CTX_N * PEND_N;
  localparam ENT_W = $clog2(ENT_N);
  localparam [ENT_W-1:0] PEND_NUM = PEND_N;
  localparam REQ_W = `JV_REQ_W;
  localparam PA_W = `JV_PA_W;
  localparam DATA_W = `JV_HALF_W;
  localparam VLEN = `JV_VLEN;
  localparam CHECK_W = `JV_CHECK_W;

  // rows go in pairs, one row in each bank, so a store's register is one read
  localparam PAIR_N = `JV_STORE_ROWS / 2;
  localparam PAIR_W = 4;
  localparam RAM_DEPTH = CTX_N * PAIR_N;
  localparam RAM_W = CTX_W + PAIR_W;
  localparam OUT_W = 5;

  localparam [PEND_W-1:0] PEND_LAST = PEND_N - 1;
  localparam [PEND_W:0] PEND_ALL = PEND_N;
  localparam [PAIR_W:0] PAIR_ALL = PAIR_N[PAIR_W:0];
  localparam [PAIR_W:0] PAIR_INDEX_MAX = PAIR_ALL - 5'd3;

  function automatic [PEND_W-1:0] next_ptr;
    input [PEND_W-1:0] ptr;
    begin
      next_ptr = (ptr == PEND_LAST) ? {PEND_W{1'b0}} : ptr + 1'b1;
    end
  endfunction

  function automatic [ENT_W-1:0] entry_at;
    input [CTX_W-1:0] ctx;
    input [PEND_W-1:0] ptr;
    begin
      entry_at = {{(ENT_W - CTX_W) {1'b0}}, ctx} * PEND_NUM + {{(ENT_W - PEND_W) {1'b0}}, ptr};
    end
  endfunction

  // oldest set bit at or after start, wrapping; the top bit says found
  function automatic [PEND_W:0] find_from;
    input [PEND_N-1:0] mask;
    input [PEND_W-1:0] start;
    integer k;
    reg found_hi;
    reg found_lo;
    reg [PEND_W-1:0] at_hi;
    reg [PEND_W-1:0] at_lo;
    begin
      found_hi = 1'b0;
      found_lo = 1'b0;
      at_hi = {PEND_W{1'b0}};
      at_lo = {PEND_W{1'b0}};
      for (k = PEND_N - 1; k >= 0; k = k - 1) begin
        if (mask[k]) begin
          found_lo = 1'b1;
          at_lo = k[PEND_W-1:0];
          if (k[PEND_W-1:0] >= start) begin
            found_hi = 1'b1;
            at_hi = k[PEND_W-1:0];
          end
        end
      end
      find_from = found_hi ? {1'b1, at_hi} : {found_lo, at_lo};
    end
  endfunction

  // pending entries
  reg  [           ENT_N-1:0] ent_valid_reg;
  reg  [           ENT_N-1:0] ent_valid_next;
  reg  [           ENT_N-1:0] ent_dead_reg;
  reg  [           ENT_N-1:0] ent_dead_next;
  reg  [           ENT_N-1:0] ent_closed_reg;
  reg  [           ENT_N-1:0] ent_closed_next;
  reg  [           ENT_N-1:0] ent_checked_reg;
  reg  [           ENT_N-1:0] ent_checked_next;
  reg  [           ENT_N-1:0] ent_fault_reg;
  reg  [           ENT_N-1:0] ent_fault_next;
  reg  [           ENT_N-1:0] ent_data_reg;
  reg  [           ENT_N-1:0] ent_data_next;
  reg  [           ENT_N-1:0] ent_retired_reg;
  reg  [           ENT_N-1:0] ent_retired_next;
  reg  [           ENT_N-1:0] ent_passed_reg;
  reg  [           ENT_N-1:0] ent_passed_next;
  reg  [           ENT_N-1:0] ent_freed_reg;
  reg  [           ENT_N-1:0] ent_freed_next;
  reg  [           ENT_N-1:0] ent_range_reg;
  reg  [     ENT_N*OUT_W-1:0] ent_out_reg;
  reg  [     ENT_N*OUT_W-1:0] ent_out_next;
  reg  [     ENT_N*OUT_W-1:0] ent_wout_reg;
  reg  [     ENT_N*OUT_W-1:0] ent_wout_next;
  reg  [           ENT_N-1:0] ent_wrote_reg;
  reg  [           ENT_N-1:0] ent_wrote_next;
  reg  [           ENT_N-1:0] ent_two_reg;
  reg  [      ENT_N*PA_W-1:0] ent_lo0_reg;
  reg  [      ENT_N*PA_W-1:0] ent_hi0_reg;
  reg  [      ENT_N*PA_W-1:0] ent_lo1_reg;
  reg  [      ENT_N*PA_W-1:0] ent_hi1_reg;
  reg  [   ENT_N*CHECK_W-1:0] ent_mask_reg;
  reg  [     ENT_N*REQ_W-1:0] ent_req_reg;
  reg  [    ENT_N*PAIR_W-1:0] ent_pair_reg;
  reg  [         ENT_N*2-1:0] ent_pairs_reg;

  // per-context pointers and counts
  reg  [    CTX_N*PEND_W-1:0] alloc_ptr_reg;
  reg  [    CTX_N*PEND_W-1:0] alloc_ptr_next;
  reg  [    CTX_N*PEND_W-1:0] close_ptr_reg;
  reg  [    CTX_N*PEND_W-1:0] close_ptr_next;
  reg  [    CTX_N*PEND_W-1:0] check_ptr_reg;
  reg  [    CTX_N*PEND_W-1:0] check_ptr_next;
  reg  [    CTX_N*PEND_W-1:0] tail_ptr_reg;
  reg  [    CTX_N*PEND_W-1:0] tail_ptr_next;
  reg  [    CTX_N*PEND_W-1:0] row_ptr_reg;
  reg  [    CTX_N*PEND_W-1:0] row_ptr_next;
  reg  [CTX_N*(PEND_W+1)-1:0] pend_count_reg;
  reg  [CTX_N*(PEND_W+1)-1:0] pend_count_next;
  reg  [    CTX_N*PAIR_W-1:0] pair_alloc_reg;
  reg  [    CTX_N*PAIR_W-1:0] pair_alloc_next;
  reg  [CTX_N*(PAIR_W+1)-1:0] pair_used_reg;
  reg  [CTX_N*(PAIR_W+1)-1:0] pair_used_next;
  reg  [           CTX_N-1:0] room_reg;
  reg  [           CTX_N-1:0] room_next;
  reg  [           CTX_N-1:0] room_index_reg;
  reg  [           CTX_N-1:0] room_index_next;

  // index rows of the open STX
  reg  [           CTX_N-1:0] index_live_reg;
  reg  [           CTX_N-1:0] index_live_next;
  reg  [         CTX_N*2-1:0] index_row_reg;
  reg  [         CTX_N*2-1:0] index_row_next;
  reg  [    CTX_N*PAIR_W-1:0] index_pair_reg;
  reg  [    CTX_N*PAIR_W-1:0] index_pair_next;

  // store beats
  reg  [           CTX_N-1:0] beat_reg;
  reg  [           CTX_N-1:0] beat_next;

  // check output
  reg                         check_valid_reg;
  reg                         check_valid_next;
  reg  [         CHECK_W-1:0] check_data_reg;
  reg  [         CHECK_W-1:0] check_data_next;
  reg  [           CTX_W-1:0] check_id_reg;
  reg  [           CTX_W-1:0] check_id_next;
  reg  [           CTX_N-1:0] check_rr_reg;
  reg  [           CTX_N-1:0] check_rr_next;

  reg  [           CTX_N-1:0] proto_reg;
  reg  [           CTX_N-1:0] proto_next;
  reg  [           CTX_N-1:0] ev_store_op_reg;
  reg  [           CTX_N-1:0] ev_store_op_next;

  // write path
  wire [    CTX_N*PEND_W-1:0] cur_ptr;
  reg  [           CTX_N-1:0] cur_valid;
  reg  [           CTX_N-1:0] cur_dead;
  reg  [           CTX_N-1:0] cur_ready;
  reg  [     CTX_N*REQ_W-1:0] cur_req;
  reg  [    CTX_N*PAIR_W-1:0] cur_pair;
  wire [           CTX_N-1:0] skip;
  wire                        pass_valid;
  wire [           CTX_W-1:0] pass_ctx;
  wire [          PEND_W-1:0] pass_entry;
  wire                        push_valid;
  wire [           CTX_W-1:0] push_ctx;
  wire [          PEND_W-1:0] push_entry;
  wire                        wdone_valid;
  wire [           CTX_W-1:0] wdone_ctx;
  wire [          PEND_W-1:0] wdone_entry;
  wire                        bdone_valid;
  wire [           CTX_W-1:0] bdone_ctx;
  wire [          PEND_W-1:0] bdone_entry;
  wire                        ram_rd_en;
  wire [           RAM_W-1:0] ram_rd_addr;
  wire [            VLEN-1:0] ram_rd_data;
  wire [           CTX_N-1:0] write_idle;

  // entry state seen by the write path, the hazard check and the frees
  reg  [           ENT_N-1:0] complete;
  reg  [           ENT_N-1:0] range_live;

  always @* begin : entry_view
    integer i;
    for (i = 0; i < ENT_N; i = i + 1) begin
      complete[i] = ent_retired_reg[i] && ent_passed_reg[i] && (ent_out_reg[i*OUT_W+:OUT_W] == 0) &&
          (ent_wout_reg[i*OUT_W+:OUT_W] == 0);
      range_live[i] = ent_valid_reg[i] && ent_closed_reg[i] && !ent_fault_reg[i] &&
          !ent_dead_reg[i] && !complete[i];
    end
  end

  always @* begin : cursor_view
    integer c;
    reg [ENT_W-1:0] i;
    for (c = 0; c < CTX_N; c = c + 1) begin
      i = entry_at(c[CTX_W-1:0], cur_ptr[c*PEND_W+:PEND_W]);
      // a passed entry is stepped over like a dead one, because a full ring
      // brings the cursor back to the oldest entry, which may still wait for responses
      cur_valid[c] = ent_valid_reg[i];
      cur_dead[c] = ent_dead_reg[i] || ent_passed_reg[i];
      cur_ready[c] = ent_retired_reg[i] && ent_data_reg[i] && !ent_passed_reg[i];
      cur_req[c*REQ_W+:REQ_W] = ent_req_reg[i*REQ_W+:REQ_W];
      cur_pair[c*PAIR_W+:PAIR_W] = ent_pair_reg[i*PAIR_W+:PAIR_W];
    end
  end

  // load hazard against the context's pending ranges
  reg hazard;

  always @* begin : hazard_check
    integer c;
    integer e;
    integer i;
    reg overlap0;
    reg overlap1;
    hazard = 1'b0;
    for (c = 0; c < CTX_N; c = c + 1) begin
      for (e = 0; e < PEND_N; e = e + 1) begin
        i = c * PEND_N + e;
        overlap0 = (hazard_lo <= ent_hi0_reg[i*PA_W+:PA_W]) &&
            (hazard_hi >= ent_lo0_reg[i*PA_W+:PA_W]);
        overlap1 = ent_two_reg[i] && (hazard_lo <= ent_hi1_reg[i*PA_W+:PA_W]) &&
            (hazard_hi >= ent_lo1_reg[i*PA_W+:PA_W]);
        if ((hazard_ctx == c[CTX_W-1:0]) && range_live[i] && (overlap0 || overlap1)) begin
          hazard = 1'b1;
        end
      end
    end
  end

  assign hazard_wait = hazard_valid && hazard;

  // a range that was live last cycle and is not now has been released
  reg [CTX_N-1:0] freed;

  always @* begin : range_release
    integer c;
    integer e;
    for (c = 0; c < CTX_N; c = c + 1) begin
      freed[c] = 1'b0;
      for (e = 0; e < PEND_N; e = e + 1) begin
        if (ent_range_reg[c*PEND_N+e] && !range_live[c*PEND_N+e]) freed[c] = 1'b1;
      end
    end
  end

  assign range_freed = freed;

  // store beat target: the oldest live store of the context without data
  wire store_fire = s_axis_store_tvalid && s_axis_store_tready;
  reg [PEND_N-1:0] data_mask;
  reg [PEND_W:0] data_find;

  always @* begin : data_target
    integer e;
    reg [ENT_W-1:0] i;
    for (e = 0; e < PEND_N; e = e + 1) begin
      i = entry_at(s_axis_store_tid, e[PEND_W-1:0]);
      data_mask[e] = ent_valid_reg[i] && !ent_dead_reg[i] && !ent_fault_reg[i] && !ent_data_reg[i];
    end
    data_find = find_from(data_mask, tail_ptr_reg[s_axis_store_tid*PEND_W+:PEND_W]);
  end

  wire data_hit = store_fire && data_find[PEND_W];
  wire [ENT_W-1:0] data_entry = entry_at(s_axis_store_tid, data_find[PEND_W-1:0]);
  wire [PAIR_W-1:0] data_pair = ent_pair_reg[data_entry*PAIR_W+:PAIR_W];
  wire data_beat = beat_reg[s_axis_store_tid];

  // index rows take the ram write port first, so store beats wait a cycle
  wire index_write = st_index_valid && index_live_reg[st_index_ctx];
  wire [1:0] index_row = index_row_reg[st_index_ctx*2+:2];
  wire [PAIR_W-1:0] index_pair = index_pair_reg[st_index_ctx*PAIR_W+:PAIR_W] + {3'd0, index_row[1]};

  assign s_axis_store_tready = rst_n && !st_index_valid;

  wire ram0_wr_en = (index_write && !index_row[0]) || (data_hit && !data_beat);
  wire ram1_wr_en = (index_write && index_row[0]) || (data_hit && data_beat);
  wire [RAM_W-1:0] ram_wr_addr = index_write ? {st_index_ctx, index_pair} :
      {s_axis_store_tid, data_pair};
  wire [DATA_W-1:0] ram_wr_data = index_write ? st_index_data : s_axis_store_tdata;

  jv_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(DATA_W)
  ) u_ram0 (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data[DATA_W-1:0]),
      .wr_en  (ram0_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  jv_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(DATA_W)
  ) u_ram1 (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data[VLEN-1:DATA_W]),
      .wr_en  (ram1_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  // retire target: the oldest live store of the context not yet retired
  reg [CTX_N-1:0] retire_hit;
  reg [CTX_N*PEND_W-1:0] retire_at;

  always @* begin : retire_target
    integer c;
    integer e;
    reg [PEND_N-1:0] mask;
    reg [PEND_W:0] found;
    for (c = 0; c < CTX_N; c = c + 1) begin
      for (e = 0; e < PEND_N; e = e + 1) begin
        mask[e] = ent_valid_reg[c*PEND_N+e] && !ent_dead_reg[c*PEND_N+e] &&
            !ent_retired_reg[c*PEND_N+e];
      end
      found = find_from(mask, tail_ptr_reg[c*PEND_W+:PEND_W]);
      retire_hit[c] = retire_valid[c] && retire_store[c] && found[PEND_W];
      retire_at[c*PEND_W+:PEND_W] = found[PEND_W-1:0];
    end
  end

  // checks: queued ones in order, or a close that finds its context's queue empty
  reg [CTX_N-1:0] check_queued;
  reg [CTX_N-1:0] check_cand;
  reg check_send;
  reg check_bypass;
  reg [CTX_W-1:0] check_ctx;

  always @* begin : check_select
    integer c;
    integer k;
    reg [ENT_W-1:0] i;
    for (c = 0; c < CTX_N; c = c + 1) begin
      i = entry_at(c[CTX_W-1:0], check_ptr_reg[c*PEND_W+:PEND_W]);
      check_queued[c] = ent_valid_reg[i] && ent_closed_reg[i] && !ent_checked_reg[i];
      check_cand[c] = check_queued[c] || (st_close_valid && (st_close_ctx == c[CTX_W-1:0]));
    end
    check_send = 1'b0;
    check_ctx  = {CTX_W{1'b0}};
    for (k = 2 * CTX_N - 1; k >= 0; k = k - 1) begin
      if (check_cand[k%CTX_N] && ((k >= CTX_N) || check_rr_reg[k%CTX_N])) begin
        check_send = 1'b1;
        check_ctx  = k[CTX_W-1:0];
      end
    end
    check_send   = check_send && rst_n && (!check_valid_reg || m_axis_check_tready);
    check_bypass = !check_queued[check_ctx];
  end

  wire [ENT_W-1:0] push_at = entry_at(push_ctx, push_entry);
  wire [ENT_W-1:0] bdone_at = entry_at(bdone_ctx, bdone_entry);
  wire [ENT_W-1:0] wdone_at = entry_at(wdone_ctx, wdone_entry);

  // entry and pointer updates
  always @* begin : entry_update
    integer c;
    integer e;
    integer n;
    reg [ENT_W-1:0] i;
    reg [PEND_W-1:0] alloc;
    reg [PEND_W-1:0] tail;
    reg [PEND_W-1:0] row;
    reg open;
    reg close;
    reg tail_free;
    reg row_free;
    reg [1:0] pairs;
    reg indexed;
    reg live;

    ent_valid_next = ent_valid_reg;
    ent_dead_next = ent_dead_reg;
    ent_closed_next = ent_closed_reg;
    ent_checked_next = ent_checked_reg;
    ent_fault_next = ent_fault_reg;
    ent_data_next = ent_data_reg;
    ent_retired_next = ent_retired_reg;
    ent_passed_next = ent_passed_reg;
    ent_freed_next = ent_freed_reg;
    ent_out_next = ent_out_reg;
    ent_wout_next = ent_wout_reg;
    ent_wrote_next = ent_wrote_reg;
    alloc_ptr_next = alloc_ptr_reg;
    close_ptr_next = close_ptr_reg;
    check_ptr_next = check_ptr_reg;
    tail_ptr_next = tail_ptr_reg;
    row_ptr_next = row_ptr_reg;
    pend_count_next = pend_count_reg;
    pair_alloc_next = pair_alloc_reg;
    pair_used_next = pair_used_reg;
    index_live_next = index_live_reg;
    index_row_next = index_row_reg;
    index_pair_next = index_pair_reg;
    beat_next = beat_reg;
    proto_next = {CTX_N{1'b0}};
    ev_store_op_next = {CTX_N{1'b0}};
    check_valid_next = check_valid_reg && !m_axis_check_tready;
    check_data_next = check_data_reg;
    check_id_next = check_id_reg;
    check_rr_next = check_rr_reg;

    live = st_open_req[`JV_REQ_LIVE] && !kill[st_open_ctx];
    indexed = st_open_req[`JV_REQ_MODE] == `JV_MODE_INDEXED;
    pairs = !live ? 2'd0 : !indexed ? 2'd1 : (st_open_req[`JV_REQ_SIZE] == `JV_SIZE_WORD) ?
        2'd2 : 2'd3;

    // check
    if (check_send) begin
      i = entry_at(check_ctx, check_ptr_reg[check_ctx*PEND_W+:PEND_W]);
      check_valid_next = 1'b1;
      check_id_next = check_ctx;
      check_data_next = check_bypass ? st_close_fault : ent_mask_reg[i*CHECK_W+:CHECK_W];
      check_ptr_next[check_ctx*PEND_W+:PEND_W] = next_ptr(check_ptr_reg[check_ctx*PEND_W+:PEND_W]);
      ent_checked_next[i] = 1'b1;
      check_rr_next = {CTX_N{1'b1}} << (check_ctx + 1'b1);
      if (check_ctx == {CTX_W{1'b1}}) check_rr_next = {CTX_N{1'b0}};
    end

    // store beats, by position
    if (store_fire) begin
      if (!data_find[PEND_W]) begin
        proto_next[s_axis_store_tid] = 1'b1;
      end else begin
        beat_next[s_axis_store_tid] = !data_beat;
        if (s_axis_store_tlast != data_beat) proto_next[s_axis_store_tid] = 1'b1;
        if (data_beat) ent_data_next[data_entry] = 1'b1;
      end
    end

    // index rows
    if (index_write) begin
      index_row_next[st_index_ctx*2+:2] = index_row + 2'd1;
    end

    for (c = 0; c < CTX_N; c = c + 1) begin
      alloc = alloc_ptr_reg[c*PEND_W+:PEND_W];
      tail = tail_ptr_reg[c*PEND_W+:PEND_W];
      row = row_ptr_reg[c*PEND_W+:PEND_W];
      open = st_open_valid && (st_open_ctx == c[CTX_W-1:0]);
      close = st_close_valid && (st_close_ctx == c[CTX_W-1:0]);

      // rows go back in entry order, once the last W beat has left or the store is dead
      i = entry_at(c[CTX_W-1:0], row);
      row_free = ent_valid_reg[i] && !ent_freed_reg[i] &&
          ((ent_dead_reg[i] && ent_closed_reg[i]) ||
           (ent_retired_reg[i] && ent_passed_reg[i] && (ent_wout_reg[i*OUT_W+:OUT_W] == 0)));
      if (row_free) begin
        ent_freed_next[i] = 1'b1;
        row_ptr_next[c*PEND_W+:PEND_W] = next_ptr(row);
      end

      // entries go back in order, after the last write response or the check of a dead store,
      // and only once the write cursor has passed them
      i = entry_at(c[CTX_W-1:0], tail);
      tail_free = ent_valid_reg[i] && ent_freed_reg[i] && ent_checked_reg[i] &&
          ent_passed_reg[i] && (ent_dead_reg[i] || complete[i]);
      if (tail_free) begin
        ent_valid_next[i] = 1'b0;
        tail_ptr_next[c*PEND_W+:PEND_W] = next_ptr(tail);
        // a store whose every write lookup failed got no write response and is not counted
        ev_store_op_next[c] = !ent_dead_reg[i] && ent_wrote_reg[i];
      end

      pend_count_next[c*(PEND_W+1)+:PEND_W+1] = pend_count_reg[c*(PEND_W+1)+:PEND_W+1] +
          {{PEND_W{1'b0}}, open} - {{PEND_W{1'b0}}, tail_free};
      pair_used_next[c*(PAIR_W+1)+:PAIR_W+1] = pair_used_reg[c*(PAIR_W+1)+:PAIR_W+1] +
          (open ? {{(PAIR_W - 1) {1'b0}}, pairs} : {(PAIR_W + 1) {1'b0}}) -
          (row_free ? {{(PAIR_W - 1) {1'b0}}, ent_pairs_reg[entry_at(c[CTX_W-1:0], row)*2+:2]} :
          {(PAIR_W + 1) {1'b0}});

      if (open) begin
        i = entry_at(c[CTX_W-1:0], alloc);
        ent_valid_next[i] = 1'b1;
        ent_dead_next[i] = !live;
        ent_closed_next[i] = 1'b0;
        ent_checked_next[i] = 1'b0;
        ent_fault_next[i] = 1'b0;
        ent_data_next[i] = 1'b0;
        ent_retired_next[i] = 1'b0;
        ent_passed_next[i] = 1'b0;
        ent_freed_next[i] = 1'b0;
        ent_out_next[i*OUT_W+:OUT_W] = {OUT_W{1'b0}};
        ent_wout_next[i*OUT_W+:OUT_W] = {OUT_W{1'b0}};
        ent_wrote_next[i] = 1'b0;
        alloc_ptr_next[c*PEND_W+:PEND_W] = next_ptr(alloc);
        pair_alloc_next[c*PAIR_W+:PAIR_W] = pair_alloc_reg[c*PAIR_W+:PAIR_W] +
            {{(PAIR_W - 2) {1'b0}}, pairs};
        index_live_next[c] = live && indexed;
        index_row_next[c*2+:2] = 2'd0;
        index_pair_next[c*PAIR_W+:PAIR_W] = pair_alloc_reg[c*PAIR_W+:PAIR_W] + 4'd1;
      end

      if (close) begin
        i = entry_at(c[CTX_W-1:0], close_ptr_reg[c*PEND_W+:PEND_W]);
        ent_closed_next[i] = 1'b1;
        ent_fault_next[i] = st_close_fault != 0;
        close_ptr_next[c*PEND_W+:PEND_W] = next_ptr(close_ptr_reg[c*PEND_W+:PEND_W]);
      end

      if (retire_hit[c])
        ent_retired_next[entry_at(c[CTX_W-1:0], retire_at[c*PEND_W+:PEND_W])] = 1'b1;

      // the write path
      if (skip[c]) ent_passed_next[entry_at(c[CTX_W-1:0], cur_ptr[c*PEND_W+:PEND_W])] = 1'b1;
      if (pass_valid && (pass_ctx == c[CTX_W-1:0]))
        ent_passed_next[entry_at(c[CTX_W-1:0], pass_entry)] = 1'b1;

      // a trap cancels every store of the context that has not retired
      if (kill[c]) begin
        for (e = 0; e < PEND_N; e = e + 1) begin
          if (!ent_retired_next[c*PEND_N+e]) ent_dead_next[c*PEND_N+e] = 1'b1;
        end
      end
    end

    // outstanding writes of an entry
    for (n = 0; n < ENT_N; n = n + 1) begin
      if (push_valid && (push_at == n[ENT_W-1:0])) ent_wrote_next[n] = 1'b1;
      ent_out_next[n*OUT_W+:OUT_W] = ent_out_next[n*OUT_W+:OUT_W] +
          {{(OUT_W - 1) {1'b0}}, push_valid && (push_at == n[ENT_W-1:0])} -
          {{(OUT_W - 1) {1'b0}}, bdone_valid && (bdone_at == n[ENT_W-1:0])};
      ent_wout_next[n*OUT_W+:OUT_W] = ent_wout_next[n*OUT_W+:OUT_W] +
          {{(OUT_W - 1) {1'b0}}, push_valid && (push_at == n[ENT_W-1:0])} -
          {{(OUT_W - 1) {1'b0}}, wdone_valid && (wdone_at == n[ENT_W-1:0])};
    end

    for (c = 0; c < CTX_N; c = c + 1) begin
      room_next[c] = (pend_count_next[c*(PEND_W+1)+:PEND_W+1] < PEND_ALL) &&
          (pair_used_next[c*(PAIR_W+1)+:PAIR_W+1] < PAIR_ALL);
      room_index_next[c] = (pend_count_next[c*(PEND_W+1)+:PEND_W+1] < PEND_ALL) &&
          (pair_used_next[c*(PAIR_W+1)+:PAIR_W+1] <= PAIR_INDEX_MAX);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ent_valid_reg <= {ENT_N{1'b0}};
      ent_dead_reg <= {ENT_N{1'b0}};
      ent_closed_reg <= {ENT_N{1'b0}};
      ent_checked_reg <= {ENT_N{1'b0}};
      ent_fault_reg <= {ENT_N{1'b0}};
      ent_data_reg <= {ENT_N{1'b0}};
      ent_retired_reg <= {ENT_N{1'b0}};
      ent_passed_reg <= {ENT_N{1'b0}};
      ent_freed_reg <= {ENT_N{1'b0}};
      ent_range_reg <= {ENT_N{1'b0}};
      ent_out_reg <= {(ENT_N * OUT_W) {1'b0}};
      ent_wout_reg <= {(ENT_N * OUT_W) {1'b0}};
      ent_wrote_reg <= {ENT_N{1'b0}};
      alloc_ptr_reg <= {(CTX_N * PEND_W) {1'b0}};
      close_ptr_reg <= {(CTX_N * PEND_W) {1'b0}};
      check_ptr_reg <= {(CTX_N * PEND_W) {1'b0}};
      tail_ptr_reg <= {(CTX_N * PEND_W) {1'b0}};
      row_ptr_reg <= {(CTX_N * PEND_W) {1'b0}};
      pend_count_reg <= {(CTX_N * (PEND_W + 1)) {1'b0}};
      pair_alloc_reg <= {(CTX_N * PAIR_W) {1'b0}};
      pair_used_reg <= {(CTX_N * (PAIR_W + 1)) {1'b0}};
      room_reg <= {CTX_N{1'b1}};
      room_index_reg <= {CTX_N{1'b1}};
      index_live_reg <= {CTX_N{1'b0}};
      index_row_reg <= {(CTX_N * 2) {1'b0}};
      beat_reg <= {CTX_N{1'b0}};
      check_valid_reg <= 1'b0;
      check_rr_reg <= {CTX_N{1'b0}};
      proto_reg <= {CTX_N{1'b0}};
      ev_store_op_reg <= {CTX_N{1'b0}};
    end else begin
      ent_valid_reg <= ent_valid_next;
      ent_dead_reg <= ent_dead_next;
      ent_closed_reg <= ent_closed_next;
      ent_checked_reg <= ent_checked_next;
      ent_fault_reg <= ent_fault_next;
      ent_data_reg <= ent_data_next;
      ent_retired_reg <= ent_retired_next;
      ent_passed_reg <= ent_passed_next;
      ent_freed_reg <= ent_freed_next;
      ent_range_reg <= range_live;
      ent_out_reg <= ent_out_next;
      ent_wout_reg <= ent_wout_next;
      ent_wrote_reg <= ent_wrote_next;
      alloc_ptr_reg <= alloc_ptr_next;
      close_ptr_reg <= close_ptr_next;
      check_ptr_reg <= check_ptr_next;
      tail_ptr_reg <= tail_ptr_next;
      row_ptr_reg <= row_ptr_next;
      pend_count_reg <= pend_count_next;
      pair_alloc_reg <= pair_alloc_next;
      pair_used_reg <= pair_used_next;
      room_reg <= room_next;
      room_index_reg <= room_index_next;
      index_live_reg <= index_live_next;
      index_row_reg <= index_row_next;
      beat_reg <= beat_next;
      check_valid_reg <= check_valid_next;
      check_rr_reg <= check_rr_next;
      proto_reg <= proto_next;
      ev_store_op_reg <= ev_store_op_next;
    end
  end

  // entry fields, written at open and close
  always @(posedge clk) begin : entry_fields
    integer c;
    reg [ENT_W-1:0] i;
    index_pair_reg <= index_pair_next;
    check_data_reg <= check_data_next;
    check_id_reg   <= check_id_next;
    for (c = 0; c < CTX_N; c = c + 1) begin
      if (st_open_valid && (st_open_ctx == c[CTX_W-1:0])) begin
        i = entry_at(c[CTX_W-1:0], alloc_ptr_reg[c*PEND_W+:PEND_W]);
        ent_req_reg[i*REQ_W+:REQ_W] <= st_open_req;
        ent_pair_reg[i*PAIR_W+:PAIR_W] <= pair_alloc_reg[c*PAIR_W+:PAIR_W];
        ent_pairs_reg[i*2+:2] <= !(st_open_req[`JV_REQ_LIVE] && !kill[c]) ? 2'd0 :
            (st_open_req[`JV_REQ_MODE] != `JV_MODE_INDEXED) ? 2'd1 :
            (st_open_req[`JV_REQ_SIZE] == `JV_SIZE_WORD) ? 2'd2 : 2'd3;
      end
      if (st_close_valid && (st_close_ctx == c[CTX_W-1:0])) begin
        i = entry_at(c[CTX_W-1:0], close_ptr_reg[c*PEND_W+:PEND_W]);
        ent_mask_reg[i*CHECK_W+:CHECK_W] <= st_close_fault;
        ent_two_reg[i] <= st_close_two;
        ent_lo0_reg[i*PA_W+:PA_W] <= st_close_lo0;
        ent_hi0_reg[i*PA_W+:PA_W] <= st_close_hi0;
        ent_lo1_reg[i*PA_W+:PA_W] <= st_close_lo1;
        ent_hi1_reg[i*PA_W+:PA_W] <= st_close_hi1;
      end
    end
  end

  jv_lsu_store_write u_write (
      .clk             (clk),
      .rst_n           (rst_n),
      .cur_ptr         (cur_ptr),
      .cur_valid       (cur_valid),
      .cur_dead        (cur_dead),
      .cur_ready       (cur_ready),
      .cur_req         (cur_req),
      .cur_pair        (cur_pair),
      .skip            (skip),
      .pass_valid      (pass_valid),
      .pass_ctx        (pass_ctx),
      .pass_entry      (pass_entry),
      .push_valid      (push_valid),
      .push_ctx        (push_ctx),
      .push_entry      (push_entry),
      .wdone_valid     (wdone_valid),
      .wdone_ctx       (wdone_ctx),
      .wdone_entry     (wdone_entry),
      .bdone_valid     (bdone_valid),
      .bdone_ctx       (bdone_ctx),
      .bdone_entry     (bdone_entry),
      .ram_rd_en       (ram_rd_en),
      .ram_rd_addr     (ram_rd_addr),
      .ram_rd_data     (ram_rd_data),
      .tlb_w_valid     (tlb_w_valid),
      .tlb_w_ctx       (tlb_w_ctx),
      .tlb_w_vpn       (tlb_w_vpn),
      .tlb_w_done      (tlb_w_done),
      .tlb_w_read      (tlb_w_read),
      .tlb_w_hit       (tlb_w_hit),
      .tlb_w_map       (tlb_w_map),
      .tlb_w_ppn       (tlb_w_ppn),
      .tlb_w_write     (tlb_w_write),
      .tlb_w_walk_done (tlb_w_walk_done),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .err_write_valid (err_write_valid),
      .err_write_ctx   (err_write_ctx),
      .err_write_addr  (err_write_addr),
      .err_write_tag   (err_write_tag),
      .err_lookup_valid(err_lookup_valid),
      .err_lookup_ctx  (err_lookup_ctx),
      .err_lookup_addr (err_lookup_addr),
      .err_lookup_tag  (err_lookup_tag),
      .ev_write_beat   (ev_write_beat),
      .write_idle      (write_idle)
  );

  assign st_room = room_reg & {CTX_N{rst_n}};
  assign st_room_index = room_index_reg & {CTX_N{rst_n}};
  assign m_axis_check_tvalid = check_valid_reg && rst_n;
  assign m_axis_check_tdata = check_data_reg;
  assign m_axis_check_tid = check_id_reg;
  assign err_store_proto = proto_reg;
  assign ev_store_op = ev_store_op_reg;

  reg [CTX_N-1:0] idle;

  always @* begin : idle_flags
    integer c;
    for (c = 0; c < CTX_N; c = c + 1) begin
      idle[c] = (pend_count_reg[c*(PEND_W+1)+:PEND_W+1] == 0) && write_idle[c];
    end
  end

  assign store_idle = idle;

endmodule
