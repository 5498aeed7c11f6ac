`include "jv_defs.vh"

module jv_lsu_agen (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire [                   `JV_CTX_N-1:0] head_valid,
    input  wire [         `JV_CTX_N*`JV_REQ_W-1:0] head_req,
    output wire [                   `JV_CTX_N-1:0] head_pop,
    input  wire [                   `JV_CTX_N-1:0] index_wr,
    input  wire [                   `JV_CTX_N-1:0] index_wr_word,
    input  wire [                   `JV_CTX_N-1:0] index_wr_live,
    input  wire [                   `JV_CTX_N-1:0] kill,
    input  wire                                    s_axis_index_tvalid,
    output wire                                    s_axis_index_tready,
    input  wire [                  `JV_HALF_W-1:0] s_axis_index_tdata,
    input  wire [                   `JV_CTX_W-1:0] s_axis_index_tid,
    input  wire                                    s_axis_index_tlast,
    input  wire                                    s_axis_index_tuser,
    output wire [                   `JV_CTX_N-1:0] index_credit,
    output wire                                    tlb_a_valid,
    output wire [                   `JV_CTX_W-1:0] tlb_a_ctx,
    output wire [                   `JV_VPN_W-1:0] tlb_a_vpn,
    input  wire                                    tlb_a_done,
    input  wire                                    tlb_a_hit,
    input  wire                                    tlb_a_map,
    input  wire [                   `JV_PPN_W-1:0] tlb_a_ppn,
    input  wire                                    tlb_a_read,
    input  wire                                    tlb_a_write,
    input  wire [                   `JV_CTX_N-1:0] tlb_a_walk_done,
    input  wire [                   `JV_CTX_N-1:0] ld_room,
    output wire                                    ld_open_valid,
    output wire [                   `JV_CTX_W-1:0] ld_open_ctx,
    input  wire [                   `JV_CTX_N-1:0] rd_room,
    output wire                                    rd_valid,
    output wire [                   `JV_CTX_W-1:0] rd_ctx,
    output wire [                    `JV_PA_W-1:0] rd_addr,
    output wire [                             1:0] rd_len,
    output wire                                    rd_unit,
    output wire [                             1:0] rd_block,
    output wire [                 `JV_BLOCK_W-1:0] rd_shift,
    output wire                                    rd_size,
    output wire [                             2:0] rd_count,
    output wire [ `JV_ACCESS_ELEMS*`JV_ELEM_W-1:0] rd_elem,
    output wire [`JV_ACCESS_ELEMS*`JV_BLOCK_W-1:0] rd_offset,
    output wire                                    ld_close_valid,
    output wire [                   `JV_CTX_W-1:0] ld_close_ctx,
    output wire [                 `JV_CHECK_W-1:0] ld_close_fault,
    output wire                                    ld_close_dead,
    input  wire [                   `JV_CTX_N-1:0] st_room,
    input  wire [                   `JV_CTX_N-1:0] st_room_index,
    output wire                                    st_open_valid,
    output wire [                   `JV_CTX_W-1:0] st_open_ctx,
    output wire [                   `JV_REQ_W-1:0] st_open_req,
    output wire                                    st_index_valid,
    output wire [                   `JV_CTX_W-1:0] st_index_ctx,
    output wire [                  `JV_HALF_W-1:0] st_index_data,
    output wire                                    st_close_valid,
    output wire [                   `JV_CTX_W-1:0] st_close_ctx,
    output wire [                 `JV_CHECK_W-1:0] st_close_fault,
    output wire [                    `JV_PA_W-1:0] st_close_lo0,
    output wire [                    `JV_PA_W-1:0] st_close_hi0,
    output wire                                    st_close_two,
    output wire [                    `JV_PA_W-1:0] st_close_lo1,
    output wire [                    `JV_PA_W-1:0] st_close_hi1,
    output wire                                    hazard_valid,
    output wire [                   `JV_CTX_W-1:0] hazard_ctx,
    output wire [                    `JV_PA_W-1:0] hazard_lo,
    output wire [                    `JV_PA_W-1:0] hazard_hi,
    input  wire                                    hazard_wait,
    input  wire [                   `JV_CTX_N-1:0] range_freed,
    output wire [                   `JV_CTX_N-1:0] err_index,
    output wire [                   `JV_CTX_N-1:0] ev_hazard,
    output wire [                   `JV_CTX_N-1:0] agen_idle
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam REQ_W = `JV_REQ_W;
  localparam VA_W = `JV_VA_W;
  localparam PA_W = `JV_PA_W;
  localparam PAGE_W = `JV_PAGE_W;
  localparam BLOCK_W = `JV_BLOCK_W;
  localparam ELEM_W = `JV_ELEM_W;
  localparam ACC_N = `JV_ACCESS_ELEMS;
  localparam CHECK_W = `JV_CHECK_W;
  localparam DATA_W = `JV_HALF_W;
  localparam INDEX_W = `JV_INDEX_W;
  localparam STRIDE_W = `JV_STRIDE_W;
  localparam ROWS = `JV_INDEX_ROWS;
  localparam ROW_W = $clog2(ROWS);

  // ops opened and not yet closed, per context; pointers run modulo twice the size
  localparam WIN_N = 4;
  localparam WIN_W = $clog2(WIN_N) + 1;
  localparam SLOT_W = WIN_W - 1;
  localparam [WIN_W-1:0] WIN_FULL = WIN_N;

  // index rows arrived, taken and freed, modulo twice the rows
  localparam PKT_W = ROW_W + 1;
  localparam LEN_W = 3;
  localparam OWED_W = 4;

  // indexed ops written whose packet has not started
  localparam EXP_N = 16;
  localparam EXP_W = $clog2(EXP_N);

  localparam [1:0] PICK_ROW = 2'd0;
  localparam [1:0] PICK_ACCESS = 2'd1;
  localparam [1:0] PICK_FAULT = 2'd2;
  localparam [1:0] PICK_DEAD = 2'd3;

  // per-context pick candidates, flattened
  wire [              CTX_N-1:0] can_go;
  wire [            CTX_N*2-1:0] d_type;
  wire [              CTX_N-1:0] d_new;
  wire [              CTX_N-1:0] d_last;
  wire [        CTX_N*WIN_W-1:0] d_slot;
  wire [        CTX_N*REQ_W-1:0] d_req;
  wire [       CTX_N*ELEM_W-1:0] d_elem;
  wire [       CTX_N*ELEM_W-1:0] d_first;
  wire [              CTX_N-1:0] d_part;
  wire [            CTX_N*3-1:0] d_count;
  wire [         CTX_N*VA_W-1:0] d_va;
  wire [            CTX_N*2-1:0] d_len;
  wire [            CTX_N*2-1:0] d_block;
  wire [       CTX_N*PAGE_W-1:0] d_lo;
  wire [       CTX_N*PAGE_W-1:0] d_hi;
  wire [CTX_N*ACC_N*BLOCK_W-1:0] d_offset;
  wire [       CTX_N*DATA_W-1:0] d_row;
  wire [        CTX_N*WIN_N-1:0] win_dead;

  // status, flattened for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        CTX_N*PKT_W-1:0] rows_held;
  wire [        CTX_N*PKT_W-1:0] rows_taken;
  wire [        CTX_N*WIN_W-1:0] window_count;
  wire [        CTX_N*WIN_W-1:0] cursor_ahead;
  wire [       CTX_N*OWED_W-1:0] credit_owed;
  wire [              CTX_N-1:0] wait_walk;
  wire [              CTX_N-1:0] wait_hazard;
  /* verilator lint_on UNUSEDSIGNAL */

  // pick
  reg  [              CTX_W-1:0] turn_reg;
  reg                            pick_valid;
  reg  [              CTX_W-1:0] pick_ctx;
  wire [                    1:0] pick_type;
  wire                           pick_new;
  wire [              REQ_W-1:0] pick_req;
  wire                           pick_kind;

  // stage 1: lookup
  reg                            s1_valid_reg;
  reg  [              CTX_W-1:0] s1_ctx_reg;
  reg  [              WIN_W-1:0] s1_slot_reg;
  reg  [                    1:0] s1_type_reg;
  reg                            s1_kind_reg;
  reg                            s1_unit_reg;
  reg                            s1_size_reg;
  reg                            s1_last_reg;
  reg  [             ELEM_W-1:0] s1_elem_reg;
  reg  [             ELEM_W-1:0] s1_first_reg;
  reg                            s1_part_reg;
  reg  [                    2:0] s1_count_reg;
  reg  [               VA_W-1:0] s1_va_reg;
  reg  [                    1:0] s1_len_reg;
  reg  [                    1:0] s1_block_reg;
  reg  [            BLOCK_W-1:0] s1_shift_reg;
  reg  [             PAGE_W-1:0] s1_lo_reg;
  reg  [             PAGE_W-1:0] s1_hi_reg;
  reg  [      ACC_N*BLOCK_W-1:0] s1_offset_reg;
  reg  [            BLOCK_W-1:0] s1_offset_lo;
  reg  [            BLOCK_W-1:0] s1_offset_hi;

  // stage 2: translation known
  reg                            s2_valid_reg;
  reg  [              CTX_W-1:0] s2_ctx_reg;
  reg  [              WIN_W-1:0] s2_slot_reg;
  reg  [                    1:0] s2_type_reg;
  reg                            s2_kind_reg;
  reg                            s2_unit_reg;
  reg                            s2_size_reg;
  reg                            s2_last_reg;
  reg  [             ELEM_W-1:0] s2_elem_reg;
  reg  [             ELEM_W-1:0] s2_first_reg;
  reg                            s2_part_reg;
  reg  [                    2:0] s2_count_reg;
  reg  [               VA_W-1:0] s2_va_reg;
  reg  [                    1:0] s2_len_reg;
  reg  [                    1:0] s2_block_reg;
  reg  [            BLOCK_W-1:0] s2_shift_reg;
  reg  [             PAGE_W-1:0] s2_lo_reg;
  reg  [             PAGE_W-1:0] s2_hi_reg;
  reg  [      ACC_N*BLOCK_W-1:0] s2_offset_reg;

  wire                           s2_dead;
  wire                           s2_access;
  wire                           s2_hit;
  wire                           s2_miss;
  wire                           s2_allowed;
  wire                           s2_tfault;
  wire                           s2_good;
  wire                           s2_wait;
  wire                           s2_pass;
  wire                           s2_fault;
  wire                           s2_close;
  wire                           s2_restore;
  wire                           s2_skip;
  wire                           s2_event;
  wire [            CHECK_W-1:0] s2_mask;
  wire [               PA_W-1:0] s2_pa_lo;
  wire [               PA_W-1:0] s2_pa_hi;
  wire [               PA_W-1:0] s2_block_lo;
  wire [               PA_W-1:0] s2_block_hi;
  wire [     PAGE_W-BLOCK_W-1:0] s2_last_block;

  // store ranges collected over the accesses of the op at stage 2
  reg  [              CTX_N-1:0] range_any_reg;
  reg  [         CTX_N*PA_W-1:0] range_lo_reg;
  reg  [         CTX_N*PA_W-1:0] range_hi_reg;
  wire                           range_any;
  wire [               PA_W-1:0] range_lo;
  wire [               PA_W-1:0] range_hi;
  wire [               PA_W-1:0] merged_lo;
  wire [               PA_W-1:0] merged_hi;

  // store index rows
  reg                            st_index_valid_reg;
  reg  [              CTX_W-1:0] st_index_ctx_reg;
  reg  [             DATA_W-1:0] st_index_data_reg;

  // round robin over the contexts that can proceed
  always @* begin : arbiter
    integer step;
    reg [CTX_W-1:0] ctx;

    pick_valid = 1'b0;
    pick_ctx   = turn_reg;
    for (step = CTX_N - 1; step >= 0; step = step - 1) begin
      ctx = turn_reg + step[CTX_W-1:0];
      if (can_go[ctx]) begin
        pick_valid = 1'b1;
        pick_ctx   = ctx;
      end
    end
  end

  assign pick_type = d_type[pick_ctx*2+:2];
  assign pick_new = d_new[pick_ctx];
  assign pick_req = d_req[pick_ctx*REQ_W+:REQ_W];
  assign pick_kind = pick_req[`JV_REQ_KIND];

  // stage 2 outcome
  assign s2_dead = (s2_type_reg == PICK_DEAD) || win_dead[s2_ctx_reg*WIN_N+s2_slot_reg[SLOT_W-1:0]];
  assign s2_access = s2_valid_reg && !s2_dead && (s2_type_reg == PICK_ACCESS);
  assign s2_hit = tlb_a_done && tlb_a_hit;
  assign s2_miss = s2_access && !s2_hit;
  assign s2_allowed = tlb_a_map && (s2_kind_reg ? tlb_a_write : tlb_a_read);
  assign s2_tfault = s2_access && s2_hit && !s2_allowed;
  assign s2_good = s2_access && s2_hit && s2_allowed;
  assign s2_wait = s2_good && (s2_kind_reg == `JV_KIND_LOAD) && hazard_wait;
  assign s2_pass = s2_good && !s2_wait;
  assign s2_fault = s2_tfault || (s2_valid_reg && !s2_dead && (s2_type_reg == PICK_FAULT));
  assign s2_close = s2_valid_reg && ((s2_dead && s2_last_reg) || s2_fault || (s2_pass && s2_last_reg));
  assign s2_restore = s2_miss || s2_wait;
  assign s2_skip = s2_tfault;
  assign s2_event = s2_restore || s2_skip;

  // slots of the lowest faulting element; unit-stride ops count 16-bit elements
  assign s2_mask = !s2_fault ? {CHECK_W{1'b0}} :
      s2_size_reg ? ({{(CHECK_W - 2) {1'b0}}, 2'b11} << {s2_first_reg, 1'b0}) :
      ({{(CHECK_W - 1) {1'b0}}, 1'b1} << s2_first_reg);

  // physical bytes and blocks of the access
  assign s2_pa_lo = {tlb_a_ppn, s2_lo_reg};
  assign s2_pa_hi = {tlb_a_ppn, s2_hi_reg};
  assign s2_block_lo = {tlb_a_ppn, s2_va_reg[PAGE_W-1:BLOCK_W], {BLOCK_W{1'b0}}};
  assign s2_last_block = s2_va_reg[PAGE_W-1:BLOCK_W] + {{(PAGE_W - BLOCK_W - 2) {1'b0}}, s2_len_reg};
  assign s2_block_hi = {tlb_a_ppn, s2_last_block, {BLOCK_W{1'b1}}};

  assign range_any = range_any_reg[s2_ctx_reg];
  assign range_lo = range_lo_reg[s2_ctx_reg*PA_W+:PA_W];
  assign range_hi = range_hi_reg[s2_ctx_reg*PA_W+:PA_W];
  assign merged_lo = (range_any && (range_lo < s2_pa_lo)) ? range_lo : s2_pa_lo;
  assign merged_hi = (range_any && (range_hi > s2_pa_hi)) ? range_hi : s2_pa_hi;

  // stage 1 range of a strided or indexed access within its block
  always @* begin : stage1_range
    integer j;
    reg [BLOCK_W-1:0] offset;

    s1_offset_lo = s1_offset_reg[BLOCK_W-1:0];
    s1_offset_hi = s1_offset_reg[BLOCK_W-1:0];
    for (j = 1; j < ACC_N; j = j + 1) begin
      offset = s1_offset_reg[j*BLOCK_W+:BLOCK_W];
      if (j < s1_count_reg) begin
        if (offset < s1_offset_lo) begin
          s1_offset_lo = offset;
        end
        if (offset > s1_offset_hi) begin
          s1_offset_hi = offset;
        end
      end
    end
  end

  // pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      turn_reg           <= {CTX_W{1'b0}};
      s1_valid_reg       <= 1'b0;
      s2_valid_reg       <= 1'b0;
      st_index_valid_reg <= 1'b0;
    end else begin
      if (pick_valid) begin
        turn_reg <= pick_ctx + 1'b1;
      end
      s1_valid_reg <= pick_valid && (pick_type != PICK_ROW) && !(s2_event && (s2_ctx_reg == pick_ctx));
      s2_valid_reg <= s1_valid_reg && !(s2_event && (s2_ctx_reg == s1_ctx_reg));
      st_index_valid_reg <= pick_valid && (pick_type == PICK_ROW);
    end
  end

  always @(posedge clk) begin
    s1_ctx_reg <= pick_ctx;
    s1_slot_reg <= d_slot[pick_ctx*WIN_W+:WIN_W];
    s1_type_reg <= pick_type;
    s1_kind_reg <= pick_kind;
    s1_unit_reg <= pick_req[`JV_REQ_MODE] == `JV_MODE_UNIT;
    s1_size_reg <= pick_req[`JV_REQ_SIZE];
    s1_last_reg <= d_last[pick_ctx];
    s1_elem_reg <= d_elem[pick_ctx*ELEM_W+:ELEM_W];
    s1_first_reg <= d_first[pick_ctx*ELEM_W+:ELEM_W];
    s1_part_reg <= d_part[pick_ctx];
    s1_count_reg <= d_count[pick_ctx*3+:3];
    s1_va_reg <= d_va[pick_ctx*VA_W+:VA_W];
    s1_len_reg <= d_len[pick_ctx*2+:2];
    s1_block_reg <= d_block[pick_ctx*2+:2];
    s1_shift_reg <= pick_req[`JV_REQ_BASE_LSB+:BLOCK_W];
    s1_lo_reg <= d_lo[pick_ctx*PAGE_W+:PAGE_W];
    s1_hi_reg <= d_hi[pick_ctx*PAGE_W+:PAGE_W];
    s1_offset_reg <= d_offset[pick_ctx*ACC_N*BLOCK_W+:ACC_N*BLOCK_W];

    s2_ctx_reg <= s1_ctx_reg;
    s2_slot_reg <= s1_slot_reg;
    s2_type_reg <= s1_type_reg;
    s2_kind_reg <= s1_kind_reg;
    s2_unit_reg <= s1_unit_reg;
    s2_size_reg <= s1_size_reg;
    s2_last_reg <= s1_last_reg;
    s2_elem_reg <= s1_elem_reg;
    s2_first_reg <= s1_first_reg;
    s2_part_reg <= s1_part_reg;
    s2_count_reg <= s1_count_reg;
    s2_va_reg <= s1_va_reg;
    s2_len_reg <= s1_len_reg;
    s2_block_reg <= s1_block_reg;
    s2_shift_reg <= s1_shift_reg;
    s2_offset_reg <= s1_offset_reg;
    s2_lo_reg <= s1_unit_reg ? s1_lo_reg : {s1_va_reg[PAGE_W-1:BLOCK_W], s1_offset_lo};
    s2_hi_reg         <= s1_unit_reg ? s1_hi_reg : {s1_va_reg[PAGE_W-1:BLOCK_W], s1_offset_hi +
        (s1_size_reg ? 5'd3 : 5'd1)};

    st_index_ctx_reg <= pick_ctx;
    st_index_data_reg <= d_row[pick_ctx*DATA_W+:DATA_W];
  end

  // store ranges: one per page part of a unit-stride store, the hull otherwise
  always @(posedge clk) begin
    if (!rst_n) begin
      range_any_reg <= {CTX_N{1'b0}};
    end else if (s2_close) begin
      range_any_reg[s2_ctx_reg] <= 1'b0;
    end else if (s2_pass && (s2_kind_reg == `JV_KIND_STORE)) begin
      range_any_reg[s2_ctx_reg] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (s2_pass && (s2_kind_reg == `JV_KIND_STORE) && !s2_last_reg) begin
      range_lo_reg[s2_ctx_reg*PA_W+:PA_W] <= s2_unit_reg ? s2_pa_lo : merged_lo;
      range_hi_reg[s2_ctx_reg*PA_W+:PA_W] <= s2_unit_reg ? s2_pa_hi : merged_hi;
    end
  end

  // per-context op window, cursor, waits and index buffer
  genvar c;
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_ctx
      localparam [CTX_W-1:0] CTX = c;

      reg [REQ_W-1:0] win_req_reg[0:WIN_N-1];
      reg [WIN_N-1:0] win_dead_reg;
      reg [WIN_N*ROW_W-1:0] win_row_reg;
      reg [WIN_N*LEN_W-1:0] win_pkt_len_reg;
      reg [WIN_N*LEN_W-1:0] win_need_reg;
      reg [WIN_N*LEN_W-1:0] win_sent_reg;
      reg [WIN_W-1:0] head_reg;
      reg [WIN_W-1:0] tail_reg;
      reg [WIN_W-1:0] cursor_reg;
      reg [ELEM_W-1:0] elem_reg;
      reg part_reg;
      reg [VA_W-1:0] addr_reg;
      reg wait_walk_reg;
      reg wait_hazard_reg;

      reg [DATA_W-1:0] row_reg[0:ROWS-1];
      reg [ROWS-1:0] row_void_reg;
      reg [PKT_W-1:0] arrived_reg;
      reg [PKT_W-1:0] taken_reg;
      reg [PKT_W-1:0] freed_reg;
      reg [LEN_W-1:0] in_left_reg;
      reg [OWED_W-1:0] owed_reg;
      reg credit_reg;
      reg err_index_reg;
      reg [EXP_N-1:0] exp_word_reg;
      reg [EXP_N-1:0] exp_live_reg;
      reg [EXP_W-1:0] exp_rd_reg;
      reg [EXP_W-1:0] exp_wr_reg;
      reg [EXP_W:0] exp_count_reg;

      wire [WIN_W-1:0] count = tail_reg - head_reg;
      wire [WIN_W-1:0] ahead = cursor_reg - head_reg;
      wire in_window = ahead < count;
      wire [SLOT_W-1:0] slot = cursor_reg[SLOT_W-1:0];
      wire [REQ_W-1:0] op = in_window ? win_req_reg[slot] : head_req[c*REQ_W+:REQ_W];
      wire kind = op[`JV_REQ_KIND];
      wire [`JV_MODE_W-1:0] mode = op[`JV_REQ_MODE];
      wire size = op[`JV_REQ_SIZE];
      wire [VA_W-1:0] base = op[`JV_REQ_BASE];
      wire [STRIDE_W-1:0] stride = op[`JV_REQ_STRIDE];
      wire unit = mode == `JV_MODE_UNIT;
      wire indexed = mode == `JV_MODE_INDEXED;
      wire has_op = in_window || (head_valid[c] && (count != WIN_FULL));

      // packet of a new indexed op, at the taken pointer
      wire [PKT_W-1:0] waiting_rows = arrived_reg - taken_reg;
      wire first_void = row_void_reg[taken_reg[ROW_W-1:0]];
      wire [LEN_W-1:0] size_len = size ? 3'd2 : 3'd4;
      wire [LEN_W-1:0] new_len = first_void ? 3'd1 : size_len;
      wire                     packet_in = (waiting_rows != {PKT_W{1'b0}}) &&
          ({{(LEN_W - PKT_W) {1'b0}}, waiting_rows} >= new_len);
      wire new_dead = !op[`JV_REQ_LIVE] || (indexed && first_void);
      wire [        LEN_W-1:0] new_need = ((kind == `JV_KIND_STORE) && indexed && !new_dead) ?
          size_len : 3'd0;

      wire dead = in_window ? win_dead_reg[slot] : new_dead;
      wire [        ROW_W-1:0] packet_row = in_window ? win_row_reg[slot*ROW_W+:ROW_W] :
          taken_reg[ROW_W-1:0];
      wire [LEN_W-1:0] sent = in_window ? win_sent_reg[slot*LEN_W+:LEN_W] : 3'd0;
      wire [LEN_W-1:0] need = in_window ? win_need_reg[slot*LEN_W+:LEN_W] : new_need;
      wire [ELEM_W-1:0] elem = in_window ? elem_reg : {ELEM_W{1'b0}};
      wire part = in_window && part_reg;
      wire row_pick = sent < need;
      wire [ROW_W-1:0] send_row = packet_row + sent[ROW_W-1:0];

      // unit stride: one access per page part
      wire [PAGE_W:0] end_offset = {1'b0, base[PAGE_W-1:0]} + 13'd63;
      wire crosses = end_offset[PAGE_W];
      wire [1:0] first_block = base[BLOCK_W+1:BLOCK_W];
      wire [1:0] end_block = end_offset[BLOCK_W+1:BLOCK_W];
      wire [1:0] part0_len = crosses ? ~first_block : (end_block - first_block);
      wire [1:0] part1_block = ~first_block + 1'b1;
      wire [ELEM_W-1:0] part1_first = ~base[ELEM_W:1] + 1'b1;

      // strided and indexed: the current element and up to three more
      reg [VA_W-1:0] addr[0:ACC_N];
      reg [ACC_N-1:0] joins;
      reg [2:0] take;
      reg [VA_W-1:0] next_addr;
      reg misaligned;
      reg last;
      reg [1:0] kind_of_pick;
      reg [ACC_N*BLOCK_W-1:0] offsets;
      reg [ELEM_W-1:0] first;
      reg [VA_W-1:0] access_va;
      reg [PAGE_W-1:0] lo;
      reg [PAGE_W-1:0] hi;
      reg [1:0] len;
      reg [1:0] block;
      reg room;

      always @* begin : access
        integer j;
        reg [VA_W-1:0] stride_va;
        reg [VA_W-1:0] origin;
        reg [VA_W-1:0] step;
        reg [ELEM_W:0] number;
        reg [ROW_W-1:0] row;
        reg [DATA_W-1:0] row_data;
        reg [INDEX_W-1:0] index;
        reg [ELEM_W:0] count_elems;

        stride_va = {{(VA_W - STRIDE_W) {stride[STRIDE_W-1]}}, stride};
        origin = (indexed || (elem == {ELEM_W{1'b0}})) ? base : addr_reg;
        count_elems = size ? 6'd16 : 6'd32;
        for (j = 0; j <= ACC_N; j = j + 1) begin
          number = {1'b0, elem} + j[ELEM_W:0];
          row = packet_row + number[ELEM_W-1:3];
          row_data = row_reg[row];
          index = row_data[number[2:0]*INDEX_W+:INDEX_W];
          case (j)
            0: step = {VA_W{1'b0}};
            1: step = stride_va;
            2: step = {stride_va[VA_W-2:0], 1'b0};
            3: step = stride_va + {stride_va[VA_W-2:0], 1'b0};
            default: step = {stride_va[VA_W-3:0], 2'b00};
          endcase
          addr[j] = origin + (indexed ? {{(VA_W - INDEX_W) {1'b0}}, index} : step);
        end

        misaligned = unit ? base[0] : (size ? (addr[0][1:0] != 2'b00) : addr[0][0]);
        joins = {ACC_N{1'b0}};
        joins[0] = 1'b1;
        for (j = 1; j < ACC_N; j = j + 1) begin
          number = {1'b0, elem} + j[ELEM_W:0];
          joins[j] = joins[j-1] && (number < count_elems) &&
              (addr[j][VA_W-1:BLOCK_W] == addr[0][VA_W-1:BLOCK_W]) &&
              (size ? (addr[j][1:0] == 2'b00) : !addr[j][0]);
        end
        take = {2'b00, joins[0]} + {2'b00, joins[1]} + {2'b00, joins[2]} + {2'b00, joins[3]};
        case (take)
          3'd1: next_addr = addr[1];
          3'd2: next_addr = addr[2];
          3'd3: next_addr = addr[3];
          default: next_addr = addr[4];
        endcase
        for (j = 0; j < ACC_N; j = j + 1) begin
          offsets[j*BLOCK_W+:BLOCK_W] = addr[j][BLOCK_W-1:0];
        end

        if (row_pick) begin
          kind_of_pick = PICK_ROW;
        end else if (dead) begin
          kind_of_pick = PICK_DEAD;
        end else if (misaligned) begin
          kind_of_pick = PICK_FAULT;
        end else begin
          kind_of_pick = PICK_ACCESS;
        end

        if (unit) begin
          first = part ? part1_first : {ELEM_W{1'b0}};
          access_va = part ? {base[VA_W-1:PAGE_W] + 1'b1, {PAGE_W{1'b0}}} : base;
          lo = part ? {PAGE_W{1'b0}} : base[PAGE_W-1:0];
          hi = (part || !crosses) ? end_offset[PAGE_W-1:0] : {PAGE_W{1'b1}};
          len = part ? end_block : part0_len;
          block = part ? part1_block : 2'd0;
          last = part || !crosses || (kind_of_pick != PICK_ACCESS);
        end else begin
          first = elem;
          access_va = addr[0];
          lo = addr[0][PAGE_W-1:0];
          hi = addr[0][PAGE_W-1:0];
          len = 2'd0;
          block = 2'd0;
          number = {1'b0, elem} + {3'b000, take};
          last = (number == count_elems) || (kind_of_pick != PICK_ACCESS);
        end

        // a new op reserves what it needs; a read needs room in the address queue
        room = 1'b1;
        if (!in_window) begin
          if (kind == `JV_KIND_LOAD) begin
            room = ld_room[c];
          end else begin
            room = (indexed && !new_dead) ? st_room_index[c] : st_room[c];
          end
        end
        if ((kind_of_pick == PICK_ACCESS) && (kind == `JV_KIND_LOAD) && !rd_room[c]) begin
          room = 1'b0;
        end
      end

      assign can_go[c] = rst_n && has_op && !wait_walk_reg && !wait_hazard_reg && room &&
          (in_window || !indexed || packet_in);
      assign d_type[c*2+:2] = kind_of_pick;
      assign d_new[c] = !in_window;
      assign d_last[c] = last;
      assign d_slot[c*WIN_W+:WIN_W] = cursor_reg;
      assign d_req[c*REQ_W+:REQ_W] = {op[REQ_W-1:`JV_REQ_LIVE+1], !dead, op[`JV_REQ_LIVE-1:0]};
      assign d_elem[c*ELEM_W+:ELEM_W] = elem;
      assign d_first[c*ELEM_W+:ELEM_W] = first;
      assign d_part[c] = part;
      assign d_count[c*3+:3] = take;
      assign d_va[c*VA_W+:VA_W] = access_va;
      assign d_len[c*2+:2] = len;
      assign d_block[c*2+:2] = block;
      assign d_lo[c*PAGE_W+:PAGE_W] = lo;
      assign d_hi[c*PAGE_W+:PAGE_W] = hi;
      assign d_offset[c*ACC_N*BLOCK_W+:ACC_N*BLOCK_W] = offsets;
      assign d_row[c*DATA_W+:DATA_W] = row_reg[send_row];
      assign win_dead[c*WIN_N+:WIN_N] = win_dead_reg;

      // events of this context
      wire picked = pick_valid && (pick_ctx == CTX);
      wire pushed = picked && !in_window;
      wire event_here = s2_event && (s2_ctx_reg == CTX);
      wire closed = s2_close && (s2_ctx_reg == CTX);
      wire [SLOT_W-1:0] head_slot = head_reg[SLOT_W-1:0];
      wire [LEN_W-1:0] closed_len = win_pkt_len_reg[head_slot*LEN_W+:LEN_W];

      // cursor
      always @(posedge clk) begin
        if (!rst_n) begin
          cursor_reg <= {WIN_W{1'b0}};
          elem_reg   <= {ELEM_W{1'b0}};
          part_reg   <= 1'b0;
        end else if (event_here) begin
          cursor_reg <= s2_skip ? s2_slot_reg + 1'b1 : s2_slot_reg;
          elem_reg   <= s2_skip ? {ELEM_W{1'b0}} : s2_elem_reg;
          part_reg   <= !s2_skip && s2_part_reg;
        end else if (picked && (kind_of_pick != PICK_ROW)) begin
          if (last) begin
            cursor_reg <= cursor_reg + 1'b1;
            elem_reg   <= {ELEM_W{1'b0}};
            part_reg   <= 1'b0;
          end else begin
            elem_reg <= elem + (unit ? {ELEM_W{1'b0}} : {{(ELEM_W - 3) {1'b0}}, take});
            part_reg <= unit;
          end
        end
      end

      always @(posedge clk) begin
        if (event_here) begin
          addr_reg <= s2_va_reg;
        end else if (picked) begin
          addr_reg <= next_addr;
        end
      end

      // window: pushed at the first pick of an op, popped at its close
      always @(posedge clk) begin
        if (!rst_n) begin
          head_reg     <= {WIN_W{1'b0}};
          tail_reg     <= {WIN_W{1'b0}};
          win_dead_reg <= {WIN_N{1'b0}};
          win_sent_reg <= {(WIN_N * LEN_W) {1'b0}};
        end else begin
          if (kill[c]) begin
            win_dead_reg <= {WIN_N{1'b1}};
          end
          if (pushed) begin
            tail_reg <= tail_reg + 1'b1;
            win_dead_reg[tail_reg[SLOT_W-1:0]] <= new_dead || kill[c];
            win_sent_reg[tail_reg[SLOT_W-1:0]*LEN_W+:LEN_W] <= row_pick ? 3'd1 : 3'd0;
          end else if (picked && row_pick) begin
            win_sent_reg[slot*LEN_W+:LEN_W] <= sent + 1'b1;
          end
          if (closed) begin
            head_reg <= head_reg + 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (pushed) begin
          win_req_reg[tail_reg[SLOT_W-1:0]] <= op;
          win_row_reg[tail_reg[SLOT_W-1:0]*ROW_W+:ROW_W] <= taken_reg[ROW_W-1:0];
          win_pkt_len_reg[tail_reg[SLOT_W-1:0]*LEN_W+:LEN_W] <= indexed ? new_len : 3'd0;
          win_need_reg[tail_reg[SLOT_W-1:0]*LEN_W+:LEN_W] <= new_need;
        end
      end

      // waits: a walk, or a store range
      always @(posedge clk) begin
        if (!rst_n) begin
          wait_walk_reg   <= 1'b0;
          wait_hazard_reg <= 1'b0;
        end else begin
          if (s2_miss && (s2_ctx_reg == CTX) && !tlb_a_walk_done[c]) begin
            wait_walk_reg <= 1'b1;
          end else if (tlb_a_walk_done[c]) begin
            wait_walk_reg <= 1'b0;
          end
          if (s2_wait && (s2_ctx_reg == CTX)) begin
            wait_hazard_reg <= 1'b1;
          end else if (range_freed[c]) begin
            wait_hazard_reg <= 1'b0;
          end
        end
      end

      // index beats by position: a void first beat is the whole packet
      wire beat = s_axis_index_tvalid && (s_axis_index_tid == CTX) && rst_n;
      wire packet_first = in_left_reg == {LEN_W{1'b0}};
      wire expected = (exp_count_reg != {(EXP_W + 1) {1'b0}}) || index_wr[c];
      wire expected_word = (exp_count_reg != {(EXP_W + 1) {1'b0}}) ? exp_word_reg[exp_rd_reg] :
          index_wr_word[c];
      wire expected_live = (exp_count_reg != {(EXP_W + 1) {1'b0}}) ? exp_live_reg[exp_rd_reg] :
          index_wr_live[c];
      wire dropped = beat && packet_first && !expected;
      wire stored = beat && !dropped;
      wire starts = stored && packet_first;
      wire [LEN_W-1:0] packet_len = s_axis_index_tuser ? 3'd1 : (expected_word ? 3'd2 : 3'd4);
      wire broken = starts ? (s_axis_index_tuser ? !s_axis_index_tlast :
          (s_axis_index_tlast || !expected_live)) :
          (s_axis_index_tuser || (s_axis_index_tlast != (in_left_reg == 3'd1)));
      wire taken = pushed && indexed;
      wire freed = closed && (closed_len != {LEN_W{1'b0}});
      wire [OWED_W-1:0] returned = (freed ? {{(OWED_W - LEN_W) {1'b0}}, closed_len} : {OWED_W{1'b0}}) +
          {{(OWED_W - 1) {1'b0}}, dropped};

      always @(posedge clk) begin
        if (stored) begin
          row_reg[arrived_reg[ROW_W-1:0]] <= s_axis_index_tdata;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          row_void_reg  <= {ROWS{1'b0}};
          arrived_reg   <= {PKT_W{1'b0}};
          taken_reg     <= {PKT_W{1'b0}};
          freed_reg     <= {PKT_W{1'b0}};
          in_left_reg   <= {LEN_W{1'b0}};
          owed_reg      <= {OWED_W{1'b0}};
          credit_reg    <= 1'b0;
          err_index_reg <= 1'b0;
          exp_rd_reg    <= {EXP_W{1'b0}};
          exp_wr_reg    <= {EXP_W{1'b0}};
          exp_count_reg <= {(EXP_W + 1) {1'b0}};
        end else begin
          if (stored) begin
            arrived_reg <= arrived_reg + 1'b1;
            row_void_reg[arrived_reg[ROW_W-1:0]] <= starts && s_axis_index_tuser;
            in_left_reg <= (starts ? packet_len : in_left_reg) - 1'b1;
          end
          if (taken) begin
            taken_reg <= taken_reg + new_len[PKT_W-1:0];
          end
          if (freed) begin
            freed_reg <= freed_reg + closed_len[PKT_W-1:0];
          end
          credit_reg <= (owed_reg != {OWED_W{1'b0}}) || (returned != {OWED_W{1'b0}});
          owed_reg <= owed_reg + returned -
              {{(OWED_W - 1) {1'b0}}, (owed_reg != {OWED_W{1'b0}}) || (returned != {OWED_W{1'b0}})};
          err_index_reg <= dropped || (stored && broken);

          if (index_wr[c]) begin
            exp_wr_reg <= exp_wr_reg + 1'b1;
          end
          if (starts) begin
            exp_rd_reg <= exp_rd_reg + 1'b1;
          end
          exp_count_reg <= exp_count_reg + {{EXP_W{1'b0}}, index_wr[c]} - {{EXP_W{1'b0}}, starts};
        end
      end

      always @(posedge clk) begin
        if (index_wr[c]) begin
          exp_word_reg[exp_wr_reg] <= index_wr_word[c];
          exp_live_reg[exp_wr_reg] <= index_wr_live[c];
        end
      end

      assign head_pop[c] = pushed;
      assign index_credit[c] = credit_reg && rst_n;
      assign err_index[c] = err_index_reg;
      assign ev_hazard[c] = wait_hazard_reg;
      assign agen_idle[c] = (count == {WIN_W{1'b0}}) && (arrived_reg == freed_reg);
      assign rows_held[c*PKT_W+:PKT_W] = arrived_reg - freed_reg;
      assign rows_taken[c*PKT_W+:PKT_W] = taken_reg - freed_reg;
      assign window_count[c*WIN_W+:WIN_W] = count;
      assign cursor_ahead[c*WIN_W+:WIN_W] = ahead;
      assign credit_owed[c*OWED_W+:OWED_W] = owed_reg;
      assign wait_walk[c] = wait_walk_reg;
      assign wait_hazard[c] = wait_hazard_reg;
    end
  endgenerate

  // opens, in the pick cycle of an op's first pick
  assign ld_open_valid = pick_valid && pick_new && (pick_kind == `JV_KIND_LOAD);
  assign ld_open_ctx = pick_ctx;
  assign st_open_valid = pick_valid && pick_new && (pick_kind == `JV_KIND_STORE);
  assign st_open_ctx = pick_ctx;
  assign st_open_req = pick_req;

  // lookups; an access squashed in its lookup cycle must not start a walk for a page that
  // its op never reaches
  assign tlb_a_valid = s1_valid_reg && (s1_type_reg == PICK_ACCESS) &&
      !(s2_event && (s2_ctx_reg == s1_ctx_reg));
  assign tlb_a_ctx = s1_ctx_reg;
  assign tlb_a_vpn = s1_va_reg[VA_W-1:PAGE_W];

  // reads
  assign rd_valid = s2_pass && (s2_kind_reg == `JV_KIND_LOAD);
  assign rd_ctx = s2_ctx_reg;
  assign rd_addr = s2_block_lo;
  assign rd_len = s2_len_reg;
  assign rd_unit = s2_unit_reg;
  assign rd_block = s2_block_reg;
  assign rd_shift = s2_shift_reg;
  assign rd_size = s2_size_reg;
  assign rd_count = s2_count_reg;
  assign rd_offset = s2_offset_reg;

  genvar e;
  generate
    for (e = 0; e < ACC_N; e = e + 1) begin : g_elem
      assign rd_elem[e*ELEM_W+:ELEM_W] = s2_elem_reg + e[ELEM_W-1:0];
    end
  endgenerate

  assign hazard_valid = s2_good && (s2_kind_reg == `JV_KIND_LOAD);
  assign hazard_ctx = s2_ctx_reg;
  assign hazard_lo = s2_block_lo;
  assign hazard_hi = s2_block_hi;

  // closes
  assign ld_close_valid = s2_close && (s2_kind_reg == `JV_KIND_LOAD);
  assign ld_close_ctx = s2_ctx_reg;
  assign ld_close_fault = s2_mask;
  assign ld_close_dead = s2_dead;

  assign st_close_valid = s2_close && (s2_kind_reg == `JV_KIND_STORE);
  assign st_close_ctx = s2_ctx_reg;
  assign st_close_fault = s2_mask;
  assign st_close_two = s2_pass && s2_unit_reg && s2_part_reg;
  assign st_close_lo0 = st_close_two ? range_lo : merged_lo;
  assign st_close_hi0 = st_close_two ? range_hi : merged_hi;
  assign st_close_lo1 = s2_pa_lo;
  assign st_close_hi1 = s2_pa_hi;

  assign st_index_valid = st_index_valid_reg;
  assign st_index_ctx = st_index_ctx_reg;
  assign st_index_data = st_index_data_reg;

  assign s_axis_index_tready = rst_n;

endmodule
