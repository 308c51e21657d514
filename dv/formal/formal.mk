# FORMAL PROOFS
# Each entry is a proof file and its task, if it has several. Every proof runs in its own
# folder under $(BUILD)/formal. The target fails on any status but PASS, except the one status
# that the line formal_<name> of dv/known_failures.list gives as its second word (TIMEOUT for
# an undecided proof). Such a task is reported as a known failure and never counts as proved,
# and any other status of it fails the target, so a counterexample of a listed time-out fails.
# The ffe, slicer and mlse tasks are k-induction proofs. The mlse_data induction checks the
# step of 14 frames only (see the test plan, Formal). The regs_cdc_answers_bmc task is a
# bounded run to depth 40, not a proof. It failed at step 36 on the single raise of the flags.
FORMAL_PROOFS := commit seq:lr seq:sr cdc regs_cdc:safety regs_cdc:forgotten regs_cdc:fresh \
	regs_cdc:stale_start regs_cdc:stale_snapshot regs_cdc:stale_hist regs_cdc:stale_commit \
	regs_cdc:answers regs_cdc:answers_bmc regs_cdc:progress regs_cdc:cover regs_cdc:cover_long \
	cdr_loop decode:lr decode:sr ffe:lr16 ffe:lr32 ffe:sr16 slicer mlse:control mlse:data

formal_name = $(subst :,_,$(1))
formal_file = dv/formal/$(word 1,$(subst :, ,$(1))).sby
formal_task = $(word 2,$(subst :, ,$(1)))
FORMAL_SOURCES := $(wildcard dv/formal/*_fv.sv dv/formal/*_fv.svh) $(RTL_FILES)

define formal_rule
$(BUILD)/formal/$(call formal_name,$(1)).status: $(call formal_file,$(1)) $(FORMAL_SOURCES) dv/formal/run_proof.sh
	@dv/formal/run_proof.sh $(BUILD) $(call formal_name,$(1)) $(call formal_file,$(1)) $(call formal_task,$(1))
endef
$(foreach proof,$(FORMAL_PROOFS),$(eval $(call formal_rule,$(proof))))

.PHONY: formal
formal: $(foreach proof,$(FORMAL_PROOFS),$(BUILD)/formal/$(call formal_name,$(proof)).status)
	@failed=0; for name in $(foreach proof,$(FORMAL_PROOFS),$(call formal_name,$(proof))); do \
	  read -r status seconds < $(BUILD)/formal/$$name.status; \
	  if [ "$$status" = PASS ]; then verdict=pass; \
	  elif [ "$$status" != PASS ] && awk -v name="formal_$$name" -v status="$$status" \
	      '$$1 == name && $$2 == status {found = 1} END {exit !found}' dv/known_failures.list; then \
	    verdict="known failure, not proved"; \
	  else verdict=FAILED; failed=1; fi; \
	  printf '%-20s %-8s %5s s  %s\n' $$name $$status $$seconds "$$verdict"; \
	done; exit $$failed

# Flip-flops of the handshake modules, those of their synchronizers apart
.PHONY: regs-cdc-cost
regs-cdc-cost:
	@dv/formal/regs_cdc_cost.sh $(BUILD)
