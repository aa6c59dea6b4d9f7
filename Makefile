SHELL := /bin/bash
ROOT := $(abspath .)
BUILD ?= $(ROOT)/build
export BUILD
export TMPDIR ?= /tmp

RTL_F := rtl/vdf_top.f
RTL := $(shell cat $(RTL_F))
NPROC ?= $(shell nproc)

VERILATOR ?= verilator
VFLAGS ?=

# Every testbench is built once, with line and cover-point coverage, for make test and coverage.
# Verilator only writes the C++, and the compile runs as a sub-make, so that the builds of several
# testbenches share the job slots of the make that started them. The generated files are compiled one
# by one (no output groups) to spread them over the slots and to let ccache find the unchanged ones.
COVER_FLAGS ?= --coverage-line --coverage-user
COVER_SOURCES := dv/coverage/vdf_cover_reset.sv dv/coverage/vdf_cover.cpp
COVER_EXIT = -CFLAGS -DVDF_COVER_EXIT=$(1) -LDFLAGS -Wl,--wrap=$(1)
# Warnings do not stop a testbench build, because some testbenches still have width warnings.
# make lint holds the RTL to -Wall.
VSIM = $(VERILATOR) --cc --exe --main --timing --assert --verilate-jobs $(NPROC) --output-groups 0 -Wno-fatal \
  --x-initial unique --x-assign unique $(COVER_FLAGS) $(VFLAGS) $(COVER_SOURCES)

# ccache serves the generated files that a mutant leaves unchanged; the shared cache sits in the main build
OBJCACHE ?= $(shell command -v ccache)
export CCACHE_DIR ?= $(BUILD)/ccache
export CCACHE_BASEDIR := $(ROOT)
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros

# The generated code is compiled at -O1, which runs the top-level tests as fast as Verilator's default -Os
# and compiles in little more than half the time.
TB_OPT ?= -O1
VCOMPILE = $(MAKE) $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(NPROC)) -C $(BUILD)/$(1) -f $(2).mk OBJCACHE=$(OBJCACHE) \
  OPT_FAST="$(TB_OPT)" >>$(BUILD)/$(1)-tb.log 2>&1

# The tests of these testbenches run for a few seconds in all, so they are compiled without optimization,
# which saves more compile time than their runs lose.
$(BUILD)/ctrl/tb_ctrl $(BUILD)/mul/Vtb_mul $(BUILD)/round/Vtb_round: TB_OPT = -O0

