MODEL_SOURCE := model
MODEL_BUILD := build/model
MODEL_NAMES := handover accum_pipe
MODEL_TIMEOUT ?= 300
RUMUR ?= rumur
MODEL_CC ?= cc

model_binaries := $(addprefix $(MODEL_BUILD)/,$(MODEL_NAMES) handover_naive accum_pipe_write_only)

.PHONY: model $(addprefix model-,$(MODEL_NAMES)) model-handover-naive model-accum-pipe-write-only

model: $(addprefix model-,$(MODEL_NAMES)) model-handover-naive model-accum-pipe-write-only

$(MODEL_BUILD)/%.c: $(MODEL_SOURCE)/%.m
	@mkdir -p $(MODEL_BUILD)
	$(RUMUR) --output $@ $<

# the exchange rule from before the review, which must fail
$(MODEL_BUILD)/handover_naive.c: $(MODEL_SOURCE)/handover.m
	@mkdir -p $(MODEL_BUILD)
	sed 's/^  NAIVE_EXCHANGE: false;/  NAIVE_EXCHANGE: true;/' $< > $(MODEL_BUILD)/handover_naive.m
	grep -q '^  NAIVE_EXCHANGE: true;' $(MODEL_BUILD)/handover_naive.m
	$(RUMUR) --output $@ $(MODEL_BUILD)/handover_naive.m

# the drain rule from before the zoom review, which keeps only the write port, must fail
$(MODEL_BUILD)/accum_pipe_write_only.c: $(MODEL_SOURCE)/accum_pipe.m
	@mkdir -p $(MODEL_BUILD)
	sed 's/^  WRITE_ONLY_DRAIN: false;/  WRITE_ONLY_DRAIN: true;/' $< > $(MODEL_BUILD)/accum_pipe_write_only.m
	grep -q '^  WRITE_ONLY_DRAIN: true;' $(MODEL_BUILD)/accum_pipe_write_only.m
	$(RUMUR) --output $@ $(MODEL_BUILD)/accum_pipe_write_only.m

$(model_binaries): $(MODEL_BUILD)/%: $(MODEL_BUILD)/%.c
	$(MODEL_CC) -O2 -mcx16 -o $@ $< -lpthread

$(addprefix model-,$(MODEL_NAMES)): model-%: $(MODEL_BUILD)/%
	timeout $(MODEL_TIMEOUT) $< > $(MODEL_BUILD)/$*.log 2>&1 || { tail -n 40 $(MODEL_BUILD)/$*.log; exit 1; }
	grep -q 'No error found' $(MODEL_BUILD)/$*.log || { tail -n 40 $(MODEL_BUILD)/$*.log; exit 1; }
	@grep -E '^\s*[0-9]+ states, [0-9]+ rules fired' $(MODEL_BUILD)/$*.log | sed 's/^\s*/$*: /'

model-handover-naive: $(MODEL_BUILD)/handover_naive
	! timeout $(MODEL_TIMEOUT) $< > $(MODEL_BUILD)/handover_naive.log 2>&1
	grep -q 'exchange takes a bank that holds a slot' $(MODEL_BUILD)/handover_naive.log
	@echo "handover_naive: counterexample found as expected"

model-accum-pipe-write-only: $(MODEL_BUILD)/accum_pipe_write_only
	! timeout $(MODEL_TIMEOUT) $< > $(MODEL_BUILD)/accum_pipe_write_only.log 2>&1
	grep -q 'engine read of a bank whose read port the readout holds' $(MODEL_BUILD)/accum_pipe_write_only.log
	@echo "accum_pipe_write_only: counterexample found as expected"

# the memory wrapper's three-party handshake, and two rules from before the review, which must
# fail: no drain window, and no wait for the request low after the wrapper's reset
wrapper_model_binaries := $(addprefix $(MODEL_BUILD)/,wrapper_handshake wrapper_handshake_no_drain \
  wrapper_handshake_no_reset_wait)

.PHONY: model-wrapper-handshake model-wrapper-handshake-no-drain model-wrapper-handshake-no-reset-wait

model: model-wrapper-handshake model-wrapper-handshake-no-drain model-wrapper-handshake-no-reset-wait

$(MODEL_BUILD)/wrapper_handshake_no_drain.c: $(MODEL_SOURCE)/wrapper_handshake.m
	@mkdir -p $(MODEL_BUILD)
	sed 's/^  NO_DRAIN: false;/  NO_DRAIN: true;/' $< > $(MODEL_BUILD)/wrapper_handshake_no_drain.m
	grep -q '^  NO_DRAIN: true;' $(MODEL_BUILD)/wrapper_handshake_no_drain.m
	$(RUMUR) --output $@ $(MODEL_BUILD)/wrapper_handshake_no_drain.m

$(MODEL_BUILD)/wrapper_handshake_no_reset_wait.c: $(MODEL_SOURCE)/wrapper_handshake.m
	@mkdir -p $(MODEL_BUILD)
	sed 's/^  NO_RESET_WAIT: false;/  NO_RESET_WAIT: true;/' $< > $(MODEL_BUILD)/wrapper_handshake_no_reset_wait.m
	grep -q '^  NO_RESET_WAIT: true;' $(MODEL_BUILD)/wrapper_handshake_no_reset_wait.m
	$(RUMUR) --output $@ $(MODEL_BUILD)/wrapper_handshake_no_reset_wait.m

$(wrapper_model_binaries): $(MODEL_BUILD)/%: $(MODEL_BUILD)/%.c
	$(MODEL_CC) -O2 -mcx16 -o $@ $< -lpthread

model-wrapper-handshake: $(MODEL_BUILD)/wrapper_handshake
	timeout $(MODEL_TIMEOUT) $< > $(MODEL_BUILD)/wrapper_handshake.log 2>&1 || { tail -n 40 $(MODEL_BUILD)/wrapper_handshake.log; exit 1; }
	grep -q 'No error found' $(MODEL_BUILD)/wrapper_handshake.log || { tail -n 40 $(MODEL_BUILD)/wrapper_handshake.log; exit 1; }
	@grep -E '^\s*[0-9]+ states, [0-9]+ rules fired' $(MODEL_BUILD)/wrapper_handshake.log | sed 's/^\s*/wrapper_handshake: /'

model-wrapper-handshake-no-drain: $(MODEL_BUILD)/wrapper_handshake_no_drain
	! timeout $(MODEL_TIMEOUT) $< > $(MODEL_BUILD)/wrapper_handshake_no_drain.log 2>&1
	grep -q 'stale acknowledge starts a test' $(MODEL_BUILD)/wrapper_handshake_no_drain.log
	@echo "wrapper_handshake_no_drain: counterexample found as expected"

model-wrapper-handshake-no-reset-wait: $(MODEL_BUILD)/wrapper_handshake_no_reset_wait
	! timeout $(MODEL_TIMEOUT) $< > $(MODEL_BUILD)/wrapper_handshake_no_reset_wait.log 2>&1
	grep -q 'one block request granted twice' $(MODEL_BUILD)/wrapper_handshake_no_reset_wait.log
	@echo "wrapper_handshake_no_reset_wait: counterexample found as expected"
