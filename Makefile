# =============================================================================
# Makefile : lint, tests, coverage, elaboration check, protocol models and proofs
# =============================================================================
SHELL         := bash
.SHELLFLAGS   := -o pipefail -c
MAKEFLAGS     += --no-print-directory

BUILD         := build
NPROC         ?= $(shell nproc)
TOP           := lroc_top
# simulation models of the RAM macros, which the synthesis flow takes as macros
MACRO_MODELS  := dv/models/fakeram7_2048x39.v
WAIVERS       := rtl/lint_waivers.vlt
MODEL_TIMEOUT ?= 300
FORMAL_TIMEOUT ?= 1800
TEST_LIST     ?= dv/tests.list

# -----------------------------------------------------------------------------
# Shipped builds
# -----------------------------------------------------------------------------
BUILDS        := chip layout
LIST_chip     := rtl/lroc_chip.f
LIST_layout   := rtl/lroc_layout.f

# -----------------------------------------------------------------------------
# Open tools
# -----------------------------------------------------------------------------
OPEN_TOOLS    := verilator slang verible-verilog-format verible-verilog-lint sby yosys
VERILATOR_LINT = verilator --cc --hierarchical -Wall --quiet -j $(NPROC) \
                 +1364-2005ext+v
SLANG_LINT     = slang --quiet --std 1364-2005 -Wextra -Wconversion -Wpedantic \
                 -Werror --error-limit 0