MODEL_C := $(wildcard dv/model/*.c)
TOP_TB_F := dv/top/vdf_tb.f
CTRL_TB_F := dv/ctrl/tb_ctrl.f

.PHONY: top-tb unpack-tb round-tb mul-tb div-tb elem-tb ctrl-tb accuracy

ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_GROUPS := AO_RVT_%_nldm_211120.lib.gz INVBUF_RVT_%_nldm_220122.lib.gz OA_RVT_%_nldm_211120.lib.gz \
  SIMPLE_RVT_%_nldm_211120.lib.gz SEQ_RVT_%_nldm_220123.lib
SLOW_LIBS := $(addprefix $(ASAP7_LIB)/asap7sc7p5t_,$(subst %,SS,$(ASAP7_GROUPS)))
FAST_LIBS := $(addprefix $(ASAP7_LIB)/asap7sc7p5t_,$(subst %,FF,$(ASAP7_GROUPS)))

.PHONY: all lint elab test coverage formal formal-sim synth pnr gate model-check elem-model mutants clean

all: lint elab test

lint:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module vdf_top
	slang -f $(RTL_F) --top vdf_top -Werror -q

elab: | $(BUILD)
	yosys -q -l $(BUILD)/elab.log -p "read_slang -f $(RTL_F) --top vdf_top; hierarchy -check -top vdf_top; proc; flatten; opt_clean; check -assert -noinit -nolatches"
	@echo "elab: no latch, loop, undriven or multiply driven net"

$(BUILD):
	mkdir -p $(BUILD)

test: $(BUILD)
	python3 dv/run_tests.py

coverage: | $(BUILD)
	python3 dv/coverage/run_coverage.py --build $(BUILD)/coverage

# the proofs run side by side, the longest first; each task is named unit-task after its .sby file
FORMAL_TASKS := issue-head issue-bound issue-order retire-order retire-bound
JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(NPROC))
.PHONY: $(addprefix formal-,$(FORMAL_TASKS)) formal-sim-retire formal-sim-issue
formal: | $(BUILD)
	$(MAKE) $(JOBS) $(addprefix formal-,$(FORMAL_TASKS))

$(addprefix formal-,$(FORMAL_TASKS)): formal-%: | $(BUILD)
	sby -f dv/formal/vdf_$(word 1,$(subst -, ,$*)).sby -d $(BUILD)/formal/$(subst -,_,$*) $(word 2,$(subst -, ,$*))

# the proved properties again, as concurrent assertions under random legal stimulus
# Each build compiles vdf_pkg with one unit, which leaves most of its parameters unused.
FORMAL_SIM := $(VERILATOR) --binary --build-jobs $(NPROC) --assert --timing -Wall -Wno-UNUSEDPARAM
FORMAL_SIM_retire := rtl/vdf_pkg.sv rtl/vdf_regfile_slice.sv rtl/vdf_regfile.sv rtl/vdf_retire.sv dv/formal/vdf_retire_formal.sv \
  dv/formal/vdf_retire_formal_tb.sv
FORMAL_SIM_issue := rtl/vdf_pkg.sv rtl/vdf_operand_select.sv rtl/vdf_reserve.sv rtl/vdf_issue.sv \
  dv/formal/vdf_issue_formal.sv dv/formal/vdf_issue_formal_tb.sv
formal-sim: | $(BUILD)
	$(MAKE) $(JOBS) formal-sim-retire formal-sim-issue

formal-sim-retire formal-sim-issue: formal-sim-%: | $(BUILD)
	mkdir -p $(BUILD)/formal
	$(FORMAL_SIM) --top-module vdf_$*_formal_tb -Mdir $(BUILD)/formal/sim_$* -o tb $(FORMAL_SIM_$*)
	$(BUILD)/formal/sim_$*/tb

model-check: $(BUILD)
	python3 dv/model/check_model.py --build $(BUILD)/model

# error bounds of the bit-accurate vdf_elem datapath model, with the arguments of the manual's figures
elem-model:
	python3 dv/unit/elem/elem_model.py --check 200000 --seed 11 --jobs $(NPROC)

mutants: $(BUILD)
	python3 dv/mutants/run_mutants.py

# every unit is synthesized alone, and vdf_top with the units as black boxes, so the runs go in parallel;
# the whole block is then timed on the joined netlists
SYNTH_UNITS := vdf_issue vdf_unpack vdf_add vdf_hold vdf_mul vdf_div vdf_elem vdf_cvt vdf_round vdf_retire vdf_lsq
SYNTH_NETLIST = $(BUILD)/synth/$(1)/results/asap7/$(1)/base/1_2_yosys.v
STA_ENV = VDF_LIBS_WC="$(SLOW_LIBS)" VDF_LIBS_BC="$(FAST_LIBS)" VDF_SDC=$(ROOT)/syn/constraint.sdc
STA = $(STA_ENV) sta -no_init -exit $(ROOT)/syn/report_timing.tcl

synth: | $(BUILD)
	rm -rf $(BUILD)/synth
	$(MAKE) -j$(NPROC) $(addprefix synth-,$(SYNTH_UNITS) vdf_top)
	VDF_DESIGN=vdf_top VDF_NETLIST="$(foreach design,vdf_top $(SYNTH_UNITS),$(call SYNTH_NETLIST,$(design)))" \
	  $(STA) > $(BUILD)/synth/timing.rpt
	python3 syn/summary.py $(BUILD)/synth $(SYNTH_UNITS)

# the flow runs outside the jobserver, so each design holds exactly one job slot; the parameter lists
# of the black-box instances in vdf_top are dropped because the timer cannot read them, and every unit
# is built with its default parameters anyway
synth-vdf_top: VDF_BLACKBOXES = $(SYNTH_UNITS)
synth-%: | $(BUILD)
	mkdir -p $(BUILD)/synth/$*
	cd $(BUILD)/synth/$* && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(ROOT)/syn/config.mk VDF_ROOT=$(ROOT) VDF_DESIGN=$* VDF_BLACKBOXES="$(VDF_BLACKBOXES)" \
	  VDF_GLUE=$(VDF_GLUE) WORK_HOME=$(BUILD)/synth/$* NUM_CORES=1 $(call SYNTH_NETLIST,$*) > $(BUILD)/synth/$*/flow.log 2>&1
	$(if $(VDF_BLACKBOXES),perl -0pi -e 's/(\n\s*vdf_\w+) #\((?:[^()]|\([^()]*\))*\)/$$1/g' $(call SYNTH_NETLIST,$*), \
	  VDF_DESIGN=$* VDF_NETLIST=$(call SYNTH_NETLIST,$*) $(STA) > $(BUILD)/synth/$*/timing.rpt)

# layout of each partition through detailed routing and the final report, with the config and SDC of make synth;
# the default partitions are the units, sub-modules and glues under 40,000 cells in make synth, and PNR_JOBS run at once
PNR_PARTITIONS ?= vdf_issue vdf_add vdf_hold vdf_cvt vdf_round vdf_lsq vdf_div vdf_unpack_convert vdf_unpack_lane \
  vdf_unpack_glue vdf_mul_subtree vdf_mul_sum vdf_mul_glue vdf_regfile_slice vdf_retire_glue vdf_elem_iter vdf_elem_prod \
  vdf_elem_log vdf_elem_final vdf_elem_glue vdf_glue
PNR_JOBS ?= 2
PNR_RESULTS = $(BUILD)/pnr/$(1)/results/asap7/$(1)/base
PNR_LOG = $(BUILD)/pnr/$(1)/logs/asap7/$(1)/base/6_report.log

pnr: | $(BUILD)
	-$(MAKE) -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_PARTITIONS))
	python3 syn/pnr_summary.py $(BUILD)/pnr $(PNR_PARTITIONS)

