`include "jv_defs.vh"

module jv_vmem_store_formal (
    input wire                           clk,
    input wire                           rst_n,
    input wire                           m_axis_store_tready,
    input wire                           disp_valid,
    input wire [         `JV_DISP_W-1:0] disp_bus,
    input wire                           alloc_quiet,
    input wire [          `JV_CTX_N-1:0] commit,
    input wire [          `JV_CTX_N-1:0] trap,
    input wire [`JV_CTX_N*`JV_ROB_W-1:0] rob_start,
    input wire                           st_rd_gnt,
    input wire                           track_pick
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam HALF_W = `JV_HALF_W;
  localparam PREG_W = `JV_PREG_W;
  localparam ROB_N = `JV_ROB_N;
  localparam ROB_W = `JV_ROB_W;
  localparam LABEL_W = PREG_W + 1;
  localparam OUT_N = 4;
  localparam COUNT_W = 3;
  localparam WAIT_W = 4;

  wire                   m_axis_store_tvalid;
  wire [     HALF_W-1:0] m_axis_store_tdata;
  wire [      CTX_W-1:0] m_axis_store_tid;
  wire                   m_axis_store_tlast;
  wire [      CTX_N-1:0] st_room;
  wire [CTX_N*ROB_W-1:0] rob_head;
  wire [      CTX_N-1:0] rob_head_valid;
  wire [      CTX_N-1:0] flush;
  wire                   st_rd_req;
  wire [     PREG_W-1:0] st_rd_pd;
  wire                   st_rd_half;
  // the age is proved in the scheduler proof
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   st_rd_aged;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     HALF_W-1:0] st_rd_data;
  wire                   st_done_valid;
  // the done bundle is checked on its context, reorder index and group
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ `JV_DONE_W-1:0] st_done;
  /* verilator lint_on UNUSEDSIGNAL */
  // every store's check is present and clean and no index read waits, so the proofs keep the
  // store rule they were written for; the check gating and index reads are not covered here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      CTX_N-1:0] chk_pop;
  wire                   ix_req_take;
  wire                   ix_rsp_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  jv_vmem_store u_store (
      .clk                (clk),
      .rst_n              (rst_n),
      .m_axis_store_tvalid(m_axis_store_tvalid),
      .m_axis_store_tready(m_axis_store_tready),
      .m_axis_store_tdata (m_axis_store_tdata),
      .m_axis_store_tid   (m_axis_store_tid),
      .m_axis_store_tlast (m_axis_store_tlast),
      .disp_valid         (disp_valid),
      .disp_bus           (disp_bus),
      .st_room            (st_room),
      .flush              (flush),
      .rob_head           (rob_head),
      .rob_head_valid     (rob_head_valid),
      .st_rd_req          (st_rd_req),
      .st_rd_pd           (st_rd_pd),
      .st_rd_half         (st_rd_half),
      .st_rd_aged         (st_rd_aged),
      .st_rd_gnt          (st_rd_gnt),
      .st_rd_data         (st_rd_data),
      .st_done_valid      (st_done_valid),
      .st_done            (st_done),
      .chk_valid          ({CTX_N{1'b1}}),
      .chk_fault          ({CTX_N{1'b0}}),
      .chk_slot           ({(CTX_N * `JV_ELEM_W) {1'b0}}),
      .chk_pop            (chk_pop),
      .ix_req_valid       (1'b0),
      .ix_req_ctx         ({CTX_W{1'b0}}),
      .ix_req_pd          ({PREG_W{1'b0}}),
      .ix_req_half        (1'b0),
      .ix_req_dead        (1'b0),
      .ix_req_take        (ix_req_take),
      .ix_rsp_valid       (ix_rsp_valid)
  );

  // start in reset
  // the solver starts from this value, and the harness is never synthesized
  /* verilator lint_off PROCASSINIT */
  reg                init_reg = 1'b1;
  /* verilator lint_on PROCASSINIT */
  reg                read_valid_reg;
  reg  [LABEL_W-1:0] read_label_reg;

  wire               read_fire = st_rd_req && st_rd_gnt;
  wire [LABEL_W-1:0] read_label = {st_rd_half, st_rd_pd};

  always @(posedge clk) begin
    init_reg       <= 1'b0;
    read_valid_reg <= rst_n && read_fire;
    read_label_reg <= read_label;
  end

  // the register file returns the label of the register and half read in the cycle before;
  // the upper bits are zero, so the data path is checked on the label bits alone
  assign st_rd_data = {{(HALF_W - LABEL_W) {1'b0}}, read_label_reg};

  always @* begin
    if (init_reg) assume (!rst_n);
    if (st_rd_gnt) assume (st_rd_req);
`ifdef IDEAL
    assume (m_axis_store_tready);
    assume (st_rd_gnt == st_rd_req);
`endif
  end

  // a store reads the register labelled with its context and reorder index
  wire [      CTX_W-1:0] disp_ctx = disp_bus[`JV_DISP_CTX];
  wire                   disp_store = disp_valid && (disp_bus[`JV_DISP_OPC] == `JV_UOPC_ST);
  wire                   alloc = rst_n && (disp_valid || alloc_quiet);
  wire [      CTX_W-1:0] read_ctx = st_rd_pd[ROB_W+:CTX_W];
  wire [      ROB_W-1:0] read_rob = st_rd_pd[ROB_W-1:0];

  // per-context reorder buffer as the store path sees it: rename allocates in order with
  // room, counting an entry that commits in the same cycle, commits a done head, traps only
  // on a head that is not a store, and renames nothing of a context in its trap and flush
  // cycles; the head after reset may be anywhere, as it is after any run of commits
  wire [CTX_N*ROB_W-1:0] tail;
  wire [CTX_N*ROB_N-1:0] live;
  wire [CTX_N*ROB_N-1:0] store;
  wire [CTX_N*ROB_N-1:0] read0;
  wire [CTX_N*ROB_N-1:0] read1;
  wire [CTX_N*ROB_N-1:0] done;
  reg  [      CTX_N-1:0] flush_reg;

  genvar c;
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_rob
      localparam [CTX_W-1:0] CTX = c;
      reg     [ROB_W-1:0] head_reg;
      reg     [  ROB_W:0] count_reg;
      reg     [ROB_N-1:0] store_reg;
      reg     [ROB_N-1:0] done_reg;
      reg     [ROB_N-1:0] read0_reg;
      reg     [ROB_N-1:0] read1_reg;
      reg     [ROB_N-1:0] live_mask;
      reg     [ROB_W-1:0] offset;
      wire    [ROB_W-1:0] tail_c = head_reg + count_reg[ROB_W-1:0];
      wire                alloc_c = alloc && (disp_ctx == CTX);
      integer             entry;

      always @* begin
        for (entry = 0; entry < ROB_N; entry = entry + 1) begin
          offset = entry[ROB_W-1:0] - head_reg;
          live_mask[entry] = {1'b0, offset} < count_reg;
        end
      end

      assign rob_head[c*ROB_W+:ROB_W] = head_reg;
      assign rob_head_valid[c] = count_reg != {(ROB_W + 1) {1'b0}};
      assign tail[c*ROB_W+:ROB_W] = tail_c;
      assign live[c*ROB_N+:ROB_N] = live_mask;
      assign store[c*ROB_N+:ROB_N] = store_reg;
      assign read0[c*ROB_N+:ROB_N] = read0_reg;
      assign read1[c*ROB_N+:ROB_N] = read1_reg;
      assign done[c*ROB_N+:ROB_N] = done_reg;
      assign flush[c] = flush_reg[c];

      always @* begin
        if (alloc_c) begin
          assume ((!count_reg[ROB_W] || commit[c]) && !trap[c] && !flush_reg[c]);
          if (disp_store) begin
            assume (st_room[c]);
            assume (disp_bus[`JV_DISP_PA0] == {{(PREG_W - ROB_W - CTX_W) {1'b0}}, CTX, tail_c});
          end
          assume (disp_bus[`JV_DISP_ROB] == tail_c);
        end
        if (commit[c]) begin
          assume (rst_n && rob_head_valid[c] && !trap[c]);
          assume (!store_reg[head_reg] || done_reg[head_reg]);
        end
        if (trap[c]) assume (rst_n && rob_head_valid[c] && !store_reg[head_reg]);
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          head_reg     <= rob_start[c*ROB_W+:ROB_W];
          count_reg    <= {(ROB_W + 1) {1'b0}};
          flush_reg[c] <= 1'b0;
        end else begin
          flush_reg[c] <= trap[c];
          if (trap[c]) begin
            count_reg <= {(ROB_W + 1) {1'b0}};
          end else begin
            head_reg  <= head_reg + {{(ROB_W - 1) {1'b0}}, commit[c]};
            count_reg <= count_reg + {{ROB_W{1'b0}}, alloc_c} - {{ROB_W{1'b0}}, commit[c]};
          end
        end
      end

      always @(posedge clk) begin
        if (alloc_c) begin
          store_reg[tail_c] <= disp_store;
          done_reg[tail_c]  <= 1'b0;
          read0_reg[tail_c] <= 1'b0;
          read1_reg[tail_c] <= 1'b0;
        end
        if (st_done_valid && st_done[`JV_DONE_CTX] == CTX) begin
          done_reg[st_done[`JV_DONE_ROB]] <= 1'b1;
        end
        if (read_fire && read_ctx == CTX) begin
          if (st_rd_half) begin
            read1_reg[read_rob] <= 1'b1;
          end else begin
            read0_reg[read_rob] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  // entries older than a given one, in the reorder order of its context
  function automatic [ROB_N-1:0] older;
    input [ROB_N-1:0] live_mask;
    input [ROB_W-1:0] head;
    input [ROB_W-1:0] rob;
    reg [ROB_W-1:0] limit;
    reg [ROB_W-1:0] offset;
    integer entry;
    begin
      limit = rob - head;
      for (entry = 0; entry < ROB_N; entry = entry + 1) begin
        offset = entry[ROB_W-1:0] - head;
        older[entry] = live_mask[entry] && offset < limit;
      end
    end
  endfunction

  // reads: the next half of the oldest store of a context that has not read both, and only
  // once every older entry is a store that has read both halves, so that nothing older can
  // trap; the two halves of a store are read back to back
  wire [ROB_N-1:0] read_live = live[read_ctx*ROB_N+:ROB_N];
  wire [ROB_N-1:0] read_store = store[read_ctx*ROB_N+:ROB_N];
  wire [ROB_N-1:0] read_both = read_store & read0[read_ctx*ROB_N+:ROB_N] &
      read1[read_ctx*ROB_N+:ROB_N];
  wire [ROB_N-1:0] read_older = older(read_live, rob_head[read_ctx*ROB_W+:ROB_W], read_rob);
  reg pair_reg;
  reg [PREG_W-1:0] pair_pd_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_reg <= 1'b0;
    end else if (read_fire) begin
      pair_reg    <= !st_rd_half;
      pair_pd_reg <= st_rd_pd;
    end
  end

  a_read_entry :
  assert property (@(posedge clk) init_reg || !rst_n || !st_rd_req ||
                   (st_rd_pd[PREG_W-1:ROB_W+CTX_W] == '0 && read_live[read_rob] &&
                    read_store[read_rob] && !flush[read_ctx]));
  a_read_half :
  assert property (@(posedge clk) init_reg || !rst_n || !st_rd_req ||
                   (st_rd_half == read0[read_ctx*ROB_N+read_rob] &&
                    !read1[read_ctx*ROB_N+read_rob]));
  a_read_older :
  assert property (@(posedge clk) init_reg || !rst_n || !st_rd_req ||
                   (read_older & ~read_both) == '0);
  a_read_pair :
  assert property (@(posedge clk) init_reg || !rst_n || !pair_reg ||
                   (st_rd_req && st_rd_half && st_rd_pd == pair_pd_reg));
  a_done :
  assert property (@(posedge clk) init_reg || !rst_n ||
                   (st_done_valid == (read_valid_reg && read_label_reg[PREG_W]) &&
                    (!st_done_valid ||
                     (st_done[`JV_DONE_CTX] == read_label_reg[ROB_W+:CTX_W] &&
                      st_done[`JV_DONE_ROB] == read_label_reg[ROB_W-1:0] &&
                      st_done[`JV_DONE_GRP]))));

  // beats on the stream carry the label of their read, with its context as the id
  wire               beat = m_axis_store_tvalid && m_axis_store_tready;
  wire [LABEL_W-1:0] beat_label = m_axis_store_tdata[LABEL_W-1:0];

  a_beat_label :
  assert property (@(posedge clk) init_reg || !beat ||
                   (m_axis_store_tdata[HALF_W-1:LABEL_W] == '0 &&
                    m_axis_store_tid == beat_label[ROB_W+:CTX_W] &&
                    m_axis_store_tlast == beat_label[PREG_W]));

  // beats leave in read order, each once: one read beat, chosen by the solver, is followed
  // behind the beats read before it
  reg  [COUNT_W-1:0] owed_reg;
  reg                track_reg;
  reg                track_sent_reg;
  reg  [COUNT_W-1:0] track_ahead_reg;
  reg  [LABEL_W-1:0] track_label_reg;
  reg  [ WAIT_W-1:0] track_wait_reg;
  wire [COUNT_W-1:0] owed_left = owed_reg - {{(COUNT_W - 1) {1'b0}}, beat};

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_reg  <= {COUNT_W{1'b0}};
      track_reg <= 1'b0;
    end else begin
      owed_reg <= owed_left + {{(COUNT_W - 1) {1'b0}}, read_fire};
      if (!track_reg) begin
        if (read_fire && track_pick) begin
          track_reg       <= 1'b1;
          track_sent_reg  <= 1'b0;
          track_ahead_reg <= owed_left;
          track_label_reg <= read_label;
          track_wait_reg  <= {{(WAIT_W - 1) {1'b0}}, 1'b1};
        end
      end else if (!track_sent_reg) begin
        track_wait_reg <= track_wait_reg + {{(WAIT_W - 1) {1'b0}}, 1'b1};
        if (beat) begin
          if (track_ahead_reg == {COUNT_W{1'b0}}) begin
            track_sent_reg <= 1'b1;
          end else begin
            track_ahead_reg <= track_ahead_reg - {{(COUNT_W - 1) {1'b0}}, 1'b1};
          end
        end
      end
    end
  end

  a_beat_owed :
  assert property (@(posedge clk) init_reg || !beat || owed_reg != '0);
  a_track_order :
  assert property (@(posedge clk) init_reg || !track_reg || track_sent_reg || !beat ||
                   track_ahead_reg != '0 || beat_label == track_label_reg);

  // eligible by the rule of the specification: oldest, or right behind a store that has
  // read its register
  reg store_reg;
  reg [CTX_W-1:0] store_ctx_reg;
  reg [ROB_W-1:0] store_rob_reg;
  reg store_read_reg;
  reg store_due_reg;
  reg [WAIT_W-1:0] store_wait_reg;
  wire [ROB_W-1:0] store_prev = store_rob_reg - {{(ROB_W - 1) {1'b0}}, 1'b1};
  wire [ROB_N-1:0] store_live = live[store_ctx_reg*ROB_N+:ROB_N];
  wire store_oldest = rob_head_valid[store_ctx_reg] &&
      rob_head[store_ctx_reg*ROB_W+:ROB_W] == store_rob_reg;
  wire store_behind = store_live[store_prev] && store[store_ctx_reg*ROB_N+store_prev] &&
      read0[store_ctx_reg*ROB_N+store_prev] && read1[store_ctx_reg*ROB_N+store_prev];
  wire store_eligible = store_reg && !store_read_reg && store_live[store_rob_reg] &&
      (store_oldest || store_behind);
  wire store_read = read_fire && st_rd_half && st_rd_pd == {{(PREG_W - ROB_W - CTX_W) {1'b0}},
      store_ctx_reg, store_rob_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      store_reg <= 1'b0;
    end else if (!store_reg) begin
      if (disp_store && track_pick) begin
        store_reg      <= 1'b1;
        store_ctx_reg  <= disp_ctx;
        store_rob_reg  <= tail[disp_ctx*ROB_W+:ROB_W];
        store_read_reg <= 1'b0;
        store_due_reg  <= 1'b0;
        store_wait_reg <= {WAIT_W{1'b0}};
      end
    end else if (!store_read_reg) begin
      if (store_read) store_read_reg <= 1'b1;
      if (trap[store_ctx_reg]) store_reg <= 1'b0;
      if (store_due_reg || store_eligible) begin
        store_due_reg  <= 1'b1;
        store_wait_reg <= store_wait_reg + {{(WAIT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // an eligible store is never squashed
  a_store_kept :
  assert property (@(posedge clk) init_reg || !store_reg || !store_due_reg || store_read_reg ||
                   !trap[store_ctx_reg]);



  // invariants that make the proof inductive, stated on the store path's own state
  localparam STQ_DEPTH = `JV_UQ_DEPTH;
  localparam STQ_IDX_W = $clog2(STQ_DEPTH);
  localparam STQ_PTR_W = STQ_IDX_W + 1;

  reg [CTX_N*ROB_W-1:0] head_prev_reg;
  reg [      CTX_N-1:0] head_prev_valid_reg;

  always @(posedge clk) begin
    head_prev_reg       <= rob_head;
    head_prev_valid_reg <= rst_n ? rob_head_valid : {CTX_N{1'b0}};
  end

  function automatic [2:0] ones;
    input [OUT_N-1:0] bits;
    integer bit_index;
    begin
      ones = 3'd0;
      for (bit_index = 0; bit_index < OUT_N; bit_index = bit_index + 1) begin
        ones = ones + {2'b00, bits[bit_index]};
      end
    end
  endfunction

  function automatic [ROB_W:0] count16;
    input [ROB_N-1:0] bits;
    integer bit_index;
    begin
      count16 = {(ROB_W + 1) {1'b0}};
      for (bit_index = 0; bit_index < ROB_N; bit_index = bit_index + 1) begin
        count16 = count16 + {{ROB_W{1'b0}}, bits[bit_index]};
      end
    end
  endfunction

  wire [2:0] out_count = ones(u_store.out_valid_reg);
  wire [LABEL_W-1:0] rsp_label = {
    u_store.rsp_half_reg,
    {(PREG_W - ROB_W - CTX_W) {1'b0}},
    u_store.rsp_ctx_reg,
    u_store.rsp_rob_reg
  };
  wire [PREG_W-1:0] req_label = {
    {(PREG_W - ROB_W - CTX_W) {1'b0}}, u_store.req_ctx_reg, u_store.req_rob_reg
  };

  a_inv_rsp :
  assert property (@(posedge clk) init_reg || !rst_n ||
                   (u_store.rsp_valid_reg == read_valid_reg &&
                    (!read_valid_reg || rsp_label == read_label_reg)));
  a_inv_req :
  assert property (@(posedge clk) init_reg || !rst_n || !u_store.req_valid_reg ||
                   u_store.req_pd_reg == req_label);
  // with no index read offered and every check clean, the read and response stages hold store
  // reads only and no fault report is pending
  a_inv_store_only :
  assert property (@(posedge clk) init_reg || !rst_n ||
                   ((!u_store.req_valid_reg || !u_store.req_index_reg) &&
                    (!u_store.rsp_valid_reg || !u_store.rsp_index_reg) &&
                    !u_store.fault_valid_reg));
  a_inv_pair :
  assert property (@(posedge clk) init_reg || !rst_n ||
                   (pair_reg == (u_store.req_valid_reg && u_store.req_half_reg) &&
                    (!pair_reg || pair_pd_reg == req_label)));
  a_inv_owed :
  assert property (@(posedge clk) init_reg || !rst_n ||
                   owed_reg == out_count + {2'b00, u_store.rsp_valid_reg});
  a_inv_resv :
  assert property (@(posedge clk) init_reg || !rst_n ||
                   (u_store.resv_reg <= OUT_N &&
                    u_store.resv_reg == out_count + {2'b00, u_store.rsp_valid_reg} +
                    (u_store.req_valid_reg ? (u_store.req_half_reg ? 3'd1 : 3'd2) : 3'd0)));
  a_inv_packed :
  assert property (@(posedge clk) init_reg || !rst_n ||
                   (u_store.out_valid_reg & (u_store.out_valid_reg + 4'd1)) == 4'd0);

  wire [LABEL_W-1:0] track_place_label = (track_ahead_reg < out_count) ?
      u_store.out_data_reg[32'(track_ahead_reg)*HALF_W+:LABEL_W] : rsp_label;

  a_inv_track :
  assert property (@(posedge clk) init_reg || !rst_n || !track_reg || track_sent_reg ||
                   (track_ahead_reg < owed_reg && track_place_label == track_label_reg));

  genvar slot;
  generate
    for (slot = 0; slot < OUT_N; slot = slot + 1) begin : g_out
      wire [LABEL_W-1:0] label = u_store.out_data_reg[slot*HALF_W+:LABEL_W];
      a_inv_out :
      assert property (@(posedge clk) init_reg || !rst_n || !u_store.out_valid_reg[slot] ||
                       (u_store.out_data_reg[slot*HALF_W+LABEL_W+:HALF_W-LABEL_W] == '0 &&
                        label[PREG_W-1:ROB_W+CTX_W] == '0 &&
                        u_store.out_tid_reg[slot*CTX_W+:CTX_W] == label[ROB_W+:CTX_W] &&
                        u_store.out_last_reg[slot] == label[PREG_W]));
    end
  endgenerate

  wire [ROB_N-1:0] store_both = store[store_ctx_reg*ROB_N+:ROB_N] &
      read0[store_ctx_reg*ROB_N+:ROB_N] & read1[store_ctx_reg*ROB_N+:ROB_N];
  wire [ROB_N-1:0] store_older = older(
      store_live, rob_head[store_ctx_reg*ROB_W+:ROB_W], store_rob_reg
  );

  a_inv_store :
  assert property (@(posedge clk) init_reg || !rst_n || !store_reg || store_read_reg ||
                   (store_live[store_rob_reg] && store[store_ctx_reg*ROB_N+store_rob_reg] &&
                    !read1[store_ctx_reg*ROB_N+store_rob_reg] &&
                    (store_due_reg || store_wait_reg == '0) &&
                    (!store_due_reg || (store_older & ~store_both) == '0)));

  // per context: the store queue holds the stores not yet issued, in order, and the chain
  // names the youngest issued store while one is live
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_inv
      localparam [CTX_W-1:0] CTX = c;
      wire [ROB_W-1:0] head = rob_head[c*ROB_W+:ROB_W];
      wire [ROB_N-1:0] live_c = live[c*ROB_N+:ROB_N];
      wire [ROB_N-1:0] store_c = store[c*ROB_N+:ROB_N];
      wire [ROB_N-1:0] read0_c = read0[c*ROB_N+:ROB_N];
      wire [ROB_N-1:0] read1_c = read1[c*ROB_N+:ROB_N];
      wire [ROB_N-1:0] done_c = done[c*ROB_N+:ROB_N];
      wire req_here = u_store.req_valid_reg && u_store.req_ctx_reg == CTX;
      wire [ROB_N-1:0] in_req = req_here ? (ROB_N'(1) << u_store.req_rob_reg) : '0;
      wire [ROB_N-1:0] issued = live_c & store_c & (read0_c | in_req);
      wire [ROB_N-1:0] waiting = live_c & store_c & ~read0_c & ~in_req;
      wire [STQ_PTR_W-1:0] wptr = u_store.stq_wptr_reg[c*STQ_PTR_W+:STQ_PTR_W];
      wire [STQ_PTR_W-1:0] rptr = u_store.stq_rptr_reg[c*STQ_PTR_W+:STQ_PTR_W];
      wire [STQ_PTR_W-1:0] used = wptr - rptr;
      wire [ROB_W-1:0] chain_rob = u_store.chain_rob_reg[c*ROB_W+:ROB_W];
      wire [ROB_W-1:0] chain_offset = chain_rob - head;
      wire [ROB_W-1:0] last_read = read_label_reg[ROB_W-1:0];
      wire               done_pending = read_valid_reg && read_label_reg[PREG_W] &&
          read_label_reg[ROB_W+:CTX_W] == CTX;
      // entries in reorder order, oldest in bit 0
      /* verilator lint_off UNUSEDSIGNAL */
      wire [2*ROB_N-1:0] issued_twice = {issued, issued} >> head;
      wire [2*ROB_N-1:0] bad_twice = {live_c & ~(store_c & read0_c & read1_c),
                                      live_c & ~(store_c & read0_c & read1_c)} >> head;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [ROB_N-1:0] issued_order = issued_twice[ROB_N-1:0];
      wire [ROB_N-1:0] bad_order = bad_twice[ROB_N-1:0];
      wire [ROB_N-1:0] prefix = bad_order ^ (bad_order - 1'b1);

      // reorder entries: reads only of stores, half 0 first, done the cycle after half 1
      a_inv_count :
      assert property (@(posedge clk) init_reg || !rst_n ||
                       (g_rob[c].count_reg <= ROB_N && (!flush_reg[c] || !rob_head_valid[c])));
      a_inv_read :
      assert property (@(posedge clk) init_reg || !rst_n ||
                       ((live_c & (read0_c | read1_c) & ~store_c) == '0 &&
                        (live_c & read1_c & ~read0_c) == '0 &&
                        (live_c & store_c & (done_c ^ (read1_c & ~(done_pending ?
                          (ROB_N'(1) << last_read) : '0)))) == '0 &&
                        (!done_pending || (live_c[last_read] && store_c[last_read] &&
                                           read1_c[last_read])) &&
                        (live_c & read0_c & ~read1_c & ~(u_store.req_half_reg ? in_req : '0)) ==
                        '0));
      a_inv_prefix :
      assert property (@(posedge clk) init_reg || !rst_n || bad_order == '0 ||
                       (issued_order & ~prefix) == '0);
      a_inv_req_live :
      assert property (@(posedge clk) init_reg || !rst_n || !req_here ||
                       (live_c[u_store.req_rob_reg] && store_c[u_store.req_rob_reg] &&
                        !flush_reg[c]));

      // queue contents
      a_inv_used :
      assert property (@(posedge clk) init_reg || !rst_n || flush_reg[c] ||
                       (used <= STQ_PTR_W'(STQ_DEPTH) && {1'b0, used} == count16(
          waiting
      )));

      genvar k;
      for (k = 0; k < STQ_DEPTH; k = k + 1) begin : g_slot
        wire [STQ_IDX_W-1:0] index = rptr[STQ_IDX_W-1:0] + k[STQ_IDX_W-1:0];
        wire [STQ_IDX_W-1:0] index_next = index + 1'b1;
        wire [    ROB_W-1:0] rob = u_store.stq_rob_reg[(c*STQ_DEPTH+index)*ROB_W+:ROB_W];
        wire [    ROB_W-1:0] rob_next = u_store.stq_rob_reg[(c*STQ_DEPTH+index_next)*ROB_W+:ROB_W];
        wire [   PREG_W-1:0] pd = u_store.stq_pd_reg[(c*STQ_DEPTH+index)*PREG_W+:PREG_W];
        wire [    ROB_W-1:0] rob_offset = rob - head;
        wire [    ROB_W-1:0] next_offset = rob_next - head;

        a_inv_slot :
        assert property (@(posedge clk) init_reg || !rst_n || flush_reg[c] || used <= k ||
                         (waiting[rob] && pd == {{(PREG_W - ROB_W - CTX_W) {1'b0}}, CTX, rob} &&
                          (used <= k + 1 || next_offset > rob_offset)));
      end

      // chain
      a_inv_chain_head :
      assert property (@(posedge clk) init_reg || !rst_n ||
                       u_store.chain_head_reg[c] == (u_store.chain_valid_reg[c] &&
                       head_prev_valid_reg[c] && head_prev_reg[c*ROB_W+:ROB_W] == chain_rob));
      a_inv_chain :
      assert property (@(posedge clk) init_reg || !rst_n || flush_reg[c] ||
                       (u_store.chain_live[c] == (issued != '0) &&
                        (!u_store.chain_live[c] ||
                         (issued_order[chain_offset] && (issued_order >> chain_offset) == 1))));
    end
  endgenerate

`ifdef IDEAL
  // with the sink always ready and every read granted at once, the output buffer never holds
  // more than the beat pushed in the cycle before, so a beat leaves two cycles after its
  // read; an eligible store waits one cycle for a store already in the read stage and for
  // one store of each other context in round-robin order, two read cycles each, then reads
  // its own two halves
  localparam [WAIT_W-1:0] BEAT_BOUND = 2;
  localparam [WAIT_W-1:0] STORE_BOUND = 1 + 2 * (CTX_N - 1) + 2;

  a_beat_drained :
  assert property (@(posedge clk) init_reg || !track_reg || track_sent_reg ||
                   track_wait_reg <= BEAT_BOUND);
  a_store_drained :
  assert property (@(posedge clk) init_reg || !store_reg || store_read_reg ||
                   store_wait_reg <= STORE_BOUND);

  // the same, stated on the read stage and the round-robin pointer so that it is inductive
  wire [CTX_W-1:0] store_ahead = store_ctx_reg - u_store.issue_rr_reg - 1'b1;
  wire store_in_req = u_store.req_valid_reg && u_store.req_ctx_reg == store_ctx_reg &&
      u_store.req_rob_reg == store_rob_reg;
  wire req_first = u_store.req_valid_reg && !u_store.req_half_reg;
  wire [WAIT_W-1:0] store_left = store_in_req ? {{(WAIT_W - 1) {1'b0}}, req_first} :
      ({{(WAIT_W - 1) {1'b0}}, req_first} + 2 * store_ahead + 2);

  a_inv_drain_buffer :
  assert property (@(posedge clk) init_reg || !rst_n || u_store.out_valid_reg[OUT_N-1:1] == '0);
  a_inv_drain_beat :
  assert property (@(posedge clk) init_reg || !rst_n || !track_reg || track_sent_reg ||
                   track_wait_reg == (track_ahead_reg == out_count ? 1 : 2));
  a_inv_drain_store :
  assert property (@(posedge clk) init_reg || !rst_n || !store_reg || store_read_reg ||
                   !(store_due_reg || store_eligible) ||
                   {1'b0, store_wait_reg} + {1'b0, store_left} <= {1'b0, STORE_BOUND});
`endif

  // reachability
  c_store_behind_store :
  cover property (@(posedge clk) !init_reg && rst_n && read_fire && !st_rd_half &&
                  !(rob_head_valid[read_ctx] && rob_head[read_ctx*ROB_W+:ROB_W] == read_rob));
  c_squash_store_waiting :
  cover property (@(posedge clk) !init_reg && rst_n && store_reg && !store_read_reg &&
                  trap[store_ctx_reg] && m_axis_store_tvalid &&
                  m_axis_store_tid == store_ctx_reg);
  c_beat_behind_three :
  cover property (@(posedge clk) !init_reg && track_reg && !track_sent_reg && beat &&
                  track_ahead_reg == 3'd3);

endmodule
