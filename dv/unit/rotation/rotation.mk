# rotation period on the real bank map, march engines, router and banks with the default
# program, outside CI: every bank tested twice at two slot lengths, against the 40-slot target

ROTATION_SLOTS ?= 85000 170000
ROTATION_BUILD := $(BUILD)/rotation
ROTATION_TIMEOUT ?= 3600

.PHONY: rotation-period

rotation-period:
	@mkdir -p $(ROTATION_BUILD)
	@status=0; \
	for slot in $(ROTATION_SLOTS); do \
	  name=rotation_period_$$slot; \
	  mkdir -p $(ROTATION_BUILD)/$$name; \
	  sed 's#^#$(CURDIR)/#' dv/unit/rotation/files.f >$(ROTATION_BUILD)/$$name/files.f; \
	  timeout $(ROTATION_TIMEOUT) $(SIM_CMD) $(CURDIR)/$(ROTATION_BUILD)/$$name tb_rotation \
	    $(CURDIR)/$(ROTATION_BUILD)/$$name/files.f 1 +slot_cycles=$$slot +name=$$name \
	    >$(ROTATION_BUILD)/$$name.log 2>&1 || status=1; \
	  grep -h '^rotation' $(ROTATION_BUILD)/$$name.log || true; \
	  grep -q "^PASS $$name" $(ROTATION_BUILD)/$$name.log || { echo "$$name: FAILED, see $(ROTATION_BUILD)/$$name.log"; status=1; }; \
	done; \
	exit $$status
