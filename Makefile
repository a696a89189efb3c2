PYTHON ?= python3
BUILD ?= build
SEED ?= 1

include tools/sim.mk

RTL_F := rtl/hsd.f
SIM_F := dv/sim.f
KNOWN := dv/known_failures.txt

# Longest first in each list, because make -j starts the runs in this order
UNIT_TESTS := engine lookahead qr llr dispatch ingest egress alloc_ctrl rotate rstore rob rob_apr lookahead_core
TOP_TESTS := targets latency latency_soft soft_lookahead soak review soft soft_review soft_gap control counters flow modes budget reset regs mixed smoke

# The soak module runs in make test on fixed seeds of its own, whatever SEED
# is. The first seed runs the whole module, the others its random tests.
SOAK_SEEDS := 1 2 3
SOAK_RANDOM := test_soak_(random_mix|sink_stalls|idle_restart|reset_mid_traffic|stream_errors)$$
TEST_TOP := $(filter-out soak,$(TOP_TESTS))

.PHONY: FORCE all lint lint-verilator lint-verilator-macros lint-slang lint-format test soak-seeds elab measure model-test formal coverage synth synth-unit mutants clean pnr gate gate-list gate-netlist rtl-reset_x

all: lint test elab

# LINT
# Four independent checks, so make -j runs them at once
lint: lint-verilator lint-verilator-macros lint-slang lint-format

lint-verilator:
	mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall lint/verilator.vlt -F $(RTL_F) --top-module hsd_top \
	  > $(BUILD)/lint/verilator.log 2>&1 || (cat $(BUILD)/lint/verilator.log; exit 1)

lint-verilator-macros:
	mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall -DHSD_ASAP7_MACROS lint/verilator.vlt syn/asap7_macros.sv \
	  -F $(RTL_F) --top-module hsd_top > $(BUILD)/lint/verilator_macros.log 2>&1 \
	  || (cat $(BUILD)/lint/verilator_macros.log; exit 1)

lint-slang:
	mkdir -p $(BUILD)/lint
	slang -F $(RTL_F) --top hsd_top > $(BUILD)/lint/slang.log 2>&1 \
	  || (cat $(BUILD)/lint/slang.log; exit 1)
	slang -DHSD_ASAP7_MACROS syn/asap7_macros.sv -F $(RTL_F) --top hsd_top \
	  > $(BUILD)/lint/slang_macros.log 2>&1 || (cat $(BUILD)/lint/slang_macros.log; exit 1)
	! grep -E 'warning:|error:' $(BUILD)/lint/slang.log $(BUILD)/lint/slang_macros.log

lint-format:
	cd rtl && for file in $$(cat $(notdir $(RTL_F))); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "rtl/$$file: not in Verible's format"; exit 1; }; done

# ELABORATION BY SYNTHESIS
elab:
	mkdir -p $(BUILD)/elab
	$(call synth_lint,$(RTL_F),hsd_top,$(BUILD)/elab/elab.log) || (tail -40 $(BUILD)/elab/elab.log; exit 1)

# SIMULATION
run-unit-%:
	$(call sim_cocotb,dv/unit/$*/files.f,hsd_$*,test_$*,$(BUILD)/unit-$*,$(SEED),,dv/unit/$*)

run-top-%:
	$(call sim_cocotb,$(SIM_F),hsd_top,test_$*,$(BUILD)/top-$*,$(SEED),$(call SIM_RANDOM_STATE,$(SEED),hsd_top),dv/top)

run-soak-seed-%:
	$(call sim_cocotb,$(SIM_F),hsd_top,test_soak,$(BUILD)/soak-seed$*,$*,$(call SIM_RANDOM_STATE,$*,hsd_top),dv/top)

$(addprefix run-soak-seed-,$(wordlist 2,$(words $(SOAK_SEEDS)),$(SOAK_SEEDS))): export COCOTB_TEST_FILTER := $(SOAK_RANDOM)

soak-seeds: $(addprefix run-soak-seed-,$(SOAK_SEEDS))
	$(PYTHON) dv/check_results.py --known $(KNOWN) $(foreach s,$(SOAK_SEEDS),$(BUILD)/soak-seed$(s)/results.xml)

unit-%: run-unit-%
	$(PYTHON) dv/check_results.py $(BUILD)/unit-$*/results.xml

top-%: run-top-%
	$(PYTHON) dv/check_results.py --known $(KNOWN) $(BUILD)/top-$*/results.xml

model-test:
	mkdir -p $(BUILD)/model
	cd dv/model && $(PYTHON) -m pytest -q -p no:cacheprovider \
	  --junitxml=$(abspath $(BUILD))/model/results.xml test_model.py test_order.py test_soft_model.py test_lookahead.py > $(abspath $(BUILD))/model/pytest.log 2>&1; \
	  tail -3 $(abspath $(BUILD))/model/pytest.log
	$(PYTHON) dv/check_results.py --known $(KNOWN) $(BUILD)/model/results.xml

