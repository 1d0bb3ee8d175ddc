# synthesis and timing on ASAP7, included at the end of the Makefile
# synth is the full size and one 1,024 x 64 memory wrapper; synth-TOP or synth-TOP.SIZE is one build, and
# synth-units every unit alone

SYNTH_CMD := tools/synth.sh
SYNTH_BUILD = $(BUILD)/syn
SYNTH_LISTS = $(DESIGN_LIST) $(CELL_LIST) $(MACRO_LIST)
SYNTH_UNITS = $(UNIT_TOPS) pcs_ref_arbiter

# slow corner for synthesis and setup, fast corner for hold; the macro has one library only
SYNTH_PLATFORM = $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR = $(SYNTH_PLATFORM)/lib/NLDM
SYNTH_CELL_LIBS = AO_RVT_@_nldm_211120.lib.gz INVBUF_RVT_@_nldm_220122.lib.gz OA_RVT_@_nldm_211120.lib.gz \
  SEQ_RVT_@_nldm_220123.lib SIMPLE_RVT_@_nldm_211120.lib.gz
synth_corner_libs = $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_,$(subst @,$(1),$(SYNTH_CELL_LIBS))) \
  $(SYNTH_LIB_DIR)/fakeregfile_64x64.lib
SYNTH_LEFS = $(SYNTH_PLATFORM)/lef/asap7_tech_1x_201209.lef $(SYNTH_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(SYNTH_PLATFORM)/lef/fakeregfile_64x64.lef
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_ENV = SYNTH_LIBS="$(call synth_corner_libs,SS)" SYNTH_FAST_LIBS="$(call synth_corner_libs,FF)" \
  SYNTH_LEFS="$(SYNTH_LEFS)" SYNTH_SDC=$(SYNTH_SDC) SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
  SYNTH_BLACKBOX=fakeregfile_64x64 SYNTH_THREADS=$(JOBS) SYNTH_IDEAL_MARGIN_PS=$(SYNTH_IDEAL_MARGIN_PS)

# the memory wrapper is delivered alone, with its own constraints
SYNTH_SDC = syn/constraints.sdc
synth-pcs_mem_wrapper: SYNTH_SDC = syn/wrapper/constraints.sdc

# the full size must also keep 100 ps of setup slack with ideal clocks before buffering
SYNTH_IDEAL_MARGIN_PS =
synth-pcs_mbist.16: SYNTH_IDEAL_MARGIN_PS = 100

.PHONY: synth synth-units clean-synth

synth: synth-pcs_mbist.16 synth-pcs_mem_wrapper

# every unit runs, and the target fails if any of them failed
synth-units:
	@status=0; \
	for unit in $(SYNTH_UNITS); do \
	  $(MAKE) --no-print-directory synth-$$unit || status=1; \
	done; \
	exit $$status

synth-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@$(SYNTH_ENV) $(SYNTH_CMD) $(SYNTH_BUILD)/$* $(call build_top,$*) \
	  $(if $(call build_size,$*),NumChannels=$(call build_size,$*)) -- $(SYNTH_LISTS)

clean-synth:
	rm -rf $(SYNTH_BUILD)
