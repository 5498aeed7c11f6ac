`ifndef JV_SCHED_FMA_VH
`define JV_SCHED_FMA_VH

// fma queue entry
`define JV_FQ_KIND_W 2
`define JV_FQ_ROB 0
`define JV_FQ_KIND (`JV_FQ_ROB + `JV_ROB_W)
`define JV_FQ_RM (`JV_FQ_KIND + `JV_FQ_KIND_W)
`define JV_FQ_PD0 (`JV_FQ_RM + `JV_RM_W)
`define JV_FQ_PD1 (`JV_FQ_PD0 + `JV_PREG_W)
`define JV_FQ_PA0 (`JV_FQ_PD1 + `JV_PREG_W)
`define JV_FQ_PB (`JV_FQ_PA0 + `JV_PREG_W)
`define JV_FQ_PC0 (`JV_FQ_PB + `JV_PREG_W)
`define JV_FQ_PC1 (`JV_FQ_PC0 + `JV_PREG_W)
`define JV_FQ_SCALAR (`JV_FQ_PC1 + `JV_PREG_W)
`define JV_FQ_TRAP_EN (`JV_FQ_SCALAR + `JV_SCALAR_W)
`define JV_FQ_W (`JV_FQ_TRAP_EN + 1)

// op kinds, the low bits of the decoded opcode
`define JV_FQ_KIND_FMAW_VF 2'd1
`define JV_FQ_KIND_FMA_VV 2'd2

// read cycles of one group and of one op
`define JV_PHASE_W 2
`define JV_SLOTS_W 3

// cycles ahead that a head op's readiness is known, one less than the longest slot hold
`define JV_AHEAD_N 5

// operands read in one read cycle, and the group's last read cycle
`define JV_PLAN_A 0
`define JV_PLAN_B 1
`define JV_PLAN_C 2
`define JV_PLAN_LAST 3

`endif
