# Paisley-VENC build, lint and test

SHELL      := /bin/bash
BUILD      ?= build
VERILATOR  ?= verilator
YOSYS      ?= yosys
SLANG      ?= slang
PYTHON     ?= python3
JOBS       ?= $(shell nproc)
TOP        := pv_top
RTL_F      := rtl/pv_top.f
SIM_MODELS := rtl/sim/models.f
LINT_WAIVE := rtl/lint/verilator.vlt
# Compile through ccache when it is installed. The cache sits in the build folder and
# ignores the folder a build runs in, so a mutant copy reuses every unchanged object.
CCACHE     := $(shell command -v ccache)
export CCACHE_DIR ?= $(CURDIR)/$(BUILD)/ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
# Build the one-time initialization code without optimization, because at -O1 the
# constructors of the coverage build of tb_top take over twenty minutes to compile
SIM_FLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
              --x-assign unique --x-initial unique -j $(JOBS) \
              -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1 \
              $(if $(CCACHE),-MAKEFLAGS OBJCACHE=ccache) --Mdir
UNIT_TESTS := $(sort $(notdir $(wildcard dv/unit/*)))

FORMAL_JOBS := $(sort $(basename $(notdir $(wildcard dv/formal/*.sby))))

.PHONY: all ci lint elab test test-unit test-top model-check formal clean $(addprefix test-,$(UNIT_TESTS))

all: lint elab test

# Runs side by side in make ci, from the core count (8 cores give 6 test, 2 mutant and 2 model
# workers, 2 cores give 2 test workers and one of each other kind). The test stream sets the length
# of the run, so it gets three quarters of the cores and the machine stays full once the shorter
# streams have ended. On 2 cores it still gets two workers, because its processor time alone is
# longer than CI allows on one core.
CORES         := $(shell nproc)
CI_TEST_PAR   ?= $(shell echo $$(( $(CORES) > 3 ? $(CORES) * 3 / 4 : 2 )))
CI_MUTANT_PAR ?= $(shell echo $$(( $(CORES) > 7 ? $(CORES) / 4 : 1 )))
CI_MODEL_PAR  ?= $(shell echo $$(( $(CORES) > 7 ? $(CORES) / 4 : 1 )))
CI_TIMES      := $(BUILD)/ci_times.txt

# Run one target in a sub-make and log its result, wall time and processor time (user and system)
timed = start=$$(date +%s); $(MAKE) --no-print-directory $(1); status=$$?; \
  times > $(BUILD)/ci_cpu_$(firstword $(1)).txt; \
  cpu=$$(awk 'NR == 2 { for (i = 1; i <= 2; i++) { split($$i, t, "m"); total += t[1] * 60 + t[2] } } \
    END { printf "%.0f", total }' $(BUILD)/ci_cpu_$(firstword $(1)).txt); \
  echo "$(firstword $(1)) $$([ $$status -eq 0 ] && echo passed || echo FAILED)," \
    "wall $$(( $$(date +%s) - start )) s, processor $$cpu s" | tee -a $(CI_TIMES) | sed 's/^/ci: /'; \
  exit $$status

# Everything continuous integration runs. After lint and elab, three streams run side by side:
# the unit and top-level tests (once, with coverage), formal then the model check, and mutants.
ci:
	@mkdir -p $(BUILD)
	@rm -f $(CI_TIMES)
	@start=$$(date +%s); \
	( $(call timed,lint) ) && ( $(call timed,elab) ) || exit 1; \
	( $(call timed,coverage TEST_PAR=$(CI_TEST_PAR)) ) & tests=$$!; \
	( ( $(call timed,formal) ); first=$$?; ( $(call timed,model-check TEST_PAR=$(CI_MODEL_PAR)) ) \
	  && exit $$first ) & proofs=$$!; \
	( $(call timed,mutants MUTANT_PAR=$(CI_MUTANT_PAR)) ) & mutants=$$!; \
	failed=0; \
	for pid in $$tests $$proofs $$mutants; do wait $$pid || failed=1; done; \
	echo "ci: wall times"; sed 's/^/ci:   /' $(CI_TIMES); \
	echo "ci: total $$(( $$(date +%s) - start )) s"; \
	if [ $$failed -ne 0 ]; then echo "ci: FAILED"; exit 1; fi; \
	echo "ci: passed"

# Lint the shipped file list with both front ends, with the macro models standing in for the PDK cells
lint:
	@mkdir -p $(BUILD)
	@echo "lint: verilator -Wall on $(RTL_F)"
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVE) -f $(RTL_F) -f $(SIM_MODELS) --top-module $(TOP)
	@echo "lint: slang on $(RTL_F)"
	$(SLANG) -f $(RTL_F) -f $(SIM_MODELS) --top $(TOP) -q
	@echo "lint: passed"

# Elaborate the whole design in Yosys and reject latches, loops and bad drivers
elab:
	@mkdir -p $(BUILD)
	@echo "elab: yosys read_slang of $(TOP)"
	$(YOSYS) -q -l $(BUILD)/elab.log -p "script syn/elab.ys; write_rtlil $(BUILD)/elab.il"
	@test -s $(BUILD)/elab.il || { echo "elab: no netlist written"; exit 1; }
	@# The slang front end ties an undriven net to x; Yosys's own don't-care constants sit on cell ports
	@if grep -nE "^  connect .* [0-9]+'[01]*x" $(BUILD)/elab.il | cut -c1-200 | grep .; then \
	  echo "elab: undriven nets (tied to x) found"; exit 1; fi
	@echo "elab: passed"

# Unit testbenches, one folder each under dv/unit
$(addprefix test-,$(UNIT_TESTS)): test-%:
	@mkdir -p $(BUILD)/unit/$*
	@echo "test-$*: building"
	@if [ -x dv/unit/$*/gen.sh ]; then dv/unit/$*/gen.sh $(BUILD)/unit/$*; fi
	$(VERILATOR) $(SIM_FLAGS) $(BUILD)/unit/$*/obj -f dv/unit/$*/files.f \
	  --top-module tb_$* -o sim > $(BUILD)/unit/$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit/$*/build.log; exit 1; }
	@echo "test-$*: running"
	cd $(BUILD)/unit/$* && ./obj/sim +verilator+seed+1 +verilator+rand+reset+2 \
	  +builddir=$(CURDIR)/$(BUILD)/unit/$* +srcdir=$(CURDIR) | tee run.log
	@grep -q "^TEST PASSED" $(BUILD)/unit/$*/run.log

# Run the unit testbenches side by side, then count the results
TEST_PAR ?= 4
test-unit:
	@rm -f $(addsuffix /run.log,$(addprefix $(BUILD)/unit/,$(UNIT_TESTS)))
	-@$(MAKE) --no-print-directory -k -j $(TEST_PAR) JOBS=2 $(addprefix test-,$(UNIT_TESTS))
	@pass=0; fail=0; failed=""; \
	for t in $(UNIT_TESTS); do \
	  if grep -q "^TEST PASSED" $(BUILD)/unit/$$t/run.log 2>/dev/null; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); failed="$$failed $$t"; fi; \
	done; \
	echo "unit tests failed:$${failed:- none}"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# Top-level testbench against the reference model and ffmpeg
