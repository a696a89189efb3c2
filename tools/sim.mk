# Simulator, synthesis and equivalence commands behind the project's make targets.

SIM_VPI := $(shell $(PYTHON) -m cocotb_tools.config --lib-name-path vpi icarus 2>/dev/null)
SIM_GPI_USERS := $(shell $(PYTHON) -m cocotb_tools.config --libpython 2>/dev/null);$(shell $(PYTHON) -m cocotb_tools.config --pygpi-entry-point 2>/dev/null)

# $(call sim_cocotb,FILELIST,TOPLEVEL,TEST_MODULES,BUILD_DIR,SEED,EXTRA,TEST_DIR)
# The simulator exits 0 when a test fails, so the caller checks results.xml.
define sim_cocotb
	@mkdir -p $(4) && echo "simulating $(3) on $(2)" && sed -E 's#^(-[fF] )?(rtl|dv)/#\1$(CURDIR)/\2/#' $(1) > $(4)/files.f && \
	cd $(4) && rm -f results.xml && \
	COCOTB_TEST_MODULES=$(3) COCOTB_TOPLEVEL=$(2) COCOTB_RANDOM_SEED=$(5) \
	COCOTB_RESULTS_FILE=$(abspath $(4))/results.xml \
	PYGPI_PYTHON_BIN=$(PYTHON) GPI_USERS="$(SIM_GPI_USERS)" \
	PYTHONPATH=$(abspath $(7)):$(abspath dv):$(abspath dv/model):$$PYTHONPATH \
	poppy sim -f files.f --top $(2) --timescale 1ns/1ps \
	  -I$(abspath rtl) -vpi $(SIM_VPI) $(6) > sim.log 2>&1; \
	echo "simulator exit $$?" >> sim.log
endef

# Random start state for every flop of the named module's subtree
SIM_RANDOM_STATE = --two-state=random:$(1) --two-state-module $(2)

# $(call synth_lint,FILELIST,TOP,LOG)
define synth_lint
	gatesyn lint --top $(2) --rules chip --no-latches -F $(abspath $(1)) > $(3) 2>&1
endef
