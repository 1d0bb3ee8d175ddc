# fault campaigns of the march and transparent programs on a 1,024 x 64 wrapper through the bus

WRAP_CAMPAIGN_DIR := $(BUILD)/campaign/wrap
WRAP_FAULTS := $(WRAP_CAMPAIGN_DIR)/faults.txt
WRAP_CAMPAIGN = python3 dv/campaign/wrap/run.py --faults $(WRAP_FAULTS) --sim "$(SIM_CMD)" --jobs $(JOBS)

.PHONY: campaign-march-wrap campaign-tte-wrap campaign-tte-wrap-nopause campaign-march-wrap-ci \
  campaign-tte-wrap-ci

$(WRAP_FAULTS): dv/campaign/wrap/draw.py
	@mkdir -p $(@D)
	python3 dv/campaign/wrap/draw.py --out $@

campaign-march-wrap: $(WRAP_FAULTS)
	$(WRAP_CAMPAIGN) --mode march --build $(WRAP_CAMPAIGN_DIR)/march

# the user's data is held 43,000 cycles, longer than any retention time, before each sweep
WRAP_HOLD = --hold 43000

# the transparent program as the reference store runs it, each segment holding its inverse test
# state for the pause element, and as a busy user would grant it, with the pauses skipped
campaign-tte-wrap: $(WRAP_FAULTS)
	$(WRAP_CAMPAIGN) --mode tte --build $(WRAP_CAMPAIGN_DIR)/tte $(WRAP_HOLD) --skip-pause 0

campaign-tte-wrap-nopause: $(WRAP_FAULTS)
	$(WRAP_CAMPAIGN) --mode tte --build $(WRAP_CAMPAIGN_DIR)/tte-nopause $(WRAP_HOLD) --skip-pause 1 \
	  --name campaign-tte-wrap-nopause

# every 67th single fault, 24 in all, and every 19th, 60 in all, each cycling through the six
# classes, and two row faults, in two processes; the transparent subset holds the pauses, which
# take about a minute of simulator time, and the detection rates come from the full campaigns
campaign-march-wrap-ci: $(WRAP_FAULTS)
	$(WRAP_CAMPAIGN) --mode march --build $(WRAP_CAMPAIGN_DIR)/march-ci --step 67 --count 24 --rows 2 --chunks 2

campaign-tte-wrap-ci: $(WRAP_FAULTS)
	$(WRAP_CAMPAIGN) --mode tte --build $(WRAP_CAMPAIGN_DIR)/tte-ci --step 19 --count 60 --rows 2 --chunks 2 \
	  $(WRAP_HOLD) --skip-pause 0
