# Issue slot progress at MAX_ORDER 4, proved by k-induction. The bounds are
# the waits that end inside the unit, so the proof closes within a few steps.
[options]
timeout 600
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top tkv_issue_fv tkv_pkg.sv tkv_split_plan.sv tkv_issue_count.sv tkv_issue.sv tkv_issue_fv.sv
prep -top tkv_issue_fv

[files]
../../rtl/tkv_pkg.sv
../../rtl/tkv_split_plan.sv
../../rtl/tkv_issue_count.sv
../../rtl/tkv_issue.sv
tkv_issue_fv.sv
