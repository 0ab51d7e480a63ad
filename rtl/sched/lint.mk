# Lint of the traversal scheduler
LINT_UNITS += sched

sched_LINT_F := dv/sched/sched_lint.f
sched_LINT_TOP := bhr_sched_lint

# The harness holds whole interfaces of which the scheduler uses a part
lint-sched: LINT_WAIVERS += dv/sched/sched_lint.vlt