pnr-%: | $(BUILD)
	mkdir -p $(BUILD)/pnr/$*
	git describe --always --dirty > $(BUILD)/pnr/$*/commit
	cd $(BUILD)/pnr/$* && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(ROOT)/syn/config.mk VDF_ROOT=$(ROOT) VDF_DESIGN=$* VDF_GLUE=$(VDF_GLUE) WORK_HOME=$(BUILD)/pnr/$* \
	  NUM_CORES=$(NPROC) route $(call PNR_LOG,$*) > $(BUILD)/pnr/$*/flow.log 2>&1
	$(MAKE) pnr-timing-$*

# The logic of a unit between its partitions is moved out, with the wires it touches as ports, and built by
# make synth-<unit>_glue and make pnr-<unit>_glue; vdf_glue is that of vdf_top, whose partitions are its units.
# Internal wires are split into bits first, because submod makes a whole wire a port when one bit of it is used
# outside, and bwmuxmap lowers the bit-wise multiplexers of the memories, which the flow's reader does not know.
GLUE_PARTS_vdf_top = $(SYNTH_UNITS)
GLUE_PARTS_vdf_unpack = vdf_unpack_convert vdf_unpack_lane
GLUE_PARTS_vdf_mul = vdf_mul_sum vdf_mul_subtree
GLUE_PARTS_vdf_retire = vdf_regfile_slice
GLUE_PARTS_vdf_elem = vdf_elem_iter vdf_elem_prod vdf_elem_log vdf_elem_final
GLUES := vdf_glue $(addsuffix _glue,vdf_unpack vdf_mul vdf_retire vdf_elem)

