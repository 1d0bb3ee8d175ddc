# formal proofs with SymbiYosys, one work folder per proof

FORMAL_PROOFS := pcs_bank_map pcs_bank_map_cover pcs_accum pcs_accum_cover pcs_accum_map pcs_accum_map_cover
FORMAL_PROOFS += pcs_ref_arbiter pcs_ref_arbiter_cover
FORMAL_PROOFS += pcs_bank_router pcs_bank_router_cover
FORMAL_PROOFS += pcs_power pcs_power_cover
FORMAL_PROOFS += pcs_mem_wrapper pcs_mem_wrapper_cover
FORMAL_PROOFS += pcs_wrap_test pcs_wrap_test_cover
FORMAL_BUILD := $(BUILD)/formal
FORMAL_TIMEOUT ?= 900

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

# every proof runs, and the target fails unless each one ends in PASS
formal: $(addprefix formal-,$(FORMAL_PROOFS))
	@status=0; \
	for proof in $(FORMAL_PROOFS); do \
	  result=$$(cut -d' ' -f1 $(FORMAL_BUILD)/$$proof/status 2>/dev/null | head -1 || true); \
	  echo "formal $$proof: $${result:-NO RESULT}"; \
	  [ "$$result" = PASS ] || status=1; \
	done; \
	exit $$status

# a proof's result is its status file, so that formal reports every proof
# Yosys's abc can hang on a long temporary folder name, so the proofs use /tmp
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@rm -rf $(FORMAL_BUILD)/$*
	@cd formal && TMPDIR=/tmp timeout -k 10 $(FORMAL_TIMEOUT) \
	  sby -f -d ../$(FORMAL_BUILD)/$* $*.sby >../$(FORMAL_BUILD)/$*.log 2>&1 \
	  || { tail -5 ../$(FORMAL_BUILD)/$*.log; echo "formal $*: sby failed or timed out"; }
	@grep -h 'Elapsed clock\|returned\|DONE' $(FORMAL_BUILD)/$*.log | sed 's/^SBY [0-9:]* //' || true
