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
LINT_WAIVE := rtl/lint/verilator.vlt
SIM_FLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
              --x-assign unique --x-initial unique -j $(JOBS) \
              -CFLAGS -O1 --Mdir
UNIT_TESTS := $(sort $(notdir $(wildcard dv/unit/*)))

.PHONY: all lint elab test test-unit test-top model-check clean $(addprefix test-,$(UNIT_TESTS))

all: lint elab test

# Lint the shipped file list with both front ends
lint:
	@mkdir -p $(BUILD)
	@echo "lint: verilator -Wall on $(RTL_F)"
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVE) -f $(RTL_F) --top-module $(TOP)
	@echo "lint: slang on $(RTL_F)"
	$(SLANG) -f $(RTL_F) --top $(TOP) -q
	@echo "lint: passed"

# Elaborate the whole design in Yosys and reject latches, loops and bad drivers
elab:
	@mkdir -p $(BUILD)
	@echo "elab: yosys read_slang of $(TOP)"
	$(YOSYS) -q -l $(BUILD)/elab.log -s syn/elab.ys
	@# The slang front end ties an undriven net to x, so any x constant marks one
	@if grep -nE "^ *connect .*[0-9]+'[01]*x" $(BUILD)/elab.il | head -20 | grep .; then \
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

test-unit:
	@pass=0; fail=0; failed=""; \
	for t in $(UNIT_TESTS); do \
	  if $(MAKE) --no-print-directory test-$$t; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); failed="$$failed $$t"; fi; \
	done; \
	echo "unit tests failed:$${failed:- none}"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# Top-level testbench against the reference model and ffmpeg
$(BUILD)/top/obj/sim: $(shell cat $(RTL_F)) $(wildcard dv/top/*.sv) dv/top/files.f
	@mkdir -p $(BUILD)/top
	@echo "test-top: building the top-level testbench"
	$(VERILATOR) $(SIM_FLAGS) $(BUILD)/top/obj -f dv/top/files.f --top-module tb_top -o sim \
	  > $(BUILD)/top/build.log 2>&1 || { tail -40 $(BUILD)/top/build.log; exit 1; }

test-top: $(BUILD)/top/obj/sim
	$(PYTHON) dv/top/run_top.py --build $(BUILD)/top --simdir $(BUILD)/top/obj

# Reference model decoded by ffmpeg against its own reconstruction
model-check:
	$(PYTHON) dv/model/selftest.py --build $(BUILD)/model

test: test-unit test-top

clean:
	rm -rf $(BUILD)