FORMAT_OPTS    = --column_limit=100 --indentation_spaces=2 --wrap_spaces=4
FORMAT_FILES   = $(wildcard rtl/*.v rtl/lib/*.v)

include tools/tools.mk
include dv/mutants/mutants.mk
include dv/coverage/coverage.mk

export NPROC

.PHONY: ci lint lint-format lint-unit-lumi lint-edges format elab test model formal tools clean

# -----------------------------------------------------------------------------
# Continuous integration
# -----------------------------------------------------------------------------
# Every stage runs even after a failure. Coverage is read from the test runs,
# and the planted faults take the test runs' verdicts on the unchanged RTL and
# their Verilator run-time library, so both follow the tests. The test summary
# is repeated as the last line.
ci:
	@status=0; \
	for stage in lint elab formal; do \
	  start=$$SECONDS; \
	  $(MAKE) -j$(NPROC) -Otarget $$stage || status=1; \
	  echo "$$stage: $$((SECONDS - start)) s"; \
	done; \
	mkdir -p $(BUILD); \
	for stage in test coverage mutants; do \
	  start=$$SECONDS; \
	  MUTANT_BASELINE=$(BUILD)/test/result RUNTIME_CACHE=$(BUILD)/sim/runtime \
	    $(MAKE) $$stage 2>&1 | \
	    tee $(BUILD)/ci_$$stage.log || status=1; \
	  echo "$$stage: $$((SECONDS - start)) s"; \
	done; \
	tail -n 1 $(BUILD)/ci_test.log; \
	exit $$status

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: lint-format $(BUILDS:%=lint-verilator-%) $(BUILDS:%=lint-slang-%) lint-unit-lumi \
      lint-edges

# The shared header is left out because the formatter would undo the column
# alignment of its define values. The formatter passes a file that it cannot
# parse, so any message on its error output fails the check as well.
lint-format:
	@test -n "$(FORMAT_FILES)" || { echo "lint-format: no RTL files found"; exit 1; }
	@status=0; \
	for file in $(FORMAT_FILES); do \
	  errors=$$(verible-verilog-format $(FORMAT_OPTS) --verify $$file 2>&1 > /dev/null); \
	  if (($$? != 0)); then echo "lint-format: $$file is not formatted"; status=1; \
	  elif [[ -n $$errors ]]; then echo "lint-format: $$file could not be read"; \
	    echo "$$errors"; status=1; fi; \
	done; \
	((status == 0)) && echo "lint-format: $(words $(FORMAT_FILES)) files formatted"; \
	exit $$status

# Verilator's lint mode works through every region instance, about half an hour
# on the chip build. Both builds are verilated hierarchically instead, with no
# C++ compile, which reports the same warnings in one to two minutes.
$(BUILDS:%=lint-verilator-%): lint-verilator-%:
	@rm -rf $(BUILD)/lint/$* && mkdir -p $(BUILD)/lint
	$(VERILATOR_LINT) --top-module $(TOP) --Mdir $(BUILD)/lint/$* \
	  -f $(LIST_$*) $(MACRO_MODELS) $(WAIVERS) 2>&1 | tee $(BUILD)/lint/verilator_$*.log

$(BUILDS:%=lint-slang-%): lint-slang-%:
	@mkdir -p $(BUILD)/lint
	$(SLANG_LINT) --top $(TOP) -f $(LIST_$*) $(MACRO_MODELS) 2>&1 | tee $(BUILD)/lint/slang_$*.log

# The luminosity unit is also linted alone, at the product size and at a
# reduced bank size that maps its RAMs to flops, with the macro model in place
# of the RAM macro.
LUMI_FILES     := rtl/lib/lroc_ram.v rtl/lib/lroc_fifo.v rtl/lib/lroc_ram_sp.v \
                  rtl/lroc_lumi_read.v rtl/lroc_lumi.v dv/models/fakeram7_2048x39.v
LUMI_SIZES     := default AW=3

lint-unit-lumi:
	@mkdir -p $(BUILD)/lint
	@set -o pipefail; for size in $(LUMI_SIZES); do \
	  params=$${size/default/}; \
	  verilator --lint-only -Wall +1364-2005ext+v -Irtl --top-module lroc_lumi \
	    $${params:+-G$$params} $(LUMI_FILES) $(WAIVERS) 2>&1 | \
	    tee $(BUILD)/lint/verilator_lumi_$$size.log || exit 1; \
	  $(SLANG_LINT) -Irtl --top lroc_lumi $${params:+-G $$params} $(LUMI_FILES) 2>&1 | \
	    tee $(BUILD)/lint/slang_lumi_$$size.log || exit 1; \
	done; echo "lint-unit-lumi: clean at $(LUMI_SIZES)"

# The full-matrix model evaluates the core column between clock edges only when
# an input of EDGES_FILE changes (dv/run_tests.sh). Those inputs must be exactly
# the ones with a path to an output through no flop. Yosys reads the column
# flat, regions included, and deletes its flops and memory writes, so the clean
# pass keeps only the outputs' combinational cones, and the inputs still read
# are the set. A latch, an asynchronous set or reset, or an unclocked memory
# write port would hide a path and a clocked read port would add one, so any of
# them fails the check.
EDGES_BLOCK    := lroc_ccol
EDGES_FILE     := dv/tb/tb_chip.$(EDGES_BLOCK).edges
EDGES_SCRIPT    = read_slang --no-synthesis-define --top $(EDGES_BLOCK) -f $(LIST_chip); \
                  hierarchy -top $(EDGES_BLOCK); proc -noopt; \
                  select -assert-min 1 t:$$*ff*; select -assert-none t:$$*latch* t:$$sr; \
                  select -assert-none t:$$adff* t:$$aldff* t:$$dffsr*; \
                  select -assert-none t:$$mem t:$$mem_v2 t:$$memrd t:$$memwr; \
                  select -assert-none t:$$memwr_v2 r:CLK_ENABLE=0 %i; \
                  select -assert-none t:$$memrd_v2 r:CLK_ENABLE=1 %i; \
                  delete t:$$*ff* t:$$memwr_v2; opt_clean; \
                  select -write $(BUILD)/lint/edges.txt \
                    $(EDGES_BLOCK)/o:* $(EDGES_BLOCK)/c:* %u %ci1 $(EDGES_BLOCK)/i:* %i

lint-edges:
	@command -v yosys > /dev/null || { echo "lint-edges: yosys is not on PATH"; exit 1; }
	@test -s $(EDGES_FILE) || { echo "lint-edges: $(EDGES_FILE) is missing or empty"; exit 1; }
	@mkdir -p $(BUILD)/lint && rm -f $(BUILD)/lint/edges.txt
	@yosys -q -l $(BUILD)/lint/edges.log -p '$(EDGES_SCRIPT)' > /dev/null 2>&1 || \
	  { echo "lint-edges: yosys failed, see $(BUILD)/lint/edges.log"; \
	    grep -m 3 -i error $(BUILD)/lint/edges.log; exit 1; }
	@test -s $(BUILD)/lint/edges.txt || { echo "lint-edges: yosys listed no input"; exit 1; }
	@if grep -qv '^$(EDGES_BLOCK)/[A-Za-z_][A-Za-z0-9_]*$$' $(BUILD)/lint/edges.txt; then \
	  echo "lint-edges: unexpected line in $(BUILD)/lint/edges.txt"; exit 1; fi
	@derived=$$(sed 's,^.*/,,' $(BUILD)/lint/edges.txt | sort -u | xargs); \
	listed=$$(sed 's,//.*,,' $(EDGES_FILE) | xargs -n 1 | sort -u | xargs); \
	if [[ $$derived == "$$listed" ]]; then \
	  echo "lint-edges: $(EDGES_BLOCK) inputs with a path to an output through no flop:" \
	    "$$derived, as listed in $(EDGES_FILE)"; \
	else \
	  echo "lint-edges: $(EDGES_BLOCK) inputs with a path to an output through no flop:" \
	    "$$derived, but $(EDGES_FILE) lists $${listed:-none}"; exit 1; \
	fi

format:
	@for file in $(FORMAT_FILES); do \
	  verible-verilog-format $(FORMAT_OPTS) --inplace $$file || exit 1; \
	done

# -----------------------------------------------------------------------------
# Elaboration check in the synthesis tool
# -----------------------------------------------------------------------------
elab: $(BUILDS:%=elab-%)

$(BUILDS:%=elab-%): elab-%:
	@mkdir -p $(BUILD)/elab
	$(call SYN_LINT,$(LIST_$*)) 2>&1 | tee $(BUILD)/elab/$*.log

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test:
	@bash dv/run_tests.sh $(TEST_LIST) $(BUILD)

# -----------------------------------------------------------------------------
# Protocol models
# -----------------------------------------------------------------------------
MODELS := $(wildcard model/*.m)

model: $(MODELS:model/%.m=model-%)
	@test -n "$(MODELS)" || { echo "model: no model/*.m to run"; exit 1; }

$(MODELS:model/%.m=model-%): model-%: model/%.m
	@mkdir -p $(BUILD)/model
	rumur --output $(BUILD)/model/$*.c $<
	cc -O2 -mcx16 -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	@timeout $(MODEL_TIMEOUT) $(BUILD)/model/$* 2>&1 | tee $(BUILD)/model/$*.log; \
	  status=$$?; ((status != 124)) || echo "model $*: stopped after $(MODEL_TIMEOUT) s"; \
	  exit $$status
	@grep -Eq '^\s*[0-9]+ states, [0-9]+ rules fired' $(BUILD)/model/$*.log || \
	  { echo "model $*: no state count in the log"; exit 1; }

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------
# A proof that passes leaves a marker and runs again only when a source
# changes. The summary gives one line per proof with its mode, depth and
# engine as written in its .sby file.
PROOFS         := $(basename $(notdir $(wildcard formal/*.sby)))
FORMAL_SOURCES := $(wildcard rtl/*.v rtl/*.vh rtl/lib/*.v dv/checkers/*.sv formal/*.sv)

formal:
	@test -n "$(PROOFS)" || { echo "formal: no formal/*.sby to run"; exit 1; }
	@$(MAKE) -k $(PROOFS:%=$(BUILD)/formal/%.pass) || true
	@status=0; \
	for proof in $(PROOFS); do \
	  file=formal/$$proof.sby; \
	  result=$$(awk 'NR == 1 {print $$1}' $(BUILD)/formal/$$proof/status 2> /dev/null); \
	  [[ -f $(BUILD)/formal/$$proof.pass ]] || [[ $$result != PASS ]] || result=; \
	  mode=$$(awk '$$1 == "mode" {print $$2}' $$file); \
	  depth=$$(awk '$$1 == "depth" {print $$2}' $$file); \
	  engine=$$(awk '/^\[engines\]/ {getline; print; exit}' $$file); \
	  [[ $$result == PASS ]] || status=1; \
	  printf '%-12s %-7s %-6s %-6s %-16s %s\n' $$proof "$${result:-ERROR}" "$$mode" \
	    "$${depth:--}" "$$engine" "$$(sed -n '2s/^# [^:]*: //p' $$file)"; \
	done; \
	exit $$status

$(BUILD)/formal/%.pass: formal/%.sby $(FORMAL_SOURCES)
	@mkdir -p $(BUILD)/formal
	@rm -f $@
	@cd formal && timeout $(FORMAL_TIMEOUT) sby -f -d ../$(BUILD)/formal/$* $*.sby \
	  > ../$(BUILD)/formal/$*.log 2>&1; \
	  status=$$?; ((status != 124)) || echo "formal $*: stopped after $(FORMAL_TIMEOUT) s"; \
	  exit $$status
	@touch $@

# -----------------------------------------------------------------------------
# Housekeeping
# -----------------------------------------------------------------------------
tools:
	@for tool in $(OPEN_TOOLS) $(EDA_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "tools: $$tool is not on PATH"; exit 1; }; \
	done
	@echo "tools: $(OPEN_TOOLS) $(EDA_TOOLS) found"

clean:
	rm -rf $(BUILD)
