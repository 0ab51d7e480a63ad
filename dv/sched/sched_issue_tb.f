-f rtl/common/common.f
rtl/sched/bhr_sched_pkg.sv
rtl/sched/bhr_sched_issue.sv
dv/sched/bhr_sched_issue_tb.sv
