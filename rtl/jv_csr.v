`include "jv_defs.vh"

module jv_csr (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              s_apb_psel,
    input  wire                              s_apb_penable,
    input  wire                              s_apb_pwrite,
    input  wire [        `JV_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [                      31:0] s_apb_pwdata,
    input  wire [                       3:0] s_apb_pstrb,
    // protection attributes are accepted and not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                       2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [                      31:0] s_apb_prdata,
    output wire                              s_apb_pready,
    output wire                              s_apb_pslverr,
    output wire [    `JV_CTX_N*`JV_RM_W-1:0] csr_rm,
    output wire [             `JV_CTX_N-1:0] csr_trap_en,
    output wire [`JV_CTX_N*`JV_WEIGHT_W-1:0] csr_weight,
    output wire [  `JV_CTX_N*`JV_TURN_W-1:0] csr_turn_limit,
    input  wire [             `JV_CTX_N-1:0] retire_valid,
    input  wire [  `JV_CTX_N*`JV_FLAG_W-1:0] retire_flags,
    input  wire [             `JV_CTX_N-1:0] flush,
    input  wire [             `JV_CTX_N-1:0] trap_valid,
    input  wire [ `JV_CTX_N*`JV_CAUSE_W-1:0] trap_cause,
    input  wire [   `JV_CTX_N*`JV_TAG_W-1:0] trap_tag,
    input  wire [  `JV_CTX_N*`JV_ELEM_W-1:0] trap_element,
    input  wire [  `JV_CTX_N*`JV_FLAG_W-1:0] trap_flags,
    input  wire [             `JV_CTX_N-1:0] ctx_idle,
    input  wire [             `JV_CTX_N-1:0] ev_accept,
    input  wire [             `JV_CTX_N-1:0] ev_discard,
    input  wire [             `JV_CTX_N-1:0] ev_afull,
    input  wire [             `JV_CTX_N-1:0] err_overflow,
    input  wire [             `JV_CTX_N-1:0] ev_fma_slot,
    input  wire [             `JV_CTX_N-1:0] ev_cvt_group,
    input  wire [             `JV_CTX_N-1:0] ev_fma_lost,
    input  wire [             `JV_CTX_N-1:0] err_ldproto,
    input  wire [             `JV_CTX_N-1:0] err_chkproto
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam ADDR_W = `JV_APB_ADDR_W;
  localparam DATA_W = 32;
  localparam BYTE_W = 8;
  localparam RM_W = `JV_RM_W;
  localparam WEIGHT_W = `JV_WEIGHT_W;
  localparam TURN_W = `JV_TURN_W;
  localparam FLAG_W = `JV_FLAG_W;
  localparam CAUSE_W = `JV_CAUSE_W;
  localparam TAG_W = `JV_TAG_W;
  localparam ELEM_W = `JV_ELEM_W;

  // context block decode, the blocks fill one aligned window
  localparam OFFSET_W = $clog2(`JV_REG_CTX_STRIDE);
  localparam WINDOW_LSB = OFFSET_W + CTX_W;
  localparam [ADDR_W-1:0] CTX_BASE = `JV_REG_CTX_BASE;

  // block register selects
  localparam BLOCK_N = 2;
  localparam SEL_ID = 0;
  localparam SEL_STATUS = 1;

  // context register indices, one per word of the block
  localparam REG_N = 12;
  localparam integer REG_CTRL = {{(32 - OFFSET_W) {1'b0}}, `JV_REG_CTRL} >> 2;
  localparam integer REG_FLAGS = {{(32 - OFFSET_W) {1'b0}}, `JV_REG_FLAGS} >> 2;
  localparam integer REG_ERROR = {{(32 - OFFSET_W) {1'b0}}, `JV_REG_ERROR} >> 2;
  localparam integer REG_TRAP_INFO = {{(32 - OFFSET_W) {1'b0}}, `JV_REG_TRAP_INFO} >> 2;
  localparam integer REG_TRAP_COUNT = {{(32 - OFFSET_W) {1'b0}}, `JV_REG_TRAP_COUNT} >> 2;
  localparam integer REG_TURN_LIMIT = {{(32 - OFFSET_W) {1'b0}}, `JV_REG_TURN_LIMIT} >> 2;

  // counters in register order from TRAP_COUNT
  localparam COUNTER_N = 7;
  localparam COUNTER_W = 32;
  localparam CNT_TRAP = 0;
  localparam CNT_ACCEPTED = 1;
  localparam CNT_DISCARDED = 2;
  localparam CNT_FMA_SLOTS = 3;
  localparam CNT_CVT_GROUPS = 4;
  localparam CNT_AFULL = 5;
  localparam CNT_FMA_LOST = 6;

  // fields
  localparam CTRL_WEIGHT_LSB = 0;
  localparam CTRL_TRAP_EN_BIT = 8;
  localparam CTRL_RM_LSB = 16;
  localparam ERROR_W = 3;
  localparam ERROR_OVERFLOW_BIT = 0;
  localparam ERROR_LDPROTO_BIT = 1;
  localparam ERROR_CHKPROTO_BIT = 2;
  localparam INFO_CAUSE_LSB = 0;
  localparam INFO_TAG_LSB = 8;
  localparam INFO_ELEMENT_LSB = 16;
  localparam INFO_FLAGS_LSB = 24;
  localparam INFO_PENDING_BIT = 31;
  localparam STATUS_TRAP_LSB = 0;
  localparam STATUS_IDLE_LSB = 4;
  localparam [WEIGHT_W-1:0] WEIGHT_RESET = 1;
  localparam [TURN_W-1:0] TURN_LIMIT_RESET = 256;

  // address decode
  reg  [                  BLOCK_N-1:0] block_hit_reg;
  reg  [                  BLOCK_N-1:0] block_hit_next;
  reg  [                    CTX_N-1:0] ctx_hit_reg;
  reg  [                    CTX_N-1:0] ctx_hit_next;
  reg  [                    REG_N-1:0] offset_hit_reg;
  reg  [                    REG_N-1:0] offset_hit_next;

  // configuration
  reg  [           CTX_N*WEIGHT_W-1:0] weight_reg;
  reg  [           CTX_N*WEIGHT_W-1:0] weight_next;
  reg  [                    CTX_N-1:0] trap_en_reg;
  reg  [                    CTX_N-1:0] trap_en_next;
  reg  [               CTX_N*RM_W-1:0] rm_reg;
  reg  [               CTX_N*RM_W-1:0] rm_next;
  reg  [             CTX_N*TURN_W-1:0] turn_limit_reg;
  reg  [             CTX_N*TURN_W-1:0] turn_limit_next;

  // accrued flags and errors
  reg  [             CTX_N*FLAG_W-1:0] flags_reg;
  reg  [             CTX_N*FLAG_W-1:0] flags_next;
  reg  [            CTX_N*ERROR_W-1:0] error_reg;
  reg  [            CTX_N*ERROR_W-1:0] error_next;

  // latest trap record
  reg  [            CTX_N*CAUSE_W-1:0] info_cause_reg;
  reg  [            CTX_N*CAUSE_W-1:0] info_cause_next;
  reg  [              CTX_N*TAG_W-1:0] info_tag_reg;
  reg  [              CTX_N*TAG_W-1:0] info_tag_next;
  reg  [             CTX_N*ELEM_W-1:0] info_element_reg;
  reg  [             CTX_N*ELEM_W-1:0] info_element_next;
  reg  [             CTX_N*FLAG_W-1:0] info_flags_reg;
  reg  [             CTX_N*FLAG_W-1:0] info_flags_next;

  // counters
  reg  [CTX_N*COUNTER_N*COUNTER_W-1:0] counter_reg;
  reg  [CTX_N*COUNTER_N*COUNTER_W-1:0] counter_next;
  reg  [          CTX_N*COUNTER_N-1:0] counter_event;

  // apb access
  wire                                 access;
  wire                                 write_access;
  wire                                 mapped;
  reg  [                   FLAG_W-1:0] flags_clear;
  reg  [                  ERROR_W-1:0] error_clear;
  reg  [                    CTX_N-1:0] ctrl_write;
  reg  [                    CTX_N-1:0] flags_write;
  reg  [                    CTX_N-1:0] error_write;
  reg  [                    CTX_N-1:0] limit_write;
  reg  [                 WEIGHT_W-1:0] written_weight;
  reg  [                     RM_W-1:0] written_rm;

  // read words
  reg  [       CTX_N*REG_N*DATA_W-1:0] ctx_word;
  reg  [                   DATA_W-1:0] status_word;
  reg  [                   DATA_W-1:0] read_data;

  // address decode
  always @* begin : address_decode
    integer ctx;
    integer index;

    block_hit_next = {BLOCK_N{1'b0}};
    block_hit_next[SEL_ID] = s_apb_paddr == `JV_REG_ID;
    block_hit_next[SEL_STATUS] = s_apb_paddr == `JV_REG_STATUS;

    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      ctx_hit_next[ctx] = (s_apb_paddr[ADDR_W-1:WINDOW_LSB] == CTX_BASE[ADDR_W-1:WINDOW_LSB]) &&
          (s_apb_paddr[OFFSET_W+:CTX_W] == ctx[CTX_W-1:0]);
    end

    for (index = 0; index < REG_N; index = index + 1) begin
      offset_hit_next[index] = (s_apb_paddr[OFFSET_W-1:2] == index[OFFSET_W-3:0]) &&
          (s_apb_paddr[1:0] == 2'b00);
    end
  end

  // the decode samples the address every cycle and is not reset, so a setup
  // phase in the last reset cycle still completes in the first cycle after it
  always @(posedge clk) begin
    block_hit_reg  <= block_hit_next;
    ctx_hit_reg    <= ctx_hit_next;
    offset_hit_reg <= offset_hit_next;
  end

  assign access = rst_n && s_apb_psel && s_apb_penable;
  assign write_access = access && s_apb_pwrite;
  assign mapped = (|block_hit_reg) || ((|ctx_hit_reg) && (|offset_hit_reg));

  // register updates
  always @* begin : register_update
    integer ctx;
    integer index;

    written_weight = s_apb_pwdata[CTRL_WEIGHT_LSB+:WEIGHT_W];
    written_rm = s_apb_pwdata[CTRL_RM_LSB+:RM_W];
    flags_clear = s_apb_pwdata[FLAG_W-1:0] & {FLAG_W{s_apb_pstrb[0]}};
    error_clear = s_apb_pwdata[ERROR_W-1:0] & {ERROR_W{s_apb_pstrb[0]}};

    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      ctrl_write[ctx] = write_access && ctx_hit_reg[ctx] && offset_hit_reg[REG_CTRL];
      flags_write[ctx] = write_access && ctx_hit_reg[ctx] && offset_hit_reg[REG_FLAGS];
      error_write[ctx] = write_access && ctx_hit_reg[ctx] && offset_hit_reg[REG_ERROR];
      limit_write[ctx] = write_access && ctx_hit_reg[ctx] && offset_hit_reg[REG_TURN_LIMIT];

      // ctrl, byte by byte
      weight_next[ctx*WEIGHT_W+:WEIGHT_W] = weight_reg[ctx*WEIGHT_W+:WEIGHT_W];
      if (ctrl_write[ctx] && s_apb_pstrb[CTRL_WEIGHT_LSB/BYTE_W]) begin
        weight_next[ctx*WEIGHT_W+:WEIGHT_W] =
            (written_weight == {WEIGHT_W{1'b0}}) ? WEIGHT_RESET : written_weight;
      end

      trap_en_next[ctx] = trap_en_reg[ctx];
      if (ctrl_write[ctx] && s_apb_pstrb[CTRL_TRAP_EN_BIT/BYTE_W]) begin
        trap_en_next[ctx] = s_apb_pwdata[CTRL_TRAP_EN_BIT];
      end

      // reserved modes and dyn are not stored
      rm_next[ctx*RM_W+:RM_W] = rm_reg[ctx*RM_W+:RM_W];
      if (ctrl_write[ctx] && s_apb_pstrb[CTRL_RM_LSB/BYTE_W] && (written_rm <= `JV_RM_RMM)) begin
        rm_next[ctx*RM_W+:RM_W] = written_rm;
      end

      // turn limit, byte by byte
      turn_limit_next[ctx*TURN_W+:TURN_W] = turn_limit_reg[ctx*TURN_W+:TURN_W];
      if (limit_write[ctx] && s_apb_pstrb[0]) begin
        turn_limit_next[ctx*TURN_W+:BYTE_W] = s_apb_pwdata[BYTE_W-1:0];
      end
      if (limit_write[ctx] && s_apb_pstrb[1]) begin
        turn_limit_next[ctx*TURN_W+BYTE_W+:TURN_W-BYTE_W] = s_apb_pwdata[TURN_W-1:BYTE_W];
      end

      // a flag merged or an error raised in the clearing cycle survives
      flags_next[ctx*FLAG_W+:FLAG_W] = flags_reg[ctx*FLAG_W+:FLAG_W] &
          ~(flags_clear & {FLAG_W{flags_write[ctx]}});
      if (retire_valid[ctx]) begin
        flags_next[ctx*FLAG_W+:FLAG_W] = flags_next[ctx*FLAG_W+:FLAG_W] |
            retire_flags[ctx*FLAG_W+:FLAG_W];
      end

      error_next[ctx*ERROR_W+:ERROR_W] = error_reg[ctx*ERROR_W+:ERROR_W] &
          ~(error_clear & {ERROR_W{error_write[ctx]}});
      error_next[ctx*ERROR_W+ERROR_OVERFLOW_BIT] = error_next[ctx*ERROR_W+ERROR_OVERFLOW_BIT] ||
          err_overflow[ctx];
      error_next[ctx*ERROR_W+ERROR_LDPROTO_BIT] = error_next[ctx*ERROR_W+ERROR_LDPROTO_BIT] ||
          err_ldproto[ctx];
      error_next[ctx*ERROR_W+ERROR_CHKPROTO_BIT] = error_next[ctx*ERROR_W+ERROR_CHKPROTO_BIT] ||
          err_chkproto[ctx];

      // the record is on the trap port from the flush cycle
      info_cause_next[ctx*CAUSE_W+:CAUSE_W] = info_cause_reg[ctx*CAUSE_W+:CAUSE_W];
      info_tag_next[ctx*TAG_W+:TAG_W] = info_tag_reg[ctx*TAG_W+:TAG_W];
      info_element_next[ctx*ELEM_W+:ELEM_W] = info_element_reg[ctx*ELEM_W+:ELEM_W];
      info_flags_next[ctx*FLAG_W+:FLAG_W] = info_flags_reg[ctx*FLAG_W+:FLAG_W];
      if (flush[ctx]) begin
        info_cause_next[ctx*CAUSE_W+:CAUSE_W] = trap_cause[ctx*CAUSE_W+:CAUSE_W];
        info_tag_next[ctx*TAG_W+:TAG_W] = trap_tag[ctx*TAG_W+:TAG_W];
        info_element_next[ctx*ELEM_W+:ELEM_W] = trap_element[ctx*ELEM_W+:ELEM_W];
        info_flags_next[ctx*FLAG_W+:FLAG_W] = trap_flags[ctx*FLAG_W+:FLAG_W];
      end

      // counter events
      counter_event[ctx*COUNTER_N+CNT_TRAP] = flush[ctx];
      counter_event[ctx*COUNTER_N+CNT_ACCEPTED] = ev_accept[ctx];
      counter_event[ctx*COUNTER_N+CNT_DISCARDED] = ev_discard[ctx];
      counter_event[ctx*COUNTER_N+CNT_FMA_SLOTS] = ev_fma_slot[ctx];
      counter_event[ctx*COUNTER_N+CNT_CVT_GROUPS] = ev_cvt_group[ctx];
      counter_event[ctx*COUNTER_N+CNT_AFULL] = ev_afull[ctx];
      counter_event[ctx*COUNTER_N+CNT_FMA_LOST] = ev_fma_lost[ctx];
    end

    for (index = 0; index < CTX_N * COUNTER_N; index = index + 1) begin
      counter_next[index*COUNTER_W+:COUNTER_W] = counter_reg[index*COUNTER_W+:COUNTER_W] +
          {{(COUNTER_W - 1) {1'b0}}, counter_event[index]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      weight_reg       <= {CTX_N{WEIGHT_RESET}};
      trap_en_reg      <= {CTX_N{1'b0}};
      rm_reg           <= {CTX_N{`JV_RM_RNE}};
      turn_limit_reg   <= {CTX_N{TURN_LIMIT_RESET}};
      flags_reg        <= {(CTX_N * FLAG_W) {1'b0}};
      error_reg        <= {(CTX_N * ERROR_W) {1'b0}};
      info_cause_reg   <= {(CTX_N * CAUSE_W) {1'b0}};
      info_tag_reg     <= {(CTX_N * TAG_W) {1'b0}};
      info_element_reg <= {(CTX_N * ELEM_W) {1'b0}};
      info_flags_reg   <= {(CTX_N * FLAG_W) {1'b0}};
      counter_reg      <= {(CTX_N * COUNTER_N * COUNTER_W) {1'b0}};
    end else begin
      weight_reg       <= weight_next;
      trap_en_reg      <= trap_en_next;
      rm_reg           <= rm_next;
      turn_limit_reg   <= turn_limit_next;
      flags_reg        <= flags_next;
      error_reg        <= error_next;
      info_cause_reg   <= info_cause_next;
      info_tag_reg     <= info_tag_next;
      info_element_reg <= info_element_next;
      info_flags_reg   <= info_flags_next;
      counter_reg      <= counter_next;
    end
  end

  assign csr_turn_limit = turn_limit_reg;

  // read words
  always @* begin : read_words
    integer ctx;
    integer index;

    ctx_word = {(CTX_N * REG_N * DATA_W) {1'b0}};

    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      ctx_word[(ctx*REG_N+REG_CTRL)*DATA_W+CTRL_WEIGHT_LSB+:WEIGHT_W] =
          weight_reg[ctx*WEIGHT_W+:WEIGHT_W];
      ctx_word[(ctx*REG_N+REG_CTRL)*DATA_W+CTRL_TRAP_EN_BIT] = trap_en_reg[ctx];
      ctx_word[(ctx*REG_N+REG_CTRL)*DATA_W+CTRL_RM_LSB+:RM_W] = rm_reg[ctx*RM_W+:RM_W];
      ctx_word[(ctx*REG_N+REG_FLAGS)*DATA_W+:FLAG_W] = flags_reg[ctx*FLAG_W+:FLAG_W];
      ctx_word[(ctx*REG_N+REG_ERROR)*DATA_W+:ERROR_W] = error_reg[ctx*ERROR_W+:ERROR_W];
      ctx_word[(ctx*REG_N+REG_TURN_LIMIT)*DATA_W+:TURN_W] = turn_limit_reg[ctx*TURN_W+:TURN_W];

      // a pending record is read from the trap port, which holds it stable
      ctx_word[(ctx*REG_N+REG_TRAP_INFO)*DATA_W+INFO_PENDING_BIT] = trap_valid[ctx];
      if (trap_valid[ctx]) begin
        ctx_word[(ctx*REG_N+REG_TRAP_INFO)*DATA_W+INFO_CAUSE_LSB+:CAUSE_W] =
            trap_cause[ctx*CAUSE_W+:CAUSE_W];
        ctx_word[(ctx*REG_N+REG_TRAP_INFO)*DATA_W+INFO_TAG_LSB+:TAG_W] = trap_tag[ctx*TAG_W+:TAG_W];
        ctx_word[(ctx*REG_N+REG_TRAP_INFO)*DATA_W+INFO_ELEMENT_LSB+:ELEM_W] =
            trap_element[ctx*ELEM_W+:ELEM_W];
        ctx_word[(ctx*REG_N+REG_TRAP_INFO)*DATA_W+INFO_FLAGS_LSB+:FLAG_W] =
            trap_flags[ctx*FLAG_W+:FLAG_W];
      end else begin
        ctx_word[(ctx*REG_N+REG_TRAP_INFO)*DATA_W+INFO_CAUSE_LSB+:CAUSE_W] =
            info_cause_reg[ctx*CAUSE_W+:CAUSE_W];
        ctx_word[(ctx*REG_N+REG_TRAP_INFO)*DATA_W+INFO_TAG_LSB+:TAG_W] =
            info_tag_reg[ctx*TAG_W+:TAG_W];
        ctx_word[(ctx*REG_N+REG_TRAP_INFO)*DATA_W+INFO_ELEMENT_LSB+:ELEM_W] =
            info_element_reg[ctx*ELEM_W+:ELEM_W];
        ctx_word[(ctx*REG_N+REG_TRAP_INFO)*DATA_W+INFO_FLAGS_LSB+:FLAG_W] =
            info_flags_reg[ctx*FLAG_W+:FLAG_W];
      end

      for (index = 0; index < COUNTER_N; index = index + 1) begin
        ctx_word[(ctx*REG_N+REG_TRAP_COUNT+index)*DATA_W+:DATA_W] =
            counter_reg[(ctx*COUNTER_N+index)*COUNTER_W+:COUNTER_W];
      end
    end

    status_word = {DATA_W{1'b0}};
    status_word[STATUS_TRAP_LSB+:CTX_N] = trap_valid;
    status_word[STATUS_IDLE_LSB+:CTX_N] = ctx_idle;
  end

  // read mux, registers as they stand before this cycle's updates
  always @* begin : read_mux
    integer ctx;
    integer index;

    read_data = {DATA_W{1'b0}};
    if (block_hit_reg[SEL_ID]) begin
      read_data = `JV_BLOCK_ID;
    end
    if (block_hit_reg[SEL_STATUS]) begin
      read_data = read_data | status_word;
    end

    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      for (index = 0; index < REG_N; index = index + 1) begin
        read_data = read_data | (ctx_word[(ctx*REG_N+index)*DATA_W+:DATA_W] &
            {DATA_W{ctx_hit_reg[ctx] && offset_hit_reg[index]}});
      end
    end
  end

  assign s_apb_prdata  = read_data;
  assign s_apb_pready  = rst_n;
  assign s_apb_pslverr = access && !mapped;

  // configuration outputs
  assign csr_rm        = rm_reg;
  assign csr_trap_en   = trap_en_reg;
  assign csr_weight    = weight_reg;

endmodule
