# =============================================================================
# Makefile : lint, test, elaborate and model-check Crewel-HN
# =============================================================================

BUILD   ?= build
JOBS    ?= $(shell nproc)
export TMPDIR ?= /tmp

# Independent steps run side by side, each with its output kept together
MAKEFLAGS += -j$(JOBS) --output-sync=target

RTL_F    := rtl/crw_hn.f
MODELS_F := dv/models/models.f
MACROS   := syn/asap7_macros_bb.v
VLT      := rtl/lint/waivers.vlt

VERILATOR_LINT := verilator --lint-only -Wall --timing $(VLT)
SLANG          := slang --quiet --error-limit=50

.PHONY: all lint lint-sim lint-syn lint-layout test test-unit test-top test-small \
        elab elab-full elab-small \
        coverage model formal formal-slice mutants synth floorplan pnr gate-x gate-test unreset-flops \
        slice-hold clean
.PHONY: lint-sim-verilator lint-sim-slang lint-syn-verilator lint-syn-slang \
        lint-layout-verilator lint-layout-slang lint-units

all: lint test elab

# =============================================================================
# Lint: simulation build, synthesis build and the layout build of one slice
# =============================================================================

lint: lint-sim lint-syn lint-layout lint-units

lint-sim: lint-sim-verilator lint-sim-slang

lint-syn: lint-syn-verilator lint-syn-slang

lint-layout: lint-layout-verilator lint-layout-slang

lint-sim-verilator:
	$(VERILATOR_LINT) --top-module crw_hn -f $(RTL_F) -f $(MODELS_F)

lint-sim-slang:
	$(SLANG) --top crw_hn -f $(RTL_F) -f $(MODELS_F)

lint-syn-verilator:
	$(VERILATOR_LINT) -DSYNTHESIS --top-module crw_hn -f $(RTL_F) $(MACROS)

lint-syn-slang:
	$(SLANG) -DSYNTHESIS --top crw_hn -f $(RTL_F) $(MACROS)

lint-layout-verilator:
	$(VERILATOR_LINT) -DSYNTHESIS --top-module crw_slice_layout -f $(RTL_F) $(MACROS) syn/crw_slice_layout.sv

lint-layout-slang:
	$(SLANG) -DSYNTHESIS --top crw_slice_layout -f $(RTL_F) $(MACROS) syn/crw_slice_layout.sv

# Every unit wrapper of make synth and make pnr, so that a port added to a unit
# cannot be left open in its wrapper
UNIT_WRAPPERS := $(filter-out crw_slice_layout,$(basename $(notdir $(wildcard syn/crw_*_layout.sv))))

lint-units: $(addprefix lint-unit-,$(UNIT_WRAPPERS))

$(addprefix lint-unit-,$(UNIT_WRAPPERS)): lint-unit-%:
	$(VERILATOR_LINT) -DSYNTHESIS --top-module $* -f $(RTL_F) $(MACROS) syn/$*.sv

# =============================================================================
# Tests and coverage
# =============================================================================

# Every test model is built with coverage, so that make coverage merges the files the tests
# wrote and builds and runs nothing of its own. The top-level model is the longest build, so it
# shares the machine with the unit builds rather than waiting for them.
test: test-unit test-top

test-unit:
	python3 dv/run_unit.py --coverage --build $(BUILD) --jobs $(JOBS) --build-jobs $(JOBS)

test-top:
	python3 dv/run_tests.py --coverage --build-dir $(BUILD)/top --jobs $(JOBS) --build-jobs $(JOBS)

# Flushes and shared traffic at CrwCfgSmall, one victim tracker per slice (outside make test)
test-small:
	python3 dv/run_tests.py --cfg CrwCfgSmall --list dv/tests/small.txt --build-dir $(BUILD)/small \
	  --jobs $(JOBS) --build-jobs $(JOBS)