test: $(addprefix run-soak-seed-,$(SOAK_SEEDS)) $(addprefix run-top-,$(TEST_TOP)) model-test \
  $(addprefix run-unit-,$(UNIT_TESTS)) run-rtl-reset_x
	$(PYTHON) dv/check_results.py --known $(KNOWN) $(BUILD)/model/results.xml \
	  $(foreach t,$(UNIT_TESTS),$(BUILD)/unit-$(t)/results.xml) \
	  $(foreach t,$(TEST_TOP),$(BUILD)/top-$(t)/results.xml) \
	  $(foreach s,$(SOAK_SEEDS),$(BUILD)/soak-seed$(s)/results.xml) $(BUILD)/rtl-reset_x/results.xml

measure: run-top-measure
	$(PYTHON) dv/check_results.py --known $(KNOWN) $(BUILD)/top-measure/results.xml

clean:
	rm -rf $(BUILD)

# FORMAL
FORMAL_SOLVERS ?=
formal:
	$(PYTHON) formal/run.py --build $(BUILD)/formal $(if $(FORMAL_SOLVERS),--solvers $(FORMAL_SOLVERS))

# SYNTHESIS
include tools/synth.mk
UNIT ?= hsd_engine
# The clock of both constraint files
CLOCK_PERIOD_PS := 2604

# The whole block is built with high effort, because at the default effort
# it missed the clock by 26 ps on a squaring path inside an engine that its
# own run meets with 166 ps to spare.
synth: SYNTH_EFFORT = high
synth:
	$(call synth_run,$(RTL_F),hsd_top,$(BUILD)/synth/hsd_top,syn/hsd.sdc,hsd_engine)
	$(call synth_check,$(BUILD)/synth/hsd_top,$(CLOCK_PERIOD_PS))

synth-unit:
	$(call synth_run,$(RTL_F),$(UNIT),$(BUILD)/synth/$(UNIT),syn/hsd.sdc,)
	$(call synth_check,$(BUILD)/synth/$(UNIT),$(CLOCK_PERIOD_PS))

# MUTANTS
mutants:
	$(PYTHON) dv/mutants/run.py --python $(PYTHON) --work $(abspath $(BUILD))/mutants

# LINE AND BRANCH COVERAGE
coverage:
	$(PYTHON) dv/coverage/run_coverage.py --build $(BUILD)/coverage --seed $(SEED) --known $(KNOWN)

# LAYOUT
# Unit by unit, largest first so that the long runs overlap. QR is laid out
# as its rows, tree, selection and control, each at its real size.
include tools/pnr.mk
PNR_UNITS ?= hsd_lookahead hsd_engine hsd_qr_select hsd_qr_tree hsd_rotate hsd_qr_row.1 \
  hsd_qr_row.2 hsd_qr_row.3 hsd_qr_row.0 hsd_qr_ctrl hsd_llr hsd_ingest hsd_dispatch \
  hsd_egress hsd_alloc_ctrl hsd_rob hsd_rstore hsd_rob_apr hsd_reset_sync
PNR_BUILD := $(BUILD)/pnr
PNR_JOBS ?= 2

# A unit's run is redone when one of its RTL files, its parameters or a layout
# input is newer than its stamp, so one call of make pnr lays out only what is
# out of date. The RTL files of each unit come from a rule file that is
# written anew whenever the RTL changes, and its parameters from a file that
# is rewritten only when they change.
PNR_INPUTS := syn/asap7_macros.sv \
  $(addprefix pnr/,config.mk constraints.sdc time_reset.tcl corner_report.tcl) \
  tools/pnr.mk tools/pnr_synth.tcl tools/synth.tcl tools/synth.mk
PNR_STAMPS := $(foreach unit,$(PNR_UNITS),$(PNR_BUILD)/$(unit)/done)
PNR_RULES := $(foreach unit,$(PNR_UNITS),$(PNR_BUILD)/$(unit)/rtl.mk)

$(PNR_BUILD)/%/rtl.mk: $(RTL_F) $(addprefix rtl/,$(shell cat $(RTL_F))) pnr/rtl_files.py
	mkdir -p $(dir $@) && $(PYTHON) pnr/rtl_files.py --list $(RTL_F) \
	  --target $(PNR_BUILD)/$*/done $(call pnr_top,$*) > $@.new && mv $@.new $@

$(PNR_BUILD)/%/parameters.txt: FORCE
	mkdir -p $(dir $@) && echo '$(PNR_PARAMETERS_$*)' > $@.new && \
	{ cmp -s $@.new $@ && rm $@.new || mv $@.new $@; }

FORCE:

.PRECIOUS: $(PNR_BUILD)/%/parameters.txt

ifneq ($(filter pnr pnr-% $(PNR_BUILD)/%,$(MAKECMDGOALS)),)
include $(PNR_RULES)
endif

