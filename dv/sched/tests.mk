# Tests of the traversal scheduler against its traversal model, with stand-ins for the rest
SCHED_RAYS := 1500

TESTS += sched_traverse
sched_traverse_F := dv/sched/sched_tb.f
sched_traverse_TOP := bhr_sched_tb
sched_traverse_SEEDS := 1 2
sched_traverse_RANDOM_INIT := bhr_sched
sched_traverse_ARGS := +test=traverse +rays=$(SCHED_RAYS)

# Fill faults, spill write errors and refill read errors
TESTS += sched_errors
sched_errors_F := dv/sched/sched_tb.f
sched_errors_TOP := bhr_sched_tb
sched_errors_SEEDS := 1 2
sched_errors_ARGS := +test=errors +rays=$(SCHED_RAYS)

# A spill area of two groups, so deep rays push past it
TESTS += sched_overflow
sched_overflow_F := dv/sched/sched_tb.f
sched_overflow_TOP := bhr_sched_tb
sched_overflow_SEEDS := 1
sched_overflow_ARGS := +test=overflow +rays=$(SCHED_RAYS)

# Abort of one context while its rays traverse
TESTS += sched_abort
sched_abort_F := dv/sched/sched_tb.f
sched_abort_TOP := bhr_sched_tb
sched_abort_SEEDS := 1
sched_abort_ARGS := +test=abort +rays=$(SCHED_RAYS)

# Issue rate with every context at its quota and short stand-in latencies; prints the steps a cycle
TESTS += sched_rate
sched_rate_F := dv/sched/sched_tb.f
sched_rate_TOP := bhr_sched_tb
sched_rate_SEEDS := 1
sched_rate_ARGS := +test=rate +rays=5000

# Reset in mid-traffic, with results, responses and a packet beat in the first cycle after it
TESTS += sched_reset
sched_reset_F := dv/sched/sched_tb.f
sched_reset_TOP := bhr_sched_tb
sched_reset_SEEDS := 1 2 3
sched_reset_RANDOM_INIT := bhr_sched
sched_reset_ARGS := +test=reset +rays=$(SCHED_RAYS)

# Issue pairing alone: three queues kept filled, so that one pairing could send two steps a cycle for
# good, then random occupancy and readiness, against the issue wait bound
TESTS += sched_issue_fair
sched_issue_fair_F := dv/sched/sched_issue_tb.f
sched_issue_fair_TOP := bhr_sched_issue_tb
sched_issue_fair_SEEDS := 1 2

# Quotas of 1, 4, 15 and 0 against packets of up to 16 rays, a quota of 0 raised later, and quota
# changes while rays are in flight
TESTS += sched_quota_small
sched_quota_small_F := dv/sched/sched_tb.f
sched_quota_small_TOP := bhr_sched_tb
sched_quota_small_SEEDS := 1 2
sched_quota_small_ARGS := +test=quota_small +rays=$(SCHED_RAYS)
