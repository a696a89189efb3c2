# Router and equivalence checker behind make pnr.

PNR_ROUTER := $(shell command -v laypnr)
PNR_CORES ?= 4
PNR_EQ_THREADS ?= 4
PNR_EQ_WALL ?= 3600

# $(call pnr_synth,FILELIST,TOP,BUILD_DIR,SDC,PARAMETERS)
# As synth_run, with the inner stages kept in BUILD_DIR/stages as hints for
# the equivalence checker. They leave the netlist as it is.
define pnr_synth
$(subst tools/synth.tcl,tools/pnr_synth.tcl -stages $(abspath $(3))/stages -parameters "$(5)",$(call synth_run,$(1),$(2),$(3),$(4),))
endef

# $(call pnr_flow,UNIT,NETLIST,WORK_DIR,TOP)
# Runs the stock flow on the router up to the final report and netlist. The
# flow makes some files as side effects of a step, so it runs one step at a
# time and stops at the first error, whatever make pnr was given.
define pnr_flow
	rm -rf $(3) && mkdir -p $(3) && \
	$(MAKE) -j1 -S -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath pnr/config.mk) \
	  WORK_HOME=$(abspath $(3)) OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(PNR_CORES) \
	  PNR_UNIT=$(1) PNR_TOP=$(4) PNR_NETLIST=$(abspath $(2)) \
	  $(abspath $(3))/logs/asap7/$(1)/base/6_report.log \
	  $(abspath $(3))/results/asap7/$(1)/base/6_final.v \
	  > $(3)/flow.log 2>&1 || (tail -40 $(3)/flow.log; exit 1)
endef

# $(call pnr_equivalence,TOP,NETLIST,WORK_DIR,STAGES_DIR,PARAMETERS)
# Proves the routed netlist equal to the RTL, with the macros compared at
# their pins. The checker wants its inputs one folder below its own, and
# only its exit 0 is a proof, so result.txt records the exit code.
define pnr_equivalence
	rm -rf $(3) && mkdir -p $(3)/in && cp $(2) $(3)/in/net.v && cp -r $(4) $(3)/in/stages && \
	gatesyn ref --top $(1) $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
	  -D HSD_ASAP7_MACROS $(addprefix -G ,$(5)) --findings $(3)/in/ref.findings -o $(3)/in/ref.v \
	  $(abspath syn/asap7_macros.sv) -F $(abspath $(RTL_F)) > $(3)/ref.log 2>&1 && \
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(1)'"; \
	  echo "verilog_design2_top: '$(1)'"; \
	  echo "liberty_files: [$(subst $() ,$(comma) ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "report_json: report.json"; \
	  echo "log_file: eq.log"; \
	  echo "threads: $(PNR_EQ_THREADS)"; \
	  echo "budget_wall_s: $(PNR_EQ_WALL)"; } > $(3)/job.yaml && \
	cd $(3) || exit 1; start=$$(date +%s); eqcheck --config job.yaml > run.log 2>&1; status=$$?; \
	echo "equivalence exit $$status seconds $$(( $$(date +%s) - start ))" > result.txt; \
	grep 'Verdict:' run.log | tail -1 | sed 's/.*Verdict: //' >> result.txt; cat result.txt; \
	test $$status -eq 0
endef
comma := ,

# GATE-LEVEL SIMULATION
# The kit's cell models with their timing paths and checks off, so that the
# netlist runs from unknown values on its logic alone.
GATE_CELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
GATE_SIM_OPTIONS := -nospecify

# $(call gate_list,NETLIST,MODELS,LIST)
define gate_list
	mkdir -p $(dir $(3)) && \
	printf '%s\n' $(abspath $(1)) $(GATE_CELL_MODELS) $(abspath $(2)) > $(3)
endef

# $(call gate_synth,FILELIST,BUILD_DIR,PARAMETERS)
# Synthesis by flags, for a build of the block with its top parameters set.
define gate_synth
	rm -rf $(2) && mkdir -p $(2) && \
	TMPDIR=/tmp gatesyn --top hsd_top $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
	  --threads $(SYNTH_THREADS) $(addprefix --dont-use ,$(SYNTH_DONT_USE)) \
	  --sdc syn/hsd.sdc --same-polarity -D HSD_ASAP7_MACROS $(addprefix -G ,$(3)) \
	  -o $(2)/hsd_top.v -F $(abspath $(1)) > $(2)/synth.log 2>&1 || (tail -30 $(2)/synth.log; exit 1)
endef