pnr:
	status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(PNR_STAMPS) || status=1; \
	$(PYTHON) pnr/report.py --build $(PNR_BUILD) --out $(PNR_BUILD)/table.md $(PNR_UNITS) || status=1; \
	exit $$status

# A unit named TOP.VARIANT is the module TOP with the parameters of
# PNR_PARAMETERS_TOP.VARIANT, as it stands in the block.
PNR_PARAMETERS_hsd_qr_row.0 := ROW=0 BASE=2 LEAD=0 STEPS=95 CTX=6
PNR_PARAMETERS_hsd_qr_row.1 := ROW=1 BASE=15 LEAD=2 STEPS=95 CTX=6
PNR_PARAMETERS_hsd_qr_row.2 := ROW=2 BASE=30 LEAD=2 STEPS=95 CTX=6
PNR_PARAMETERS_hsd_qr_row.3 := ROW=3 BASE=45 LEAD=2 STEPS=95 CTX=6
PNR_PARAMETERS_hsd_qr_tree := STEPS=95 CTX=6
PNR_PARAMETERS_hsd_qr_select := STEPS=95 CTX=6
pnr_top = $(firstword $(subst ., ,$(1)))

pnr-%: $(PNR_BUILD)/%/done
	$(PYTHON) pnr/report.py --build $(PNR_BUILD) --out $(PNR_BUILD)/$*/table.md $*

$(PNR_BUILD)/%/done: $(PNR_INPUTS) $(PNR_BUILD)/%/parameters.txt
	rm -f $@ && mkdir -p $(PNR_BUILD)/$* && echo "synthesis start $$(date +%s)" > $(PNR_BUILD)/$*/times.txt
	$(call pnr_synth,$(RTL_F),$(call pnr_top,$*),$(PNR_BUILD)/$*/synth,pnr/constraints.sdc,$(PNR_PARAMETERS_$*))
	$(call synth_check,$(PNR_BUILD)/$*/synth,$(CLOCK_PERIOD_PS))
	echo "layout start $$(date +%s)" >> $(PNR_BUILD)/$*/times.txt
	$(call pnr_flow,$*,$(PNR_BUILD)/$*/synth/$(call pnr_top,$*).v,$(PNR_BUILD)/$*/flow,$(call pnr_top,$*))
	echo "equivalence start $$(date +%s)" >> $(PNR_BUILD)/$*/times.txt
	$(call pnr_equivalence,$(call pnr_top,$*),$(PNR_BUILD)/$*/flow/results/asap7/$*/base/6_final.v,$(PNR_BUILD)/$*/eq,$(PNR_BUILD)/$*/synth/stages,$(PNR_PARAMETERS_$*))
	echo "end $$(date +%s)" >> $(PNR_BUILD)/$*/times.txt
	touch $@

# Proof of a routed unit alone
pnr-proof-%:
	$(call pnr_equivalence,$(call pnr_top,$*),$(PNR_BUILD)/$*/flow/results/asap7/$*/base/6_final.v,$(PNR_BUILD)/$*/eq,$(PNR_BUILD)/$*/synth/stages,$(PNR_PARAMETERS_$*))

# GATE LEVEL
# The synthesized block from unknown values, with behaviour models of the
# memory macros. The full block needs more memory than a machine has in the
# simulator, so the default build has two engines.
GATE_RTL_F ?= $(RTL_F)
GATE_PARAMETERS ?= ENGINES=2
GATE_NETLIST ?= $(BUILD)/gate/netlist/hsd_top.v

gate-netlist:
	$(call gate_synth,$(GATE_RTL_F),$(BUILD)/gate/netlist,$(GATE_PARAMETERS))
GATE_TESTS := reset_x smoke

gate-list:
	$(call gate_list,$(GATE_NETLIST),rtl/hsd_ram_sp.sv $(wildcard dv/gate/*.sv),$(BUILD)/gate/files.f)

run-gate-%: gate-list
	$(call sim_cocotb,$(BUILD)/gate/files.f,hsd_top,test_$*,$(BUILD)/gate-$*,$(SEED),$(GATE_SIM_OPTIONS),dv/top)

gate-%: run-gate-%
	$(PYTHON) dv/check_results.py $(BUILD)/gate-$*/results.xml

gate: $(addprefix run-gate-,$(GATE_TESTS))
	$(PYTHON) dv/check_results.py $(foreach t,$(GATE_TESTS),$(BUILD)/gate-$(t)/results.xml)

run-rtl-reset_x:
	$(call sim_cocotb,$(SIM_F),hsd_top,test_reset_x,$(BUILD)/rtl-reset_x,$(SEED),,dv/top)

rtl-reset_x: run-rtl-reset_x
	$(PYTHON) dv/check_results.py --known $(KNOWN) $(BUILD)/rtl-reset_x/results.xml
