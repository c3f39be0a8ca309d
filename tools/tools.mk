# =============================================================================
# tools.mk : commands of the synthesis tool and the simulator
# =============================================================================

# -----------------------------------------------------------------------------
# Tools on the machine image
# -----------------------------------------------------------------------------
EDA_TOOLS := gatesyn laypnr poppy eqcheck

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------
# The lint mode passes latches, loops and undriven or multiply driven nets
# unless --rules chip and --no-latches are both given.
SYN_LINT = gatesyn lint --top $(TOP) --rules chip --no-latches \
           --threads $(NPROC) $(addprefix --ours ,$(MACRO_MODELS)) -f $(1)

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------
# One call compiles and runs a test. The test runner sets list, args, top, seed
# and plusargs before it expands SIM_RUN, and SIM_FAIL_RE matches the lines that
# $error, $fatal and failed assertions leave in the log. Every test starts from
# random register values drawn from its seed.
#
# Each run simulates on one thread, because the runner already keeps one test
# per core, and extra threads would only compete with the other tests. On a
# loaded machine one thread cost no more CPU time than the default count.
#
# The compile is not shared through --cache. With --two-state the cache folder
# stays empty and every run compiles again, so the random start state still
# costs a compile per test (about 30 s of CPU time on the full matrix).
SIM_THREADS ?= 1
SIM_RUN     = poppy sim -f $$list $$args --top $$top --seed $$seed --threads $(SIM_THREADS) \
              --two-state=random:$$seed --two-state-module $$top $$plusargs
SIM_FAIL_RE = ^(ERROR|FATAL):

# The planted faults add these options to SIM_RUN, so that a run ends at its
# first $error or failed assertion, whose line already decides the verdict.
# Some faults trip a checker in every cycle, and their runs would otherwise
# print hundreds of thousands of lines on to the end of the test.
SIM_MUTANT_OPTS = --stop-after-errors 1

export SIM_RUN SIM_FAIL_RE SIM_MUTANT_OPTS

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# The region and the core column are synthesized once each, and the chip run
# takes the column's netlist with the region as a black box. The region's
# netlist is then appended, so $(SYN_DIR)/lroc_top.v holds the whole chip.
SYN_DIR      := $(BUILD)/synth
SYN_LIB_DIR  := $(FLOW_HOME)/platforms/asap7/lib/NLDM

# The RAM macros come after the cells, because the first file sets the units.
# The macro's times are in ns and its loads in pF, and gatesyn reads them into
# the cells' ps and fF.
SYN_MACRO_LIBS := $(SYN_LIB_DIR)/fakeram7_2048x39.lib

SYN_LIBS     := $(addprefix $(SYN_LIB_DIR)/,                 \
                  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz     \
                  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz     \
                  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib       \
                  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz) \
                $(SYN_MACRO_LIBS)

# unit, SDC, netlist of the unit below
SYN_RUN = TMPDIR=/tmp gatesyn tools/synth.tcl $(1) $(SYN_DIR) $(LIST_chip) $(2) $(3) \
          $(SYN_LIBS) 2>&1 | tee $(SYN_DIR)/$(1).log

.PHONY: synth

synth:
	@for lib in $(SYN_LIBS); do \
	  test -f $$lib || { echo "synth: missing Liberty file $$lib"; exit 1; }; \
	done
	@rm -rf $(SYN_DIR) && mkdir -p $(SYN_DIR)
	$(call SYN_RUN,region,syn/lroc_region.sdc,-)
	$(call SYN_RUN,ccol,syn/lroc_ccol.sdc,$(SYN_DIR)/region.v)
	$(call SYN_RUN,chip,syn/lroc.sdc,$(SYN_DIR)/ccol.v)
	cat $(SYN_DIR)/chip.v $(SYN_DIR)/region.v > $(SYN_DIR)/lroc_top.v
	python3 tools/synth_summary.py $(SYN_DIR) rtl/lroc_cfg.v $(SYN_DIR)/summary.txt

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
# Each block is synthesized for the layout and then placed and routed by the
# stock flow with laypnr in place of OpenROAD. The flow is given gatesyn's
# netlist, so its own synthesis step only copies it.
PNR_DIR           := $(BUILD)/pnr
PNR_ALL_BLOCKS    := region periphery ccol
PNR_BLOCKS        ?= $(PNR_ALL_BLOCKS)
PNR_CORES         ?= 3
PNR_SDC_region    := syn/lroc_region.sdc
PNR_SDC_periphery := syn/lroc.sdc
PNR_SDC_ccol      := syn/lroc_ccol.sdc