$(addprefix pnr-,$(GLUES)): pnr-%: $(BUILD)/glue/%.v
$(addprefix synth-,$(GLUES)): synth-%: $(BUILD)/glue/%.v
$(addprefix pnr-,$(GLUES)) $(addprefix synth-,$(GLUES)): VDF_GLUE = $(BUILD)/glue/$(lastword $(subst -, ,$@)).v
$(BUILD)/glue/%.v: GLUE_UNIT = $(if $(filter vdf_glue,$*),vdf_top,$(*:_glue=))
$(BUILD)/glue/%.v: $(RTL) | $(BUILD)
	mkdir -p $(@D)
	yosys -q -l $(@D)/$*.log -p "read_slang -f $(RTL_F) --top $(GLUE_UNIT) \
	  $(addprefix --blackboxed-module ,$(GLUE_PARTS_$(GLUE_UNIT))); hierarchy -check -top $(GLUE_UNIT); proc; flatten; \
	  memory; bwmuxmap; splitnets -format ___; opt_clean; \
	  submod -name $* $(GLUE_UNIT)/c:* $(foreach part,$(GLUE_PARTS_$(GLUE_UNIT)),$(GLUE_UNIT)/t:$(part) %d); \
	  hierarchy -top $*; write_verilog -noattr $@"

pnr-vdf_top:
	@echo "pnr: vdf_top holds every unit, and its own logic is laid out as vdf_glue"
	@false

# the routed netlist with the extracted parasitics of the final report, at each corner
pnr-timing-%:
	VDF_ODB=$(call PNR_RESULTS,$*)/6_final.odb VDF_SPEF=$(call PNR_RESULTS,$*)/6_final.spef $(STA_ENV) \
	  openroad -no_init -exit $(ROOT)/syn/report_timing.tcl > $(BUILD)/pnr/$*/timing.rpt

# the netlist of make synth-<partition> must match that of GOLD_SYNTH, the synthesis folder of the commit laid out,
# once comments, attributes and blank lines are dropped, or else be proved equivalent with the flops matched by name
GOLD_NETLIST = $(GOLD_SYNTH)/$(1)/results/asap7/$(1)/base/1_2_yosys.v
NETLIST_TEXT = perl -0777 -pe 's{/\*.*?\*/}{}gs; s{\(\*.*?\*\)}{}gs; s{[ \t]+$$}{}mg; s{^\n}{}mg' $(1)
netlist-check-%: | $(BUILD)
	test -n "$(GOLD_SYNTH)" -a -f $(call GOLD_NETLIST,$*) -a -f $(call SYNTH_NETLIST,$*)
	mkdir -p $(BUILD)/equiv/$*
	$(call NETLIST_TEXT,$(call GOLD_NETLIST,$*)) > $(BUILD)/equiv/$*/gold.v
	$(call NETLIST_TEXT,$(call SYNTH_NETLIST,$*)) > $(BUILD)/equiv/$*/gate.v
	if cmp -s $(BUILD)/equiv/$*/gold.v $(BUILD)/equiv/$*/gate.v; then echo "$*: same netlist"; else \
	  VDF_LIBS="$(SLOW_LIBS)" VDF_DESIGN=$* VDF_GOLD=$(call GOLD_NETLIST,$*) VDF_GATE=$(call SYNTH_NETLIST,$*) \
	  VDF_WORK=$(BUILD)/equiv/$* yosys -q -l $(BUILD)/equiv/$*/equiv.log -c $(ROOT)/syn/netlist_equiv.tcl && \
	  echo "$*: equivalent"; fi

# gate-level checks on the netlists of make synth; GATE_SYNTH may list further synthesis folders, searched in order
GATE_SYNTH ?= $(BUILD)/synth
gate: | $(BUILD)
	python3 dv/gate/run_gate.py --build $(BUILD)/gate $(addprefix --synth ,$(GATE_SYNTH)) $(GATE_FLAGS)

