# fault campaign of the transparent test, included by the Makefile

TTE_CAMPAIGN_DIR := $(BUILD)/campaign/tte
TTE_FAULTS := $(TTE_CAMPAIGN_DIR)/faults.txt
TTE_OPTIONS ?=
TTE_CAMPAIGN = python3 dv/campaign/tte/run.py --faults $(TTE_FAULTS) --sim "$(SIM_CMD)" $(TTE_OPTIONS)

.PHONY: campaign-tte campaign-tte-ci

$(TTE_FAULTS): dv/campaign/tte/draw.py
	@mkdir -p $(@D)
	python3 dv/campaign/tte/draw.py --out $@

# all 2,000 faults, JOBS processes at once
campaign-tte: $(TTE_FAULTS)
	$(TTE_CAMPAIGN) --build $(TTE_CAMPAIGN_DIR)/full --jobs $(JOBS)

# every 49th fault, 12 in all, which cycles through the six classes twice; each fault takes a
# full sweep of the store, and the detection rate comes from the full campaign
campaign-tte-ci: $(TTE_FAULTS)
	$(TTE_CAMPAIGN) --build $(TTE_CAMPAIGN_DIR)/ci --jobs $(JOBS) --step 49 --count 12