# unit, SDC, netlist of the unit below; the core column is built on the
# region's netlist, as in the synthesis target
PNR_SYNTH = TMPDIR=/tmp NPROC=$(PNR_CORES) gatesyn tools/synth.tcl $(1) $(PNR_DIR)/synth \
            $(LIST_chip) $(2) $(3) $(SYN_LIBS) > $(PNR_DIR)/synth/$(1).log 2>&1

# The periphery's netlist is followed by an empty core column module. The
# core column's netlist is its own module alone, whose regions the flow takes
# as the region block's macro.
PNR_NETLISTS_region    := $(PNR_DIR)/synth/region.v
PNR_NETLISTS_periphery := $(PNR_DIR)/synth/periphery.v $(PNR_DIR)/synth/lroc_ccol_empty.v
PNR_NETLISTS_ccol      := $(PNR_DIR)/synth/ccol_base.v
PNR_REGION_RESULTS     := $(CURDIR)/$(PNR_DIR)/region/results/asap7/region/base

# The core column's clock tree may skew its registers by up to 800 ps where
# data paths gain. In both runs with this setting the tree stayed balanced,
# because no skewed trial paid, so the figures of the README come from a
# balanced tree.
PNR_FLOW_VARS_ccol := CTS_ARGS="-sink_clustering_enable -repair_clock_nets -useful_skew 800"

# block, then make targets of the flow (all steps when none is given)
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/pnr/config.mk $(PNR_FLOW_VARS_$(1)) \
           DESIGN_NICKNAME=$(1) WORK_HOME=$(CURDIR)/$(PNR_DIR)/$(1) \
           SYNTH_NETLIST_FILES="$(addprefix $(CURDIR)/,$(PNR_NETLISTS_$(1)))" \
           REGION_DIR=$(PNR_REGION_RESULTS) \
           OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(PNR_CORES) $(2)

# The flow redoes every step on each call unless its netlist is marked old.
PNR_ABSTRACT = $(foreach file,1_2_yosys.v 1_2_yosys.sdc,-o $(PNR_REGION_RESULTS)/$(file)) \
               generate_abstract

.PHONY: pnr $(PNR_ALL_BLOCKS:%=pnr-%)

pnr:
	@status=0; \
	for block in $(PNR_BLOCKS); do \
	  $(MAKE) pnr-$$block || status=1; \
	done; \
	python3 pnr/layout_summary.py $(PNR_DIR) $(PNR_BLOCKS) || status=1; \
	exit $$status

# The region block also writes the macro views that the core column places:
# an abstract LEF and a timing model at each corner. The core column therefore
# needs the region's layout, and its synthesis reads the region's netlist.
$(PNR_ALL_BLOCKS:%=pnr-%): pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/synth $(PNR_DIR)/$*
	@if [[ $* == ccol && ! -f $(PNR_REGION_RESULTS)/lroc_region_BC.lib ]]; then \
	  echo "pnr-ccol: no region macro in $(PNR_REGION_RESULTS), run make pnr-region first"; \
	  exit 1; \
	fi
	$(if $(filter ccol,$*),,$(call PNR_SYNTH,$*,$(PNR_SDC_$*),-))
	$(if $(filter ccol,$*),$(call PNR_SYNTH,$*,$(PNR_SDC_$*),$(PNR_DIR)/synth/region.v))
	$(if $(filter ccol,$*),awk '$$1 == "module" {keep = ($$2 ~ /^lroc_ccol([^A-Za-z0-9_]|$$)/)} keep' \
	  $(PNR_DIR)/synth/ccol.v > $(PNR_DIR)/synth/ccol_base.v)
	yosys -q -p "read_verilog -lib -Irtl rtl/lroc_ccol.v; \
	  write_verilog -noattr -blackboxes $(PNR_DIR)/synth/lroc_ccol_empty.v" > /dev/null
	@start=$$SECONDS; \
	{ $(call PNR_FLOW,$*) && \
	  $(if $(filter region,$*),$(call PNR_FLOW,$*,$(PNR_ABSTRACT)),true); } \
	  > $(PNR_DIR)/$*/flow.log 2>&1; status=$$?; \
	echo "$$((SECONDS - start))" > $(PNR_DIR)/$*/seconds; \
	tail -5 $(PNR_DIR)/$*/flow.log; exit $$status

