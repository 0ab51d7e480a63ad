# Formal proofs

FORMAL_OUT := $(BUILD)/formal
SBY ?= sby
FORMAL_TIMEOUT ?= 600

# Each proof is a task of one .sby file in dv/formal, named file.task
FORMAL_PROOFS := \
  bhr_fifo.depth3 bhr_fifo.depth4 bhr_fifo.ram4 bhr_fifo.cover \
  bhr_skid.prove bhr_skid.cover \
  bhr_rr_arb.n3 bhr_rr_arb.n4 bhr_rr_arb.cover \
  bhr_age_matrix.n4 bhr_age_matrix.n5 bhr_age_matrix.cover \
  bhr_mem.full bhr_mem.sort bhr_mem.full_cover bhr_mem.sort_cover \
  bhr_mem_writer.bounded bhr_mem_writer.cover \
  bhr_ctx.prove bhr_ctx.cover \
  bhr_bin_free.depth4 bhr_bin_free.depth8 bhr_bin_free.cover \
  bhr_bin.bounded bhr_bin.chain bhr_bin.cover \
  bhr_ncache_mshr.bounded bhr_ncache_mshr.cover \
  bhr_ncache_bank.bounded bhr_ncache_bank.cover

.PHONY: formal formal-list

formal-list:
	@for proof in $(FORMAL_PROOFS); do echo $$proof; done

# Run every proof, JOBS at a time, then count them. A proof passes only when the tool reports PASS.
# A failed proof that dv/known_issues.list names (as file.task) is counted apart and fails nothing.
formal:
	@rm -rf $(FORMAL_OUT)/results && mkdir -p $(FORMAL_OUT)/results
	@echo "formal: $(words $(FORMAL_PROOFS)) proofs, $(JOBS) at a time, logs in $(FORMAL_OUT)"
	-@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k -j $(JOBS) $(addprefix formal-run/,$(FORMAL_PROOFS))
	@passed=0; failed=0; known=0; \
	for proof in $(FORMAL_PROOFS); do \
	  if grep -q "	passed	" $(FORMAL_OUT)/results/$$proof 2> /dev/null; then \
	    passed=$$((passed + 1)); \
	  elif grep -q "^$$proof[[:space:]]*#" $(KNOWN_ISSUES) 2> /dev/null; then \
	    known=$$((known + 1)); echo "formal $$proof: failed, a known issue, see $(FORMAL_OUT)/$$proof.log"; \
	  else \
	    failed=$$((failed + 1)); echo "formal $$proof: FAILED, see $(FORMAL_OUT)/$$proof.log"; \
	  fi; \
	done; \
	cat $(FORMAL_OUT)/results/* > $(FORMAL_OUT)/results.tsv 2> /dev/null; \
	echo "$$passed passed, $$failed failed, $$known known issues failed"; \
	[ $$failed -eq 0 ]

formal-run/%:
	@proof=$*; file=$${proof%%.*}; task=$${proof#*.}; \
	dir=$(FORMAL_OUT)/$$proof; log=$(FORMAL_OUT)/$$proof.log; \
	echo "formal $$proof: started"; \
	start=$$(date +%s); \
	timeout $(FORMAL_TIMEOUT) $(SBY) -f dv/formal/$$file.sby -d $$dir $$task -f > $$log 2>&1; \
	rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	status=$$(cut -d ' ' -f 1 $$dir/status 2> /dev/null); \
	if [ $$rc -eq 0 ] && [ "$$status" = PASS ]; then result=passed; else result=failed; fi; \
	printf '%s\t%s\t%s\t%s\n' $$proof $$result "$${status:-none}" $$seconds > $(FORMAL_OUT)/results/$$proof; \
	echo "formal $$proof: $$result, $${status:-no status} (exit $$rc) in $$seconds s"
