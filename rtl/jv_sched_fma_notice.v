`include "jv_defs.vh"
`include "jv_sched_fma.vh"

module jv_sched_fma_notice (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  flush,
    input  wire                                  head_valid,
    // only the kind and the source registers are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                  `JV_FQ_W-1:0] head_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [              2*`JV_PREG_N-1:0] ready,
    input  wire [                 `JV_AHEAD_N:0] resv_valid,
    input  wire [(`JV_AHEAD_N+1)*`JV_PREG_W-1:0] resv_pd,
    input  wire [                           3:0] cvt_valid,
    input  wire [              4*`JV_PREG_W-1:0] cvt_pd,
    input  wire [                           7:0] cvt_halves,
    input  wire                                  cvt_select,
    input  wire [                `JV_PREG_W-1:0] cvt_select_pd,
    input  wire [                           1:0] cvt_select_halves,
    input  wire                                  soon,
    input  wire                                  later,
    output wire [               `JV_AHEAD_N-1:0] ahead,
    output wire                                  notice_soon,
    output wire [               `JV_AHEAD_N-2:0] notice_ahead
);

  localparam PREG_W = `JV_PREG_W;
  localparam AHEAD_N = `JV_AHEAD_N;
  localparam KIND_W = `JV_FQ_KIND_W;
  localparam [KIND_W-1:0] KIND_FMAW_VF = `JV_FQ_KIND_FMAW_VF;
  localparam [KIND_W-1:0] KIND_FMA_VV = `JV_FQ_KIND_FMA_VV;

  // convert stages by the cycles from now to their write: out 0, lane 1, data 2, read 3
  localparam CVT_STAGE_N = 4;

  wire [KIND_W-1:0] kind = head_entry[`JV_FQ_KIND+:KIND_W];
  wire fmaw = kind != KIND_FMA_VV;
  wire vf = kind == KIND_FMAW_VF;
  wire [4*PREG_W-1:0] sources = {
    head_entry[`JV_FQ_PC1+:PREG_W],
    head_entry[`JV_FQ_PC0+:PREG_W],
    head_entry[`JV_FQ_PB+:PREG_W],
    head_entry[`JV_FQ_PA0+:PREG_W]
  };
  wire [3:0] source_used = {fmaw, 1'b1, ~vf, 1'b1};

  // the head op's sources are all ready t cycles after the next cycle when every half it reads
  // is ready now or written by then: by an fma writeback booked for this cycle or up to five
  // ahead, or by a convert group already selected, which leaves the unit four cycles after its
  // select whatever its write slot
  reg [PREG_W-1:0] preg;
  reg [AHEAD_N:0] written;
  reg [AHEAD_N:0] known;
  reg [AHEAD_N:0] ready_by;
  reg [AHEAD_N-1:0] ahead_next;
  integer source;
  integer half;
  integer offset;
  integer stage;

  always @* begin
    ready_by = {(AHEAD_N + 1) {1'b1}};
    for (source = 0; source < 4; source = source + 1) begin
      preg = sources[source*PREG_W+:PREG_W];
      for (half = 0; half < 2; half = half + 1) begin
        for (offset = 0; offset <= AHEAD_N; offset = offset + 1) begin
          written[offset] = resv_valid[offset] & (resv_pd[offset*PREG_W+:PREG_W] == preg);
        end
        for (stage = 0; stage < CVT_STAGE_N; stage = stage + 1) begin
          written[CVT_STAGE_N-1-stage] = written[CVT_STAGE_N-1-stage] | (cvt_valid[stage] &
              cvt_halves[2*stage+half] & (cvt_pd[stage*PREG_W+:PREG_W] == preg));
        end
        written[CVT_STAGE_N] = written[CVT_STAGE_N] | (cvt_select & cvt_select_halves[half] &
            (cvt_select_pd == preg));
        written[0] = written[0] | ready[{preg, half[0]}];

        known[0] = written[0];
        for (offset = 1; offset <= AHEAD_N; offset = offset + 1) begin
          known[offset] = known[offset-1] | written[offset];
        end
        ready_by = ready_by & (known | {(AHEAD_N + 1) {~source_used[source]}});
      end
    end

    for (offset = 1; offset <= AHEAD_N; offset = offset + 1) begin
      ahead_next[offset-1] = head_valid & ~flush & ready_by[offset] & ~ready_by[offset-1];
    end
  end

  // registered, so that the grant reads one bit per cycle ahead; the head it was worked out for
  // is still the head in the next cycle, because a head whose sources are ready predicts nothing
  reg [AHEAD_N-1:0] ahead_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ahead_reg <= {AHEAD_N{1'b0}};
    end else begin
      ahead_reg <= ahead_next;
    end
  end

  // a held context keeps its notices, because its kept turn stands for the op once it is ready
  assign ahead = ahead_reg;
  assign notice_soon = soon | (ahead_reg[0] & ~flush);
  assign notice_ahead = {
    ahead_reg[AHEAD_N-1:2] & {(AHEAD_N - 2) {~flush}}, later | (ahead_reg[1] & ~flush)
  };

endmodule