# -----------------------------------------------------------------------------
# Equivalence of the routed blocks
# -----------------------------------------------------------------------------
# Each routed netlist of $(PNR_BLOCKS) is proved equal to its RTL. The region
# is proved whole, and the core column's base with the region macros as black
# boxes, after the region's proof of the same run. The periphery is proved
# against the two-column top with the core columns as black boxes, once its
# column ports are joined to box instances again.
PNR_EQ_BUDGET ?= 3600

.PHONY: pnr-equiv

pnr-equiv:
	@start=$$SECONDS; \
	if NPROC=$(PNR_CORES) bash tools/eqcheck_layout.sh $(PNR_DIR) $(LIST_chip) $(LIST_layout) \
	  $(PNR_EQ_BUDGET) $(PNR_BLOCKS) -- $(SYN_LIBS) | tee $(PNR_DIR)/equiv.txt; then \
	  result=PASS; else result=FAIL; fi; \
	echo "pnr-equiv: $$result ($$(grep -c ': PASS' $(PNR_DIR)/equiv.txt) of" \
	  "$(words $(PNR_BLOCKS)) blocks proved, $$((SECONDS - start)) s)"; \
	[[ $$result == PASS ]]

# -----------------------------------------------------------------------------
# Netlist checks of the layout build
# -----------------------------------------------------------------------------
# The two-column build is synthesized as make synth does it, in three runs with
# the region and the column built once each, and each run also writes its inner
# stages for the equivalence checker. Every check leaves one result line in
# $(NET_DIR)/results, and netlist-checks prints them in order.
NET_DIR      := $(BUILD)/netlist
NET_NETLIST  := $(NET_DIR)/lroc_top.v
NET_SOURCES  := $(wildcard rtl/*.v rtl/*.vh rtl/lib/*.v) $(LIST_chip) $(LIST_layout) \
                syn/lroc.sdc syn/lroc_ccol.sdc syn/lroc_region.sdc tools/synth.tcl
NET_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
NET_CELLS    := $(wildcard $(NET_CELL_DIR)/*RVT*.v) $(NET_CELL_DIR)/empty.v
NET_CHECKS   := netlist netlist-equiv netlist-test netlist-tree netlist-lumi netlist-merge \
                netlist-xstart netlist-upset netlist-desync netlist-resync

NET_RUN = TMPDIR=/tmp SYN_STAGES=$(abspath $(NET_DIR))/stages \
          gatesyn tools/synth.tcl $(1) $(NET_DIR) $(LIST_layout) $(2) $(3) \
          $(SYN_LIBS) > $(NET_DIR)/$(1).log 2>&1

.PHONY: netlist-checks $(NET_CHECKS)

netlist-checks:
	@rm -rf $(NET_DIR)/results && mkdir -p $(BUILD)
	@status=0; \
	for check in $(NET_CHECKS); do \
	  $(MAKE) $$check > $(BUILD)/netlist_checks_$$check.log 2>&1 || status=1; \
	done; \
	for check in $(NET_CHECKS); do \
	  cat $(NET_DIR)/results/$$check.txt 2> /dev/null || \
	    { echo "$$check: FAIL (no result)"; status=1; }; \
	done; \
	exit $$status

# synthesis; the chip run's cell report counts each region instance as a cell
netlist: $(NET_NETLIST)
	@mkdir -p $(NET_DIR)/results
	@result=$(NET_DIR)/results/netlist.txt; \
	chip=$$(awk '/^=== design hierarchy ===/ {getline; getline; print $$1; exit}' \
	  $(NET_DIR)/chip.cells.txt); \
	region=$$(awk '/cells$$/ {print $$1; exit}' $(NET_DIR)/region.cells.txt); \
	regions=$$(($$(grep -c '^  lroc_region ' $(NET_DIR)/chip.v) * \
	  $$(grep -c '^  lroc_ccol ' $(NET_DIR)/chip.v))); \
	slack=$$(awk '$$1 == "worst" && $$2 == "slack" {print $$3}' $(NET_DIR)/chip.results.txt); \
	above=$$((chip - regions)); \
	if [[ -z $$chip || -z $$region || $$regions == 0 || -z $$slack ]]; then \
	  echo "netlist: FAIL (cell count or slack not found in the reports)" | tee $$result; \
	  exit 1; \
	fi; \
	if awk -v slack=$$slack 'BEGIN {exit !(slack < 0)}'; then \
	  echo "netlist: FAIL (chip run worst slack $$slack ps)" | tee $$result; \
	  exit 1; \
	fi; \
	echo "netlist: PASS ($$((above + regions * region)) cells, $$above outside $$regions regions" \
	  "of $$region, chip run worst slack $$slack ps, $$(cat $(NET_DIR)/synth_time.txt) s)" | \
	  tee $$result

$(NET_NETLIST): $(NET_SOURCES)
	@for lib in $(SYN_LIBS); do \
	  test -f $$lib || { echo "netlist: missing Liberty file $$lib"; exit 1; }; \
	done
	@rm -rf $(NET_DIR) && mkdir -p $(NET_DIR)/results
	@start=$$SECONDS; \
	if ! { $(call NET_RUN,region,syn/lroc_region.sdc,-) && \
	       $(call NET_RUN,ccol,syn/lroc_ccol.sdc,$(NET_DIR)/region.v) && \
	       $(call NET_RUN,chip,syn/lroc.sdc,$(NET_DIR)/ccol.v); }; then \
	  echo "netlist: FAIL (synthesis, see $(NET_DIR)/*.log)" | tee $(NET_DIR)/results/netlist.txt; \
	  exit 1; \
	fi; \
	echo $$((SECONDS - start)) > $(NET_DIR)/synth_time.txt
	cat $(NET_DIR)/chip.v $(NET_DIR)/region.v > $@

# Equivalence. netlist-equiv proves the region and the column run's netlist, and
# then the chip run's netlist (periphery and core columns) with the regions as
# black boxes compared at their pins, against the RTL with the column run's
# netlist as its core column. netlist-equiv-units proves the core column of both
# runs and each periphery unit alone, and the top level with all of them as black
# boxes, which takes minutes.
NET_EQ_BUDGET ?= 3600

.PHONY: netlist-equiv-units

netlist-equiv netlist-equiv-units: $(NET_NETLIST)
	@mkdir -p $(NET_DIR)/results
	@start=$$SECONDS; mode=$(if $(filter netlist-equiv,$@),whole,units); \
	if bash tools/eqcheck_netlist.sh $$mode $(NET_DIR) $(LIST_chip) $(LIST_layout) \
	  $(NET_EQ_BUDGET) -- $(SYN_LIBS) | tee $(NET_DIR)/$@.txt; then result=PASS; \
	else result=FAIL; fi; \
	proofs=$$(grep -c ': PASS' $(NET_DIR)/$@.txt); \
	echo "$@: $$result ($$proofs of $$(grep -c . $(NET_DIR)/$@.txt) proofs passed," \
	  "$$((SECONDS - start)) s)" | tee $(NET_DIR)/results/$@.txt; \
	[[ $$result == PASS ]]

# Simulator runs of the netlist with the kit's cell models, from unknown values.
# The test mirrors top2_readout_windows of dv/tests.list, on a chip strapped to
# ID 9. The X-start run is the
# smoke test with every output checked from the end of reset. The upset run is
# top2_err_scrub and the desync runs top2_err_desync and top2_err_desync_resync,
# with tasks that name the netlist's copy flops and the stamp flops of the upset
# region. Only the resync run reads the desync status and count after a whole
# sweep of the stamp check, so only it requires the mismatch to be found.
NET_SIM = poppy sim -f dv/tb/tb_netlist.f $(NET_NETLIST) $(addprefix -v ,$(NET_CELLS)) \
          -nospecify --top lroc_tb -GN_COL=2
NET_TEST_LIMIT ?= 7200
NET_UPSETS     := $(NET_DIR)/sim/upsets

# check name
NET_UPSET_TASK = mkdir -p $(NET_UPSETS) && \
                 python3 dv/tb/lroc_tb_netlist_upsets.py $(NET_NETLIST) \
                   $(NET_UPSETS)/lroc_tb_netlist_upsets.svh || \
                 { echo "$(1): FAIL (upset tasks not written)" | \
                   tee $(NET_DIR)/results/$(1).txt; exit 1; }

netlist-test: $(NET_NETLIST)
	@mkdir -p $(NET_DIR)/results
	@bash tools/netlist_sim.sh netlist-test $(NET_DIR)/sim/test.log $(NET_TEST_LIMIT) \
	  $(NET_DIR)/results/netlist-test.txt -- \
	  $(NET_SIM) --seed 11 +TEST=windows +SEED=11 +seed=11 +CHIP_ID=9

# the tree format's directed test, top2_tree_offsets of dv/tests.list
netlist-tree: $(NET_NETLIST)
	@mkdir -p $(NET_DIR)/results
	@bash tools/netlist_sim.sh netlist-tree $(NET_DIR)/sim/tree.log $(NET_TEST_LIMIT) \
	  $(NET_DIR)/results/netlist-tree.txt -- \
	  $(NET_SIM) --seed 43 +TEST=tree_offsets +SEED=43 +seed=43

# luminosity counting on, top2_sim_lumi_nibbles_occ3 of dv/tests.list: nibbles
# of 16 orbits of 64 crossings at three times design occupancy, every bin
# compared with the model
netlist-lumi: $(NET_NETLIST)
	@mkdir -p $(NET_DIR)/results
	@bash tools/netlist_sim.sh netlist-lumi $(NET_DIR)/sim/lumi.log $(NET_TEST_LIMIT) \
	  $(NET_DIR)/results/netlist-lumi.txt -- \
	  $(NET_SIM) --seed 52 +TEST=lumi_nibbles +SEED=52 +seed=52 +OCCUPANCY=3 +ORBIT=64

# forwarding on a tagged chip, top2_merge_forward of dv/tests.list: a behavioral
# neighbor on the merging input, FORWARD cleared and set again under traffic
netlist-merge: $(NET_NETLIST)
	@mkdir -p $(NET_DIR)/results
	@bash tools/netlist_sim.sh netlist-merge $(NET_DIR)/sim/merge.log $(NET_TEST_LIMIT) \
	  $(NET_DIR)/results/netlist-merge.txt -- \
	  $(NET_SIM) --seed 94 +TEST=merge_forward +SEED=94 +seed=94 +TAGGED=1

netlist-xstart: $(NET_NETLIST)
	@mkdir -p $(NET_DIR)/results
	@bash tools/netlist_sim.sh netlist-xstart $(NET_DIR)/sim/xstart.log $(NET_TEST_LIMIT) \
	  $(NET_DIR)/results/netlist-xstart.txt -- \
	  $(NET_SIM) --seed 1 +TEST=smoke +SEED=1 +seed=1 +XCHECK

netlist-upset: $(NET_NETLIST)
	@mkdir -p $(NET_DIR)/results
	@$(call NET_UPSET_TASK,$@)
	@bash tools/netlist_sim.sh netlist-upset $(NET_DIR)/sim/upset.log $(NET_TEST_LIMIT) \
	  $(NET_DIR)/results/netlist-upset.txt -- \
	  $(NET_SIM) +incdir+$(NET_UPSETS) +define+LROC_TB_NETLIST_UPSETS \
	  --seed 14 +TEST=scrub +SEED=14 +seed=14

netlist-desync: $(NET_NETLIST)
	@mkdir -p $(NET_DIR)/results
	@$(call NET_UPSET_TASK,$@)
	@bash tools/netlist_sim.sh netlist-desync $(NET_DIR)/sim/desync.log $(NET_TEST_LIMIT) \
	  $(NET_DIR)/results/netlist-desync.txt -- \
	  $(NET_SIM) +incdir+$(NET_UPSETS) +define+LROC_TB_NETLIST_UPSETS \
	  --seed 12 +TEST=desync +SEED=12 +seed=12

netlist-resync: $(NET_NETLIST)
	@mkdir -p $(NET_DIR)/results
	@$(call NET_UPSET_TASK,$@)
	@bash tools/netlist_sim.sh netlist-resync $(NET_DIR)/sim/resync.log $(NET_TEST_LIMIT) \
	  $(NET_DIR)/results/netlist-resync.txt -- \
	  $(NET_SIM) +incdir+$(NET_UPSETS) +define+LROC_TB_NETLIST_UPSETS \
	  --seed 25 +TEST=desync_resync +SEED=25 +seed=25
