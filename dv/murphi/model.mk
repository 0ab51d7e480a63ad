# Node cache protocol models

NCACHE_MODEL_DIR := dv/murphi
NCACHE_MODEL_OUT := build/murphi
NCACHE_MODEL_RUN := $(NCACHE_MODEL_DIR)/run_model.sh
NCACHE_MODEL_MSG := $(NCACHE_MODEL_DIR)/ncache_msg.m
NCACHE_MODEL_PIPE := $(NCACHE_MODEL_DIR)/ncache_pipe.m

# Edits for the three-slot sizes. The run with three slots and two MSHRs leaves out
# the liveness check to stay inside five minutes.
NCACHE_MODEL_NO_LIVENESS := '/^liveness/,$$d'
NCACHE_MODEL_THREE_SLOTS := 's/SLOT_COUNT: 2;/SLOT_COUNT: 3;/' \
  's/WAY_COUNT: 2;/WAY_COUNT: 1;/' \
  's/BEAT_COUNT: 2;/BEAT_COUNT: 1;/'

.PHONY: model model-mutants

model:
	@status=0; \
	$(NCACHE_MODEL_RUN) msg $(NCACHE_MODEL_MSG) $(NCACHE_MODEL_OUT) pass || status=1; \
	$(NCACHE_MODEL_RUN) msg_3slot $(NCACHE_MODEL_MSG) $(NCACHE_MODEL_OUT) pass \
	  $(NCACHE_MODEL_THREE_SLOTS) 's/VERSION_MAX: 2;/VERSION_MAX: 1;/' || status=1; \
	$(NCACHE_MODEL_RUN) pipe $(NCACHE_MODEL_PIPE) $(NCACHE_MODEL_OUT) pass || status=1; \
	$(NCACHE_MODEL_RUN) pipe_3slot $(NCACHE_MODEL_PIPE) $(NCACHE_MODEL_OUT) pass \
	  $(NCACHE_MODEL_THREE_SLOTS) $(NCACHE_MODEL_NO_LIVENESS) || status=1; \
	$(NCACHE_MODEL_RUN) pipe_3slot_1mshr $(NCACHE_MODEL_PIPE) $(NCACHE_MODEL_OUT) pass \
	  $(NCACHE_MODEL_THREE_SLOTS) 's/MSHR_COUNT: 2;/MSHR_COUNT: 1;/' || status=1; \
	if [ $$status -ne 0 ]; then echo "model: FAIL"; exit 1; fi; \
	echo "model: all runs passed"

# Deliberate bugs and the architecture's first wording, applied to copies.
# Each copy must report the named error.
NCACHE_MUTANT_OUT := $(NCACHE_MODEL_OUT)/mutants

model-mutants:
	@status=0; \
	run() { name=$$1; model=$$2; expect=$$3; shift 3; \
	  $(NCACHE_MODEL_RUN) "$$name" "$$model" $(NCACHE_MUTANT_OUT) "$$expect" "$$@" || status=1; }; \
	msg=$(NCACHE_MODEL_MSG); pipe=$(NCACHE_MODEL_PIPE); nolive=$(NCACHE_MODEL_NO_LIVENESS); \
	run ce_window_search $$pipe "merge into a released MSHR" "$$nolive" \
	  's/WINDOW_CYCLES: 2;/WINDOW_CYCLES: 1;/'; \
	run ce_fault_window $$pipe "merge into a released MSHR" "$$nolive" \
	  's/mshr_complete(m, fault_queue);/queue_splice(fault_queue, mshrs[m].head, mshrs[m].tail); mshr_release(m);/'; \
	run ce_install_starved $$pipe "install waits without bound" $(NCACHE_MODEL_THREE_SLOTS) "$$nolive" \
	  's/issue_blocked := install_pending();/issue_blocked := false;/' \
	  's/return !install_pending()/return true/' \
	  's/INSTALL_WAIT_MAX: 5;/INSTALL_WAIT_MAX: 12;/'; \
	run ce_hold_register $$pipe "miss finds the bank head full" $(NCACHE_MODEL_THREE_SLOTS) "$$nolive" \
	  's/MSHR_COUNT: 2;/MSHR_COUNT: 1;/' \
	  's/^    case A_HOLD:/    case A_HOLD:\n      assert isundefined(hold_queue.head) "miss finds the bank head full";/'; \
	run ce_reuse_keeps_blocked $$msg "valid line is not fresh" "$$nolive" \
	  's/(install_ctxs\[c\] | keep\[c\]) & !mshrs\[m\].blocked\[c\];/install_ctxs[c] | keep[c];/'; \
	run bug_no_install_rule $$msg "hit read" "$$nolive" \
	  's/& !(exists s: slot_t do slots\[s\].phase = P_HIT end)/\& true/'; \
	run bug_no_window $$msg "second fetch of a line" "$$nolive" \
	  's/mshrs\[m\].window\[s\] := (slots\[s\].phase = P_MISS);/mshrs[m].window[s] := false;/'; \
	run bug_no_tag_reuse $$pipe "line valid in two ways" "$$nolive" \
	  's/if way_present(w) & ways\[w\].tag = mshrs\[n\].line then/if false then/'; \
	run bug_commit_no_block $$pipe "valid line is not fresh" "$$nolive" \
	  's/mshrs\[n\].blocked\[c\] := true;/mshrs[n].blocked[c] := false;/'; \
	run bug_no_bypass $$pipe "second MSHR for a line" "$$nolive" \
	  's/| (allocating(n) & slots\[data_stage.slot\].line = slots\[s\].line)) then/) then/'; \
	run bug_tag_read_not_blocking $$pipe "second fetch of a line" "$$nolive" \
	  's/^      !isundefined(tag_stage.slot)$$/      false/'; \
	run bug_no_context_check $$msg "fetched before its context's commit" "$$nolive" \
	  's/if ways\[w\].valid\[slots\[s\].ctx\] & ways\[w\].tag = slots\[s\].line then/if way_present(w) \& ways[w].tag = slots[s].line then/'; \
	run bug_free_on_error_beat $$msg "not filling" "$$nolive" \
	  's/if reads\[m\].beats_left = 0 then/if reads[m].beats_left = 0 | bad then/'; \
	run bug_lost_window_merge $$msg "slot held in more or fewer than one place" "$$nolive" \
	  's/^      queue_push(replay_queue, s);/      undefine next_slot[s];/'; \
	if [ $$status -ne 0 ]; then echo "model-mutants: FAIL"; exit 1; fi; \
	echo "model-mutants: every deliberate bug was caught"
