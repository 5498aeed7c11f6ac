`include "jv_defs.vh"

module jv_sched_fma_arb (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [             `JV_CTX_N-1:0] flush,
    input  wire [`JV_CTX_N*`JV_WEIGHT_W-1:0] csr_weight,
    input  wire                              slot_free,
    input  wire [             `JV_CTX_N-1:0] op_ready,
    input  wire [             `JV_CTX_N-1:0] op_eligible,
    input  wire [             `JV_CTX_N-1:0] op_oldest,
    input  wire [           3*`JV_CTX_N-1:0] op_slots,
    input  wire [           3*`JV_CTX_N-1:0] op_slots_next,
    input  wire [             `JV_CTX_N-1:0] op_soon,
    input  wire [           4*`JV_CTX_N-1:0] op_ahead,
    input  wire [             `JV_CTX_N-1:0] op_free,
    input  wire [             `JV_CTX_N-1:0] op_due,
    input  wire [             `JV_CTX_N-1:0] empty_turn,
    output wire [             `JV_CTX_N-1:0] op_urgent,
    output wire [             `JV_CTX_N-1:0] op_urgent_first,
    output wire [             `JV_CTX_N-1:0] op_near,
    output reg  [             `JV_CTX_N-1:0] grant,
    output reg  [             `JV_CTX_N-1:0] free_grant
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam WEIGHT_W = `JV_WEIGHT_W;
  localparam SLOTS_W = 3;
  localparam LEAD_W = 12;
  localparam PRICE_W = WEIGHT_W + CTX_W + 1;
  localparam ALLOW_W = PRICE_W + 4;
  localparam WAIT_W = 4;
  localparam [WAIT_W-1:0] URGENT_WAIT = 8;
  localparam [WAIT_W-1:0] WAIT_MAX = {WAIT_W{1'b1}};
  localparam [WAIT_W-1:0] NEAR_WAIT = 3;
  localparam [WAIT_W-1:0] SOON_WAIT = 1;
  localparam [SLOTS_W-1:0] TURN_SLOTS = 2;
  localparam [WAIT_W-1:0] LATE_WAIT = 12 - TURN_SLOTS;
  localparam [SLOTS_W-1:0] OVERRUN_MAX = 4;

  // virtual time of one op, 1024 over the weight
  function automatic [LEAD_W-1:0] op_step;
    input [WEIGHT_W-1:0] weight;
    begin
      case (weight)
        4'd2: op_step = 12'd512;
        4'd3: op_step = 12'd341;
        4'd4: op_step = 12'd256;
        4'd5: op_step = 12'd205;
        4'd6: op_step = 12'd171;
        4'd7: op_step = 12'd146;
        4'd8: op_step = 12'd128;
        4'd9: op_step = 12'd114;
        4'd10: op_step = 12'd102;
        4'd11: op_step = 12'd93;
        4'd12: op_step = 12'd85;
        4'd13: op_step = 12'd79;
        4'd14: op_step = 12'd73;
        4'd15: op_step = 12'd68;
        default: op_step = 12'd1024;
      endcase
    end
  endfunction

  // lead of each context's finish time over the system virtual time
  reg        [ LEAD_W-1:0] lead_reg        [0:CTX_N-1];
  reg        [ LEAD_W-1:0] lead_next       [0:CTX_N-1];
  reg        [ LEAD_W-1:0] step            [0:CTX_N-1];

  // lead seen by the urgent rule, raised only by ops that issue and cleared at the flush
  reg        [ LEAD_W-1:0] urgent_lead_reg [0:CTX_N-1];
  reg        [ LEAD_W-1:0] urgent_lead_next[0:CTX_N-1];

  // allowance at the reserved rate, which a context earns at its weight every cycle and pays
  // at two weight sums per op
  reg signed [ALLOW_W-1:0] allow_reg       [0:CTX_N-1];
  reg signed [ALLOW_W-1:0] allow_next      [0:CTX_N-1];
  reg signed [ALLOW_W-1:0] earned          [0:CTX_N-1];
  reg signed [ALLOW_W-1:0] op_price;
  reg signed [ALLOW_W-1:0] allow_floor;
  reg        [PRICE_W-1:0] weight_sum;
  reg        [  CTX_N-1:0] in_rate;

  reg        [ WAIT_W-1:0] wait_reg        [0:CTX_N-1];
  reg        [ WAIT_W-1:0] wait_next       [0:CTX_N-1];
  reg        [  CTX_W-1:0] pointer_reg;
  reg        [  CTX_W-1:0] pointer_next;

  integer                  weighed;

  always @* begin
    weight_sum = {PRICE_W{1'b0}};
    for (weighed = 0; weighed < CTX_N; weighed = weighed + 1) begin
      step[weighed] = op_step(csr_weight[weighed*WEIGHT_W+:WEIGHT_W]);
      earned[weighed] =
          $signed({{(ALLOW_W - WEIGHT_W) {1'b0}}, csr_weight[weighed*WEIGHT_W+:WEIGHT_W]});
      weight_sum = weight_sum + {{(PRICE_W - WEIGHT_W) {1'b0}}, csr_weight[weighed*WEIGHT_W+:WEIGHT_W]};
      in_rate[weighed] = allow_reg[weighed] > 0;
    end
    op_price    = $signed({{(ALLOW_W - PRICE_W - 1) {1'b0}}, weight_sum, 1'b0});
    allow_floor = -(op_price <<< 2);
  end

  // within its rate one to five cycles ahead if nothing is granted before, the allowance growing
  // by the weight every cycle; the cap is above zero, so it never changes the test
  localparam NOTICE_N = 5;
  reg signed [       ALLOW_W-1:0] allow_ahead;
  reg        [CTX_N*NOTICE_N-1:0] rate_ahead;
  integer                         projected;
  integer                         cycles;

  always @* begin
    for (projected = 0; projected < CTX_N; projected = projected + 1) begin
      allow_ahead = allow_reg[projected];
      for (cycles = 0; cycles < NOTICE_N; cycles = cycles + 1) begin
        allow_ahead = allow_ahead + earned[projected];
        rate_ahead[projected*NOTICE_N+cycles] = allow_ahead > 0;
      end
    end
  end

  // order of the contexts with a ready op: a context keeps its place while its op stays ready,
  // a newly ready op goes behind the others, and ops that become ready together go in
  // round-robin order from the pointer
  reg     [               CTX_N-1:0] waiting_reg;
  reg     [         CTX_N*CTX_N-1:0] ahead_reg;
  reg     [         CTX_N*CTX_N-1:0] ahead;
  reg     [               CTX_W-1:0] rank_first;
  reg     [               CTX_W-1:0] rank_second;

  // priority: a context within its rate first, then the one further behind in virtual time,
  // then the ready order
  reg     [         CTX_N*CTX_N-1:0] behind;
  reg     [         CTX_N*CTX_N-1:0] precedes;
  reg     [CTX_N*CTX_N*NOTICE_N-1:0] first_ahead;
  reg     [            NOTICE_N-1:0] rate_first;
  reg     [            NOTICE_N-1:0] rate_second;
  integer                            first;
  integer                            second;

  always @* begin
    for (first = 0; first < CTX_N; first = first + 1) begin
      for (second = 0; second < CTX_N; second = second + 1) begin
        rank_first  = first[CTX_W-1:0] - pointer_reg;
        rank_second = second[CTX_W-1:0] - pointer_reg;
        if (waiting_reg[first] && waiting_reg[second]) begin
          ahead[first*CTX_N+second] = ahead_reg[first*CTX_N+second];
        end else if (waiting_reg[first] != waiting_reg[second]) begin
          ahead[first*CTX_N+second] = waiting_reg[first];
        end else begin
          ahead[first*CTX_N+second] = rank_first < rank_second;
        end

        behind[first*CTX_N+second] = (in_rate[first] & ~in_rate[second]) |
                                  ((in_rate[first] == in_rate[second]) &
                                   (lead_reg[first] < lead_reg[second]));
        precedes[first*CTX_N+second] = behind[first*CTX_N+second] |
                                    ((in_rate[first] == in_rate[second]) &
                                     (lead_reg[first] == lead_reg[second]) &
                                     ahead[first*CTX_N+second]);

        // the same order by rate and lead in each cycle in which a notice says first turns ready
        rate_first = rate_ahead[first*NOTICE_N+:NOTICE_N];
        rate_second = rate_ahead[second*NOTICE_N+:NOTICE_N];
        first_ahead[(first*CTX_N+second)*NOTICE_N+:NOTICE_N] = (rate_first & ~rate_second) |
            (~(rate_first ^ rate_second) & {NOTICE_N{lead_reg[first] < lead_reg[second]}});
      end
    end
  end

  reg     [  CTX_N-1:0] step_ahead;
  reg     [  CTX_N-1:0] urgent_wait;
  reg     [SLOTS_W-1:0] overrun;
  reg     [SLOTS_W-1:0] overrun_next;
  reg     [SLOTS_W-1:0] own_overrun;
  reg     [SLOTS_W-1:0] own_overrun_soon;
  reg     [   WAIT_W:0] own_wait;
  reg     [   WAIT_W:0] own_wait_soon;
  integer               waited;
  integer               others;

  // urgent and near flags
  // a context a whole op ahead is never urgent, so that it waits for the others. the flags feed
  // the convert pick, so they are registered from the next cycle's head ops, and an op with six
  // read cycles is near urgent from its second cycle as the oldest entry.
  reg     [  CTX_N-1:0] urgent_soon;
  reg     [  CTX_N-1:0] near_soon;
  reg     [  CTX_N-1:0] late;
  reg     [  CTX_N-1:0] urgent_reg;
  reg     [  CTX_N-1:0] near_reg;

  always @* begin
    for (waited = 0; waited < CTX_N; waited = waited + 1) begin
      overrun = {SLOTS_W{1'b0}};
      overrun_next = {SLOTS_W{1'b0}};
      for (others = 0; others < CTX_N; others = others + 1) begin
        if (others != waited && op_slots[others*SLOTS_W+:SLOTS_W] - TURN_SLOTS > overrun) begin
          overrun = op_slots[others*SLOTS_W+:SLOTS_W] - TURN_SLOTS;
        end
        if (others != waited &&
            op_slots_next[others*SLOTS_W+:SLOTS_W] - TURN_SLOTS > overrun_next) begin
          overrun_next = op_slots_next[others*SLOTS_W+:SLOTS_W] - TURN_SLOTS;
        end
      end
      own_overrun = op_slots[waited*SLOTS_W+:SLOTS_W] - TURN_SLOTS;
      own_overrun_soon = op_slots_next[waited*SLOTS_W+:SLOTS_W] - TURN_SLOTS;
      own_wait = {1'b0, wait_reg[waited]} + {2'b00, own_overrun};
      own_wait_soon = {1'b0, wait_reg[waited]} + {2'b00, own_overrun_soon} + {1'b0, SOON_WAIT};
      step_ahead[waited] = urgent_lead_reg[waited] >= step[waited];
      urgent_wait[waited] = op_oldest[waited] & ~step_ahead[waited] &
          (own_wait + {2'b00, overrun} >= {1'b0, URGENT_WAIT});
      urgent_soon[waited] = op_oldest[waited] & ~step_ahead[waited] &
          (own_wait_soon + {2'b00, overrun_next} >= {1'b0, URGENT_WAIT});
      near_soon[waited] = op_oldest[waited] & ~step_ahead[waited] &
          ((own_wait_soon + {2'b00, overrun_next} + {1'b0, NEAR_WAIT - SOON_WAIT} >=
            {1'b0, URGENT_WAIT}) | (own_overrun_soon == OVERRUN_MAX));
      late[waited] = own_wait > {1'b0, LATE_WAIT};
    end
  end

  reg     [      CTX_N-1:0] urgent_now;
  reg     [      CTX_N-1:0] urgent_free;
  reg     [      CTX_N-1:0] withheld;
  reg     [   NOTICE_N-1:0] window;
  reg     [      CTX_N-1:0] candidate;
  reg     [      CTX_N-1:0] candidate_free;
  reg     [      CTX_N-1:0] lowest;
  reg     [CTX_N*CTX_N-1:0] urgent_order;
  reg     [CTX_N*CTX_N-1:0] order;
  reg     [CTX_N*CTX_N-1:0] order_free;
  integer                   ctx;
  integer                   other;

  always @* begin
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      urgent_now[ctx]  = op_eligible[ctx] & urgent_wait[ctx];
      urgent_free[ctx] = op_free[ctx] & urgent_wait[ctx];
    end

    // longest wait first among urgent ops still in time, then the late ones, and ties in the
    // order of the rest of the arbitration
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      for (other = 0; other < CTX_N; other = other + 1) begin
        urgent_order[ctx*CTX_N+other] = (~late[ctx] & late[other]) |
            ((late[ctx] == late[other]) &
             ((~late[ctx] & (wait_reg[ctx] > wait_reg[other])) |
              (((wait_reg[ctx] == wait_reg[other]) | late[ctx]) & precedes[ctx*CTX_N+other])));
      end
    end

    // a grant waits when an op that will go before it turns ready while it would hold the slot;
    // readiness one cycle ahead falls within every hold, two to five within three to six cycles.
    // An oldest entry whose context is a whole step ahead never waits, because it cannot turn
    // urgent, and a wait there would add to its trap latency.
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      window = {
        op_slots[ctx*SLOTS_W+:SLOTS_W] > 3'd5,
        op_slots[ctx*SLOTS_W+:SLOTS_W] > 3'd4,
        op_slots[ctx*SLOTS_W+:SLOTS_W] > 3'd3,
        op_slots[ctx*SLOTS_W+:SLOTS_W] > TURN_SLOTS,
        1'b1
      };
      withheld[ctx] = 1'b0;
      for (other = 0; other < CTX_N; other = other + 1) begin
        if (other != ctx && |({op_ahead[other*4+:4], op_soon[other]} & window &
                              first_ahead[(other*CTX_N+ctx)*NOTICE_N+:NOTICE_N])) begin
          withheld[ctx] = ~(op_oldest[ctx] & step_ahead[ctx]);
        end
      end
    end

    // an op due after convert reads held it off goes first, then an urgent op
    order = precedes;
    if (|op_due) begin
      candidate = op_due;
    end else if (|urgent_now) begin
      candidate = urgent_now;
      order = urgent_order;
    end else begin
      candidate = op_eligible & ~withheld;
    end

    // the same choice with no op held off by convert reads; the ops eligible are a subset of
    // these, so a free pick that stays eligible is also the grant
    order_free = precedes;
    if (|op_due) begin
      candidate_free = op_due;
    end else if (|urgent_free) begin
      candidate_free = urgent_free;
      order_free = urgent_order;
    end else begin
      candidate_free = op_free & ~withheld;
    end
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      free_grant[ctx] = slot_free & candidate_free[ctx] &
                        ~|(candidate_free & ~order_free[ctx*CTX_N+:CTX_N] & ~(1 << ctx));
    end

    grant = {CTX_N{1'b0}};
    pointer_next = pointer_reg;
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      grant[ctx] = slot_free & candidate[ctx] &
                   ~|(candidate & ~order[ctx*CTX_N+:CTX_N] & ~(1 << ctx));
      if (grant[ctx]) begin
        pointer_next = ctx[CTX_W-1:0] + {{(CTX_W - 1) {1'b0}}, 1'b1};
      end
    end

    // at a grant the system virtual time moves up to the earliest start among ready contexts
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      lowest[ctx] = op_ready[ctx];
      for (other = 0; other < CTX_N; other = other + 1) begin
        if (op_ready[other] && lead_reg[other] < lead_reg[ctx]) begin
          lowest[ctx] = 1'b0;
        end
      end
    end
  end

  // a lead lowered by another lead, down to zero, and a lead raised by a step, up to the top
  function automatic [LEAD_W-1:0] lead_less;
    input [LEAD_W-1:0] lead;
    input [LEAD_W-1:0] base;
    begin
      lead_less = lead > base ? lead - base : {LEAD_W{1'b0}};
    end
  endfunction

  function automatic [LEAD_W-1:0] lead_plus;
    input [LEAD_W-1:0] lead;
    input [LEAD_W-1:0] raise;
    reg [LEAD_W:0] sum;
    begin
      sum = {1'b0, lead} + {1'b0, raise};
      lead_plus = sum[LEAD_W] ? {LEAD_W{1'b1}} : sum[LEAD_W-1:0];
    end
  endfunction

  // allowance between four ops owed and one op in hand
  function automatic signed [ALLOW_W-1:0] allow_clamp;
    input signed [ALLOW_W-1:0] value;
    input signed [ALLOW_W-1:0] ceiling;
    input signed [ALLOW_W-1:0] floor;
    begin
      if (value > ceiling) begin
        allow_clamp = ceiling;
      end else if (value < floor) begin
        allow_clamp = floor;
      end else begin
        allow_clamp = value;
      end
    end
  endfunction

  // lead, allowance and wait updates
  // the ready bits and the grant come late in the cycle, so the leads are worked out for every
  // context that could set the advance, and the allowances with and without a grant
  reg [LEAD_W-1:0] lowered;
  reg [LEAD_W-1:0] raised;
  reg [LEAD_W-1:0] urgent_lowered;
  reg [LEAD_W-1:0] urgent_raised;
  reg signed [ALLOW_W-1:0] allow_sum;
  reg signed [ALLOW_W-1:0] allow_paid;
  integer update;
  integer base;

  always @* begin
    for (update = 0; update < CTX_N; update = update + 1) begin
      lowered = lead_reg[update];
      raised = lead_plus(lead_reg[update], step[update]);
      urgent_lowered = urgent_lead_reg[update];
      urgent_raised = lead_plus(urgent_lead_reg[update], step[update]);
      if (|lowest) begin
        lowered = {LEAD_W{1'b0}};
        raised = {LEAD_W{1'b0}};
        urgent_lowered = {LEAD_W{1'b0}};
        urgent_raised = {LEAD_W{1'b0}};
        for (base = 0; base < CTX_N; base = base + 1) begin
          // contexts tied for the lowest lead give the same values
          if (lowest[base]) begin
            lowered = lowered | lead_less(lead_reg[update], lead_reg[base]);
            raised = raised | lead_plus(lead_less(lead_reg[update], lead_reg[base]), step[update]);
            urgent_lowered = urgent_lowered | lead_less(urgent_lead_reg[update], lead_reg[base]);
            urgent_raised = urgent_raised |
                lead_plus(lead_less(urgent_lead_reg[update], lead_reg[base]), step[update]);
          end
        end
      end

      if (grant[update]) begin
        lead_next[update] = raised;
      end else if (|grant) begin
        lead_next[update] = lowered;
      end else begin
        lead_next[update] = lead_reg[update];
      end

      if (flush[update]) begin
        urgent_lead_next[update] = {LEAD_W{1'b0}};
      end else if (grant[update] && !empty_turn[update]) begin
        urgent_lead_next[update] = urgent_raised;
      end else if (|grant) begin
        urgent_lead_next[update] = urgent_lowered;
      end else begin
        urgent_lead_next[update] = urgent_lead_reg[update];
      end

      allow_sum = allow_reg[update] + earned[update];
      allow_paid = allow_sum - op_price;
      allow_next[update] = grant[update] ? allow_clamp(allow_paid, op_price, allow_floor) :
          allow_clamp(allow_sum, op_price, allow_floor);

      // cycles spent oldest and unselected
      if (flush[update] || grant[update] || !op_oldest[update]) begin
        wait_next[update] = {WAIT_W{1'b0}};
      end else begin
        wait_next[update] = wait_reg[update] +
            {{(WAIT_W - 1) {1'b0}}, wait_reg[update] != WAIT_MAX};
      end
    end
  end

  integer entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (entry = 0; entry < CTX_N; entry = entry + 1) begin
        lead_reg[entry] <= {LEAD_W{1'b0}};
        urgent_lead_reg[entry] <= {LEAD_W{1'b0}};
        allow_reg[entry] <= {ALLOW_W{1'b0}};
        wait_reg[entry] <= {WAIT_W{1'b0}};
      end
      pointer_reg <= {CTX_W{1'b0}};
      waiting_reg <= {CTX_N{1'b0}};
      urgent_reg  <= {CTX_N{1'b0}};
      near_reg    <= {CTX_N{1'b0}};
      ahead_reg   <= {(CTX_N * CTX_N) {1'b0}};
    end else begin
      for (entry = 0; entry < CTX_N; entry = entry + 1) begin
        lead_reg[entry] <= lead_next[entry];
        urgent_lead_reg[entry] <= urgent_lead_next[entry];
        allow_reg[entry] <= allow_next[entry];
        wait_reg[entry] <= wait_next[entry];
      end
      pointer_reg <= pointer_next;
      waiting_reg <= op_ready & ~grant & ~flush;
      urgent_reg  <= urgent_soon & ~grant & ~flush;
      near_reg    <= near_soon & ~grant & ~flush;
      ahead_reg   <= ahead;
    end
  end

  // a flag left from a head op that has gone is cleared by the current oldest test
  assign op_urgent = urgent_reg & op_oldest;
  assign op_near   = near_reg & op_oldest;

  // of several urgent ops the one that goes first, by the order below the urgent rule as it
  // stands a cycle ahead, registered with the urgent flags because it feeds the convert pick
  reg     [CTX_N-1:0] urgent_next;
  reg     [CTX_N-1:0] first_next;
  reg     [CTX_N-1:0] first_reg;
  integer             urgent_ctx;

  always @* begin
    urgent_next = urgent_soon & ~grant & ~flush;
    for (urgent_ctx = 0; urgent_ctx < CTX_N; urgent_ctx = urgent_ctx + 1) begin
      first_next[urgent_ctx] = urgent_next[urgent_ctx] &
          ~|(urgent_next & ~urgent_order[urgent_ctx*CTX_N+:CTX_N] & ~(1 << urgent_ctx));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      first_reg <= {CTX_N{1'b0}};
    end else begin
      first_reg <= first_next;
    end
  end

  assign op_urgent_first = first_reg & op_oldest;

endmodule
