# rotation period on the real bank map, march engines, router and banks with the default
# program, outside CI: every bank tested twice at two slot lengths, against the 40-slot target,
# with both spares and again after a retirement has left one (make -j4 runs the four at once)

ROTATION_SLOTS ?= 85000 170000
ROTATION_BUILD := $(BUILD)/rotation
ROTATION_TIMEOUT ?= 3600
ROTATION_RETIRE_BANK ?= 33
ROTATION_RUNS := $(addprefix rotation_period_,$(ROTATION_SLOTS)) \
  $(addprefix rotation_one_spare_,$(ROTATION_SLOTS))

# one run: name, slot cycles, further plusargs; the summary below judges its log
rotation_run = mkdir -p $(ROTATION_BUILD)/$(1); \
  rm -f $(ROTATION_BUILD)/$(1).log; \
  sed 's\#^\#$(CURDIR)/\#' dv/unit/rotation/files.f >$(ROTATION_BUILD)/$(1)/files.f; \
  timeout $(ROTATION_TIMEOUT) $(SIM_CMD) $(CURDIR)/$(ROTATION_BUILD)/$(1) tb_rotation \
    $(CURDIR)/$(ROTATION_BUILD)/$(1)/files.f 1 +slot_cycles=$(2) +name=$(1) $(3) \
    >$(ROTATION_BUILD)/$(1).log 2>&1 || true

.PHONY: rotation-period

rotation-period: $(addprefix rotation-run-,$(ROTATION_RUNS))
	@status=0; \
	for name in $(ROTATION_RUNS); do \
	  log=$(ROTATION_BUILD)/$$name.log; \
	  grep -h '^rotation' $$log || true; \
	  grep -q '^rotation period ' $$log || { echo "$$name: no rotation period line"; status=1; }; \
	  grep -q "^PASS $$name" $$log || { echo "$$name: FAILED, see $$log"; status=1; }; \
	done; \
	exit $$status

rotation-run-rotation_period_%:
	@$(call rotation_run,rotation_period_$*,$*)

rotation-run-rotation_one_spare_%:
	@$(call rotation_run,rotation_one_spare_$*,$*,+retire_bank=$(ROTATION_RETIRE_BANK))
