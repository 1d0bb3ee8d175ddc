# product tools of the flow, included by the Makefile

# simulator: SIM_CMD BUILD_DIR TOP FILE_LIST SEED [PLUSARGS...] compiles and runs one test
SIM_CMD := tools/sim.sh

# compile check without a run: SIM_CHECK_CMD BUILD_DIR TOP FILE_LIST
SIM_CHECK_CMD := tools/sim_check.sh

# synthesis read of the design: ELAB_CMD LOG TOP [NAME=VALUE...] -- FILE_LIST...
ELAB_CMD := tools/elab.sh

# mutant equivalence from reset: EQUIV_CMD BUILD_DIR GOLD_ROOT GATE_ROOT TOP [NAME=VALUE...] [BOX_MODULE...] -- FILE_LIST...
EQUIV_CMD := tools/equiv.sh

# commands that CI calls, laypnr only for its version
PRODUCT_TOOLS := poppy gatesyn eqcheck laypnr

# files of the flow under FLOW_HOME that CI reads, the libraries of the mutant equivalence proofs
PRODUCT_FLOW_FILES = $(shell tools/equiv.sh --libs)

TOOL_VERSIONS = poppy --version; gatesyn --version; laypnr -version 2>/dev/null | head -1; eqcheck --version
