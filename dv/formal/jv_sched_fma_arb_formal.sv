`include "jv_defs.vh"

module jv_sched_fma_arb_formal (
    input wire                              clk,
    input wire                              rst_n,
    input wire [             `JV_CTX_N-1:0] flush,
    input wire [`JV_CTX_N*`JV_WEIGHT_W-1:0] csr_weight,
    input wire [             `JV_CTX_N-1:0] op_ready,
    input wire [             `JV_CTX_N-1:0] op_eligible,
    input wire [             `JV_CTX_N-1:0] op_oldest,
    input wire [           3*`JV_CTX_N-1:0] op_slots,
    input wire [           3*`JV_CTX_N-1:0] op_slots_next,
    input wire [             `JV_CTX_N-1:0] op_soon,
    input wire [           4*`JV_CTX_N-1:0] op_ahead,
    input wire [             `JV_CTX_N-1:0] op_free,
    input wire [             `JV_CTX_N-1:0] op_due,
    input wire [             `JV_CTX_N-1:0] held,
    input wire                              turn_empty,
    input wire                              slot_step,
    input wire                              slot_oldest,
    input wire [             `JV_CTX_W-1:0] track_ctx
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam WEIGHT_W = `JV_WEIGHT_W;
  localparam SLOTS_W = 3;
  localparam [SLOTS_W-1:0] SLOTS_MIN = 2;
  localparam [SLOTS_W-1:0] SLOTS_MAX = 6;
  localparam STALL_LIMIT = 2;
  localparam WAIT_W = 10;

  wire [CTX_N-1:0] grant;
  wire [CTX_N-1:0] free_grant;
  wire [CTX_N-1:0] op_near;
  wire             slot_free;

  jv_sched_fma_arb u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .csr_weight (csr_weight),
      .slot_free  (slot_free),
      .op_ready   (op_ready),
      .op_eligible(op_eligible),
      .op_oldest  (op_oldest),
      .op_slots   (op_slots),
      .op_slots_next(op_slots_next),
      .op_soon    (op_soon),
      .op_ahead   (op_ahead),
      .op_free    (op_free),
      .op_due     (op_due),
      .empty_turn ({CTX_N{turn_empty}} | held),
      .op_urgent  (),
      .op_urgent_first(),
      .op_near    (op_near),
      .grant      (grant),
      .free_grant (free_grant)
  );

  // start in reset, weights fixed after it and the tracked context from the first cycle
  // the solver starts from this value, and the harness is never synthesized
  /* verilator lint_off PROCASSINIT */
  reg                      init_reg = 1'b1;
  /* verilator lint_on PROCASSINIT */
  reg [CTX_N*WEIGHT_W-1:0] weight_reg;
  reg [         CTX_W-1:0] track_ctx_reg;

  always @(posedge clk) begin
    init_reg      <= 1'b0;
    weight_reg    <= csr_weight;
    track_ctx_reg <= track_ctx;
  end

  // the slot: a grant holds it for the op's read cycles after the grant cycle, each of
  // which may wait up to two cycles for convert reads, except while the op is its context's
  // oldest entry or another context has a near-urgent oldest op, and a flush of its owner
  // frees it. An empty turn holds it for its read cycles with no wait, through a flush, and
  // one kept for a hold ends in the cycle the hold ends without a flush.
  reg                   busy_reg;
  reg     [  CTX_W-1:0] busy_ctx_reg;
  reg     [SLOTS_W-1:0] busy_left_reg;
  reg     [        1:0] busy_stall_reg;
  reg                   busy_oldest_reg;
  reg                   busy_empty_reg;
  reg                   busy_cut_reg;
  wire                  busy_cut;
  reg     [  CTX_W-1:0] grant_ctx;
  reg     [SLOTS_W-1:0] grant_slots;
  wire                  hold_allowed;

  integer               ctx;

  always @* begin
    grant_ctx = {CTX_W{1'b0}};
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      if (grant[ctx]) grant_ctx = grant_ctx | ctx[CTX_W-1:0];
    end
    grant_slots = op_slots[grant_ctx*SLOTS_W+:SLOTS_W];
  end

  assign busy_cut  = busy_cut_reg && !held[busy_ctx_reg] && !flush[busy_ctx_reg];
  assign slot_free = !busy_reg || (flush[busy_ctx_reg] && !busy_empty_reg) || busy_cut;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
    end else if (|grant) begin
      busy_reg        <= 1'b1;
      busy_ctx_reg    <= grant_ctx;
      busy_left_reg   <= flush[grant_ctx] ? 3'd1 : grant_slots - 3'd1;
      busy_stall_reg  <= 2'd0;
      busy_oldest_reg <= op_oldest[grant_ctx];
      busy_empty_reg  <= turn_empty || held[grant_ctx] || flush[grant_ctx];
      busy_cut_reg    <= held[grant_ctx] && !flush[grant_ctx];
    end else if (busy_reg) begin
      busy_oldest_reg <= busy_oldest_reg || slot_oldest;
      if (flush[busy_ctx_reg]) busy_cut_reg <= 1'b0;
      if (slot_free) begin
        busy_reg <= 1'b0;
      end else if (busy_empty_reg || slot_step || busy_stall_reg == STALL_LIMIT ||
                   !hold_allowed) begin
        busy_left_reg  <= busy_left_reg - 3'd1;
        busy_stall_reg <= 2'd0;
        if (busy_left_reg == 3'd1) busy_reg <= 1'b0;
      end else begin
        busy_stall_reg <= busy_stall_reg + 2'd1;
      end
    end
  end

  // the head ops as the scheduler presents them
  reg [        CTX_N-1:0] ready_reg;
  reg [        CTX_N-1:0] soon_reg;
  reg [        CTX_N-1:0] soon_promised_reg;
  reg [        3*CTX_N-1:0] promise_reg;
  reg [        CTX_N-1:0] spent_reg;
  reg [        CTX_N-1:0] grant_reg;
  reg [        CTX_N-1:0] flush_reg;
  reg [        CTX_N-1:0] push_token_reg;
  reg [        CTX_N-1:0] hold_token_reg;
  reg [        CTX_N-1:0] soon_lost;
  reg [        CTX_N-1:0] noticing;
  reg [      5*CTX_N-1:0] notice;
  reg [SLOTS_W*CTX_N-1:0] slots_reg;
  reg [SLOTS_W*CTX_N-1:0] slots_next_reg;
  reg [      2*CTX_N-1:0] blocked_reg;

  reg [        CTX_N-1:0] notice_reg;
  reg                     live_reg;
  reg [        CTX_N-1:0] held_reg;
  reg [        CTX_N-1:0] keep_open_reg;
  reg [        CTX_N-1:0] noticed_ready_reg;
  reg [        CTX_N-1:0] noticed_ready;
  reg [        CTX_N-1:0] op_grant_reg;

  always @(posedge clk) begin
    notice_reg     <= op_soon;
    ready_reg      <= op_ready;
    soon_reg       <= op_soon & ~op_ready;
    grant_reg      <= grant;
    flush_reg      <= flush;
    slots_reg      <= op_slots;
    slots_next_reg <= op_slots_next;
  end

  always @* begin
    if (init_reg) assume (!rst_n);
    if (!rst_n) assume (flush == {CTX_N{1'b0}});
    if (!init_reg) assume (csr_weight == weight_reg);
    assume (track_ctx == track_ctx_reg);
    assume ((flush & flush_reg) == {CTX_N{1'b0}});
    assume ((op_eligible & ~op_free) == {CTX_N{1'b0}});
    assume ((op_free & ~op_ready) == {CTX_N{1'b0}});
    assume ((op_due & (op_due - 1'b1)) == {CTX_N{1'b0}});
    // a due op is a head op, so its grant is never an empty turn
    if (op_due != {CTX_N{1'b0}}) assume (slot_free && !turn_empty);

    // an op in the slot is older than its context's head op, so that head op is not the oldest
    // entry until the op in the slot has left it and committed
    if (!init_reg && busy_reg && !busy_empty_reg) assume (!op_oldest[busy_ctx_reg]);
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      assume (csr_weight[ctx*WEIGHT_W+:WEIGHT_W] != {WEIGHT_W{1'b0}});
      assume (op_slots[ctx*SLOTS_W+:SLOTS_W] >= SLOTS_MIN &&
              op_slots[ctx*SLOTS_W+:SLOTS_W] <= SLOTS_MAX);

      assume (op_slots_next[ctx*SLOTS_W+:SLOTS_W] >= SLOTS_MIN &&
              op_slots_next[ctx*SLOTS_W+:SLOTS_W] <= SLOTS_MAX);

      // the read cycles announced for the next cycle are the head op's, except for an op
      // dispatched into an empty queue, which gives notice or comes to a held context, and
      // they are those of the head op then, unless a grant or a flush changes it
      if (!op_soon[ctx] && !held[ctx])
        assume (op_slots_next[ctx*SLOTS_W+:SLOTS_W] == op_slots[ctx*SLOTS_W+:SLOTS_W]);
      if (!init_reg && !grant_reg[ctx] && !flush_reg[ctx] && !flush[ctx])
        assume (op_slots[ctx*SLOTS_W+:SLOTS_W] == slots_next_reg[ctx*SLOTS_W+:SLOTS_W]);

      // a head op keeps its read cycles until it is granted or flushed
      if (!init_reg && ready_reg[ctx] && !grant_reg[ctx] && !notice_reg[ctx] && !flush_reg[ctx] &&
          !flush[ctx])
        assume (op_slots[ctx*SLOTS_W+:SLOTS_W] == slots_reg[ctx*SLOTS_W+:SLOTS_W]);

      // notice of readiness d cycles ahead, one to five: at most one distance per cycle, and a
      // notice d cycles ahead is followed by one d - 1 cycles ahead, down to a notice one cycle
      // ahead, after which the op is ready unless a hold starts; a dispatch into an empty queue
      // gives notice one cycle ahead with no promise of readiness. Each exception comes once per
      // op, and once the op turned ready or a hold took its readiness, no notice comes until its
      // grant or flush. A flushed context gives no notice, a held one does.
      assume ((notice[ctx*5+:5] & (notice[ctx*5+:5] - 1'b1)) == 5'd0);
      if (flush[ctx]) assume (!noticing[ctx]);
      if (!init_reg && rst_n && spent_reg[ctx]) assume (!noticing[ctx]);
      if (!init_reg && rst_n && soon_reg[ctx] && !(push_token_reg[ctx] && !soon_promised_reg[ctx]))
        assume (!noticing[ctx]);
      if (!init_reg && rst_n && promise_reg[ctx*3+:3] != 3'd0 && !flush[ctx])
        assume (notice[ctx*5+:5] == 5'd1 << (promise_reg[ctx*3+:3] - 3'd1));
      if (!init_reg && rst_n && soon_lost[ctx] && !held[ctx])
        assume (push_token_reg[ctx] && !soon_promised_reg[ctx]);
      if (!init_reg && rst_n && soon_lost[ctx] && held[ctx])
        assume ((push_token_reg[ctx] && !soon_promised_reg[ctx]) || hold_token_reg[ctx]);

      // a notice comes only while the op is not ready, and a ready op stays ready until its
      // grant, its flush or a hold. A turn kept from the flush cycle on stands for the op until
      // it ends, and a dispatch into the empty queue may give its notice during that turn, once.
      if (!init_reg && rst_n && noticed_ready[ctx])
        assume (keep_open_reg[ctx] && push_token_reg[ctx] && !(grant[ctx] && !turn_empty));
      if (!init_reg && rst_n && live_reg && ready_reg[ctx] && !op_ready[ctx])
        assume (op_grant_reg[ctx] || flush_reg[ctx] || flush[ctx] || held[ctx] || held_reg[ctx] ||
                keep_open_reg[ctx] || noticed_ready_reg[ctx]);

      // a due op was the free pick and lost its first read cycle to converts twice
      if (op_due[ctx])
        assume (op_free[ctx] && !flush[ctx] && !held[ctx] && blocked_reg[2*ctx+:2] == 2'd2);
    end
  end

  // due history and notice tokens, per context; an empty turn takes no op
  always @* begin
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      notice[ctx*5+:5] = {op_ahead[ctx*4+:4], op_soon[ctx]};
      noticing[ctx] = notice[ctx*5+:5] != 5'd0;
      noticed_ready[ctx] = noticing[ctx] && op_ready[ctx];
      soon_lost[ctx] = soon_reg[ctx] && !op_ready[ctx] && !flush[ctx];
    end
  end

  always @(posedge clk) begin
    live_reg          <= rst_n;
    op_grant_reg      <= grant & ~held & {CTX_N{!turn_empty}};
    held_reg          <= held;
    noticed_ready_reg <= noticed_ready;
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      if (!rst_n) keep_open_reg[ctx] <= 1'b0;
      else if (flush[ctx]) keep_open_reg[ctx] <= op_ready[ctx];
      else if (noticed_ready[ctx] || (ready_reg[ctx] && !op_ready[ctx]) ||
               (grant[ctx] && !turn_empty))
        keep_open_reg[ctx] <= 1'b0;

      if (!rst_n || flush[ctx] || (grant[ctx] && !held[ctx] && !turn_empty)) begin
        blocked_reg[2*ctx+:2]  <= 2'd0;
        push_token_reg[ctx]    <= 1'b1;
        hold_token_reg[ctx]    <= 1'b1;
        spent_reg[ctx]         <= 1'b0;
        promise_reg[ctx*3+:3]  <= 3'd0;
        soon_promised_reg[ctx] <= 1'b0;
      end else begin
        if (free_grant[ctx] && op_free[ctx] && !op_eligible[ctx] && blocked_reg[2*ctx+:2] != 2'd2)
          blocked_reg[2*ctx+:2] <= blocked_reg[2*ctx+:2] + 2'd1;
        // the dispatch exception first, then a hold that takes the promised readiness
        if (soon_lost[ctx] && push_token_reg[ctx] && !soon_promised_reg[ctx])
          push_token_reg[ctx] <= 1'b0;
        else if (soon_lost[ctx]) hold_token_reg[ctx] <= 1'b0;
        else if (noticed_ready[ctx]) push_token_reg[ctx] <= 1'b0;
        spent_reg[ctx] <= spent_reg[ctx] || (soon_reg[ctx] && op_ready[ctx]) ||
            (soon_lost[ctx] && !(push_token_reg[ctx] && !soon_promised_reg[ctx]));
        // cycles to the readiness that a notice two to five cycles ahead promised
        promise_reg[ctx*3+:3] <= op_ahead[ctx*4] ? 3'd1 : op_ahead[ctx*4+1] ? 3'd2 :
            op_ahead[ctx*4+2] ? 3'd3 : op_ahead[ctx*4+3] ? 3'd4 : 3'd0;
        soon_promised_reg[ctx] <= promise_reg[ctx*3+:3] == 3'd1;
      end
    end
  end

  // grants
  a_grant_one :
  assert property (@(posedge clk) init_reg || !rst_n || (grant & (grant - 1'b1)) == '0);
  a_grant_free :
  assert property (@(posedge clk) init_reg || !rst_n || grant == '0 || slot_free);
  a_grant_eligible :
  assert property (@(posedge clk) init_reg || !rst_n || (grant & ~(op_eligible | op_due)) == '0);

  wire track_grant = grant[track_ctx_reg];

`ifdef W4211
  always @* assume (csr_weight == 16'h1124);
`endif
`ifdef WEQUAL
  always @* assume (csr_weight == {CTX_N{csr_weight[WEIGHT_W-1:0]}});
`endif
`ifdef WONE
  always @* assume (csr_weight == 16'h1111);
`endif

  // wait of the tracked op as its context's oldest entry
  reg [WAIT_W-1:0] oldest_wait_reg;
  wire track_oldest = op_oldest[track_ctx_reg];
  wire [SLOTS_W-1:0] oldest_slots = op_slots[track_ctx_reg*SLOTS_W+:SLOTS_W];

  always @(posedge clk) begin
    if (!rst_n || !track_oldest || track_grant || flush[track_ctx_reg]) begin
      oldest_wait_reg <= {WAIT_W{1'b0}};
    end else if (oldest_wait_reg != {WAIT_W{1'b1}}) begin
      oldest_wait_reg <= oldest_wait_reg + {{(WAIT_W - 1) {1'b0}}, 1'b1};
    end
  end

  // one op's virtual time, 1024 over the weight rounded to an integer
  function automatic [11:0] step_of;
    input [3:0] weight;
    begin
      case (weight)
        4'd1: step_of = 12'd1024;
        4'd2: step_of = 12'd512;
        4'd3: step_of = 12'd341;
        4'd4: step_of = 12'd256;
        4'd5: step_of = 12'd205;
        4'd6: step_of = 12'd171;
        4'd7: step_of = 12'd146;
        4'd8: step_of = 12'd128;
        4'd9: step_of = 12'd114;
        4'd10: step_of = 12'd102;
        4'd11: step_of = 12'd93;
        4'd12: step_of = 12'd85;
        4'd13: step_of = 12'd79;
        4'd14: step_of = 12'd73;
        4'd15: step_of = 12'd68;
        default: step_of = 12'd1024;
      endcase
    end
  endfunction

  // lead and urgency as the specification states them, from the ports: a grant adds the
  // step, and every grant lowers all leads, down to zero, by the smallest lead among the
  // contexts with a ready op. The urgent lead falls the same way, rises only at a grant that
  // issues an op, and is cleared at the context's flush.
  localparam LEAD_W = 12;
  localparam [3:0] URGENT_WAIT = 8;
  localparam [3:0] WAIT_MAX = 15;

  reg     [ LEAD_W-1:0] lead_ref_reg[0:CTX_N-1];
  reg     [ LEAD_W-1:0] urgent_lead_ref_reg[0:CTX_N-1];
  reg     [   LEAD_W:0] urgent_raised[0:CTX_N-1];
  reg     [        3:0] waited_reg  [0:CTX_N-1];
  reg     [ LEAD_W-1:0] step_ref    [0:CTX_N-1];
  reg     [ LEAD_W-1:0] advance;
  reg     [  CTX_N-1:0] urgent_ref;
  reg     [SLOTS_W-1:0] overrun;
  reg     [   LEAD_W:0] raised      [0:CTX_N-1];
  reg     [ LEAD_W-1:0] lead_ref_next[0:CTX_N-1];
  reg     [ LEAD_W-1:0] urgent_ref_next[0:CTX_N-1];
  integer               other;
  integer               third;

  always @* begin
    advance = {LEAD_W{1'b1}};
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      step_ref[ctx] = step_of(csr_weight[ctx*WEIGHT_W+:WEIGHT_W]);
      if (op_ready[ctx] && lead_ref_reg[ctx] < advance) advance = lead_ref_reg[ctx];
    end
    if (grant == {CTX_N{1'b0}} || op_ready == {CTX_N{1'b0}}) advance = {LEAD_W{1'b0}};
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      overrun = {SLOTS_W{1'b0}};
      for (other = 0; other < CTX_N; other = other + 1) begin
        if (other != ctx && op_slots[other*SLOTS_W+:SLOTS_W] - SLOTS_MIN > overrun)
          overrun = op_slots[other*SLOTS_W+:SLOTS_W] - SLOTS_MIN;
      end
      urgent_ref[ctx] = op_eligible[ctx] && op_oldest[ctx] &&
          urgent_lead_ref_reg[ctx] < step_ref[ctx] &&
          {1'b0, waited_reg[ctx]} + {2'b00, op_slots[ctx*SLOTS_W+:SLOTS_W] - SLOTS_MIN} +
          {2'b00, overrun} >= {1'b0, URGENT_WAIT};
    end
  end

  assign hold_allowed = !busy_oldest_reg && !slot_oldest &&
      (op_near & ~({{(CTX_N - 1) {1'b0}}, 1'b1} << busy_ctx_reg)) == {CTX_N{1'b0}};

  always @* begin
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      raised[ctx] = {1'b0, (lead_ref_reg[ctx] > advance) ? lead_ref_reg[ctx] - advance : {LEAD_W{1'b0}}} +
          (grant[ctx] ? {1'b0, step_ref[ctx]} : {(LEAD_W + 1) {1'b0}});
      urgent_raised[ctx] = {1'b0, (urgent_lead_ref_reg[ctx] > advance) ?
          urgent_lead_ref_reg[ctx] - advance : {LEAD_W{1'b0}}} +
          ((grant[ctx] && !held[ctx] && !turn_empty) ? {1'b0, step_ref[ctx]} : {(LEAD_W + 1) {1'b0}});
      lead_ref_next[ctx] = raised[ctx][LEAD_W] ? {LEAD_W{1'b1}} : raised[ctx][LEAD_W-1:0];
      if (flush[ctx]) urgent_ref_next[ctx] = {LEAD_W{1'b0}};
      else if (urgent_raised[ctx][LEAD_W]) urgent_ref_next[ctx] = {LEAD_W{1'b1}};
      else urgent_ref_next[ctx] = urgent_raised[ctx][LEAD_W-1:0];
    end
  end

  always @(posedge clk) begin
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      if (!rst_n) begin
        lead_ref_reg[ctx] <= {LEAD_W{1'b0}};
        urgent_lead_ref_reg[ctx] <= {LEAD_W{1'b0}};
      end else begin
        lead_ref_reg[ctx] <= lead_ref_next[ctx];
        urgent_lead_ref_reg[ctx] <= urgent_ref_next[ctx];
      end
      if (!rst_n || flush[ctx] || grant[ctx] || !op_oldest[ctx]) begin
        waited_reg[ctx] <= 4'd0;
      end else if (waited_reg[ctx] != WAIT_MAX) begin
        waited_reg[ctx] <= waited_reg[ctx] + 4'd1;
      end
    end
  end

  // allowance as the specification states it: the weight every cycle, less two weight sums
  // per grant, between four ops owed and one op in hand
  localparam ALLOW_W = 11;
  localparam SUM_W = 7;

  reg signed [ALLOW_W-1:0] allow_ref_reg[0:CTX_N-1];
  reg signed [ALLOW_W-1:0] allow_sum    [0:CTX_N-1];
  reg signed [ALLOW_W-1:0] price_ref;
  reg        [  SUM_W-1:0] weight_total;
  reg        [  CTX_N-1:0] rate_ref;

  always @* begin
    weight_total = {SUM_W{1'b0}};
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      weight_total = weight_total + {{(SUM_W - WEIGHT_W) {1'b0}}, csr_weight[ctx*WEIGHT_W+:WEIGHT_W]};
    end
    price_ref = $signed({{(ALLOW_W - SUM_W - 1) {1'b0}}, weight_total, 1'b0});
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      rate_ref[ctx] = allow_ref_reg[ctx] > 0;
      allow_sum[ctx] = allow_ref_reg[ctx] +
          $signed({{(ALLOW_W - WEIGHT_W) {1'b0}}, csr_weight[ctx*WEIGHT_W+:WEIGHT_W]}) -
          (grant[ctx] ? price_ref : {ALLOW_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      if (!rst_n) begin
        allow_ref_reg[ctx] <= {ALLOW_W{1'b0}};
      end else if (allow_sum[ctx] > price_ref) begin
        allow_ref_reg[ctx] <= price_ref;
      end else if (allow_sum[ctx] < -(price_ref <<< 2)) begin
        allow_ref_reg[ctx] <= -(price_ref <<< 2);
      end else begin
        allow_ref_reg[ctx] <= allow_sum[ctx];
      end
    end
  end

  // the arbiter's own state against the reference and the harness, which induction needs:
  // leads, allowances and waits as documented, the slot within its read cycles, and the
  // ready order of the waiting contexts a strict total order. The reference task proves these,
  // and the oldest-entry tasks take them as given, because their base case stalls when it also
  // has to show two differently built lead updates equal.
`ifdef REFERENCE_HELD
  `define JV_STATE assume
`else
  `define JV_STATE assert
`endif
  always @* begin
    if (!init_reg) begin
      for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
        `JV_STATE(lead_ref_reg[ctx] == u_arb.lead_reg[ctx]);
        `JV_STATE(urgent_lead_ref_reg[ctx] == u_arb.urgent_lead_reg[ctx]);
        `JV_STATE(urgent_lead_ref_reg[ctx] <= lead_ref_reg[ctx]);
        `JV_STATE(allow_ref_reg[ctx] == u_arb.allow_reg[ctx]);
        `JV_STATE(allow_ref_reg[ctx] <= price_ref && allow_ref_reg[ctx] >= -(price_ref <<< 2));
        `JV_STATE(waited_reg[ctx] == u_arb.wait_reg[ctx]);
        `JV_STATE(blocked_reg[2*ctx+:2] != 2'd3);
      end
      if (busy_reg)
        `JV_STATE(
            busy_left_reg >= 3'd1 && busy_left_reg <= SLOTS_MAX - 1 &&
                   busy_stall_reg <= STALL_LIMIT && (!busy_empty_reg || busy_stall_reg == 2'd0));
      for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
        for (other = 0; other < CTX_N; other = other + 1) begin
          if (ctx != other && u_arb.waiting_reg[ctx] && u_arb.waiting_reg[other])
            `JV_STATE(u_arb.ahead_reg[ctx*CTX_N+other] != u_arb.ahead_reg[other*CTX_N+ctx]);
          for (third = 0; third < CTX_N; third = third + 1) begin
            if (ctx != other && other != third && ctx != third && u_arb.waiting_reg[ctx] &&
                u_arb.waiting_reg[other] && u_arb.waiting_reg[third] &&
                u_arb.ahead_reg[ctx*CTX_N+other] && u_arb.ahead_reg[other*CTX_N+third])
              `JV_STATE(u_arb.ahead_reg[ctx*CTX_N+third]);
          end
        end
      end
    end
  end
  `undef JV_STATE

`ifdef OLDEST
  // the wait that the trap-latency bound leaves an op of k read cycles, 12 - k
  wire [WAIT_W-1:0] oldest_bound = `OLDEST + SLOTS_MIN - oldest_slots;

  // the conditions under which the specification gives the wait: from the cycle it becomes
  // oldest until its select, the op is eligible, its context is less than a whole step ahead
  // by its urgent lead, and no other context has a due or urgent op
  reg                oldest_reg;
  reg  [SLOTS_W-1:0] oldest_slots_reg;

  always @(posedge clk) begin
    oldest_reg       <= rst_n && track_oldest && !track_grant && !flush[track_ctx_reg];
    oldest_slots_reg <= oldest_slots;
  end

  // the oldest entry is the head op until its grant, so its read cycles stay as they were
  always @* begin
    if (!init_reg && rst_n && track_oldest) begin
      if (oldest_reg) assume (oldest_slots == oldest_slots_reg);
      assume (op_eligible[track_ctx_reg] && !held[track_ctx_reg] && !flush[track_ctx_reg]);
      assume (urgent_lead_ref_reg[track_ctx_reg] < step_ref[track_ctx_reg]);
      for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
        if (ctx[CTX_W-1:0] != track_ctx_reg) assume (!op_due[ctx] && !urgent_ref[ctx]);
      end
    end
  end

  a_oldest_wait :
  assert property (@(posedge clk) init_reg || !rst_n || !track_oldest ||
                   oldest_wait_reg <= oldest_bound);

  // reachability: a grant at the longest wait allowed, an urgent grant, and a grant after
  // another context's op held the slot
  c_grant_longest :
  cover property (@(posedge clk) !init_reg && rst_n && track_grant &&
                  oldest_wait_reg == oldest_bound);
  c_grant_urgent :
  cover property (@(posedge clk) !init_reg && rst_n && track_grant && urgent_ref[track_ctx_reg]);
  c_grant_behind_long_op :
  cover property (@(posedge clk) !init_reg && rst_n && track_grant && oldest_wait_reg >= 6 &&
                  busy_ctx_reg != track_ctx_reg);
`endif

`ifdef PROGRESS
  // a held context's head op is not its oldest entry, because an older op of the context is
  // in flight or trapping, and a turn kept with no head op has none, so an op that is or has
  // waited as its oldest entry never gets an empty turn outside its flush cycle
  always @* begin
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      if (!init_reg && rst_n && (op_oldest[ctx] || waited_reg[ctx] != 4'd0))
        assume (!held[ctx] && !(turn_empty && grant[ctx] && !flush[ctx]));
    end
  end

  // a notice d cycles ahead from a context that goes first by rate or lead in that cycle
  // withholds the tracked op when d is less than the op's read cycles, unless it is its
  // context's oldest entry and its context is a whole step ahead; the allowances are taken as
  // they grow without a grant up to then, and the leads as they are
  wire [CTX_W-1:0] track = track_ctx_reg;
  wire [SLOTS_W-1:0] track_slots = op_slots[track*SLOTS_W+:SLOTS_W];
  reg withheld_ref;
  reg signed [ALLOW_W:0] allow_other;
  reg signed [ALLOW_W:0] allow_track;
  reg rate_other;
  reg rate_track;
  integer distance;

  always @* begin
    withheld_ref = 1'b0;
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      allow_other = {allow_ref_reg[ctx][ALLOW_W-1], allow_ref_reg[ctx]};
      allow_track = {allow_ref_reg[track][ALLOW_W-1], allow_ref_reg[track]};
      for (distance = 1; distance <= 5; distance = distance + 1) begin
        allow_other = allow_other + $signed({{(ALLOW_W + 1 - WEIGHT_W) {1'b0}},
                                             csr_weight[ctx*WEIGHT_W+:WEIGHT_W]});
        allow_track = allow_track + $signed({{(ALLOW_W + 1 - WEIGHT_W) {1'b0}},
                                             csr_weight[track*WEIGHT_W+:WEIGHT_W]});
        rate_other = allow_other > 0;
        rate_track = allow_track > 0;
        if (ctx[CTX_W-1:0] != track && notice[ctx*5+distance-1] &&
            {1'b0, track_slots} > distance[SLOTS_W:0] &&
            !(op_oldest[track] && urgent_lead_ref_reg[track] >= step_ref[track]) &&
            ((rate_other && !rate_track) ||
             (rate_other == rate_track && lead_ref_reg[ctx] < lead_ref_reg[track])))
          withheld_ref = 1'b1;
      end
    end
  end

  // the bound: cycles for the allowance to climb from the floor above zero, a grant in flight
  // and the due counts of the others when it does, and per other context 24 cycles for each
  // grant it may take while it is less than a step ahead of the tracked context in lead, and
  // for each op it may issue while less than a step ahead by its urgent lead
  localparam BUDGET_W = 16;
  localparam [BUDGET_W-1:0] GRANT_COST = 24;
  localparam [BUDGET_W-1:0] DUE_COST = 8;
  localparam [BUDGET_W-1:0] ENTRY_COST = 63;
  localparam [BUDGET_W-1:0] WITHHELD_COST = 24;
  localparam [BUDGET_W-1:0] QUIET_GRANT_COST = 168;
  localparam [BUDGET_W-1:0] BUDGET_MAX = 16'h3fff;

  function automatic [BUDGET_W-1:0] grants_most;
    input [LEAD_W-1:0] step;
    begin
      case (step)
        12'd256: grants_most = 17;
        12'd512: grants_most = 9;
        default: grants_most = 5;
      endcase
    end
  endfunction

  function automatic [3:0] step_shift;
    input [LEAD_W-1:0] step;
    begin
      case (step)
        12'd256: step_shift = 8;
        12'd512: step_shift = 9;
        default: step_shift = 10;
      endcase
    end
  endfunction

  // the grants of each other context that the wait still pays for, counted by the harness:
  // those taken while it is less than a step ahead of the tracked context by lead, those
  // while it is less than a step ahead by urgent lead, and one for a place ahead in the
  // ready order
  localparam COUNT_W = 5;
  reg [COUNT_W-1:0] lead_count_reg  [0:CTX_N-1];
  reg [COUNT_W-1:0] urgent_count_reg[0:CTX_N-1];
  reg [  CTX_N-1:0] order_count_reg;

  reg [BUDGET_W-1:0] bound;
  reg [BUDGET_W-1:0] cost_left;
  reg [BUDGET_W-1:0] climb;
  reg [BUDGET_W-1:0] grants_left;
  reg [BUDGET_W-1:0] dues_left;
  reg [BUDGET_W-1:0] slot_left;
  reg [ALLOW_W:0] owed;
  wire [WEIGHT_W-1:0] track_weight = csr_weight[track*WEIGHT_W+:WEIGHT_W];

  always @* begin
    owed = {1'b0, $signed({{(ALLOW_W - WEIGHT_W) {1'b0}}, track_weight}) - allow_ref_reg[track]};
    climb = {
      {(BUDGET_W - ALLOW_W - 1) {1'b0}},
      owed >> (track_weight == 4'd4 ? 2 : track_weight == 4'd2 ? 1 : 0)
    };
    bound = {{(BUDGET_W - ALLOW_W - 1) {1'b0}},
             ({1'b0, weight_total, 3'b000} + {{(ALLOW_W - WEIGHT_W + 1) {1'b0}}, track_weight}) >>
             (track_weight == 4'd4 ? 2 : track_weight == 4'd2 ? 1 : 0)} + ENTRY_COST;
    grants_left = {BUDGET_W{1'b0}};
    dues_left = {BUDGET_W{1'b0}};
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      if (ctx[CTX_W-1:0] != track) begin
        bound = bound + GRANT_COST * (2 * grants_most(step_ref[ctx]) + 1'b1);
        grants_left = grants_left + {{(BUDGET_W - COUNT_W) {1'b0}}, lead_count_reg[ctx]} +
            {{(BUDGET_W - COUNT_W) {1'b0}}, urgent_count_reg[ctx]} +
            {{(BUDGET_W - 1) {1'b0}}, order_count_reg[ctx]};
        dues_left = dues_left + {{(BUDGET_W - 2) {1'b0}}, blocked_reg[2*ctx+:2]};
      end
    end
    if (!busy_reg) slot_left = {BUDGET_W{1'b0}};
    else if (busy_empty_reg) slot_left = {{(BUDGET_W - SLOTS_W) {1'b0}}, busy_left_reg};
    else
      slot_left = 3 * {{(BUDGET_W - SLOTS_W) {1'b0}}, busy_left_reg} -
          {{(BUDGET_W - 2) {1'b0}}, busy_stall_reg};
    if (rate_ref[track]) cost_left = slot_left + GRANT_COST * grants_left + DUE_COST * dues_left;
    else cost_left = climb + ENTRY_COST + GRANT_COST * grants_left;
  end

  // a flush of another context clears its urgent lead, which reopens its urgent ops, and it
  // may take a turn in that cycle
  reg [BUDGET_W-1:0] reopen_credit;
  reg [BUDGET_W-1:0] quiet_reopen_credit;

  always @* begin
    reopen_credit = {BUDGET_W{1'b0}};
    quiet_reopen_credit = {BUDGET_W{1'b0}};
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      if (ctx[CTX_W-1:0] != track && flush[ctx]) begin
        reopen_credit = reopen_credit + GRANT_COST * (grants_most(step_ref[ctx]) + 1'b1);
        quiet_reopen_credit = quiet_reopen_credit +
            QUIET_GRANT_COST * (grants_most(step_ref[ctx]) + 1'b1);
      end
    end
  end

  // the tracked op waits while it stays eligible and its context is not flushed; each cycle
  // spends one of the budget, each cycle withheld with the slot free, once the tracked
  // context is within its rate, adds back its cost, and so does each flush of another context
  wire track_on = !init_reg && rst_n && op_eligible[track] && !flush[track];
  reg signed [BUDGET_W:0] budget_reg;
  reg signed [BUDGET_W+1:0] budget_sum;
  reg [BUDGET_W-1:0] track_wait_reg;
  reg climb_reg;

  always @* begin
    budget_sum = budget_reg - 1 + $signed({2'b00, reopen_credit}) +
        ((slot_free && withheld_ref && rate_ref[track]) ?
         $signed({2'b00, WITHHELD_COST}) : $signed({(BUDGET_W + 2) {1'b0}}));
  end

  always @(posedge clk) begin
    if (!rst_n || !track_on || track_grant) begin
      budget_reg     <= $signed({1'b0, bound});
      track_wait_reg <= {BUDGET_W{1'b0}};
      climb_reg      <= !rate_ref[track];
    end else begin
      budget_reg <= budget_sum > $signed({2'b00, BUDGET_MAX}) ?
          $signed({1'b0, BUDGET_MAX}) : budget_sum[BUDGET_W:0];
      track_wait_reg <= track_wait_reg + (track_wait_reg != BUDGET_MAX);
    end
  end

  // each count covers its lead: with n grants counted, the context's lead (or urgent lead)
  // plus n steps is at least a step above the tracked context's lead. A grant of the context
  // uses up a count whose relation still holds after it and its place in the ready order, and
  // its flush renews its urgent count, which the reopen credit pays for. The counts start at
  // the largest figures of the bound, and so the potential only needs linear relations of
  // the leads.
  localparam SPAN_W = LEAD_W + 6;
  reg signed [SPAN_W-1:0] lead_span       [0:CTX_N-1];
  reg signed [SPAN_W-1:0] urgent_span     [0:CTX_N-1];
  reg signed [SPAN_W-1:0] lead_span_used  [0:CTX_N-1];
  reg signed [SPAN_W-1:0] urgent_span_used[0:CTX_N-1];

  function automatic signed [SPAN_W-1:0] span;
    input [LEAD_W-1:0] lead;
    input [LEAD_W-1:0] track_lead;
    input [COUNT_W-1:0] count;
    input [LEAD_W-1:0] step;
    begin
      span = $signed({{(SPAN_W - LEAD_W) {1'b0}}, lead}) -
          $signed({{(SPAN_W - LEAD_W) {1'b0}}, track_lead}) +
          $signed({{(SPAN_W - COUNT_W) {1'b0}}, count} << step_shift(step)) -
          $signed({{(SPAN_W - LEAD_W) {1'b0}}, step});
    end
  endfunction

  always @* begin
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      lead_span[ctx] = span(lead_ref_reg[ctx], lead_ref_reg[track], lead_count_reg[ctx],
                            step_ref[ctx]);
      urgent_span[ctx] = span(urgent_lead_ref_reg[ctx], lead_ref_reg[track],
                              urgent_count_reg[ctx], step_ref[ctx]);
      lead_span_used[ctx] = span(lead_ref_next[ctx], lead_ref_next[track],
                                 lead_count_reg[ctx] - 1'b1, step_ref[ctx]);
      urgent_span_used[ctx] = span(urgent_ref_next[ctx], lead_ref_next[track],
                                   urgent_count_reg[ctx] - 1'b1, step_ref[ctx]);
    end
  end

  always @(posedge clk) begin
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      if (!rst_n || !track_on || track_grant) begin
        lead_count_reg[ctx]   <= grants_most(step_ref[ctx]);
        urgent_count_reg[ctx] <= grants_most(step_ref[ctx]);
        order_count_reg[ctx]  <= 1'b1;
      end else begin
        if (grant[ctx] && lead_count_reg[ctx] != 0 && lead_span_used[ctx] >= 0)
          lead_count_reg[ctx] <= lead_count_reg[ctx] - 1'b1;
        if (flush[ctx]) urgent_count_reg[ctx] <= grants_most(step_ref[ctx]);
        else if (grant[ctx] && urgent_count_reg[ctx] != 0 && urgent_span_used[ctx] >= 0)
          urgent_count_reg[ctx] <= urgent_count_reg[ctx] - 1'b1;
        if (grant[ctx]) order_count_reg[ctx] <= 1'b0;
      end
    end
  end

  // the tracked op waits in the ready order from its second cycle, where a context behind it
  // never moves ahead
  always @* begin
    if (!init_reg) assert (track_wait_reg <= BUDGET_MAX);
    if (track_on) begin
      if (track_wait_reg != 0) assert (u_arb.waiting_reg[track]);
      for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
        if (ctx[CTX_W-1:0] != track) begin
          assert (lead_span[ctx] >= 0 && urgent_span[ctx] >= 0);
          assert (lead_count_reg[ctx] <= grants_most(step_ref[ctx]) &&
                  urgent_count_reg[ctx] <= grants_most(step_ref[ctx]));
          if (u_arb.ahead[ctx*CTX_N+track] || track_wait_reg == 0) assert (order_count_reg[ctx]);
        end
      end
    end
  end

  a_progress :
  assert property (@(posedge clk) !track_on || budget_reg >= 0);

  // the argument: the cycles still owed never exceed the budget left
  always @* begin
    if (track_on) assert ($signed({1'b0, cost_left}) <= budget_reg);
  end

  // notices since the context's last grant of an op, flush or hold start, the notice of such
  // a cycle counted in the new run, at most six: a dispatch notice without readiness, then one
  // in each of the five cycles at most before the op is ready, and none after
  localparam [2:0] NOTICE_MOST = 3'd6;
  localparam [BUDGET_W-1:0] NOTICE_COST = 24;
  localparam [BUDGET_W-1:0] RENEW_COST = 144;
  localparam [BUDGET_W-1:0] QUIET_ENTRY_COST = 495;

  reg [2:0] notices_reg[0:CTX_N-1];
  reg [2:0] notices_open[0:CTX_N-1];
  reg [CTX_N-1:0] renewed;

  // the notices a context can still give before its next renewal: none once its op turned
  // ready or lost its readiness to a hold, the rest of a promise's countdown, five after a
  // notice one cycle ahead that may still be the dispatch exception, and five more or, with
  // the dispatch exception unused, six
  always @* begin
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      if (spent_reg[ctx]) notices_open[ctx] = 3'd0;
      else if (promise_reg[ctx*3+:3] != 3'd0) notices_open[ctx] = promise_reg[ctx*3+:3];
      else if (soon_reg[ctx])
        notices_open[ctx] = (push_token_reg[ctx] && !soon_promised_reg[ctx]) ? 3'd5 : 3'd0;
      else notices_open[ctx] = push_token_reg[ctx] ? 3'd6 : 3'd5;
    end
  end

  always @* begin
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      renewed[ctx] = flush[ctx] || (grant[ctx] && !held[ctx] && !turn_empty) ||
          (held[ctx] && !held_reg[ctx]);
      if (!init_reg && rst_n && live_reg) begin
        assert ({1'b0, notices_reg[ctx]} + {1'b0, notices_open[ctx]} <= {1'b0, NOTICE_MOST});
        if (keep_open_reg[ctx]) assert (ready_reg[ctx] && notices_reg[ctx] == 3'd0);
      end
      if (!init_reg && rst_n)
        assert ({1'b0, renewed[ctx] ? 3'd0 : notices_reg[ctx]} + {3'b000, noticing[ctx]} <=
                {1'b0, NOTICE_MOST});
    end
  end

  always @(posedge clk) begin
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      if (!rst_n) notices_reg[ctx] <= 3'd0;
      else if (renewed[ctx]) notices_reg[ctx] <= {2'b00, noticing[ctx]};
      else notices_reg[ctx] <= notices_reg[ctx] + {2'b00, noticing[ctx]};
    end
  end

  // the closed bound: the same terms, each grant also charged the notices its context may give
  // after it, and the notices still open to the others whose lead is below the tracked
  // context's, with no credit for withheld cycles; a flush or hold start of another context
  // renews its notices and adds their cost
  reg [BUDGET_W-1:0] quiet_bound;
  reg [BUDGET_W-1:0] quiet_cost_left;
  reg [BUDGET_W-1:0] notices_left;
  reg [BUDGET_W-1:0] renew_credit;

  always @* begin
    quiet_bound  = bound - ENTRY_COST + QUIET_ENTRY_COST;
    notices_left = {BUDGET_W{1'b0}};
    renew_credit = {BUDGET_W{1'b0}};
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      if (ctx[CTX_W-1:0] != track) begin
        quiet_bound = quiet_bound +
            (QUIET_GRANT_COST - GRANT_COST) * (2 * grants_most(step_ref[ctx]) + 1'b1);
        if (lead_ref_reg[ctx] < lead_ref_reg[track])
          notices_left = notices_left + {{(BUDGET_W - 3) {1'b0}}, NOTICE_MOST - notices_reg[ctx]};
        if (flush[ctx] || (held[ctx] && !held_reg[ctx])) renew_credit = renew_credit + RENEW_COST;
      end
    end
    if (rate_ref[track])
      quiet_cost_left = slot_left + QUIET_GRANT_COST * grants_left + DUE_COST * dues_left +
          NOTICE_COST * notices_left;
    else quiet_cost_left = climb + QUIET_ENTRY_COST + QUIET_GRANT_COST * grants_left;
  end

  reg signed [BUDGET_W:0] quiet_budget_reg;
  reg signed [BUDGET_W+1:0] quiet_sum;

  always @* begin
    quiet_sum = quiet_budget_reg - 1 + $signed({2'b00, quiet_reopen_credit}) +
        (rate_ref[track] ? $signed({2'b00, renew_credit}) : $signed({(BUDGET_W + 2) {1'b0}}));
  end

  always @(posedge clk) begin
    if (!rst_n || !track_on || track_grant) begin
      quiet_budget_reg <= $signed({1'b0, quiet_bound});
    end else begin
      quiet_budget_reg <= quiet_sum > $signed({2'b00, BUDGET_MAX}) ?
          $signed({1'b0, BUDGET_MAX}) : quiet_sum[BUDGET_W:0];
    end
  end

  a_progress_quiet :
  assert property (@(posedge clk) !track_on || quiet_budget_reg >= 0);

  always @* begin
    if (track_on) assert ($signed({1'b0, quiet_cost_left}) <= quiet_budget_reg);
  end

  // reachability: a grant after a long wait, a withheld cycle with the slot free, a flush or
  // hold start of another context during a wait, and a grant that waited out the allowance
  c_progress_long :
  cover property (@(posedge clk) track_on && track_grant && track_wait_reg >= 12);
  c_progress_withheld :
  cover property (@(posedge clk) track_on && slot_free && withheld_ref && rate_ref[track] &&
                  !track_grant);
  c_progress_renewed :
  cover property (@(posedge clk) track_on && rate_ref[track] && renew_credit != 0 && !track_grant);
  c_progress_climb :
  cover property (@(posedge clk) track_on && track_grant && track_wait_reg >= 2 && climb_reg);
`endif

endmodule
