rtl/sched/bhr_sched_pkg.sv
rtl/sched/bhr_sched_queue.sv
rtl/sched/bhr_sched_lists.sv
rtl/sched/bhr_sched_admit.sv
rtl/sched/bhr_sched_issue.sv
rtl/sched/bhr_sched_box.sv
rtl/sched/bhr_sched_leaf.sv
rtl/sched/bhr_sched_spill.sv
rtl/sched/bhr_sched_refill.sv
rtl/sched/bhr_sched.sv
rtl/sched/bhr_sched_chk.sv
