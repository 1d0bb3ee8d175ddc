# fault campaigns of the march and transparent programs on a 1,024 x 64 wrapper through the bus

WRAP_CAMPAIGN_DIR := $(BUILD)/campaign/wrap
WRAP_FAULTS := $(WRAP_CAMPAIGN_DIR)/faults.txt
WRAP_CAMPAIGN = python3 dv/campaign/wrap/run.py --faults $(WRAP_FAULTS) --sim "$(SIM_CMD)" --jobs $(JOBS)

.PHONY: campaign-march-wrap campaign-tte-wrap campaign-tte-wrap-nopause campaign-march-wrap-ci \
  campaign-tte-wrap-ci campaign-march-wrap-stages campaign-tte-wrap-stages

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

# the full campaigns with no bus stages and with four on every signal group, outside CI, each
# set into its own folder; the summary fails if a set missed its target or failed its harness
WRAP_STAGE_SETS := 0,0,0,0,0 4,4,4,4,4

# wrap_stages MODE OPTIONS
define wrap_stages
	@status=0; \
	for stages in $(WRAP_STAGE_SETS); do \
	  folder=$(WRAP_CAMPAIGN_DIR)/$(1)-stages-$${stages//,/-}; \
	  mkdir -p $$folder; \
	  rm -f $$folder/status $$folder/campaign.log; \
	  { $(WRAP_CAMPAIGN) --mode $(1) --build $$folder $(2) --stages $$stages --require-target \
	      --name "campaign-$(1)-wrap at stages $$stages"; echo $$? > $$folder/status; } 2>&1 \
	    | tee $$folder/campaign.log; \
	done; \
	echo "campaign-$(1)-wrap-stages summary:"; \
	for stages in $(WRAP_STAGE_SETS); do \
	  folder=$(WRAP_CAMPAIGN_DIR)/$(1)-stages-$${stages//,/-}; \
	  code=$$(cat $$folder/status 2>/dev/null || echo none); \
	  overall=$$(grep -m1 '^overall ' $$folder/campaign.log || echo 'no detection figure'); \
	  cycles=$$(grep -m1 ' cycles a fault on average' $$folder/campaign.log || echo 'no cycle figure'); \
	  verdict=$$(tail -n 1 $$folder/campaign.log); \
	  echo "  stages $$stages: $$overall; $$cycles; $$verdict (exit $$code)"; \
	  [ "$$code" = 0 ] && grep -q '^overall ' $$folder/campaign.log || status=1; \
	done; \
	echo "campaign-$(1)-wrap-stages: $$([ $$status -eq 0 ] && echo passed || echo FAILED)"; \
	exit $$status
endef

campaign-march-wrap-stages: $(WRAP_FAULTS)
	$(call wrap_stages,march,)

campaign-tte-wrap-stages: $(WRAP_FAULTS)
	$(call wrap_stages,tte,$(WRAP_HOLD) --skip-pause 0)