top-tb: $(BUILD)/top/vdf_tb
$(BUILD)/top/vdf_tb $(BUILD)/top-plain/vdf_tb: $(BUILD)/%/vdf_tb: $(RTL) $(shell cat $(TOP_TB_F)) $(wildcard dv/top/*.svh) \
  dv/top/vdf_tb_dpi.cpp $(MODEL_C) dv/coverage/vdf_cover.sv $(COVER_SOURCES) | $(BUILD)
	$(VSIM) -Idv/model -Idv/top -f $(RTL_F) -f $(TOP_TB_F) dv/top/vdf_tb_dpi.cpp $(MODEL_C) dv/coverage/vdf_cover.sv \
	  $(call COVER_EXIT,vdf_tb_exit) --top-module vdf_tb_top -Mdir $(BUILD)/$* -o vdf_tb >$(BUILD)/$*-tb.log
	$(call VCOMPILE,$*,Vvdf_tb_top)

unpack-tb: $(BUILD)/unpack/Vtb_unpack $(BUILD)/unpack/vectors.txt
$(BUILD)/unpack/vectors.txt: dv/unit/unpack/gen_unpack_vectors.py | $(BUILD)
	mkdir -p $(BUILD)/unpack
	python3 $< --out $@
$(BUILD)/unpack/Vtb_unpack: $(RTL) dv/unit/unpack/tb_unpack.sv dv/unit/unpack/tb_unpack.f $(COVER_SOURCES) | $(BUILD)
	$(VSIM) --top-module tb_unpack -Mdir $(BUILD)/unpack -f dv/unit/unpack/tb_unpack.f >$(BUILD)/unpack-tb.log
	$(call VCOMPILE,unpack,Vtb_unpack)

round-tb: $(BUILD)/round/Vtb_round $(BUILD)/round/vectors.txt
$(BUILD)/round/vectors.txt: dv/unit/round/gen_round_vectors.py | $(BUILD)
	mkdir -p $(BUILD)/round
	python3 $< --out $@ --seed 1
$(BUILD)/round/Vtb_round: $(RTL) dv/unit/round/tb_round.sv dv/unit/round/tb_round.f $(COVER_SOURCES) | $(BUILD)
	$(VSIM) --top-module tb_round -Mdir $(BUILD)/round -f dv/unit/round/tb_round.f >$(BUILD)/round-tb.log
	$(call VCOMPILE,round,Vtb_round)

# unit testbenches of the multiplier, divider and elementary unit
define unit_tb
$(1)-tb: $$(BUILD)/$(1)/Vtb_$(1) $$(BUILD)/$(1)/vectors.txt
$$(BUILD)/$(1)/vectors.txt: dv/unit/$(1)/gen_$(1)_vectors.py | $$(BUILD)
	mkdir -p $$(BUILD)/$(1)
	python3 $$< --out $$@ --seed 1
$$(BUILD)/$(1)/Vtb_$(1): $$(RTL) $$(wildcard dv/unit/$(1)/*.sv dv/unit/$(1)/*.cpp) dv/unit/$(1)/tb_$(1).f $$(COVER_SOURCES) | $$(BUILD)
	$$(VSIM) --top-module tb_$(1) -Mdir $$(BUILD)/$(1) -f dv/unit/$(1)/tb_$(1).f $(2) >$$(BUILD)/$(1)-tb.log
	$$(call VCOMPILE,$(1),Vtb_$(1))
endef
$(eval $(call unit_tb,mul,$(call COVER_EXIT,tb_mul_exit)))
$(foreach unit,div elem,$(eval $(call unit_tb,$(unit))))

# The accuracy run has its own build of the top-level testbench without line coverage, which
# simulates nearly twice as fast and saves far more than the build costs.
$(BUILD)/top-plain/vdf_tb: COVER_FLAGS = --coverage-user
accuracy: $(BUILD)/top-plain/vdf_tb
	python3 dv/accuracy/run_accuracy.py --build $(BUILD)/accuracy --tb $(BUILD)/top-plain/vdf_tb

ctrl-tb: $(BUILD)/ctrl/tb_ctrl
$(BUILD)/ctrl/tb_ctrl: $(RTL) $(shell cat $(CTRL_TB_F)) $(wildcard dv/ctrl/*.svh) $(COVER_SOURCES) | $(BUILD)
	$(VSIM) -Idv/ctrl -f $(RTL_F) -f $(CTRL_TB_F) $(call COVER_EXIT,ctrl_exit) --top-module tb_ctrl -Mdir $(BUILD)/ctrl \
	  -o tb_ctrl >$(BUILD)/ctrl-tb.log
	$(call VCOMPILE,ctrl,Vtb_ctrl)

clean:
	rm -rf $(BUILD)
