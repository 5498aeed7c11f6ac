`ifndef JV_DEFS_VH
`define JV_DEFS_VH

// primary counts, each open to a +define+ override
// contexts must be a power of two, and physical registers a multiple of the banks
`ifndef JV_CTX_N
`define JV_CTX_N 4
`endif
`ifndef JV_AREG_N
`define JV_AREG_N 32
`endif
`ifndef JV_PREG_N
`define JV_PREG_N 160
`endif
`ifndef JV_BANK_N
`define JV_BANK_N 4
`endif
`ifndef JV_ROB_N
`define JV_ROB_N 16
`endif
`ifndef JV_IQ_DEPTH
`define JV_IQ_DEPTH 8
`endif
`ifndef JV_IQ_AFULL_FREE
`define JV_IQ_AFULL_FREE 3
`endif
`ifndef JV_UQ_DEPTH
`define JV_UQ_DEPTH 8
`endif
`ifndef JV_LANE_N
`define JV_LANE_N 16
`endif
`ifndef JV_LAND_DEPTH
`define JV_LAND_DEPTH 16
`endif
`ifndef JV_RESERVE
`define JV_RESERVE 2
`endif

// load-store unit counts, per context unless named otherwise
`ifndef JV_LSU_REQ_DEPTH
`define JV_LSU_REQ_DEPTH 8
`endif
`ifndef JV_LSU_REQ_AFULL_FREE
`define JV_LSU_REQ_AFULL_FREE 3
`endif
`ifndef JV_TLB_N
`define JV_TLB_N 32
`endif
`ifndef JV_LOAD_ROWS
`define JV_LOAD_ROWS 32
`endif
`ifndef JV_STORE_PEND_N
`define JV_STORE_PEND_N 20
`endif
`ifndef JV_STORE_ROWS
`define JV_STORE_ROWS 32
`endif
`ifndef JV_INDEX_ROWS
`define JV_INDEX_ROWS 4
`endif

// widths fixed by the op word, the formats and the register map
`define JV_TAG_W 8
`define JV_SCALAR_W 16
`define JV_FLAG_W 5
`define JV_LDSEQ_W 5
`define JV_WEIGHT_W 4
`define JV_TURN_W 10

// exponent summary bits of a register half
`define JV_SUM_W 3
`define JV_SUM_E190 0
`define JV_SUM_O190 1
`define JV_SUM_O254 2

