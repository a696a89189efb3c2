# ASAP7 LIBRARIES
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM

SYNTH_CELL_LIBS := $(addprefix $(ASAP7_LIB_DIR)/, \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz)

SYNTH_MACRO_LIBS := $(addprefix $(ASAP7_LIB_DIR)/, \
  fakeram7_256x256.lib \
  fakeram_256x64.lib \
  fakeregfile_64x64.lib)

# The platform bars the fractional drive strengths, scan flops and its clock gates.
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_THREADS ?= 8
SYNTH_EFFORT ?= medium
# Share of the period to build for; 0.95 keeps a twentieth of it in hand
SYNTH_AIM ?= 0.95

# $(call synth_run,FILELIST,TOP,BUILD_DIR,SDC,KEPT_MODULES)
# gatesyn exits 0 on a missed clock, so synth_check must follow.
define synth_run
	rm -rf $(3) && mkdir -p $(3) && \
	TMPDIR=/tmp gatesyn --run-record $(3)/run.json tools/synth.tcl \
	  -top $(2) -out $(3) -list $(1) -sdc $(4) \
	  -libs "$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" \
	  -defines HSD_ASAP7_MACROS -dont_use "$(SYNTH_DONT_USE)" \
	  -keep "$(5)" -threads $(SYNTH_THREADS) -effort $(SYNTH_EFFORT) -aim $(SYNTH_AIM) \
	  > $(3)/synth.log 2>&1 || (tail -30 $(3)/synth.log; exit 1)
endef

# $(call synth_check,BUILD_DIR,PERIOD_PS)
# Writes summary.txt from the FLOW-040 and FLOW-046 notes and results.rpt, and
# fails on a missed clock, on a clock other than PERIOD_PS or on any figure
# that cannot be read.
define synth_check
	awk -v log_file=$(1)/synth.log -v results_file=$(1)/results.rpt -v period=$(2) ' \
	  BEGIN { \
	    while ((getline line < log_file) > 0) { \
	      if (line ~ /\[FLOW-040\]/) flow040 = line; \
	      if (line ~ /\[FLOW-046\]/) flow046 = line; \
	    } \
	    while ((getline line < results_file) > 0) { \
	      if (line ~ /^worst slack /) { split(line, word, " "); ideal = word[3]; } \
	    } \
	    if (flow040 == "" || ideal == "") { print "synthesis summary: missing FLOW-040 or worst slack"; exit 1; } \
	    if (index(flow040, "clock of " period " ps ") == 0) { print "synthesis summary: no clock of " period " ps in " flow040; exit 1; } \
	    if (match(flow040, /\] [0-9]+ cells/)) cells = substr(flow040, RSTART + 2, RLENGTH - 8); \
	    if (match(flow040, /[0-9]+ of them registers/)) registers = substr(flow040, RSTART, RLENGTH - 18); \
	    if (match(flow040, /area [0-9.]+/)) area = substr(flow040, RSTART + 5, RLENGTH - 5); \
	    if (match(flow040, /is met with [0-9.]+ ps/)) slack = substr(flow040, RSTART + 12, RLENGTH - 15); \
	    else if (match(flow040, /missed by [0-9.]+ ps/)) slack = "-" substr(flow040, RSTART + 10, RLENGTH - 13); \
	    if (match(flow046, /runs from .* to [^;]*;/)) path = substr(flow046, RSTART + 10, RLENGTH - 11); \
	    if (cells == "" || area == "" || slack == "") { print "synthesis summary: unparsed " flow040; exit 1; } \
	    printf "cells %s\nregisters %s\narea %s\nslack %s\nideal_slack %s\npath %s\n", \
	      cells, registers, area, slack, ideal, path > "$(1)/summary.txt"; \
	    close("$(1)/summary.txt"); \
	    system("cat $(1)/summary.txt"); \
	    if (slack + 0 < 0) { print "synthesis: clock missed"; exit 1; } \
	  }'
endef
