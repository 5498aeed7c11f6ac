`include "jv_defs.vh"

module jv_lsu_csr (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      s_apb_psel,
    input  wire                      s_apb_penable,
    input  wire                      s_apb_pwrite,
    input  wire [`JV_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [              31:0] s_apb_pwdata,
    input  wire [               3:0] s_apb_pstrb,
    // protection attributes are accepted and not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [               2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [              31:0] s_apb_prdata,
    output wire                      s_apb_pready,
    output wire                      s_apb_pslverr,
    output wire                      irq,
    output wire                      inval_valid,
    output wire [     `JV_CTX_N-1:0] inval_ctx,
    output wire                      inval_page,
    output wire [     `JV_VPN_W-1:0] inval_vpn,
    input  wire [     `JV_CTX_N-1:0] err_overflow,
    input  wire [     `JV_CTX_N-1:0] err_index,
    input  wire                      err_write_valid,
    input  wire [     `JV_CTX_W-1:0] err_write_ctx,
    input  wire [      `JV_PA_W-1:0] err_write_addr,
    input  wire [     `JV_TAG_W-1:0] err_write_tag,
    input  wire                      err_lookup_valid,
    input  wire [     `JV_CTX_W-1:0] err_lookup_ctx,
    input  wire [      `JV_VA_W-1:0] err_lookup_addr,
    input  wire [     `JV_TAG_W-1:0] err_lookup_tag,
    input  wire [     `JV_CTX_N-1:0] err_store_proto,
    input  wire [     `JV_CTX_N-1:0] ev_load_op,
    input  wire [     `JV_CTX_N-1:0] ev_read_beat,
    input  wire [     `JV_CTX_N-1:0] ev_store_op,
    input  wire [     `JV_CTX_N-1:0] ev_write_beat,
    input  wire [     `JV_CTX_N-1:0] ev_tlb_miss,
    input  wire [     `JV_CTX_N-1:0] ev_hazard,
    input  wire [     `JV_CTX_N-1:0] req_idle,
    input  wire [     `JV_CTX_N-1:0] agen_idle,
    input  wire [     `JV_CTX_N-1:0] load_idle,
    input  wire [     `JV_CTX_N-1:0] store_idle
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam ADDR_W = `JV_APB_ADDR_W;
  localparam DATA_W = 32;
  localparam BYTE_W = 8;
  localparam VA_W = `JV_VA_W;
  localparam VPN_W = `JV_VPN_W;
  localparam TAG_W = `JV_TAG_W;
  localparam VPN_HI_W = VPN_W - DATA_W;
  localparam ADDR_HI_W = VA_W - DATA_W;

  // context block decode, the blocks fill one aligned window
  localparam OFFSET_W = $clog2(`JV_LSU_REG_CTX_STRIDE);
  localparam WINDOW_LSB = OFFSET_W + CTX_W;
  localparam [ADDR_W-1:0] CTX_BASE = `JV_LSU_REG_CTX_BASE;

  // block registers
  localparam BLOCK_N = 6;
  localparam SEL_ID = 0;
  localparam SEL_STATUS = 1;
  localparam SEL_IRQ_ENABLE = 2;
  localparam SEL_INVAL = 3;
  localparam SEL_VPN_LO = 4;
  localparam SEL_VPN_HI = 5;

  // context registers, one per word of the block
  localparam REG_N = 10;
  localparam integer REG_ERROR = {{(32 - OFFSET_W) {1'b0}}, `JV_LSU_REG_ERROR} >> 2;
  localparam integer REG_INFO = {{(32 - OFFSET_W) {1'b0}}, `JV_LSU_REG_STORE_ERROR_INFO} >> 2;
  localparam integer REG_ADDR_LO = {{(32 - OFFSET_W) {1'b0}}, `JV_LSU_REG_STORE_ERROR_ADDR_LO} >> 2;
  localparam integer REG_ADDR_HI = {{(32 - OFFSET_W) {1'b0}}, `JV_LSU_REG_STORE_ERROR_ADDR_HI} >> 2;
  localparam integer REG_LOAD_OPS = {{(32 - OFFSET_W) {1'b0}}, `JV_LSU_REG_LOAD_OPS} >> 2;

  // counters in register order from LOAD_OPS
  localparam COUNTER_N = 6;
  localparam COUNTER_W = 32;
  localparam CNT_LOAD_OPS = 0;
  localparam CNT_STORE_OPS = 1;
  localparam CNT_READ_BEATS = 2;
  localparam CNT_WRITE_BEATS = 3;
  localparam CNT_TLB_MISSES = 4;
  localparam CNT_HAZARD = 5;

  // fields
  localparam ERROR_W = 5;
  localparam INVAL_PAGE_BIT = 8;
  localparam INFO_VIRTUAL_BIT = 8;
  localparam INFO_VALID_BIT = 31;

  // address decode
  reg  [                  BLOCK_N-1:0] block_hit_reg;
  reg  [                  BLOCK_N-1:0] block_hit_next;
  reg  [                    CTX_N-1:0] ctx_hit_reg;
  reg  [                    CTX_N-1:0] ctx_hit_next;
  reg  [                    REG_N-1:0] offset_hit_reg;
  reg  [                    REG_N-1:0] offset_hit_next;

  // block registers
  reg  [                    CTX_N-1:0] irq_enable_reg;
  reg  [                    CTX_N-1:0] irq_enable_next;
  reg  [                    VPN_W-1:0] vpn_reg;
  reg  [                    VPN_W-1:0] vpn_next;
  reg                                  inval_valid_reg;
  reg  [                    CTX_N-1:0] inval_ctx_reg;
  reg                                  inval_page_reg;

  // errors and the first store error
  reg  [            CTX_N*ERROR_W-1:0] error_reg;
  reg  [            CTX_N*ERROR_W-1:0] error_next;
  reg  [                    CTX_N-1:0] info_valid_reg;
  reg  [                    CTX_N-1:0] info_valid_next;
  reg  [                    CTX_N-1:0] info_virtual_reg;
  reg  [                    CTX_N-1:0] info_virtual_next;
  reg  [              CTX_N*TAG_W-1:0] info_tag_reg;
  reg  [              CTX_N*TAG_W-1:0] info_tag_next;
  reg  [               CTX_N*VA_W-1:0] info_addr_reg;
  reg  [               CTX_N*VA_W-1:0] info_addr_next;

  // counters
  reg  [CTX_N*COUNTER_N*COUNTER_W-1:0] counter_reg;
  reg  [CTX_N*COUNTER_N*COUNTER_W-1:0] counter_next;
  reg  [          CTX_N*COUNTER_N-1:0] counter_event;

  // apb access
  wire                                 access;
  wire                                 write_access;
  wire                                 mapped;
  wire [                  ERROR_W-1:0] error_clear;
  wire                                 inval_write;

  // read words, and any error bit per context
  reg  [       CTX_N*REG_N*DATA_W-1:0] ctx_word;
  wire [                    CTX_N-1:0] error_or_ctx;
  reg  [                   DATA_W-1:0] read_data;

  // address decode
  always @* begin : address_decode
    integer ctx;
    integer index;

    block_hit_next = {BLOCK_N{1'b0}};
    block_hit_next[SEL_ID] = s_apb_paddr == `JV_LSU_REG_ID;
    block_hit_next[SEL_STATUS] = s_apb_paddr == `JV_LSU_REG_STATUS;
    block_hit_next[SEL_IRQ_ENABLE] = s_apb_paddr == `JV_LSU_REG_IRQ_ENABLE;
    block_hit_next[SEL_INVAL] = s_apb_paddr == `JV_LSU_REG_TLB_INVAL;
    block_hit_next[SEL_VPN_LO] = s_apb_paddr == `JV_LSU_REG_TLB_INVAL_VPN_LO;
    block_hit_next[SEL_VPN_HI] = s_apb_paddr == `JV_LSU_REG_TLB_INVAL_VPN_HI;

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
  assign error_clear = s_apb_pwdata[ERROR_W-1:0] & {ERROR_W{s_apb_pstrb[0]}};
  assign inval_write = write_access && block_hit_reg[SEL_INVAL];

  // register updates
  always @* begin : register_update
    integer ctx;
    integer lane;
    integer index;
    reg error_write;
    reg write_error;
    reg lookup_error;
    reg restart;

    irq_enable_next = irq_enable_reg;
    if (write_access && block_hit_reg[SEL_IRQ_ENABLE] && s_apb_pstrb[0]) begin
      irq_enable_next = s_apb_pwdata[CTX_N-1:0];
    end

    // the page number, byte by byte
    vpn_next = vpn_reg;
    for (lane = 0; lane < DATA_W / BYTE_W; lane = lane + 1) begin
      if (write_access && block_hit_reg[SEL_VPN_LO] && s_apb_pstrb[lane]) begin
        vpn_next[lane*BYTE_W+:BYTE_W] = s_apb_pwdata[lane*BYTE_W+:BYTE_W];
      end
    end
    if (write_access && block_hit_reg[SEL_VPN_HI] && s_apb_pstrb[0]) begin
      vpn_next[VPN_W-1:DATA_W] = s_apb_pwdata[VPN_HI_W-1:0];
    end

    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      error_write = write_access && ctx_hit_reg[ctx] && offset_hit_reg[REG_ERROR];
      write_error = err_write_valid && (err_write_ctx == ctx[CTX_W-1:0]);
      lookup_error = err_lookup_valid && (err_lookup_ctx == ctx[CTX_W-1:0]);

      // an error raised in the clearing cycle survives
      error_next[ctx*ERROR_W+:ERROR_W] = error_reg[ctx*ERROR_W+:ERROR_W] &
          ~(error_clear & {ERROR_W{error_write}});
      error_next[ctx*ERROR_W+`JV_LSU_ERROR_OVERFLOW] =
          error_next[ctx*ERROR_W+`JV_LSU_ERROR_OVERFLOW] || err_overflow[ctx];
      error_next[ctx*ERROR_W+`JV_LSU_ERROR_INDEX] = error_next[ctx*ERROR_W+`JV_LSU_ERROR_INDEX] ||
          err_index[ctx];
      error_next[ctx*ERROR_W+`JV_LSU_ERROR_WRITE] = error_next[ctx*ERROR_W+`JV_LSU_ERROR_WRITE] ||
          write_error;
      error_next[ctx*ERROR_W+`JV_LSU_ERROR_WRITE_LOOKUP] =
          error_next[ctx*ERROR_W+`JV_LSU_ERROR_WRITE_LOOKUP] || lookup_error;
      error_next[ctx*ERROR_W+`JV_LSU_ERROR_STORE_PROTO] =
          error_next[ctx*ERROR_W+`JV_LSU_ERROR_STORE_PROTO] || err_store_proto[ctx];

      // the first store error is kept until a clear leaves both store bits low,
      // and a failure in that cycle becomes the new first one
      restart = error_write &&
          !(error_reg[ctx*ERROR_W+`JV_LSU_ERROR_WRITE] && !error_clear[`JV_LSU_ERROR_WRITE]) &&
          !(error_reg[ctx*ERROR_W+`JV_LSU_ERROR_WRITE_LOOKUP] &&
            !error_clear[`JV_LSU_ERROR_WRITE_LOOKUP]);
      info_valid_next[ctx] = info_valid_reg[ctx] && !restart;
      info_virtual_next[ctx] = info_virtual_reg[ctx];
      info_tag_next[ctx*TAG_W+:TAG_W] = info_tag_reg[ctx*TAG_W+:TAG_W];
      info_addr_next[ctx*VA_W+:VA_W] = info_addr_reg[ctx*VA_W+:VA_W];
      // both channels can report in one cycle; the write response is taken first
      if (write_error && !info_valid_next[ctx]) begin
        info_valid_next[ctx] = 1'b1;
        info_virtual_next[ctx] = 1'b0;
        info_tag_next[ctx*TAG_W+:TAG_W] = err_write_tag;
        info_addr_next[ctx*VA_W+:VA_W] = {{(VA_W - `JV_PA_W) {1'b0}}, err_write_addr};
      end else if (lookup_error && !info_valid_next[ctx]) begin
        info_valid_next[ctx] = 1'b1;
        info_virtual_next[ctx] = 1'b1;
        info_tag_next[ctx*TAG_W+:TAG_W] = err_lookup_tag;
        info_addr_next[ctx*VA_W+:VA_W] = err_lookup_addr;
      end

      // counter events
      counter_event[ctx*COUNTER_N+CNT_LOAD_OPS] = ev_load_op[ctx];
      counter_event[ctx*COUNTER_N+CNT_STORE_OPS] = ev_store_op[ctx];
      counter_event[ctx*COUNTER_N+CNT_READ_BEATS] = ev_read_beat[ctx];
      counter_event[ctx*COUNTER_N+CNT_WRITE_BEATS] = ev_write_beat[ctx];
      counter_event[ctx*COUNTER_N+CNT_TLB_MISSES] = ev_tlb_miss[ctx];
      counter_event[ctx*COUNTER_N+CNT_HAZARD] = ev_hazard[ctx];
    end

    for (index = 0; index < CTX_N * COUNTER_N; index = index + 1) begin
      counter_next[index*COUNTER_W+:COUNTER_W] = counter_reg[index*COUNTER_W+:COUNTER_W] +
          {{(COUNTER_W - 1) {1'b0}}, counter_event[index]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_reg   <= {CTX_N{1'b1}};
      vpn_reg          <= {VPN_W{1'b0}};
      inval_valid_reg  <= 1'b0;
      inval_ctx_reg    <= {CTX_N{1'b0}};
      inval_page_reg   <= 1'b0;
      error_reg        <= {(CTX_N * ERROR_W) {1'b0}};
      info_valid_reg   <= {CTX_N{1'b0}};
      info_virtual_reg <= {CTX_N{1'b0}};
      info_tag_reg     <= {(CTX_N * TAG_W) {1'b0}};
      info_addr_reg    <= {(CTX_N * VA_W) {1'b0}};
      counter_reg      <= {(CTX_N * COUNTER_N * COUNTER_W) {1'b0}};
    end else begin
      irq_enable_reg <= irq_enable_next;
      vpn_reg <= vpn_next;
      // lanes left out of the write count as zero
      inval_valid_reg <= inval_write;
      inval_ctx_reg <= s_apb_pwdata[CTX_N-1:0] & {CTX_N{s_apb_pstrb[0] && inval_write}};
      inval_page_reg   <= s_apb_pwdata[INVAL_PAGE_BIT] && s_apb_pstrb[INVAL_PAGE_BIT/BYTE_W] &&
          inval_write;
      error_reg <= error_next;
      info_valid_reg <= info_valid_next;
      info_virtual_reg <= info_virtual_next;
      info_tag_reg <= info_tag_next;
      info_addr_reg <= info_addr_next;
      counter_reg <= counter_next;
    end
  end

  // read words
  always @* begin : read_words
    integer ctx;
    integer index;

    ctx_word = {(CTX_N * REG_N * DATA_W) {1'b0}};

    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      ctx_word[(ctx*REG_N+REG_ERROR)*DATA_W+:ERROR_W] = error_reg[ctx*ERROR_W+:ERROR_W];
      ctx_word[(ctx*REG_N+REG_INFO)*DATA_W+:TAG_W] = info_tag_reg[ctx*TAG_W+:TAG_W];
      ctx_word[(ctx*REG_N+REG_INFO)*DATA_W+INFO_VIRTUAL_BIT] = info_virtual_reg[ctx];
      ctx_word[(ctx*REG_N+REG_INFO)*DATA_W+INFO_VALID_BIT] = info_valid_reg[ctx];
      ctx_word[(ctx*REG_N+REG_ADDR_LO)*DATA_W+:DATA_W] = info_addr_reg[ctx*VA_W+:DATA_W];
      ctx_word[(ctx*REG_N+REG_ADDR_HI)*DATA_W+:ADDR_HI_W] =
          info_addr_reg[ctx*VA_W+DATA_W+:ADDR_HI_W];

      for (index = 0; index < COUNTER_N; index = index + 1) begin
        ctx_word[(ctx*REG_N+REG_LOAD_OPS+index)*DATA_W+:DATA_W] =
            counter_reg[(ctx*COUNTER_N+index)*COUNTER_W+:COUNTER_W];
      end
    end
  end

  // read mux, registers as they stand before this cycle's updates; the
  // invalidation register reads as zero
  always @* begin : read_mux
    integer ctx;
    integer index;

    read_data = {DATA_W{1'b0}};
    if (block_hit_reg[SEL_ID]) begin
      read_data = `JV_LSU_BLOCK_ID;
    end
    if (block_hit_reg[SEL_STATUS]) begin
      read_data[CTX_N-1:0] = req_idle & agen_idle & load_idle & store_idle;
    end
    if (block_hit_reg[SEL_IRQ_ENABLE]) begin
      read_data[CTX_N-1:0] = irq_enable_reg;
    end
    if (block_hit_reg[SEL_VPN_LO]) begin
      read_data = vpn_reg[DATA_W-1:0];
    end
    if (block_hit_reg[SEL_VPN_HI]) begin
      read_data[VPN_HI_W-1:0] = vpn_reg[VPN_W-1:DATA_W];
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
  assign irq           = rst_n && (|(error_or_ctx & irq_enable_reg));
  assign inval_valid   = inval_valid_reg;
  assign inval_ctx     = inval_ctx_reg;
  assign inval_page    = inval_page_reg;
  assign inval_vpn     = vpn_reg;

  genvar c;
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_irq
      assign error_or_ctx[c] = |error_reg[c*ERROR_W+:ERROR_W];
    end
  endgenerate

endmodule
