# Formal proofs on the 8-branch, 4-segment build, included by the top Makefile

FORMAL_BUILD ?= $(BUILD)/formal

# Folder and task of every proof, covers included
FORMAL_RUNS := \
	corr_once:prove \
	corr_once:cover \
	residue:prove \
	noncoh_rmw:prove \
	noncoh_rmw:cover \
	ctrl_abort:prove \
	ctrl_abort:cover \
	unit_idle:capture \
	unit_idle:capture_cover \
	unit_idle:wipeoff \
	unit_idle:wipeoff_cover \
	unit_idle:codegen \
	unit_idle:codegen_cover \
	unit_idle:fft \
	unit_idle:fft_cover

.PHONY: formal

# Every run goes to the end, and any status other than PASS fails the target,
# so an undecided induction or a time-out counts as a failure.
formal:
	@mkdir -p $(FORMAL_BUILD)
	@passed=0; failed=0; \
	for run in $(FORMAL_RUNS); do \
	  proof=$${run%%:*}; task=$${run##*:}; \
	  dir=$(FORMAL_BUILD)/$${proof}_$${task}; \
	  start=$$(date +%s); \
	  if sby -f -d $$dir formal/$$proof/$$proof.sby $$task > $$dir.log 2>&1; then \
	    status=PASS; passed=$$((passed + 1)); \
	  else \
	    status=FAIL; failed=$$((failed + 1)); \
	  fi; \
	  printf '%-5s %-28s %5d s  %s\n' $$status $$proof:$$task $$(( $$(date +%s) - start )) \
	    "$$(grep -h 'DONE' $$dir.log | tail -n 1 | sed 's/.*DONE/DONE/')"; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
