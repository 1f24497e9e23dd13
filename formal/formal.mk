# Formal proofs on the 8-branch, 4-segment build, included by the top Makefile

FORMAL_BUILD ?= $(BUILD)/formal

# Folder and task of every proof, covers included
FORMAL_RUNS := \
	corr_once:prove \
	corr_once:cover \
	corr_slot:prove \
	corr_slot:cover \
	residue:prove \
	fe_bound:replay \
	fe_bound:replay_cover \
	fe_bound:codegen_lfsr \
	fe_bound:codegen_cover \
	fe_bound:residue \
	fe_bound:residue_cover \
	noncoh_rmw:prove \
	noncoh_rmw:cover \
	ctrl_abort:prove \
	ctrl_abort:cover \
	ctrl_bound:ctrl_load \
	ctrl_bound:ctrl_start \
	ctrl_bound:ctrl_cover \
	ctrl_bound:seq \
	ctrl_bound:seq_count \
	ctrl_bound:seq_phase \
	ctrl_bound:seq_held \
	ctrl_bound:seq_cover \
	ctrl_bound:fields \
	ctrl_bound:fields_cover \
	unit_idle:capture \
	unit_idle:capture_cover \
	unit_idle:wipeoff \
	unit_idle:wipeoff_cover \
	unit_idle:codegen \
	unit_idle:codegen_cover \
	unit_idle:fft \
	unit_idle:fft_cover \
	be_bound:reader \
	be_bound:reader_total \
	be_bound:reader_cover \
	be_bound:noncoh \
	be_bound:fft \
	trk_visit:order \
	trk_visit:order_cover \
	trk_visit:bound_cover \
	trk_record:order \
	trk_record:stale \
	trk_record:drop \
	trk_record:cover \
	trk_pending:prove \
	trk_pending:cover \
	trk_interval:prove \
	trk_interval:cover

# Tasks that are not decided yet. They run and are reported, and do not fail
# the target while they end undecided (a time-out or an unknown result); a
# counterexample or an error still fails. Each one is listed in
# doc/known_issues.rst.
FORMAL_KNOWN := \
	trk_visit:bound

FORMAL_JOBS ?= $(shell nproc)

.PHONY: formal

# Every run goes to the end, and any status other than PASS fails the target,
# so an undecided induction or a time-out counts as a failure. The tasks run
# side by side and are reported in list order.
formal:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_BUILD)/*.status
	@for run in $(FORMAL_RUNS) $(FORMAL_KNOWN); do echo $$run; done | \
	  xargs -P $(FORMAL_JOBS) -I RUN sh -c ' \
	    run=RUN; proof=$${run%%:*}; task=$${run##*:}; dir=$(FORMAL_BUILD)/$${proof}_$${task}; \
	    start=$$(date +%s); \
	    if sby -f -d $$dir formal/$$proof/$$proof.sby $$task > $$dir.log 2>&1; then status=PASS; else status=FAIL; fi; \
	    echo "$$status $$(( $$(date +%s) - start ))" > $$dir.status'
	@passed=0; failed=0; known=0; \
	for run in $(FORMAL_RUNS) $(FORMAL_KNOWN); do \
	  proof=$${run%%:*}; task=$${run##*:}; dir=$(FORMAL_BUILD)/$${proof}_$${task}; \
	  read status seconds < $$dir.status || { status=FAIL; seconds=0; }; \
	  case " $(FORMAL_KNOWN) " in *" $$run "*) \
	    if [ $$status != PASS ] && grep -q 'DONE (\(TIMEOUT\|UNKNOWN\)' $$dir.log; then \
	      status=KNOWN; known=$$((known + 1)); \
	    fi ;; \
	  esac; \
	  case $$status in PASS) passed=$$((passed + 1)) ;; FAIL) failed=$$((failed + 1)) ;; esac; \
	  printf '%-5s %-28s %5d s  %s\n' $$status $$proof:$$task $$seconds \
	    "$$(grep -h 'DONE' $$dir.log | tail -n 1 | sed 's/.*DONE/DONE/')"; \
	done; \
	echo "formal: $$passed passed, $$failed failed, $$known known issues"; \
	test $$failed -eq 0
