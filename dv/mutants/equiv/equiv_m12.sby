[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I. jv_issue.v jv_issue_mutant.v jv_issue_miter.sv --top jv_issue_miter
prep -top jv_issue_miter

[files]
jv_defs.vh
jv_issue.v
jv_issue_mutant.v
jv_issue_miter.sv
