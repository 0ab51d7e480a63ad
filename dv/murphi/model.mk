# Node cache protocol models

NCACHE_MODEL_DIR := dv/murphi
NCACHE_MODEL_OUT := $(BUILD)/murphi
NCACHE_MODEL_RUN := $(NCACHE_MODEL_DIR)/run_model.sh
NCACHE_MODEL_MSG := $(NCACHE_MODEL_DIR)/ncache_msg.m
NCACHE_MODEL_PIPE := $(NCACHE_MODEL_DIR)/ncache_pipe.m

# Edits for the other sizes
NCACHE_MODEL_NO_LIVENESS := '/^liveness/,$$d'
NCACHE_MODEL_THREE_SLOTS := 's/SLOT_COUNT: 2;/SLOT_COUNT: 3;/'
NCACHE_MODEL_ONE_WAY := 's/WAY_COUNT: 2;/WAY_COUNT: 1;/' 's/BEAT_COUNT: 2;/BEAT_COUNT: 1;/'

.PHONY: model model-mutants

model:
	@status=0; \
	$(NCACHE_MODEL_RUN) msg $(NCACHE_MODEL_MSG) $(NCACHE_MODEL_OUT) pass || status=1; \
	$(NCACHE_MODEL_RUN) msg_3slot $(NCACHE_MODEL_MSG) $(NCACHE_MODEL_OUT) pass \
	  $(NCACHE_MODEL_THREE_SLOTS) $(NCACHE_MODEL_ONE_WAY) 's/VERSION_MAX: 2;/VERSION_MAX: 1;/' || status=1; \
	$(NCACHE_MODEL_RUN) pipe $(NCACHE_MODEL_PIPE) $(NCACHE_MODEL_OUT) pass || status=1; \
	$(NCACHE_MODEL_RUN) pipe_2commit $(NCACHE_MODEL_PIPE) $(NCACHE_MODEL_OUT) pass \
	  's/VERSION_MAX: 1;/VERSION_MAX: 2;/' || status=1; \
	$(NCACHE_MODEL_RUN) pipe_3slot $(NCACHE_MODEL_PIPE) $(NCACHE_MODEL_OUT) pass \
	  $(NCACHE_MODEL_THREE_SLOTS) || status=1; \
	$(NCACHE_MODEL_RUN) pipe_3line $(NCACHE_MODEL_PIPE) $(NCACHE_MODEL_OUT) pass \
	  's/LINE_COUNT: 2;/LINE_COUNT: 3;/' || status=1; \
	$(NCACHE_MODEL_RUN) pipe_3slot_1way $(NCACHE_MODEL_PIPE) $(NCACHE_MODEL_OUT) pass \
	  $(NCACHE_MODEL_THREE_SLOTS) $(NCACHE_MODEL_ONE_WAY) || status=1; \
	$(NCACHE_MODEL_RUN) pipe_3slot_1mshr $(NCACHE_MODEL_PIPE) $(NCACHE_MODEL_OUT) pass \
	  $(NCACHE_MODEL_THREE_SLOTS) $(NCACHE_MODEL_ONE_WAY) 's/MSHR_COUNT: 2;/MSHR_COUNT: 1;/' || status=1; \
	if [ $$status -ne 0 ]; then echo "model: FAIL"; exit 1; fi; \
	echo "model: all runs passed"

# Deliberate bugs, applied to copies. Each copy must report the named error.
NCACHE_MUTANT_OUT := $(NCACHE_MODEL_OUT)/mutants

model-mutants:
	@status=0; \
	run() { name=$$1; model=$$2; expect=$$3; shift 3; \
	  $(NCACHE_MODEL_RUN) "$$name" "$$model" $(NCACHE_MUTANT_OUT) "$$expect" "$$@" || status=1; }; \
	msg=$(NCACHE_MODEL_MSG); pipe=$(NCACHE_MODEL_PIPE); nolive=$(NCACHE_MODEL_NO_LIVENESS); \
	run bug_no_forward $$pipe "second fetch of a line that is valid" "$$nolive" \
	  's/    if data_stage.valid & data_stage.op.kind = K_INSTALL & data_stage.write then/    if false then/'; \
	run bug_no_tag_reuse $$pipe "line valid in two ways" "$$nolive" \
	  's/if !isundefined(tags\[w\]) & tags\[w\] = mshrs\[m\].line & way_present(w) then/if false then/'; \
	run bug_commit_no_block $$pipe "valid line is not fresh" "$$nolive" \
	  's/      mshrs\[n\].blocked\[c\] := true;/      mshrs[n].blocked[c] := false;/'; \
	run bug_no_context_check $$pipe "fetched before its context's commit" "$$nolive" \
	  's/tags\[w\] = slots\[s\].line & ways\[w\].valid\[slots\[s\].ctx\] then/tags[w] = slots[s].line \& way_present(w) then/'; \
	run bug_closed_at_completion $$pipe "fill waits for its install" "$$nolive" \
	  's/  return (mshrs\[m\].state = M_FILL | mshrs\[m\].state = M_INSTALL)/  return mshrs[m].state = M_FILL/'; \
	run bug_failed_takes_merges $$pipe "slot held in more or fewer than one place" "$$nolive" \
	  's/  return (mshrs\[m\].state = M_FILL | mshrs\[m\].state = M_INSTALL)/  return mshrs[m].state != M_FREE/'; \
	run bug_hold_register $$pipe "miss finds the hold queue full" "$$nolive" \
	  $(NCACHE_MODEL_THREE_SLOTS) $(NCACHE_MODEL_ONE_WAY) 's/MSHR_COUNT: 2;/MSHR_COUNT: 1;/' \
	  's/HOLD_DEPTH: 4;/HOLD_DEPTH: 1;/'; \
	run bug_no_install_rule $$msg "hit read" "$$nolive" \
	  's/& !(exists s: slot_t do slots\[s\].phase = P_HIT end)/\& true/'; \
	run bug_no_window $$msg "second fetch of a line" "$$nolive" \
	  's/mshrs\[m\].window\[s\] := (slots\[s\].phase = P_MISS);/mshrs[m].window[s] := false;/'; \
	run bug_free_on_error_beat $$msg "not filling" "$$nolive" \
	  's/if reads\[m\].beats_left = 0 then/if reads[m].beats_left = 0 | bad then/'; \
	run bug_lost_window_merge $$msg "slot held in more or fewer than one place" "$$nolive" \
	  's/^      queue_push(replay_queue, s);/      undefine next_slot[s];/'; \
	if [ $$status -ne 0 ]; then echo "model-mutants: FAIL"; exit 1; fi; \
	echo "model-mutants: every deliberate bug was caught"
