`include "jv_defs.vh"

module jv_lsu_load (
    input  wire                                    clk,
    input  wire                                    rst_n,
    output wire [                   `JV_CTX_N-1:0] ld_room,
    input  wire                                    ld_open_valid,
    input  wire [                   `JV_CTX_W-1:0] ld_open_ctx,
    output wire [                   `JV_CTX_N-1:0] rd_room,
    input  wire                                    rd_valid,
    input  wire [                   `JV_CTX_W-1:0] rd_ctx,
    input  wire [                    `JV_PA_W-1:0] rd_addr,
    input  wire [                             1:0] rd_len,
    input  wire                                    rd_unit,
    input  wire [                             1:0] rd_block,
    input  wire [                 `JV_BLOCK_W-1:0] rd_shift,
    input  wire                                    rd_size,
    input  wire [                             2:0] rd_count,
    input  wire [ `JV_ACCESS_ELEMS*`JV_ELEM_W-1:0] rd_elem,
    input  wire [`JV_ACCESS_ELEMS*`JV_BLOCK_W-1:0] rd_offset,
    input  wire                                    ld_close_valid,
    input  wire [                   `JV_CTX_W-1:0] ld_close_ctx,
    input  wire [                 `JV_CHECK_W-1:0] ld_close_fault,
    input  wire                                    ld_close_dead,
    output wire                                    m_axi_arvalid,
    input  wire                                    m_axi_arready,
    output wire [                `JV_AXI_ID_W-1:0] m_axi_arid,
    output wire [              `JV_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [               `JV_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [                             2:0] m_axi_arsize,
    output wire [                             1:0] m_axi_arburst,
    output wire                                    m_axi_arlock,
    output wire [                             3:0] m_axi_arcache,
    output wire [                             2:0] m_axi_arprot,
    input  wire                                    m_axi_rvalid,
    output wire                                    m_axi_rready,
    input  wire [                `JV_AXI_ID_W-1:0] m_axi_rid,
    input  wire [              `JV_AXI_DATA_W-1:0] m_axi_rdata,
    // bit 1 alone tells a failed read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                             1:0] m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                    m_axi_rlast,
    output wire                                    m_axis_load_tvalid,
    input  wire                                    m_axis_load_tready,
    output wire [                  `JV_HALF_W-1:0] m_axis_load_tdata,
    output wire [                   `JV_CTX_W-1:0] m_axis_load_tid,
    output wire                                    m_axis_load_tlast,
    output wire [                  `JV_LANE_N-1:0] m_axis_load_tuser,
    output wire [                   `JV_CTX_N-1:0] ev_load_op,
    output wire [                   `JV_CTX_N-1:0] ev_read_beat,
    output wire [                   `JV_CTX_N-1:0] load_idle
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam PA_W = `JV_PA_W;
  localparam DATA_W = `JV_HALF_W;
  localparam BYTE_N = DATA_W / 8;
  localparam SHIFT_W = `JV_BLOCK_W;
  localparam ELEM_W = `JV_ELEM_W;
  localparam ELEMS = `JV_ACCESS_ELEMS;
  localparam SLOT_N = `JV_CHECK_W;
  localparam SLOT_W = $clog2(SLOT_N);
  localparam USER_W = `JV_LANE_N;

  // two rows per op, one in each bank, so a beat that straddles the halves is one write
  localparam OP_N = `JV_LOAD_ROWS / 2;
  localparam OP_W = $clog2(OP_N);
  localparam ROW_W = CTX_W + OP_W;
  localparam [OP_W:0] OP_ALL = OP_N[OP_W:0];

  // read descriptors, in read order per context
  localparam DESC_N = 32;
  localparam DESC_W = $clog2(DESC_N);
  localparam [DESC_W:0] DESC_ALL = DESC_N;
  localparam DESC_RAM_W = 64;
  localparam D_UNIT = 0;
  localparam D_BLOCK_LSB = 1;
  localparam D_SHIFT_LSB = D_BLOCK_LSB + 2;
  localparam D_SIZE = D_SHIFT_LSB + SHIFT_W;
  localparam D_COUNT_LSB = D_SIZE + 1;
  localparam D_ELEM_LSB = D_COUNT_LSB + 3;
  localparam D_OFFSET_LSB = D_ELEM_LSB + ELEMS * ELEM_W;
  localparam D_OP_LSB = D_OFFSET_LSB + ELEMS * SHIFT_W;
  localparam D_W = D_OP_LSB + OP_W;

  // read-address queue: the output register and three behind it
  localparam AR_N = 4;
  localparam AR_BUF_N = AR_N - 1;
  localparam [1:0] AR_BUF_LAST = AR_BUF_N[1:0] - 2'd1;
  localparam AR_ROOM = 3;
  localparam AR_W = CTX_W + PA_W + 2;

  // reads of one context outstanding, counted modulo twice the descriptor depth
  localparam MARK_W = DESC_W + 1;

  // a dead beat that has waited through this many live picks goes next
  localparam DEAD_WAIT_W = 4;
  localparam [DEAD_WAIT_W-1:0] DEAD_WAIT_MAX = 4'd15;

  // op records
  reg  [       CTX_N*OP_N-1:0] rec_closed_reg;
  reg  [       CTX_N*OP_N-1:0] rec_closed_next;
  reg  [       CTX_N*OP_N-1:0] rec_complete_reg;
  reg  [       CTX_N*OP_N-1:0] rec_complete_next;
  reg  [       CTX_N*OP_N-1:0] rec_dead_reg;
  reg  [       CTX_N*OP_N-1:0] rec_dead_next;
  reg  [       CTX_N*OP_N-1:0] rec_fault_reg;
  reg  [       CTX_N*OP_N-1:0] rec_fault_next;
  reg  [CTX_N*OP_N*SLOT_W-1:0] rec_slot_reg;
  reg  [CTX_N*OP_N*SLOT_W-1:0] rec_slot_next;
  reg  [       CTX_N*OP_N-1:0] rec_pair_reg;
  reg  [       CTX_N*OP_N-1:0] rec_pair_next;
  reg  [CTX_N*OP_N*MARK_W-1:0] rec_mark_reg;
  reg  [CTX_N*OP_N*MARK_W-1:0] rec_mark_next;
  reg  [       CTX_N*OP_N-1:0] rec_read_fault_reg;
  reg  [       CTX_N*OP_N-1:0] rec_read_fault_next;
  reg  [CTX_N*OP_N*SLOT_W-1:0] rec_read_slot_reg;
  reg  [CTX_N*OP_N*SLOT_W-1:0] rec_read_slot_next;
  reg  [       CTX_N*OP_N-1:0] rec_word_reg;
  reg  [       CTX_N*OP_N-1:0] rec_word_next;

  // per-context op pointers and row count
  reg  [       CTX_N*OP_W-1:0] open_ptr_reg;
  reg  [       CTX_N*OP_W-1:0] open_ptr_next;
  reg  [       CTX_N*OP_W-1:0] close_ptr_reg;
  reg  [       CTX_N*OP_W-1:0] close_ptr_next;
  reg  [       CTX_N*OP_W-1:0] asm_ptr_reg;
  reg  [       CTX_N*OP_W-1:0] asm_ptr_next;
  reg  [       CTX_N*OP_W-1:0] out_ptr_reg;
  reg  [       CTX_N*OP_W-1:0] out_ptr_next;
  reg  [            CTX_N-1:0] out_beat_reg;
  reg  [            CTX_N-1:0] out_beat_next;
  reg  [   CTX_N*(OP_W+1)-1:0] free_reg;
  reg  [   CTX_N*(OP_W+1)-1:0] free_next;

  // per-context read counts and the op being assembled
  reg  [     CTX_N*MARK_W-1:0] issued_reg;
  reg  [     CTX_N*MARK_W-1:0] issued_next;
  reg  [     CTX_N*MARK_W-1:0] returned_reg;
  reg  [     CTX_N*MARK_W-1:0] returned_next;

  // descriptor fifos
  reg  [     CTX_N*DESC_W-1:0] desc_wr_ptr_reg;
  reg  [     CTX_N*DESC_W-1:0] desc_wr_ptr_next;
  reg  [     CTX_N*DESC_W-1:0] desc_rd_ptr_reg;
  reg  [     CTX_N*DESC_W-1:0] desc_rd_ptr_next;
  reg  [ CTX_N*(DESC_W+1)-1:0] desc_count_reg;
  reg  [ CTX_N*(DESC_W+1)-1:0] desc_count_next;
  wire [       DESC_RAM_W-1:0] desc_wr_data;
  // the descriptor ram is a whole macro wide
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       DESC_RAM_W-1:0] desc_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [              D_W-1:0] desc;

  // read-address queue
  reg                          ar_valid_reg;
  reg  [             AR_W-1:0] ar_entry_reg;
  reg  [             AR_W-1:0] ar_buf_reg          [0:AR_BUF_N-1];
  reg  [                  1:0] ar_buf_rd_ptr_reg;
  reg  [                  1:0] ar_buf_wr_ptr_reg;
  reg  [                  2:0] ar_count_reg;
  reg  [                  2:0] ar_count_next;
  wire [             AR_W-1:0] ar_push_entry;
  wire                         ar_pop;
  wire                         ar_buf_empty;
  wire                         ar_to_output;

  // arriving read beat, one cycle behind the bus to meet its descriptor
  reg                          beat_valid_reg;
  reg  [            CTX_W-1:0] beat_ctx_reg;
  reg  [           DATA_W-1:0] beat_data_reg;
  reg                          beat_error_reg;
  reg                          beat_last_reg;
  reg  [                  1:0] beat_index_reg;
  reg  [          CTX_N*2-1:0] burst_beat_reg;
  reg  [          CTX_N*2-1:0] burst_beat_next;

  // placement
  wire [         2*DATA_W-1:0] beat_twice;
  wire [           DATA_W-1:0] rotated;
  reg  [         2*BYTE_N-1:0] unit_mask;
  reg  [         2*DATA_W-1:0] strided_view;
  reg  [         2*BYTE_N-1:0] strided_mask;
  wire [         2*BYTE_N-1:0] beat_mask;
  wire [         2*DATA_W-1:0] beat_view;
  reg  [           SLOT_N-1:0] beat_slots;
  reg  [         2*DATA_W-1:0] bit_mask;
  wire [            ROW_W-1:0] beat_row;
  wire [             OP_W-1:0] beat_op;

  // completion
  reg  [            CTX_N-1:0] complete;

  // load stream
  reg                          out_valid_reg;
  reg  [            CTX_W-1:0] out_ctx_reg;
  reg                          out_last_reg;
  reg  [           USER_W-1:0] out_user_reg;
  reg                          out_zero_reg;
  reg  [            CTX_W-1:0] live_turn_reg;
  reg  [            CTX_W-1:0] dead_turn_reg;
  reg  [      DEAD_WAIT_W-1:0] dead_wait_reg;
  wire                         out_load;
  reg                          out_pick_valid;
  reg  [            CTX_W-1:0] out_pick_ctx;
  reg                          out_pick_class_dead;
  reg  [            CTX_N-1:0] out_ready;
  reg  [            CTX_N-1:0] live_ready;
  reg  [            CTX_N-1:0] dead_ready;
  reg  [            CTX_N-1:0] class_ready;
  reg  [            CTX_W-1:0] class_turn;
  wire [            ROW_W-1:0] out_row;
  reg                          out_pick_last;
  reg  [           USER_W-1:0] out_pick_user;
  reg                          out_pick_dead;
  wire [           DATA_W-1:0] bank_low_data;
  wire [           DATA_W-1:0] bank_high_data;
  wire                         out_accept;
  reg  [            CTX_N-1:0] load_op_event_reg;
  reg  [            CTX_N-1:0] read_beat_event_reg;

  // lowest set bit, as an index
  function automatic [SLOT_W-1:0] lowest_slot;
    input [SLOT_N-1:0] bits;
    integer slot;
    reg found;
    begin
      lowest_slot = {SLOT_W{1'b0}};
      found = 1'b0;
      for (slot = 0; slot < SLOT_N; slot = slot + 1) begin
        if (bits[slot] && !found) begin
          lowest_slot = slot[SLOT_W-1:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  // read-address queue
  assign ar_push_entry = {rd_ctx, rd_len, rd_addr};
  assign ar_pop = ar_valid_reg && m_axi_arready;
  assign ar_buf_empty = ar_count_reg <= {2'b00, ar_valid_reg};
  assign ar_to_output = ar_buf_empty && (!ar_valid_reg || ar_pop);

  always @* begin
    ar_count_next = ar_count_reg + {2'b00, rd_valid} - {2'b00, ar_pop};
  end

  always @(posedge clk) begin
    // the output register takes the buffer head, or a push into an empty queue
    if (ar_pop && !ar_buf_empty) begin
      ar_entry_reg <= ar_buf_reg[ar_buf_rd_ptr_reg];
    end else if (rd_valid && ar_to_output) begin
      ar_entry_reg <= ar_push_entry;
    end
    if (rd_valid && !ar_to_output) begin
      ar_buf_reg[ar_buf_wr_ptr_reg] <= ar_push_entry;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg      <= 1'b0;
      ar_buf_rd_ptr_reg <= 2'd0;
      ar_buf_wr_ptr_reg <= 2'd0;
      ar_count_reg      <= 3'd0;
    end else begin
      ar_valid_reg <= (ar_valid_reg && !ar_pop) || !ar_buf_empty || rd_valid;
      if (ar_pop && !ar_buf_empty) begin
        ar_buf_rd_ptr_reg <= (ar_buf_rd_ptr_reg == AR_BUF_LAST) ? 2'd0 : ar_buf_rd_ptr_reg + 2'd1;
      end
      if (rd_valid && !ar_to_output) begin
        ar_buf_wr_ptr_reg <= (ar_buf_wr_ptr_reg == AR_BUF_LAST) ? 2'd0 : ar_buf_wr_ptr_reg + 2'd1;
      end
      ar_count_reg <= ar_count_next;
    end
  end

  // descriptors
  assign desc_wr_data = {
    {(DESC_RAM_W - D_W) {1'b0}},
    close_ptr_reg[rd_ctx*OP_W+:OP_W],
    rd_offset,
    rd_elem,
    rd_count,
    rd_size,
    rd_shift,
    rd_block,
    rd_unit
  };

  jv_ram_1r1w #(
      .DEPTH(CTX_N * DESC_N),
      .WIDTH(DESC_RAM_W)
  ) u_desc (
      .clk    (clk),
      .rd_en  (m_axi_rvalid),
      .rd_addr({m_axi_rid, desc_rd_ptr_reg[m_axi_rid*DESC_W+:DESC_W]}),
      .rd_data(desc_rd_data),
      .wr_en  (rd_valid),
      .wr_addr({rd_ctx, desc_wr_ptr_reg[rd_ctx*DESC_W+:DESC_W]}),
      .wr_data(desc_wr_data)
  );

  assign desc = desc_rd_data[D_W-1:0];

  always @* begin : descriptor_pointers
    integer ctx;

    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      desc_wr_ptr_next[ctx*DESC_W+:DESC_W] = desc_wr_ptr_reg[ctx*DESC_W+:DESC_W] +
          {{(DESC_W - 1) {1'b0}}, rd_valid && (rd_ctx == ctx[CTX_W-1:0])};
      desc_rd_ptr_next[ctx*DESC_W+:DESC_W] = desc_rd_ptr_reg[ctx*DESC_W+:DESC_W] +
          {{(DESC_W - 1) {1'b0}}, m_axi_rvalid && m_axi_rlast && (m_axi_rid == ctx[CTX_W-1:0])};
      desc_count_next[ctx*(DESC_W+1)+:DESC_W+1] = desc_count_reg[ctx*(DESC_W+1)+:DESC_W+1] +
          {{DESC_W{1'b0}}, rd_valid && (rd_ctx == ctx[CTX_W-1:0])} -
          {{DESC_W{1'b0}}, m_axi_rvalid && m_axi_rlast && (m_axi_rid == ctx[CTX_W-1:0])};
    end
  end

  // read beats; a burst's later beats follow its first block
  always @* begin : burst_beats
    integer ctx;

    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      burst_beat_next[ctx*2+:2] = burst_beat_reg[ctx*2+:2];
      if (m_axi_rvalid && (m_axi_rid == ctx[CTX_W-1:0])) begin
        burst_beat_next[ctx*2+:2] = m_axi_rlast ? 2'd0 : burst_beat_reg[ctx*2+:2] + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    beat_index_reg <= burst_beat_reg[m_axi_rid*2+:2];
    beat_ctx_reg   <= m_axi_rid;
    beat_data_reg  <= m_axi_rdata;
    beat_error_reg <= m_axi_rresp[1];
    beat_last_reg  <= m_axi_rlast;
  end

  // unit stride: the beat rotated by the op's shift feeds both halves, the low
  // part of the block to its own half and the high part to the half below
  assign beat_twice = {beat_data_reg, beat_data_reg};
  assign rotated = beat_twice[desc[D_SHIFT_LSB+:SHIFT_W]*8+:DATA_W];

  always @* begin : unit_placement
    integer index;
    reg [1:0] block;
    reg [SHIFT_W:0] split;

    block = desc[D_BLOCK_LSB+:2] + beat_index_reg;
    split = BYTE_N[SHIFT_W:0] - {1'b0, desc[D_SHIFT_LSB+:SHIFT_W]};
    for (index = 0; index < BYTE_N; index = index + 1) begin
      unit_mask[index] = ((block == 2'd0) && (index < split)) ||
          ((block == 2'd1) && (index >= split));
      unit_mask[BYTE_N+index] = ((block == 2'd1) && (index < split)) ||
          ((block == 2'd2) && (index >= split));
    end
  end

  // strided and indexed: each carried element goes to its own place in the register
  always @* begin : strided_placement
    integer position;
    integer element;
    reg [31:0] value;
    reg [ELEM_W-1:0] number;
    reg [ELEM_W-1:0] granule;
    reg word;

    word = desc[D_SIZE];
    strided_view = {(2 * DATA_W) {1'b0}};
    strided_mask = {(2 * BYTE_N) {1'b0}};
    for (element = 0; element < ELEMS; element = element + 1) begin
      value  = beat_twice[desc[D_OFFSET_LSB+element*SHIFT_W+:SHIFT_W]*8+:32];
      number = desc[D_ELEM_LSB+element*ELEM_W+:ELEM_W];
      for (position = 0; position < 2 * BYTE_N; position = position + 1) begin
        granule = word ? {1'b0, position[ELEM_W:2]} : position[ELEM_W:1];
        if ((element < desc[D_COUNT_LSB+:3]) && (granule == number)) begin
          strided_mask[position] = 1'b1;
          strided_view[position*8+:8] = word ? value[position[1:0]*8+:8] : value[position[0]*8+:8];
        end
      end
    end
  end

  assign beat_mask = desc[D_UNIT] ? unit_mask : strided_mask;
  assign beat_view = desc[D_UNIT] ? {rotated, rotated} : strided_view;

  always @* begin : beat_masks
    integer index;

    for (index = 0; index < 2 * BYTE_N; index = index + 1) begin
      bit_mask[index*8+:8] = {8{beat_mask[index]}};
    end
    for (index = 0; index < SLOT_N; index = index + 1) begin
      beat_slots[index] = beat_mask[2*index];
    end
  end

  assign beat_op  = desc[D_OP_LSB+:OP_W];
  assign beat_row = {beat_ctx_reg, beat_op};

  // load ram, half 0 of every op in the low bank and half 1 in the high bank
  jv_ram_1r1w_mask #(
      .DEPTH(CTX_N * OP_N),
      .WIDTH(DATA_W)
  ) u_bank_low (
      .clk    (clk),
      .rd_en  (out_load && out_pick_valid && !out_pick_last),
      .rd_addr(out_row),
      .rd_data(bank_low_data),
      .wr_en  (beat_valid_reg && (|beat_mask[BYTE_N-1:0])),
      .wr_addr(beat_row),
      .wr_data(beat_view[DATA_W-1:0]),
      .wr_mask(bit_mask[DATA_W-1:0])
  );

  jv_ram_1r1w_mask #(
      .DEPTH(CTX_N * OP_N),
      .WIDTH(DATA_W)
  ) u_bank_high (
      .clk    (clk),
      .rd_en  (out_load && out_pick_valid && out_pick_last),
      .rd_addr(out_row),
      .rd_data(bank_high_data),
      .wr_en  (beat_valid_reg && (|beat_mask[2*BYTE_N-1:BYTE_N])),
      .wr_addr(beat_row),
      .wr_data(beat_view[2*DATA_W-1:DATA_W]),
      .wr_mask(bit_mask[2*DATA_W-1:DATA_W])
  );

  // op bookkeeping
  always @* begin : ops
    integer ctx;
    reg [OP_W-1:0] open_op;
    reg [OP_W-1:0] close_op;
    reg [OP_W-1:0] asm_op;
    reg [OP_W-1:0] out_op;
    reg [ROW_W-1:0] open_row;
    reg [ROW_W-1:0] close_row;
    reg [ROW_W-1:0] asm_row;
    reg [ROW_W-1:0] out_row_index;
    reg beat_here;
    reg read_here;
    reg [SLOT_W-1:0] slot;
    reg [MARK_W-1:0] behind;

    rec_closed_next     = rec_closed_reg;
    rec_complete_next   = rec_complete_reg;
    rec_dead_next       = rec_dead_reg;
    rec_fault_next      = rec_fault_reg;
    rec_slot_next       = rec_slot_reg;
    rec_pair_next       = rec_pair_reg;
    rec_mark_next       = rec_mark_reg;
    rec_read_fault_next = rec_read_fault_reg;
    rec_read_slot_next  = rec_read_slot_reg;
    rec_word_next       = rec_word_reg;
    complete            = {CTX_N{1'b0}};
    slot                = lowest_slot(beat_slots);

    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      open_op = open_ptr_reg[ctx*OP_W+:OP_W];
      close_op = close_ptr_reg[ctx*OP_W+:OP_W];
      asm_op = asm_ptr_reg[ctx*OP_W+:OP_W];
      out_op = out_ptr_reg[ctx*OP_W+:OP_W];
      open_row = {ctx[CTX_W-1:0], open_op};
      close_row = {ctx[CTX_W-1:0], close_op};
      asm_row = {ctx[CTX_W-1:0], asm_op};
      out_row_index = {ctx[CTX_W-1:0], out_op};
      beat_here = beat_valid_reg && (beat_ctx_reg == ctx[CTX_W-1:0]);
      read_here = rd_valid && (rd_ctx == ctx[CTX_W-1:0]);

      // reads and their returns
      issued_next[ctx*MARK_W+:MARK_W] = issued_reg[ctx*MARK_W+:MARK_W] +
          {{(MARK_W - 1) {1'b0}}, read_here};
      returned_next[ctx*MARK_W+:MARK_W] = returned_reg[ctx*MARK_W+:MARK_W] +
          {{(MARK_W - 1) {1'b0}}, beat_here && beat_last_reg};

      // open: a fresh record
      open_ptr_next[ctx*OP_W+:OP_W] = open_op;
      if (ld_open_valid && (ld_open_ctx == ctx[CTX_W-1:0])) begin
        open_ptr_next[ctx*OP_W+:OP_W] = open_op + 1'b1;
        rec_closed_next[open_row] = 1'b0;
        rec_complete_next[open_row] = 1'b0;
        rec_read_fault_next[open_row] = 1'b0;
        rec_word_next[open_row] = 1'b0;
      end

      // a read belongs to the op between its open and its close
      if (read_here && !rd_unit && rd_size) begin
        rec_word_next[close_row] = 1'b1;
      end

      // a failed beat keeps the lowest slot it carries
      if (beat_here && beat_error_reg) begin
        if (!rec_read_fault_reg[beat_row] || (slot < rec_read_slot_reg[beat_row*SLOT_W+:SLOT_W]))
            begin
          rec_read_slot_next[beat_row*SLOT_W+:SLOT_W] = slot;
        end
        rec_read_fault_next[beat_row] = 1'b1;
      end

      // close: the translation fault, kept as its lowest slot, and the reads to wait for
      close_ptr_next[ctx*OP_W+:OP_W] = close_op;
      if (ld_close_valid && (ld_close_ctx == ctx[CTX_W-1:0])) begin
        close_ptr_next[ctx*OP_W+:OP_W] = close_op + 1'b1;
        rec_closed_next[close_row] = 1'b1;
        rec_dead_next[close_row] = ld_close_dead;
        rec_fault_next[close_row] = |ld_close_fault;
        rec_slot_next[close_row*SLOT_W+:SLOT_W] = lowest_slot(ld_close_fault);
        rec_pair_next[close_row] = (ld_close_fault & (ld_close_fault - 1'b1)) != 0;
        rec_mark_next[close_row*MARK_W+:MARK_W] = issued_next[ctx*MARK_W+:MARK_W];
      end

      // the oldest op is complete once closed with all its reads returned; the
      // count may already run ahead into the reads of younger ops
      asm_ptr_next[ctx*OP_W+:OP_W] = asm_op;
      behind = returned_next[ctx*MARK_W+:MARK_W] - rec_mark_reg[asm_row*MARK_W+:MARK_W];
      complete[ctx] = rec_closed_reg[asm_row] && !rec_complete_reg[asm_row] && !behind[MARK_W-1];
      if (complete[ctx]) begin
        asm_ptr_next[ctx*OP_W+:OP_W] = asm_op + 1'b1;
        rec_closed_next[asm_row] = 1'b0;
        rec_complete_next[asm_row] = 1'b1;
        rec_fault_next[asm_row] = rec_fault_reg[asm_row] || rec_read_fault_next[asm_row];
        if (rec_read_fault_next[asm_row] && (!rec_fault_reg[asm_row] ||
            (rec_read_slot_next[asm_row*SLOT_W+:SLOT_W] < rec_slot_reg[asm_row*SLOT_W+:SLOT_W])))
            begin
          rec_slot_next[asm_row*SLOT_W+:SLOT_W] = rec_read_slot_next[asm_row*SLOT_W+:SLOT_W];
        end
        rec_pair_next[asm_row] = rec_word_next[asm_row] || rec_pair_reg[asm_row];
      end

      // beat 1 picked: the op leaves the stream order
      out_ptr_next[ctx*OP_W+:OP_W] = out_op;
      out_beat_next[ctx] = out_beat_reg[ctx];
      if (out_load && out_pick_valid && (out_pick_ctx == ctx[CTX_W-1:0])) begin
        out_beat_next[ctx] = !out_beat_reg[ctx];
        if (out_beat_reg[ctx]) begin
          out_ptr_next[ctx*OP_W+:OP_W] = out_op + 1'b1;
          rec_complete_next[out_row_index] = 1'b0;
        end
      end

      // rows come back when beat 1 is accepted
      free_next[ctx*(OP_W+1)+:OP_W+1] = free_reg[ctx*(OP_W+1)+:OP_W+1] -
          {{OP_W{1'b0}}, ld_open_valid && (ld_open_ctx == ctx[CTX_W-1:0])} +
          {{OP_W{1'b0}}, out_accept && out_last_reg && (out_ctx_reg == ctx[CTX_W-1:0])};

    end
  end

  always @(posedge clk) begin
    rec_dead_reg       <= rec_dead_next;
    rec_fault_reg      <= rec_fault_next;
    rec_slot_reg       <= rec_slot_next;
    rec_pair_reg       <= rec_pair_next;
    rec_mark_reg       <= rec_mark_next;
    rec_read_fault_reg <= rec_read_fault_next;
    rec_read_slot_reg  <= rec_read_slot_next;
    rec_word_reg       <= rec_word_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_closed_reg      <= {(CTX_N * OP_N) {1'b0}};
      rec_complete_reg    <= {(CTX_N * OP_N) {1'b0}};
      open_ptr_reg        <= {(CTX_N * OP_W) {1'b0}};
      close_ptr_reg       <= {(CTX_N * OP_W) {1'b0}};
      asm_ptr_reg         <= {(CTX_N * OP_W) {1'b0}};
      out_ptr_reg         <= {(CTX_N * OP_W) {1'b0}};
      out_beat_reg        <= {CTX_N{1'b0}};
      free_reg            <= {CTX_N{OP_ALL}};
      issued_reg          <= {(CTX_N * MARK_W) {1'b0}};
      returned_reg        <= {(CTX_N * MARK_W) {1'b0}};
      desc_wr_ptr_reg     <= {(CTX_N * DESC_W) {1'b0}};
      desc_rd_ptr_reg     <= {(CTX_N * DESC_W) {1'b0}};
      desc_count_reg      <= {(CTX_N * (DESC_W + 1)) {1'b0}};
      burst_beat_reg      <= {(CTX_N * 2) {1'b0}};
      beat_valid_reg      <= 1'b0;
      load_op_event_reg   <= {CTX_N{1'b0}};
      read_beat_event_reg <= {CTX_N{1'b0}};
    end else begin
      rec_closed_reg      <= rec_closed_next;
      rec_complete_reg    <= rec_complete_next;
      open_ptr_reg        <= open_ptr_next;
      close_ptr_reg       <= close_ptr_next;
      asm_ptr_reg         <= asm_ptr_next;
      out_ptr_reg         <= out_ptr_next;
      out_beat_reg        <= out_beat_next;
      free_reg            <= free_next;
      issued_reg          <= issued_next;
      returned_reg        <= returned_next;
      desc_wr_ptr_reg     <= desc_wr_ptr_next;
      desc_rd_ptr_reg     <= desc_rd_ptr_next;
      desc_count_reg      <= desc_count_next;
      burst_beat_reg      <= burst_beat_next;
      beat_valid_reg      <= m_axi_rvalid;
      load_op_event_reg   <= {{(CTX_N - 1) {1'b0}}, out_accept && out_last_reg} << out_ctx_reg;
      read_beat_event_reg <= {{(CTX_N - 1) {1'b0}}, m_axi_rvalid} << m_axi_rid;
    end
  end

  // load stream, one beat per cycle, round robin over contexts with a complete
  // beat; beats of dead ops go behind live ones, except the one that has waited
  // through DEAD_WAIT_MAX live picks, so a trapping context cannot crowd out others
  assign out_accept = out_valid_reg && m_axis_load_tready;
  assign out_load   = !out_valid_reg || m_axis_load_tready;

  always @* begin : out_pick
    integer step;
    integer ctx;
    reg [SLOT_N-1:0] fault_bits;
    reg [OP_W-1:0] op;
    reg [ROW_W-1:0] row;

    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      row = {ctx[CTX_W-1:0], out_ptr_reg[ctx*OP_W+:OP_W]};
      live_ready[ctx] = out_ready[ctx] && !rec_dead_reg[row];
      dead_ready[ctx] = out_ready[ctx] && rec_dead_reg[row];
    end

    out_pick_class_dead = (|dead_ready) && (!(|live_ready) || (dead_wait_reg == DEAD_WAIT_MAX));
    class_ready = out_pick_class_dead ? dead_ready : live_ready;
    class_turn = out_pick_class_dead ? dead_turn_reg : live_turn_reg;

    out_pick_valid = 1'b0;
    out_pick_ctx = {CTX_W{1'b0}};
    for (step = 0; step < 2 * CTX_N; step = step + 1) begin
      ctx = step & (CTX_N - 1);
      if (!out_pick_valid && class_ready[ctx] && ((step >= CTX_N) || (ctx >= class_turn))) begin
        out_pick_valid = 1'b1;
        out_pick_ctx   = ctx[CTX_W-1:0];
      end
    end

    out_pick_last = out_beat_reg[out_pick_ctx];
    op = out_ptr_reg[out_pick_ctx*OP_W+:OP_W];
    row = {out_pick_ctx, op};
    out_pick_dead = rec_dead_reg[row];
    fault_bits = {SLOT_N{1'b0}};
    fault_bits[rec_slot_reg[row*SLOT_W+:SLOT_W]] = 1'b1;
    if (rec_pair_reg[row]) begin
      fault_bits = fault_bits | (fault_bits << 1);
    end
    if (!rec_fault_reg[row] || rec_dead_reg[row]) begin
      fault_bits = {SLOT_N{1'b0}};
    end
    out_pick_user = out_pick_last ? fault_bits[SLOT_N-1:USER_W] : fault_bits[USER_W-1:0];
  end

  assign out_row = {out_pick_ctx, out_ptr_reg[out_pick_ctx*OP_W+:OP_W]};

  always @(posedge clk) begin
    if (out_load) begin
      out_ctx_reg  <= out_pick_ctx;
      out_last_reg <= out_pick_last;
      out_user_reg <= out_pick_user;
      out_zero_reg <= out_pick_dead;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      live_turn_reg <= {CTX_W{1'b0}};
      dead_turn_reg <= {CTX_W{1'b0}};
      dead_wait_reg <= {DEAD_WAIT_W{1'b0}};
    end else if (out_load) begin
      out_valid_reg <= out_pick_valid;
      if (out_pick_valid && out_pick_class_dead) begin
        dead_turn_reg <= out_pick_ctx + 1'b1;
      end
      if (out_pick_valid && !out_pick_class_dead) begin
        live_turn_reg <= out_pick_ctx + 1'b1;
      end

      // live picks passing a waiting dead beat
      if (out_pick_valid && !out_pick_class_dead && (|dead_ready)) begin
        dead_wait_reg <= dead_wait_reg + 1'b1;
      end else begin
        dead_wait_reg <= {DEAD_WAIT_W{1'b0}};
      end
    end
  end

  // outputs
  genvar c;
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_room
      localparam [CTX_W-1:0] CTX = c;

      assign out_ready[c] = rec_complete_reg[{CTX, out_ptr_reg[c*OP_W+:OP_W]}];
      assign ld_room[c] = rst_n && (free_reg[c*(OP_W+1)+:OP_W+1] != {(OP_W + 1) {1'b0}});
      assign rd_room[c] = rst_n && (ar_count_reg <= AR_N - AR_ROOM) &&
          (desc_count_reg[c*(DESC_W+1)+:DESC_W+1] <= DESC_ALL - AR_ROOM);
      assign load_idle[c] = free_reg[c*(OP_W+1)+:OP_W+1] == OP_ALL;
    end
  endgenerate

  assign m_axi_arvalid = ar_valid_reg && rst_n;
  assign m_axi_arid = ar_entry_reg[AR_W-1-:CTX_W];
  assign m_axi_arlen = {{(`JV_AXI_LEN_W - 2) {1'b0}}, ar_entry_reg[PA_W+:2]};
  assign m_axi_araddr = ar_entry_reg[PA_W-1:0];
  assign m_axi_arsize = `JV_AXI_SIZE;
  assign m_axi_arburst = `JV_AXI_BURST_INCR;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = `JV_AXI_CACHE;
  assign m_axi_arprot = `JV_AXI_PROT;
  assign m_axi_rready = rst_n;
  assign m_axis_load_tvalid = out_valid_reg && rst_n;
  assign m_axis_load_tdata  = (out_last_reg ? bank_high_data : bank_low_data) &
      {DATA_W{!out_zero_reg}};
  assign m_axis_load_tid = out_ctx_reg;
  assign m_axis_load_tlast = out_last_reg;
  assign m_axis_load_tuser = out_user_reg;
  assign ev_load_op = load_op_event_reg;
  assign ev_read_beat = read_beat_event_reg;

endmodule
