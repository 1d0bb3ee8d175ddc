# rotation period on the real bank map, power controller, march engines, router and banks with
# the default program, outside CI: every bank tested twice, against the 40-slot target, with
# both spares and again after a retirement has left one, and with idle spares gated at the
# largest pace (make -j6 runs the six at once)

ROTATION_SLOTS ?= 85000 170000
ROTATION_GATED_SLOTS ?= 85000 425000
ROTATION_PACE ?= 65535
ROTATION_BUILD := $(BUILD)/rotation
ROTATION_TIMEOUT ?= 3600
ROTATION_GATED_TIMEOUT ?= 10800
ROTATION_RETIRE_BANK ?= 33
ROTATION_RUNS := $(addprefix rotation_period_,$(ROTATION_SLOTS)) \
  $(addprefix rotation_one_spare_,$(ROTATION_SLOTS)) \
  $(addprefix rotation_gated_,$(ROTATION_GATED_SLOTS))

# one run: name, slot cycles, time limit in seconds, further plusargs; the summary below judges
# its log and exit status
rotation_run = mkdir -p $(ROTATION_BUILD)/$(1); \
  rm -f $(ROTATION_BUILD)/$(1).log $(ROTATION_BUILD)/$(1).status; \
  sed 's\#^\#$(CURDIR)/\#' dv/unit/rotation/files.f >$(ROTATION_BUILD)/$(1)/files.f; \
  status=0; \
  timeout $(3) $(SIM_CMD) $(CURDIR)/$(ROTATION_BUILD)/$(1) tb_rotation \
    $(CURDIR)/$(ROTATION_BUILD)/$(1)/files.f 1 +slot_cycles=$(2) +name=$(1) $(4) \
    >$(ROTATION_BUILD)/$(1).log 2>&1 || status=$$?; \
  echo $$status >$(ROTATION_BUILD)/$(1).status

.PHONY: rotation-period

rotation-period: $(addprefix rotation-run-,$(ROTATION_RUNS))
	@status=0; \
	for name in $(ROTATION_RUNS); do \
	  log=$(ROTATION_BUILD)/$$name.log; \
	  echo "$$name:"; \
	  grep -h '^rotation' $$log || true; \
	  grep -q '^rotation period ' $$log || { echo "$$name: no rotation period line"; status=1; }; \
	  grep -q "^PASS $$name" $$log || { echo "$$name: FAILED, see $$log"; status=1; }; \
	  test "$$(cat $(ROTATION_BUILD)/$$name.status 2>/dev/null)" = 0 || \
	    { echo "$$name: simulator exit status $$(cat $(ROTATION_BUILD)/$$name.status 2>/dev/null)"; status=1; }; \
	done; \
	exit $$status

rotation-run-rotation_period_%:
	@$(call rotation_run,rotation_period_$*,$*,$(ROTATION_TIMEOUT))

rotation-run-rotation_one_spare_%:
	@$(call rotation_run,rotation_one_spare_$*,$*,$(ROTATION_TIMEOUT),+retire_bank=$(ROTATION_RETIRE_BANK))

rotation-run-rotation_gated_%:
	@$(call rotation_run,rotation_gated_$*,$*,$(ROTATION_GATED_TIMEOUT),+gate_spares +pace=$(ROTATION_PACE))

# the same period at the top level, 16 channels with event traffic and the four wrappers under
# test, at both slot lengths (make -j2 runs both at once), outside CI; the control runs the same
# test with every wrapper off
ROTATION_WRAP_SLOTS ?= 85000 170000
ROTATION_WRAP_TIMEOUT ?= 5400
ROTATION_WRAP_RUNS := $(addprefix rotation_wrap_,$(ROTATION_WRAP_SLOTS))
ROTATION_WRAP_CONTROL_RUNS := $(addprefix rotation_nowrap_,$(ROTATION_WRAP_SLOTS))

# the file list with its nested lists inlined and its paths made absolute, as the test runner
# does it
rotation_wrap_files = python3 -c 'import sys; sys.path.insert(0, "dv"); import run_tests; \
  run_tests.resolve_file_list(sys.argv[1], sys.argv[2], sys.argv[3])' \
  dv/tb/tb16.f $(CURDIR) $(1)

# one run: name, slot cycles, further plusargs; the summary below judges its log, exit status
# and time
rotation_wrap_run = mkdir -p $(ROTATION_BUILD)/$(1); \
  rm -f $(ROTATION_BUILD)/$(1).log $(ROTATION_BUILD)/$(1).status $(ROTATION_BUILD)/$(1).seconds; \
  $(call rotation_wrap_files,$(ROTATION_BUILD)/$(1)/files.f); \
  status=0; start=$$(date +%s); \
  timeout $(ROTATION_WRAP_TIMEOUT) $(SIM_CMD) $(CURDIR)/$(ROTATION_BUILD)/$(1) tb_top \
    $(CURDIR)/$(ROTATION_BUILD)/$(1)/files.f 1 +test=rotation_wrap +name=$(1) +slot_cycles=$(2) $(3) \
    >$(ROTATION_BUILD)/$(1).log 2>&1 || status=$$?; \
  echo $$status >$(ROTATION_BUILD)/$(1).status; \
  echo $$(( $$(date +%s) - start )) >$(ROTATION_BUILD)/$(1).seconds

rotation_wrap_summary = status=0; \
  for name in $(1); do \
    log=$(ROTATION_BUILD)/$$name.log; \
    echo "$$name: $$(cat $(ROTATION_BUILD)/$$name.seconds 2>/dev/null) s"; \
    grep -h -e '^rotation period ' -e '^rotation_wrap: \(slot\|longest\|progress\|events\|[0-9]*: every\)' $$log || true; \
    grep -q '^rotation period ' $$log || { echo "$$name: no rotation period line"; status=1; }; \
    grep -q "^PASS $$name" $$log || { echo "$$name: FAILED, see $$log"; status=1; }; \
    test "$$(cat $(ROTATION_BUILD)/$$name.status 2>/dev/null)" = 0 || \
      { echo "$$name: simulator exit status $$(cat $(ROTATION_BUILD)/$$name.status 2>/dev/null)"; status=1; }; \
  done; \
  exit $$status

.PHONY: rotation-period-wrap rotation-period-wrap-control

rotation-period-wrap: $(addprefix rotation-run-,$(ROTATION_WRAP_RUNS))
	@$(call rotation_wrap_summary,$(ROTATION_WRAP_RUNS))

rotation-period-wrap-control: $(addprefix rotation-run-,$(ROTATION_WRAP_CONTROL_RUNS))
	@$(call rotation_wrap_summary,$(ROTATION_WRAP_CONTROL_RUNS))

rotation-run-rotation_wrap_%:
	@$(call rotation_wrap_run,rotation_wrap_$*,$*)

rotation-run-rotation_nowrap_%:
	@$(call rotation_wrap_run,rotation_nowrap_$*,$*,+wrappers_off)
