# fault campaign of the default march program

MARCH_CAMPAIGN = python3 dv/campaign/march/run.py --sim "$(SIM_CMD)" --jobs $(JOBS)

.PHONY: campaign-march campaign-march-ci

campaign-march:
	$(MARCH_CAMPAIGN) --subset all --build $(BUILD)/campaign/march

campaign-march-ci:
	$(MARCH_CAMPAIGN) --subset ci --build $(BUILD)/campaign/march-ci