$(BUILD)/top/obj/sim: $(shell cat $(RTL_F) $(SIM_MODELS)) $(wildcard dv/top/*.sv) dv/top/files.f
	@mkdir -p $(BUILD)/top
	@echo "test-top: building the top-level testbench"
	$(VERILATOR) $(SIM_FLAGS) $(BUILD)/top/obj -f dv/top/files.f --top-module tb_top -o sim \
	  > $(BUILD)/top/build.log 2>&1 || { tail -40 $(BUILD)/top/build.log; exit 1; }

# Set CASES to run only the named top-level cases
CASES ?=
test-top: $(BUILD)/top/obj/sim
	$(PYTHON) dv/top/run_top.py --build $(BUILD)/top --simdir $(BUILD)/top/obj --jobs $(TEST_PAR) \
	  --model-cache $(BUILD)/model-cache $(if $(CASES),--only $(CASES))

# SymbiYosys proofs, one .sby file each under dv/formal; an undecided proof counts as failed
formal:
	@mkdir -p $(BUILD)/formal
	@pass=0; fail=0; failed=""; \
	for job in $(FORMAL_JOBS); do \
	  echo "formal: $$job"; \
	  if (cd dv/formal && TMPDIR=/tmp TERM=$${TERM:-xterm} sby -f -d $(CURDIR)/$(BUILD)/formal/$$job $$job.sby \
	      > $(CURDIR)/$(BUILD)/formal/$$job.log 2>&1); then \
	    pass=$$((pass+1)); echo "formal: $$job passed"; \
	  else \
	    fail=$$((fail+1)); failed="$$failed $$job"; echo "formal: $$job failed"; \
	    grep -E "summary|DONE" $(BUILD)/formal/$$job.log | tail -8; \
	  fi; \
	done; \
	echo "formal proofs failed:$${failed:- none}"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# Mutant rows of the units listed in dv/mutants/units.txt, each against its own test
MUTANT_PAR ?= $(shell echo $$(( $(CORES) > 3 ? $(CORES) / 2 : 1 )))
.PHONY: mutants
mutants:
	$(PYTHON) dv/mutants/run.py --units-file dv/mutants/units.txt --build $(BUILD)/mutants \
	  --jobs $(MUTANT_PAR) --sim-flags "$(SIM_FLAGS)"

# Line and branch coverage of the unit and top-level runs, with the cover points
.PHONY: coverage
coverage:
	$(PYTHON) dv/coverage/run.py --build $(BUILD)/coverage --jobs $(TEST_PAR) \
	  --model-cache $(BUILD)/model-cache --sim-flags "$(subst -j $(JOBS),-j 2,$(SIM_FLAGS))" \
	  $(if $(filter 1,$(COVER_ALL)),--cover-all)

# Check top-level cases for the plain-build list against the coverage data of the other runs,
# running only the runs without data from the present sources (dv/coverage/README.rst)
PLAIN_CHECK     ?=
PLAIN_REFERENCE ?=
.PHONY: coverage-check
coverage-check:
	@test -n "$(PLAIN_CHECK)" || { echo "coverage-check: name the cases in PLAIN_CHECK"; exit 1; }
	$(PYTHON) dv/coverage/run.py --build $(BUILD)/coverage --jobs $(TEST_PAR) \
	  --model-cache $(BUILD)/model-cache --sim-flags "$(subst -j $(JOBS),-j 2,$(SIM_FLAGS))" \
	  --check-plain $(PLAIN_CHECK) $(if $(PLAIN_REFERENCE),--reference $(PLAIN_REFERENCE))

# Reference model decoded by ffmpeg against its own reconstruction
model-check:
	$(PYTHON) dv/model/selftest.py --build $(BUILD)/model --jobs $(TEST_PAR)

# Processor time of the model encodes of a set of top-level cases, SPEED_CASES or the default set
.PHONY: model-speed
model-speed:
	$(PYTHON) dv/model/speed.py --build $(BUILD)/model-speed --jobs $(TEST_PAR) $(SPEED_CASES)

test: test-unit model-check test-top

# Synthesis on ASAP7 and slow-corner timing of the netlist, one unit with UNIT=<module>
UNIT      ?= $(TOP)
SYN_CORES ?= 2
SYN_PAR   ?= 2
SYN_TRIAL := $(if $(filter 1,$(SYN_MOCK_MEMORIES)),-mock)$(if $(SYN_MEMORY_MAX_BITS),-bits$(SYN_MEMORY_MAX_BITS))
SYN_WORK  := $(CURDIR)/$(BUILD)/syn/$(UNIT)$(SYN_TRIAL)
SYN_FLOW  := $(MAKE) --no-print-directory -C $(SYN_WORK) -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_WORK) UNIT=$(UNIT) \
             NUM_CORES=$(SYN_CORES)
SYN_LIBS   = $$($(SYN_FLOW) -s print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: //')
# Largest first, so that two runs side by side finish close together
SYN_UNITS := pv_ime pv_xfm pv_win pv_fme pv_dbf pv_cabac pv_intra pv_syn pv_mem pv_ctl pv_slot
SYN_GLUE  := $(CURDIR)/$(BUILD)/syn/pv_top-glue
SYN_BLOCK := $(CURDIR)/$(BUILD)/syn/pv_top

.PHONY: synth synth-unit synth-units synth-block
ifeq ($(UNIT),$(TOP))
synth: synth-block
else
synth: synth-unit
endif

synth-unit:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_WORK)
	@echo "synth: $(UNIT) on ASAP7 into $(SYN_WORK)"
	@if [ -n "$(SYN_TRIAL)" ]; then echo "synth: trial run ($(SYN_TRIAL)), not a sign-off setting"; fi
	@rm -f $(SYN_WORK)/timing.rpt
	TMPDIR=/tmp TERM=xterm $(SYN_FLOW) -j1 synth
	@echo "synth: timing $(UNIT) at the slow corner"
	TMPDIR=/tmp TERM=xterm SYN_TOP=$(UNIT) SYN_WORK=$(SYN_WORK) SYN_LIBS="$(SYN_LIBS)" \
	  sta -no_splash -exit syn/timing.tcl 2>&1 | tee $(SYN_WORK)/timing.log
	@grep -q "^worst setup slack" $(SYN_WORK)/timing.log
	@mv $(SYN_WORK)/timing.log $(SYN_WORK)/timing.rpt

# Whole block: every unit as its own run, SYN_PAR side by side, then the top glue, then the join.
# A finished unit run is reused, so run make synth UNIT=<unit> again after changing that unit.
synth-units:
	@test -z "$(SYN_TRIAL)$(SYN_ABC_AREA)" || { echo "synth: the whole block takes sign-off settings only"; exit 1; }
	@mkdir -p $(BUILD)/syn
	$(MAKE) --no-print-directory -k -j$(SYN_PAR) $(SYN_UNITS:%=$(BUILD)/syn/%/timing.rpt) $(BUILD)/syn/pv_top-glue/pv_top.v

$(BUILD)/syn/%/timing.rpt:
	@echo "synth: $* started, log in $(BUILD)/syn/$*.log"
	@$(MAKE) --no-print-directory synth-unit UNIT=$* > $(BUILD)/syn/$*.log 2>&1 \
	  || { echo "synth: $* failed, see $(BUILD)/syn/$*.log"; exit 1; }
	@echo "synth: $* finished"

$(BUILD)/syn/pv_top-glue/pv_top.v:
	@echo "synth: pv_top glue with the units as black boxes, log in $(BUILD)/syn/pv_top-glue.log"
	@mkdir -p $(SYN_GLUE)
	@TMPDIR=/tmp TERM=xterm $(MAKE) --no-print-directory -C $(SYN_GLUE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_GLUE) UNIT=$(TOP) SYN_GLUE=1 \
	  NUM_CORES=$(SYN_CORES) $(SYN_GLUE)/results/asap7/$(TOP)/base/1_2_yosys.v \
	  > $(BUILD)/syn/pv_top-glue.log 2>&1 \
	  || { echo "synth: glue failed, see $(BUILD)/syn/pv_top-glue.log"; exit 1; }
	$(PYTHON) syn/glue.py --netlist $(SYN_GLUE)/results/asap7/$(TOP)/base/1_2_yosys.v --out $@ \
	  --units $(SYN_UNITS) >> $(BUILD)/syn/pv_top-glue.log

synth-block: synth-units
	@mkdir -p $(SYN_BLOCK)
	@echo "synth: joining the unit netlists under $(TOP)"
	cat $(SYN_GLUE)/pv_top.v \
	  $(foreach unit,$(SYN_UNITS),$(BUILD)/syn/$(unit)/results/asap7/$(unit)/base/1_2_yosys.v) \
	  > $(SYN_BLOCK)/pv_top.v
	@echo "synth: timing the whole block at the slow corner"
	TMPDIR=/tmp SYN_WORK=$(SYN_BLOCK) SYN_UNITS="$(SYN_UNITS)" SYN_SDC=$(CURDIR)/syn/constraints.sdc \
	  SYN_LIBS="$(SYN_LIBS)" sta -no_splash -exit syn/block.tcl 2>&1 | tee $(SYN_BLOCK)/block.log
	@grep -q "^block worst setup slack" $(SYN_BLOCK)/block.log
	@mv $(SYN_BLOCK)/block.log $(SYN_BLOCK)/block.rpt
	$(PYTHON) syn/summary.py --build $(BUILD)/syn --units $(SYN_UNITS) | tee $(SYN_BLOCK)/summary.rpt
	$(MAKE) --no-print-directory synth-area

# Split the cells of each finished unit run among its sub-modules
.PHONY: synth-area
synth-area:
	@mkdir -p $(SYN_WORK)
	@for unit in $(SYN_UNITS); do \
	  netlist=$(BUILD)/syn/$$unit/results/asap7/$$unit/base/1_2_yosys.v; \
	  if [ ! -f $$netlist ]; then echo "synth-area: $$unit has no netlist"; continue; fi; \
	  echo "synth-area: $$unit"; \
	  $(PYTHON) syn/cones.py --netlist $$netlist --libs $(SYN_LIBS) > $(BUILD)/syn/$$unit/cones.rpt \
	    || exit 1; \
	done

# Layout of one unit with the stock flow, then the sign-off check at both corners.
# PNR_PARAMS overrides parameters of the unit for a run at reduced size (for example
# PNR_PARAMS="DEPTH 16"), and such a run gets its own folder.
PNR_PARAMS ?=
# PNR_UTILIZATION lowers the core utilization (40 %) for a unit whose ports need a longer die edge
PNR_UTILIZATION ?=
empty      :=
space      := $(empty) $(empty)
PNR_TAG    := $(if $(PNR_PARAMS),-$(subst $(space),-,$(strip $(PNR_PARAMS))))$(if $(PNR_UTILIZATION),-util$(PNR_UTILIZATION))
PNR_WORK   := $(CURDIR)/$(BUILD)/pnr/$(UNIT)$(PNR_TAG)
PNR_FLOW   := $(MAKE) --no-print-directory -C $(PNR_WORK) -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_WORK) UNIT=$(UNIT) \
              PNR_PARAMS="$(PNR_PARAMS)" PNR_UTILIZATION=$(PNR_UTILIZATION) NUM_CORES=$(SYN_CORES)

.PHONY: pnr
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test "$(UNIT)" != "$(TOP)" || { echo "pnr: give a unit with UNIT=<module>"; exit 1; }
	@mkdir -p $(PNR_WORK)
	@echo "pnr: $(UNIT)$(if $(PNR_PARAMS), with $(PNR_PARAMS))$(if $(PNR_UTILIZATION), at $(PNR_UTILIZATION) % utilization) on ASAP7 into $(PNR_WORK)"
	@echo "pnr: flow log in $(PNR_WORK)/flow.log"
	@rm -f $(PNR_WORK)/pnr_timing.rpt
	TMPDIR=/tmp TERM=xterm $(PNR_FLOW) finish > $(PNR_WORK)/flow.log 2>&1 \
	  || { tail -30 $(PNR_WORK)/flow.log; echo "pnr: FAILED, the flow stopped"; exit 1; }
	@echo "pnr: timing $(UNIT) at both corners"
	TMPDIR=/tmp TERM=xterm $(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_timing.tcl \
	  RUN_LOG_NAME_STEM=pnr_timing > $(PNR_WORK)/pnr_timing.rpt 2>&1 \
	  || { tail -30 $(PNR_WORK)/pnr_timing.rpt; echo "pnr: FAILED, the timing script stopped"; exit 1; }
	$(PYTHON) syn/pnr_check.py --work $(PNR_WORK) --unit $(UNIT)

# Reset check of the whole-block netlist in Icarus, outside CI
GATE_NETLIST ?= $(SYN_BLOCK)/pv_top.v
GATE_CELLS   := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
# Verilator takes the flops from dv/gate/asap7_flops.v instead of the sequential library file,
# because their table primitives let a flop chain shift twice in one cycle in Verilator
GATE_CELLS_VL := $(filter-out %_SEQ_RVT_TT_220101.v,$(GATE_CELLS)) dv/gate/asap7_flops.v

.PHONY: gate
gate:
	@test -f "$(GATE_NETLIST)" || { echo "gate: $(GATE_NETLIST) is missing, run make synth first"; exit 1; }
	@mkdir -p $(BUILD)/gate
	@echo "gate: compiling $(GATE_NETLIST)"
	time iverilog -g2012 -o $(BUILD)/gate/sim -s tb_gate dv/gate/tb_gate.sv $(GATE_NETLIST) \
	  $(GATE_CELLS) rtl/sim/fakeregfile_*.sv
	@echo "gate: simulating"
	time vvp -n $(BUILD)/gate/sim | tee $(BUILD)/gate/sim.log
	@grep -q "^gate: passed" $(BUILD)/gate/sim.log

# One short top-level case on a netlist in Verilator, outside CI. By default the build takes the
# whole-block netlist GATE_NETLIST. GATE_UNITS="pv_slot pv_ctl" takes the netlists of the named
# units from their make synth runs instead and keeps the RTL of every other module.
GATE_UNITS         ?=
GATE_TOP           := $(BUILD)/gate/top$(if $(strip $(GATE_UNITS)),-$(subst $(space),-,$(strip $(GATE_UNITS))))
GATE_UNIT_NETLISTS := $(foreach unit,$(GATE_UNITS),$(BUILD)/syn/$(unit)/results/asap7/$(unit)/base/1_2_yosys.v)
GATE_RUN           := $(PYTHON) dv/top/run_top.py --gate --build $(GATE_TOP) --simdir $(GATE_TOP)/obj \
                      --jobs 1 --model-cache $(BUILD)/model-cache
# Build tb_top on the netlist files given after it
GATE_BUILD          = time $(VERILATOR) $(SIM_FLAGS) $(GATE_TOP)/obj -DPV_GATE +incdir+$(GATE_TOP) \
                      -Wno-SPECIFYIGN
GATE_BUILD_END      = dv/top/tb_axi_mem.sv dv/top/tb_top.sv --top-module tb_top -o sim \
                      > $(GATE_TOP)/build.log 2>&1 || { tail -40 $(GATE_TOP)/build.log; exit 1; }

.PHONY: gate-top
ifeq ($(strip $(GATE_UNITS)),)
gate-top:
	@test -f "$(GATE_NETLIST)" || { echo "gate-top: $(GATE_NETLIST) is missing, run make synth first"; exit 1; }
	@mkdir -p $(GATE_TOP)
	$(PYTHON) dv/gate/probes.py --netlist $(GATE_NETLIST) --out $(GATE_TOP)/gate_probes.svh
	@echo "gate-top: building tb_top on $(GATE_NETLIST), log in $(GATE_TOP)/build.log"
	$(GATE_BUILD) rtl/pv_pkg.sv -f $(SIM_MODELS) $(GATE_CELLS_VL) $(GATE_NETLIST) $(GATE_BUILD_END)
	$(GATE_RUN)
else
# Turn the width warnings back on and fail on a unit port whose netlist width differs from the
# RTL, because Verilator would otherwise pad or cut the connection silently.
gate-top:
	@test -n "$(FLOW_HOME)" || { echo "gate-top: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(GATE_TOP)
	$(PYTHON) dv/gate/units.py --units $(GATE_UNITS) --syn $(BUILD)/syn --flow-home $(FLOW_HOME) \
	  --out $(GATE_TOP)/files.f --waiver $(GATE_TOP)/waiver.vlt
	$(PYTHON) dv/gate/probes.py --netlist $(filter %/pv_slot/base/1_2_yosys.v,$(GATE_UNIT_NETLISTS)) \
	  --rtl $(filter-out $(GATE_UNITS),pv_top pv_slot) --out $(GATE_TOP)/gate_probes.svh
	@echo "gate-top: building tb_top on the netlists of $(strip $(GATE_UNITS)), log in $(GATE_TOP)/build.log"
	$(GATE_BUILD) -Wwarn-WIDTHTRUNC -Wwarn-WIDTHEXPAND $(GATE_TOP)/waiver.vlt -f $(GATE_TOP)/files.f \
	  $(GATE_CELLS_VL) $(GATE_BUILD_END)
	@if grep -E "^%Warning-WIDTH(TRUNC|EXPAND): .*rtl/pv_top\.sv:.*port connection" $(GATE_TOP)/build.log; then \
	  echo "gate-top: a unit port of a netlist differs in width from the RTL"; exit 1; fi
	$(GATE_RUN)
endif

clean:
	rm -rf $(BUILD)
