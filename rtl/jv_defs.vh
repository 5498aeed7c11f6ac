`ifndef JV_DEFS_VH
`define JV_DEFS_VH

// block sizes
`define JV_CTX_N 4
`define JV_CTX_W 2
`define JV_AREG_N 32
`define JV_AREG_W 5
`define JV_PREG_N 160
`define JV_PREG_W 8
`define JV_BANK_N 4
`define JV_BANK_W 2
`define JV_PORT_N 8
`define JV_ROW_N 40
`define JV_ROW_W 6
`define JV_ROB_N 16
`define JV_ROB_W 4
`define JV_IQ_DEPTH 8
`define JV_IQ_CNT_W 4
`define JV_IQ_AFULL_FREE 3
`define JV_UQ_DEPTH 8
`define JV_LANE_N 16
`define JV_LANE_W 4
`define JV_VLEN 512
`define JV_HALF_W 256
`define JV_TAG_W 8
`define JV_SCALAR_W 16
`define JV_FLAG_W 5
`define JV_ELEM_W 5
`define JV_LDSEQ_W 5
`define JV_WEIGHT_W 4
`define JV_RESERVE 2
`define JV_SHARED_REGS 24
`define JV_LAND_DEPTH 16

// op word
`define JV_OP_W 51
`define JV_OP_OPC 3:0
`define JV_OP_RM 6:4
`define JV_OP_VD 11:7
`define JV_OP_VA 16:12
`define JV_OP_VB 21:17
`define JV_OP_VC 26:22
`define JV_OP_SCALAR 42:27
`define JV_OP_TAG 50:43

// opcodes
`define JV_OPC_W 4
`define JV_OPC_FMAW_VV 4'd0
`define JV_OPC_FMAW_VF 4'd1
`define JV_OPC_FMA_VV 4'd2
`define JV_OPC_CVT_N 4'd3
`define JV_OPC_CVT_W 4'd4
`define JV_OPC_MOV 4'd5
`define JV_OPC_LD 4'd6
`define JV_OPC_ST 4'd7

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
`define JV_CAUSE_LDFAULT 2'd3

// convert kinds
`define JV_CVTK_W 2
`define JV_CVTK_NARROW 2'd0
`define JV_CVTK_WIDEN 2'd1
`define JV_CVTK_MOVE 2'd2

// canonical quiet nans
`define JV_F32_QNAN 32'h7fc00000
`define JV_BF16_QNAN 16'h7fc0

// decoded op in the issue queue
`define JV_UOP_W 57
`define JV_UOP_OPC 2:0
`define JV_UOP_ILLEGAL 3
`define JV_UOP_RM 6:4
`define JV_UOP_TRAP_EN 7
`define JV_UOP_VD 12:8
`define JV_UOP_VA 17:13
`define JV_UOP_VB 22:18
`define JV_UOP_VC 27:23
`define JV_UOP_SCALAR 43:28
`define JV_UOP_TAG 51:44
`define JV_UOP_LDSEQ 56:52

// dispatch bus from rename to the scheduler and the memory path
`define JV_DISP_W 98
`define JV_DISP_CTX 1:0
`define JV_DISP_ROB 5:2
`define JV_DISP_OPC 8:6
`define JV_DISP_RM 11:9
`define JV_DISP_PD0 19:12
`define JV_DISP_PD1 27:20
`define JV_DISP_PA0 35:28
`define JV_DISP_PA1 43:36
`define JV_DISP_PB 51:44
`define JV_DISP_PC0 59:52
`define JV_DISP_PC1 67:60
`define JV_DISP_SCALAR 83:68
`define JV_DISP_LDSEQ 88:84
`define JV_DISP_TAG 96:89
`define JV_DISP_TRAP_EN 97

// group completion event to the reorder buffers
`define JV_DONE_W 17
`define JV_DONE_CTX 1:0
`define JV_DONE_ROB 5:2
`define JV_DONE_GRP 6
`define JV_DONE_FLAGS 11:7
`define JV_DONE_EXC 12
`define JV_DONE_LANE 16:13

// execution tag carried through the fma and convert pipelines
`define JV_XTAG_W 15
`define JV_XTAG_CTX 1:0
`define JV_XTAG_ROB 5:2
`define JV_XTAG_GRP 6
`define JV_XTAG_PD 14:7

// apb register map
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
`define JV_BLOCK_ID 32'h4a560100

`endif