// derived sizes
`define JV_CTX_W ((`JV_CTX_N > 1) ? $clog2(`JV_CTX_N) : 1)
`define JV_AREG_W ($clog2(`JV_AREG_N))
`define JV_BANK_W ($clog2(`JV_BANK_N))
`define JV_PORT_N (2 * `JV_BANK_N)
`define JV_ROW_N (`JV_PREG_N / `JV_BANK_N)
`define JV_ROW_W ($clog2(`JV_ROW_N))
`define JV_PREG_W (`JV_ROW_W + `JV_BANK_W)
`define JV_ROB_W ($clog2(`JV_ROB_N))
`define JV_IQ_CNT_W ($clog2(`JV_IQ_DEPTH + 1))
`define JV_LANE_W ($clog2(`JV_LANE_N))
`define JV_VLEN (32 * `JV_LANE_N)
`define JV_HALF_W (`JV_VLEN / 2)
`define JV_ELEM_W (`JV_LANE_W + 1)

// registers free at reset, their count width, and the part of them outside the reserves
`define JV_FREE_N (`JV_PREG_N - `JV_CTX_N * `JV_AREG_N)
`define JV_FREE_W ($clog2(`JV_FREE_N + 1))
`define JV_SHARED_REGS (`JV_FREE_N - `JV_CTX_N * `JV_RESERVE)

// a field of width w whose lowest bit is lsb
`define JV_FIELD(lsb, w) ((lsb) + (w) - 1):(lsb)

// opcodes; 16 to 31 are reserved for later units
`define JV_OPC_W 5
`define JV_OPC_FMAW_VV 5'd0
`define JV_OPC_FMAW_VF 5'd1
`define JV_OPC_FMA_VV 5'd2
`define JV_OPC_CVT_N 5'd3
`define JV_OPC_CVT_W 5'd4
`define JV_OPC_MOV 5'd5
`define JV_OPC_LD 5'd6
`define JV_OPC_ST 5'd7
`define JV_OPC_LDS_H 5'd8
`define JV_OPC_LDS_W 5'd9
`define JV_OPC_STS_H 5'd10
`define JV_OPC_STS_W 5'd11
`define JV_OPC_LDX_H 5'd12
`define JV_OPC_LDX_W 5'd13
`define JV_OPC_STX_H 5'd14
`define JV_OPC_STX_W 5'd15

// opcode bits of the strided and indexed ops 8 to 15
`define JV_OPC_MEM_BIT 3
`define JV_OPC_INDEXED_BIT 2
`define JV_OPC_STORE_BIT 1
`define JV_OPC_WORD_BIT 0

// decoded opcodes, three bits once the illegal bit is split off
`define JV_UOPC_W 3
`define JV_UOPC_FMAW_VV 3'd0
`define JV_UOPC_FMAW_VF 3'd1
`define JV_UOPC_FMA_VV 3'd2
`define JV_UOPC_CVT_N 3'd3
`define JV_UOPC_CVT_W 3'd4
`define JV_UOPC_MOV 3'd5
`define JV_UOPC_LD 3'd6
`define JV_UOPC_ST 3'd7

// rounding modes
`define JV_RM_W 3
`define JV_RM_RNE 3'd0
`define JV_RM_RTZ 3'd1
`define JV_RM_RDN 3'd2
`define JV_RM_RUP 3'd3
`define JV_RM_RMM 3'd4
`define JV_RM_DYN 3'd7

// flag bits
`define JV_FLAG_NX 0
`define JV_FLAG_UF 1
`define JV_FLAG_OF 2
`define JV_FLAG_DZ 3
`define JV_FLAG_NV 4

// trap causes
`define JV_CAUSE_W 2
`define JV_CAUSE_NONE 2'd0
`define JV_CAUSE_OVERFLOW 2'd1
`define JV_CAUSE_ILLEGAL 2'd2
`define JV_CAUSE_MEMFAULT 2'd3

// convert kinds
`define JV_CVTK_W 2
`define JV_CVTK_NARROW 2'd0
`define JV_CVTK_WIDEN 2'd1
`define JV_CVTK_MOVE 2'd2

// canonical quiet nans
`define JV_F32_QNAN 32'h7fc00000
`define JV_BF16_QNAN 16'h7fc0

// op word
`define JV_OP_OPC_LSB 0
`define JV_OP_RM_LSB (`JV_OP_OPC_LSB + `JV_OPC_W)
`define JV_OP_VD_LSB (`JV_OP_RM_LSB + `JV_RM_W)
`define JV_OP_VA_LSB (`JV_OP_VD_LSB + `JV_AREG_W)
`define JV_OP_VB_LSB (`JV_OP_VA_LSB + `JV_AREG_W)
`define JV_OP_VC_LSB (`JV_OP_VB_LSB + `JV_AREG_W)
`define JV_OP_SCALAR_LSB (`JV_OP_VC_LSB + `JV_AREG_W)
`define JV_OP_TAG_LSB (`JV_OP_SCALAR_LSB + `JV_SCALAR_W)
`define JV_OP_W (`JV_OP_TAG_LSB + `JV_TAG_W)
`define JV_OP_OPC `JV_FIELD(`JV_OP_OPC_LSB, `JV_OPC_W)
`define JV_OP_RM `JV_FIELD(`JV_OP_RM_LSB, `JV_RM_W)
`define JV_OP_VD `JV_FIELD(`JV_OP_VD_LSB, `JV_AREG_W)
`define JV_OP_VA `JV_FIELD(`JV_OP_VA_LSB, `JV_AREG_W)
`define JV_OP_VB `JV_FIELD(`JV_OP_VB_LSB, `JV_AREG_W)
`define JV_OP_VC `JV_FIELD(`JV_OP_VC_LSB, `JV_AREG_W)
`define JV_OP_SCALAR `JV_FIELD(`JV_OP_SCALAR_LSB, `JV_SCALAR_W)
`define JV_OP_TAG `JV_FIELD(`JV_OP_TAG_LSB, `JV_TAG_W)

// decoded op in the issue queue
`define JV_UOP_OPC_LSB 0
`define JV_UOP_ILLEGAL (`JV_UOP_OPC_LSB + `JV_UOPC_W)
`define JV_UOP_RM_LSB (`JV_UOP_ILLEGAL + 1)
`define JV_UOP_TRAP_EN (`JV_UOP_RM_LSB + `JV_RM_W)
`define JV_UOP_VD_LSB (`JV_UOP_TRAP_EN + 1)
`define JV_UOP_VA_LSB (`JV_UOP_VD_LSB + `JV_AREG_W)
`define JV_UOP_VB_LSB (`JV_UOP_VA_LSB + `JV_AREG_W)
`define JV_UOP_VC_LSB (`JV_UOP_VB_LSB + `JV_AREG_W)
`define JV_UOP_SCALAR_LSB (`JV_UOP_VC_LSB + `JV_AREG_W)
`define JV_UOP_TAG_LSB (`JV_UOP_SCALAR_LSB + `JV_SCALAR_W)
`define JV_UOP_LDSEQ_LSB (`JV_UOP_TAG_LSB + `JV_TAG_W)
`define JV_UOP_INDEXED (`JV_UOP_LDSEQ_LSB + `JV_LDSEQ_W)
`define JV_UOP_PAIR (`JV_UOP_INDEXED + 1)
`define JV_UOP_W (`JV_UOP_PAIR + 1)
`define JV_UOP_OPC `JV_FIELD(`JV_UOP_OPC_LSB, `JV_UOPC_W)
`define JV_UOP_RM `JV_FIELD(`JV_UOP_RM_LSB, `JV_RM_W)
`define JV_UOP_VD `JV_FIELD(`JV_UOP_VD_LSB, `JV_AREG_W)
`define JV_UOP_VA `JV_FIELD(`JV_UOP_VA_LSB, `JV_AREG_W)
`define JV_UOP_VB `JV_FIELD(`JV_UOP_VB_LSB, `JV_AREG_W)
`define JV_UOP_VC `JV_FIELD(`JV_UOP_VC_LSB, `JV_AREG_W)
`define JV_UOP_SCALAR `JV_FIELD(`JV_UOP_SCALAR_LSB, `JV_SCALAR_W)
`define JV_UOP_TAG `JV_FIELD(`JV_UOP_TAG_LSB, `JV_TAG_W)
`define JV_UOP_LDSEQ `JV_FIELD(`JV_UOP_LDSEQ_LSB, `JV_LDSEQ_W)

// dispatch bus from rename to the scheduler and the memory path
`define JV_DISP_CTX_LSB 0
`define JV_DISP_ROB_LSB (`JV_DISP_CTX_LSB + `JV_CTX_W)
`define JV_DISP_OPC_LSB (`JV_DISP_ROB_LSB + `JV_ROB_W)
`define JV_DISP_RM_LSB (`JV_DISP_OPC_LSB + `JV_UOPC_W)
`define JV_DISP_PD0_LSB (`JV_DISP_RM_LSB + `JV_RM_W)
`define JV_DISP_PD1_LSB (`JV_DISP_PD0_LSB + `JV_PREG_W)
`define JV_DISP_PA0_LSB (`JV_DISP_PD1_LSB + `JV_PREG_W)
`define JV_DISP_PA1_LSB (`JV_DISP_PA0_LSB + `JV_PREG_W)
`define JV_DISP_PB_LSB (`JV_DISP_PA1_LSB + `JV_PREG_W)
`define JV_DISP_PC0_LSB (`JV_DISP_PB_LSB + `JV_PREG_W)
`define JV_DISP_PC1_LSB (`JV_DISP_PC0_LSB + `JV_PREG_W)
`define JV_DISP_SCALAR_LSB (`JV_DISP_PC1_LSB + `JV_PREG_W)
`define JV_DISP_LDSEQ_LSB (`JV_DISP_SCALAR_LSB + `JV_SCALAR_W)
`define JV_DISP_TAG_LSB (`JV_DISP_LDSEQ_LSB + `JV_LDSEQ_W)
`define JV_DISP_TRAP_EN (`JV_DISP_TAG_LSB + `JV_TAG_W)
`define JV_DISP_INDEXED (`JV_DISP_TRAP_EN + 1)
`define JV_DISP_PAIR (`JV_DISP_INDEXED + 1)
`define JV_DISP_W (`JV_DISP_PAIR + 1)
`define JV_DISP_CTX `JV_FIELD(`JV_DISP_CTX_LSB, `JV_CTX_W)
`define JV_DISP_ROB `JV_FIELD(`JV_DISP_ROB_LSB, `JV_ROB_W)
`define JV_DISP_OPC `JV_FIELD(`JV_DISP_OPC_LSB, `JV_UOPC_W)
`define JV_DISP_RM `JV_FIELD(`JV_DISP_RM_LSB, `JV_RM_W)
`define JV_DISP_PD0 `JV_FIELD(`JV_DISP_PD0_LSB, `JV_PREG_W)
`define JV_DISP_PD1 `JV_FIELD(`JV_DISP_PD1_LSB, `JV_PREG_W)
`define JV_DISP_PA0 `JV_FIELD(`JV_DISP_PA0_LSB, `JV_PREG_W)
`define JV_DISP_PA1 `JV_FIELD(`JV_DISP_PA1_LSB, `JV_PREG_W)
`define JV_DISP_PB `JV_FIELD(`JV_DISP_PB_LSB, `JV_PREG_W)
`define JV_DISP_PC0 `JV_FIELD(`JV_DISP_PC0_LSB, `JV_PREG_W)
`define JV_DISP_PC1 `JV_FIELD(`JV_DISP_PC1_LSB, `JV_PREG_W)
`define JV_DISP_SCALAR `JV_FIELD(`JV_DISP_SCALAR_LSB, `JV_SCALAR_W)
`define JV_DISP_LDSEQ `JV_FIELD(`JV_DISP_LDSEQ_LSB, `JV_LDSEQ_W)
`define JV_DISP_TAG `JV_FIELD(`JV_DISP_TAG_LSB, `JV_TAG_W)

// group completion event to the reorder buffers
`define JV_DONE_CTX_LSB 0
`define JV_DONE_ROB_LSB (`JV_DONE_CTX_LSB + `JV_CTX_W)
`define JV_DONE_GRP (`JV_DONE_ROB_LSB + `JV_ROB_W)
`define JV_DONE_FLAGS_LSB (`JV_DONE_GRP + 1)
`define JV_DONE_EXC (`JV_DONE_FLAGS_LSB + `JV_FLAG_W)
`define JV_DONE_LANE_LSB (`JV_DONE_EXC + 1)
`define JV_DONE_W (`JV_DONE_LANE_LSB + `JV_LANE_W)
`define JV_DONE_CTX `JV_FIELD(`JV_DONE_CTX_LSB, `JV_CTX_W)
`define JV_DONE_ROB `JV_FIELD(`JV_DONE_ROB_LSB, `JV_ROB_W)
`define JV_DONE_FLAGS `JV_FIELD(`JV_DONE_FLAGS_LSB, `JV_FLAG_W)
`define JV_DONE_LANE `JV_FIELD(`JV_DONE_LANE_LSB, `JV_LANE_W)

// execution tag carried through the fma and convert pipelines
`define JV_XTAG_CTX_LSB 0
`define JV_XTAG_ROB_LSB (`JV_XTAG_CTX_LSB + `JV_CTX_W)
`define JV_XTAG_GRP (`JV_XTAG_ROB_LSB + `JV_ROB_W)
`define JV_XTAG_PD_LSB (`JV_XTAG_GRP + 1)
`define JV_XTAG_W (`JV_XTAG_PD_LSB + `JV_PREG_W)
`define JV_XTAG_CTX `JV_FIELD(`JV_XTAG_CTX_LSB, `JV_CTX_W)
`define JV_XTAG_ROB `JV_FIELD(`JV_XTAG_ROB_LSB, `JV_ROB_W)
`define JV_XTAG_PD `JV_FIELD(`JV_XTAG_PD_LSB, `JV_PREG_W)

// what the vector unit made of an op in its write cycle
`define JV_MARK_W 2
`define JV_MARK_TAKEN 2'd0
`define JV_MARK_DROPPED 2'd1
`define JV_MARK_DISCARDED 2'd2
`define JV_MARK_ILLEGAL 2'd3

// memory-op request as kept in the request queue; live is a taken op not cancelled by a trap
`define JV_KIND_LOAD 1'b0
`define JV_KIND_STORE 1'b1
`define JV_MODE_W 2
`define JV_MODE_UNIT 2'd0
`define JV_MODE_STRIDED 2'd1
`define JV_MODE_INDEXED 2'd2
`define JV_SIZE_HALF 1'b0
`define JV_SIZE_WORD 1'b1
`define JV_VA_W 48
`define JV_PA_W 40
`define JV_STRIDE_W 32
`define JV_INDEX_W 32
`define JV_REQ_KIND 0
`define JV_REQ_MODE_LSB (`JV_REQ_KIND + 1)
`define JV_REQ_SIZE (`JV_REQ_MODE_LSB + `JV_MODE_W)
`define JV_REQ_LIVE (`JV_REQ_SIZE + 1)
`define JV_REQ_TAG_LSB (`JV_REQ_LIVE + 1)
`define JV_REQ_BASE_LSB (`JV_REQ_TAG_LSB + `JV_TAG_W)
`define JV_REQ_STRIDE_LSB (`JV_REQ_BASE_LSB + `JV_VA_W)
`define JV_REQ_W (`JV_REQ_STRIDE_LSB + `JV_STRIDE_W)
`define JV_REQ_MODE `JV_FIELD(`JV_REQ_MODE_LSB, `JV_MODE_W)
`define JV_REQ_TAG `JV_FIELD(`JV_REQ_TAG_LSB, `JV_TAG_W)
`define JV_REQ_BASE `JV_FIELD(`JV_REQ_BASE_LSB, `JV_VA_W)
`define JV_REQ_STRIDE `JV_FIELD(`JV_REQ_STRIDE_LSB, `JV_STRIDE_W)

// streams between the vector unit and the load-store unit
`define JV_CHECK_W (2 * `JV_LANE_N)
`define JV_INDEX_PER_BEAT (`JV_HALF_W / `JV_INDEX_W)

// memory and pages
`define JV_PAGE_W 12
`define JV_VPN_W (`JV_VA_W - `JV_PAGE_W)
`define JV_PPN_W (`JV_PA_W - `JV_PAGE_W)
`define JV_BLOCK_BYTES (`JV_HALF_W / 8)
`define JV_BLOCK_W ($clog2(`JV_BLOCK_BYTES))
`define JV_ACCESS_ELEMS 4

// axi4 manager port; ids are context numbers
`define JV_AXI_ADDR_W `JV_PA_W
`define JV_AXI_DATA_W `JV_HALF_W
`define JV_AXI_STRB_W (`JV_AXI_DATA_W / 8)
`define JV_AXI_ID_W `JV_CTX_W
`define JV_AXI_LEN_W 8
`define JV_AXI_MAX_BEATS 3
`define JV_AXI_SIZE 3'd5
`define JV_AXI_BURST_INCR 2'b01
`define JV_AXI_CACHE 4'b0011
`define JV_AXI_PROT 3'b000
`define JV_AXI_RESP_OKAY 2'b00
`define JV_AXI_RESP_EXOKAY 2'b01
`define JV_AXI_RESP_SLVERR 2'b10
`define JV_AXI_RESP_DECERR 2'b11

// page-table walk port; the tag names the context and the lookup port
`define JV_LOOKUP_ACCESS 1'b0
`define JV_LOOKUP_WRITE 1'b1
`define JV_WALK_TAG_PORT 0
`define JV_WALK_TAG_CTX_LSB 1
`define JV_WALK_TAG_W (`JV_WALK_TAG_CTX_LSB + `JV_CTX_W)
`define JV_WALK_TAG_CTX `JV_FIELD(`JV_WALK_TAG_CTX_LSB, `JV_CTX_W)

// load-store unit sizes
`define JV_LSU_REQ_CNT_W ($clog2(`JV_LSU_REQ_DEPTH + 1))
`define JV_TLB_W ($clog2(`JV_TLB_N))
`define JV_LOAD_ROW_W ($clog2(`JV_CTX_N * `JV_LOAD_ROWS))
`define JV_STORE_ROW_W ($clog2(`JV_CTX_N * `JV_STORE_ROWS))
`define JV_STORE_PEND_W ($clog2(`JV_STORE_PEND_N))
`define JV_INDEX_ROW_W ($clog2(`JV_CTX_N * `JV_INDEX_ROWS))
`define JV_INDEX_CREDIT_W ($clog2(`JV_INDEX_ROWS + 1))

// apb register map, one block per context from the context base
`define JV_APB_ADDR_W 12
`define JV_REG_ID 12'h000
`define JV_REG_STATUS 12'h004
`define JV_REG_CTX_BASE 12'h100
`define JV_REG_CTX_STRIDE 12'h040
`define JV_REG_CTRL 6'h00
`define JV_REG_FLAGS 6'h04
`define JV_REG_ERROR 6'h08
`define JV_REG_TRAP_INFO 6'h0c
`define JV_REG_TRAP_COUNT 6'h10
`define JV_REG_OPS_ACCEPTED 6'h14
`define JV_REG_OPS_DISCARDED 6'h18
`define JV_REG_FMA_SLOTS 6'h1c
`define JV_REG_CVT_GROUPS 6'h20
`define JV_REG_AFULL_CYCLES 6'h24
`define JV_REG_FMA_LOST 6'h28
`define JV_REG_TURN_LIMIT 6'h2c
`define JV_BLOCK_ID 32'h4a560100

// load-store registers, in the cluster window from its base
`define JV_CLUSTER_APB_ADDR_W 13
`define JV_LSU_APB_BASE 13'h1000
`define JV_LSU_REG_ID 12'h000
`define JV_LSU_REG_STATUS 12'h004
`define JV_LSU_REG_IRQ_ENABLE 12'h008
`define JV_LSU_REG_TLB_INVAL 12'h00c
`define JV_LSU_REG_TLB_INVAL_VPN_LO 12'h010
`define JV_LSU_REG_TLB_INVAL_VPN_HI 12'h014
`define JV_LSU_REG_CTX_BASE 12'h100
`define JV_LSU_REG_CTX_STRIDE 12'h040
`define JV_LSU_REG_ERROR 6'h00
`define JV_LSU_REG_STORE_ERROR_INFO 6'h04
`define JV_LSU_REG_STORE_ERROR_ADDR_LO 6'h08
`define JV_LSU_REG_STORE_ERROR_ADDR_HI 6'h0c
`define JV_LSU_REG_LOAD_OPS 6'h10
`define JV_LSU_REG_STORE_OPS 6'h14
`define JV_LSU_REG_READ_BEATS 6'h18
`define JV_LSU_REG_WRITE_BEATS 6'h1c
`define JV_LSU_REG_TLB_MISSES 6'h20
`define JV_LSU_REG_HAZARD_CYCLES 6'h24
`define JV_LSU_ERROR_OVERFLOW 0
`define JV_LSU_ERROR_INDEX 1
`define JV_LSU_ERROR_WRITE 2
`define JV_LSU_ERROR_WRITE_LOOKUP 3
`define JV_LSU_ERROR_STORE_PROTO 4
`define JV_LSU_BLOCK_ID 32'h4a4c0100

`endif
