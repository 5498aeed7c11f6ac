[tasks]
order
contract
reach
reach_contract

[options]
order: mode prove
contract: mode prove
order: depth 4
contract: depth 4
reach: mode cover
reach_contract: mode cover
reach: depth 16
reach_contract: depth 16

[engines]
smtbmc yices

[script]
order: read_slang -I. jv_issue.v jv_issue_formal.sv --top jv_issue_formal
reach: read_slang -I. jv_issue.v jv_issue_formal.sv --top jv_issue_formal
contract: read_slang -I. -DCORE_CONTRACT jv_issue.v jv_issue_formal.sv --top jv_issue_formal
reach_contract: read_slang -I. -DCORE_CONTRACT jv_issue.v jv_issue_formal.sv --top jv_issue_formal
prep -top jv_issue_formal

[files]
../../rtl/jv_defs.vh
../../rtl/jv_issue.v
jv_issue_formal.sv