# RTL lines and branches of every test against 90%, and every cover point of the test plan.
# A figure under its target, a test that did not run, a missing coverage file, an unparsed
# line or a stale exclusion fails the target.
coverage: test
	python3 dv/run_coverage.py --top $(BUILD)/top --unit $(BUILD)/unit --out $(BUILD)/coverage

# =============================================================================
# Elaboration in Yosys
# =============================================================================

elab: elab-full elab-small

elab-full elab-small: elab-%:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab_$*.log -s syn/elab_$*.ys

# =============================================================================
# Proofs and mutants
# =============================================================================

formal:
	python3 dv/formal/run_formal.py --build $(BUILD)/formal --jobs $(JOBS)

# The deeper slice proofs, covers and completion bound (outside CI), three solvers at a time
formal-slice:
	python3 dv/formal/run_formal.py --build $(BUILD)/formal --jobs 3 --only fv_slice --long

mutants:
	python3 dv/mutants/run_mutants.py --build $(BUILD)/mutants --jobs $(JOBS)

# =============================================================================
# Protocol and pipeline models (outside CI)
# =============================================================================

model:
	bash model/run_models.sh $(BUILD)/model

# =============================================================================
# ASAP7 synthesis and floorplan (outside CI)
# =============================================================================

# SYNTH_TOP selects the top: full (crw_hn at CrwCfgFull, the default), small
# (crw_hn at CrwCfgSmall, the netlist of gate-test), layout (one slice at
# CrwCfgLayout, the layout partition), slice (one slice at CrwCfgFull) or xbar
# (the crossbar at CrwCfgFull). Each top builds in its own folder, and synth
# also times the netlist at WC before placement.
SYNTH_TOP  ?= full
FLOW_BUILD ?= $(abspath $(CURDIR)/..)/crw_flow/$(SYNTH_TOP)
export SYNTH_TOP

synth:
	bash syn/run_flow.sh sta $(FLOW_BUILD)

floorplan:
	bash syn/run_flow.sh floorplan $(FLOW_BUILD)

# =============================================================================
# ASAP7 place and route of one layout unit (outside CI)
# =============================================================================

# PNR_UNIT names a unit of the layout slice that has a wrapper
# syn/crw_<unit>_layout.sv. pnr runs the flow through the final report and
# then fails unless every routed-design check in syn/pnr_check.tcl is met.
# GATE_UNIT, the unit of make gate-test, names the same unit
ifneq ($(GATE_UNIT),)
PNR_UNIT := $(GATE_UNIT)
endif
PNR_UNIT  ?= tag
PNR_BUILD ?= $(abspath $(CURDIR)/..)/crw_flow/pnr_$(PNR_UNIT)

pnr:
	PNR_UNIT=$(PNR_UNIT) bash syn/run_flow.sh pnr $(PNR_BUILD)
	$(MAKE) gate-x PNR_UNIT=$(PNR_UNIT) PNR_BUILD=$(PNR_BUILD)

