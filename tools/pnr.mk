# layout at four channels and of one 1,024 x 64 memory wrapper on ASAP7, included by the Makefile, outside CI
# pnr runs synthesis, place and route, the equivalence check and the report of the block, then the same
# steps of the wrapper; gate-smoke and gate-reset simulate the block's synthesized netlist

PNR_BUILD = $(BUILD)/pnr
PNR_CORES ?= 6
PNR_CMD := tools/pnr.sh
GATE_CMD := tools/gate.sh
PNR_REPORT := python3 syn/layout/report.py
PNR_WRAPPER_REPORT := python3 syn/wrapper/report.py

PNR_PLATFORM = $(FLOW_HOME)/platforms/asap7
PNR_LIB_DIR = $(PNR_PLATFORM)/lib/NLDM
PNR_CELL_LIBS = AO_RVT_@_nldm_211120.lib.gz INVBUF_RVT_@_nldm_220122.lib.gz OA_RVT_@_nldm_211120.lib.gz \
  SEQ_RVT_@_nldm_220123.lib SIMPLE_RVT_@_nldm_211120.lib.gz
# the macro's library goes last, as the first sets the units
pnr_corner_libs = $(addprefix $(PNR_LIB_DIR)/asap7sc7p5t_,$(subst @,$(1),$(PNR_CELL_LIBS))) \
  $(PNR_LIB_DIR)/fakeregfile_64x64.lib

PNR_ENV = PNR_TOP=$(PNR_TOP) PNR_PARAMS="$(PNR_PARAMS)" \
  PNR_LISTS="$(DESIGN_LIST) $(CELL_LIST) $(MACRO_LIST)" \
  PNR_SDC=$(PNR_SDC) PNR_CONFIG=$(PNR_CONFIG) PNR_CORES=$(PNR_CORES) \
  PNR_SLOW_LIBS="$(call pnr_corner_libs,SS)" \
  PNR_LEFS="$(PNR_PLATFORM)/lef/asap7_tech_1x_201209.lef $(PNR_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef $(PNR_PLATFORM)/lef/fakeregfile_64x64.lef" \
  PNR_DONT_USE="*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*" PNR_BLACKBOX=fakeregfile_64x64 PNR_EQ_BUDGET_S=3000 \
  PNR_ROUTE_ARGS="$(PNR_ROUTE_ARGS)" PNR_EQ_RESET="$(PNR_EQ_RESET)" PNR_EQ_RESET_CYCLES=$(PNR_EQ_RESET_CYCLES)

# the router's own options: wires may leave the tracks to reach the macros' pins, and a route that does not
# close spends the time left on new starts
PNR_ROUTE_ARGS = -droute_end_iter 64 -drc_report_iter_step 5 -verbose 1 -spread_off_track -droute_time_limit 1500

# the block at the layout size
PNR_TOP = pcs_mbist
PNR_PARAMS = NumChannels=4 NumSpares=2
PNR_SDC = syn/layout/constraints.sdc
PNR_CONFIG = syn/layout/config.mk

# The block's check starts from the two-cycle reset of the interface specification, which weakens the claim.
# Without the reset it gave no answer at the registers behind the march engine's wrapper read queue, which
# has no reset. The wrapper's check keeps the claim from any power-up.
PNR_EQ_RESET =
PNR_EQ_RESET_CYCLES =
pnr-eq: PNR_EQ_RESET = rst_ni=0
pnr-eq: PNR_EQ_RESET_CYCLES = 2

# one memory wrapper at its default geometry, with its own configuration and constraints
PNR_WRAPPER_BUILD = $(BUILD)/pnr-wrapper
pnr-wrapper-synth pnr-wrapper-flow pnr-wrapper-eq: PNR_TOP = pcs_mem_wrapper
pnr-wrapper-synth pnr-wrapper-flow pnr-wrapper-eq: PNR_PARAMS =
pnr-wrapper-synth pnr-wrapper-flow pnr-wrapper-eq: PNR_SDC = syn/wrapper/constraints.sdc
pnr-wrapper-synth pnr-wrapper-flow pnr-wrapper-eq: PNR_CONFIG = syn/wrapper/config.mk

GATE_ENV = GATE_NETLIST=$(PNR_BUILD)/syn/netlist.v \
  GATE_CELL_MODELS="$(wildcard $(PNR_PLATFORM)/verilog/stdcell/*RVT*.v) $(PNR_PLATFORM)/verilog/stdcell/empty.v"

.PHONY: pnr pnr-block pnr-synth pnr-flow pnr-eq pnr-report gate-smoke gate-reset clean-pnr
.PHONY: pnr-wrapper pnr-wrapper-synth pnr-wrapper-flow pnr-wrapper-eq pnr-wrapper-report

pnr:
	@status=0; \
	$(MAKE) --no-print-directory pnr-block || status=1; \
	$(MAKE) --no-print-directory pnr-wrapper || status=1; \
	exit $$status

# every step that can run does, and the target fails if any of them failed
pnr-block:
	@status=0; \
	$(MAKE) --no-print-directory pnr-synth && \
	$(MAKE) --no-print-directory pnr-flow || status=1; \
	$(MAKE) --no-print-directory pnr-eq || status=1; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	exit $$status

pnr-wrapper:
	@status=0; \
	$(MAKE) --no-print-directory pnr-wrapper-synth && \
	$(MAKE) --no-print-directory pnr-wrapper-flow || status=1; \
	$(MAKE) --no-print-directory pnr-wrapper-eq || status=1; \
	$(MAKE) --no-print-directory pnr-wrapper-report || status=1; \
	exit $$status

pnr-synth pnr-flow pnr-eq: pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@$(PNR_ENV) $(PNR_CMD) $* $(PNR_BUILD)

pnr-wrapper-synth pnr-wrapper-flow pnr-wrapper-eq: pnr-wrapper-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@$(PNR_ENV) $(PNR_CMD) $* $(PNR_WRAPPER_BUILD)

pnr-report:
	@$(PNR_REPORT) $(PNR_BUILD)

pnr-wrapper-report:
	@$(PNR_WRAPPER_REPORT) $(PNR_WRAPPER_BUILD)

gate-smoke gate-reset: gate-%:
	@test -f $(PNR_BUILD)/syn/netlist.v || $(MAKE) --no-print-directory pnr-synth
	@$(GATE_ENV) $(GATE_CMD) $* $(BUILD)/gate/$*

clean-pnr:
	rm -rf $(PNR_BUILD) $(PNR_WRAPPER_BUILD) $(BUILD)/gate
