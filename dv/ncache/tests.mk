# Tests of the node cache. They start from reset only: under a random initial state the RAM
# checkers report a read mismatch at the first clock edge, because their read-check flop starts set.
NCACHE_TESTS := basic same_line install_window fill_hit_set siblings tri_pick commit slverr fault_window \
  hold box_pair plru reuse_blocked ctx_lines reset random fault_merge splice_merge merge_run

define ncache_test
TESTS += ncache_$(1)
ncache_$(1)_F := dv/ncache/ncache_tb.f
ncache_$(1)_TOP := bhr_ncache_tb
ncache_$(1)_SEEDS := 1 2 3
ncache_$(1)_ARGS := +test=$(1)
endef

$(foreach test,$(NCACHE_TESTS),$(eval $(call ncache_test,$(test))))

# Read bandwidth and MSHR occupancy of a miss-heavy stream with a 100-cycle memory
TESTS += ncache_perf
ncache_perf_F := dv/ncache/ncache_tb.f
ncache_perf_TOP := bhr_ncache_tb
ncache_perf_SEEDS := 1
ncache_perf_ARGS := +test=perf