# Reset from X in Icarus on the synthesized netlist of the unit, or on another
# netlist of the same run with GATE_NETLIST (6_final.v after route)
GATE_NETLIST ?= 1_2_yosys.v
GATE_BUILD   ?= $(BUILD)/gate_$(PNR_UNIT)
GATE_TB      := tb_crw_$(PNR_UNIT)_gate
ASAP7_CELLS  := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_MODELS  = $(wildcard $(ASAP7_CELLS)/*RVT*.v) $(ASAP7_CELLS)/empty.v dv/gate/asap7_macros_sim.v
# Verilator takes the platform's combinational cells and the sequential models of dv/gate,
# because it races the platform's sequential UDPs
ASAP7_VLT_MODELS = $(filter-out %_SEQ_RVT_TT_220101.v,$(wildcard $(ASAP7_CELLS)/*RVT*.v)) \
                   $(ASAP7_CELLS)/empty.v dv/gate/asap7_seq_sim.v dv/gate/asap7_macros_sim.v
PNR_RESULTS   = $(PNR_BUILD)/results/asap7/crw_$(PNR_UNIT)_layout/base

gate-x:
	test -f $(PNR_RESULTS)/$(GATE_NETLIST)
	test -f $(ASAP7_CELLS)/empty.v
	mkdir -p $(GATE_BUILD)
	iverilog -g2012 -s $(GATE_TB) -o $(GATE_BUILD)/sim $(ASAP7_MODELS) \
	  $(PNR_RESULTS)/$(GATE_NETLIST) dv/gate/$(GATE_TB).sv
	vvp -n $(GATE_BUILD)/sim | tee $(GATE_BUILD)/sim.log
	grep -q "^$(GATE_TB): PASS" $(GATE_BUILD)/sim.log

# Flops without reset in the unit's netlist, counted by RTL module and register. The
# ASAP7 flops with an asynchronous reset are DFFASRHQNx1, and every other flop or
# latch cell is listed.
UNRESET_CELLS := t:DFFH*Q*x* t:DFFL*Q*x* t:SDF*x* t:DHL*x* t:DLL*x*

unreset-flops:
	test -f $(PNR_RESULTS)/$(GATE_NETLIST)
	mkdir -p $(GATE_BUILD)
	yosys -q -p "read_verilog $(PNR_RESULTS)/$(GATE_NETLIST); hierarchy -top crw_$(PNR_UNIT)_layout; \
	  tee -q -o $(GATE_BUILD)/unreset_cells.txt select -list $(UNRESET_CELLS)"
	sed -E 's/\$$[^/]*\//\//; s/\[[0-9]+\]//g; s/\$$_[A-Z0-9_]+_$$//' $(GATE_BUILD)/unreset_cells.txt | \
	  sort | uniq -c | sort -k2 > $(GATE_BUILD)/unreset_flops.txt
	cat $(GATE_BUILD)/unreset_flops.txt
	echo "unreset-flops: $$(wc -l < $(GATE_BUILD)/unreset_cells.txt) cells in $(PNR_UNIT)"

# =============================================================================
# One unit's netlist in every slice of the top-level testbench (outside CI)
# =============================================================================

# GATE_UNIT names a layout unit whose netlist (GATE_NETLIST of make synth or make pnr
# PNR_UNIT=<unit>, in its default folder unless PNR_BUILD names another) takes the place of
# its RTL module in all eight slices, at CrwCfgLayout, with the rest of the block in RTL.
# GATE_TEST is one test of dv/tests/tests.txt that exercises the unit.
GATE_TEST_dat_arr  = read_shared_miss_hit
GATE_TEST_dat_buf  = read_unique_writeback
GATE_TEST_dat_mbuf = atomic_ops
GATE_TEST_tag      = read_shared_miss_hit
GATE_TEST_sf       = snoop_dirty_forward_latency
GATE_TEST_snp      = snoop_dirty_forward_latency
GATE_TEST_pipe     = read_unique_writeback
GATE_TEST_mem      = dirty_victim_to_memory
GATE_TEST_trk_queue = retry_grant_general
GATE_TEST_trk_state = retry_grant_general
GATE_TEST_trk_vic   = dirty_victim_to_memory
GATE_TEST_trk_issue = retry_grant_general
GATE_TEST        ?= $(or $(GATE_TEST_$(PNR_UNIT)),read_shared_miss_hit)
GATE_UNIT_BUILD  ?= $(BUILD)/gate_test_$(PNR_UNIT)

gate-test:
	test -f $(PNR_RESULTS)/$(GATE_NETLIST)
	test -f $(ASAP7_CELLS)/empty.v
	python3 dv/gate/unit_netlist.py --unit $(PNR_UNIT) --netlist $(PNR_RESULTS)/$(GATE_NETLIST) \
	  --out $(GATE_UNIT_BUILD) --cells $(abspath $(ASAP7_VLT_MODELS))
	python3 dv/run_tests.py --cfg CrwCfgLayout --slice-file-list $(GATE_UNIT_BUILD)/slice.f \
	  --build-dir $(GATE_UNIT_BUILD)/test --jobs 1 --build-jobs $(JOBS) --only $(GATE_TEST)

# =============================================================================
# Timing between the layout units of one slice (outside CI)
# =============================================================================

# The slice is assembled from the routed netlist and parasitics of every unit in
# PNR_BUILD_<unit>, its glue mapped to WC cells, and timed by syn/slice_hold.tcl
# at each corner. SLICE_HOLD_PARTIAL=1 takes a unit without a routed result
# from its synthesized netlist with an ideal clock, or leaves it out, and then
# fails whatever the slack, as it is no sign-off. The flow's run target starts
# OpenSTA in place of openroad, which would need the LEF of every cell to link
# the unit netlists.
SLICE_UNITS := trk_queue trk_state trk_vic trk_issue pipe tag sf snp dat_arr dat_buf dat_mbuf mem mnt
$(foreach unit,$(SLICE_UNITS),$(eval PNR_BUILD_$(unit) ?= $(abspath $(CURDIR)/..)/crw_flow/pnr_$(unit)))
SLICE_HOLD_BUILD   ?= $(abspath $(CURDIR)/..)/crw_flow/slice_hold
SLICE_HOLD_PARTIAL ?= 0
STA                ?= $(shell command -v sta)
ASAP7_LIBS         := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLICE_GLUE_LIBS    := $(addprefix $(ASAP7_LIBS)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                        asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                        asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                        asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                        asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SLICE_NETLIST_DIR   = $(SLICE_HOLD_BUILD)/netlist
SLICE_HOLD_LOGS     = $(SLICE_HOLD_BUILD)/logs/asap7/crw_slice_layout/base

slice-hold:
	rm -rf $(SLICE_NETLIST_DIR)
	mkdir -p $(SLICE_NETLIST_DIR)
	CRW_ROOT=$(CURDIR) SLICE_NETLIST_DIR=$(SLICE_NETLIST_DIR) SLICE_UNITS="$(SLICE_UNITS)" \
	  SLICE_LIBS="$(SLICE_GLUE_LIBS)" SLICE_DFF_LIB=$(ASAP7_LIBS)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	  yosys -m slang -q -l $(SLICE_NETLIST_DIR)/yosys.log -c syn/slice_netlist.tcl
	python3 syn/slice_netlist.py --dir $(SLICE_NETLIST_DIR) --units $(SLICE_UNITS)
	for corner in WC BC; do \
	  env -u MAKEFLAGS -u MFLAGS CRW_ROOT=$(CURDIR) SLICE_HOLD_CORNER=$$corner \
	    SLICE_HOLD_PARTIAL=$(SLICE_HOLD_PARTIAL) SLICE_NETLIST_DIR=$(SLICE_NETLIST_DIR) \
	    SLICE_UNIT_BUILDS="$(foreach unit,$(SLICE_UNITS),$(unit)=$(PNR_BUILD_$(unit)))" \
	    make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk SYNTH_TOP=layout \
	      WORK_HOME=$(SLICE_HOLD_BUILD) NUM_CORES=2 OPENROAD_EXE=$(STA) \
	      run RUN_SCRIPT=$(CURDIR)/syn/slice_hold.tcl RUN_LOG_NAME_STEM=slice_hold_$$corner || exit 1; \
	done
	grep -h "^slice_hold [A-Z]*: " $(SLICE_HOLD_LOGS)/slice_hold_WC.log $(SLICE_HOLD_LOGS)/slice_hold_BC.log
	grep -q "^slice_hold WC: PASS$$" $(SLICE_HOLD_LOGS)/slice_hold_WC.log
	grep -q "^slice_hold BC: PASS$$" $(SLICE_HOLD_LOGS)/slice_hold_BC.log

clean:
	rm -rf $(BUILD)
