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
           --threads $(NPROC) -f $(1)

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------
# One call compiles and runs a test. The test runner sets list, args, top, seed
# and plusargs before it expands SIM_RUN, and SIM_FAIL_RE matches the lines that
# $error, $fatal and failed assertions leave in the log. Every test starts from
# random register values drawn from its seed.
SIM_RUN     = poppy sim -f $$list $$args --top $$top --seed $$seed \
              --two-state=random:$$seed --two-state-module $$top $$plusargs
SIM_FAIL_RE = ^(ERROR|FATAL):

export SIM_RUN SIM_FAIL_RE

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# The region and the core column are synthesized once each, and the chip run
# takes the column's netlist with the region as a black box. The region's
# netlist is then appended, so $(SYN_DIR)/lroc_top.v holds the whole chip.
SYN_DIR      := $(BUILD)/synth
SYN_LIB_DIR  := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_LIBS     := $(addprefix $(SYN_LIB_DIR)/,                 \
                  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz     \
                  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz     \
                  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib       \
                  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)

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

# The periphery's netlist is followed by an empty core column module.
PNR_NETLISTS_region    := $(PNR_DIR)/synth/region.v
PNR_NETLISTS_periphery := $(PNR_DIR)/synth/periphery.v $(PNR_DIR)/synth/lroc_ccol_empty.v
PNR_NETLISTS_ccol      := $(PNR_DIR)/synth/ccol.v

PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/pnr/config.mk \
           DESIGN_NICKNAME=$(1) WORK_HOME=$(CURDIR)/$(PNR_DIR)/$(1) \
           SYNTH_NETLIST_FILES="$(addprefix $(CURDIR)/,$(PNR_NETLISTS_$(1)))" \
           OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(PNR_CORES)

.PHONY: pnr $(PNR_ALL_BLOCKS:%=pnr-%)

pnr:
	@status=0; \
	for block in $(PNR_BLOCKS); do \
	  $(MAKE) pnr-$$block || status=1; \
	done; \
	python3 pnr/layout_summary.py $(PNR_DIR) $(PNR_BLOCKS) || status=1; \
	exit $$status

$(PNR_ALL_BLOCKS:%=pnr-%): pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/synth $(PNR_DIR)/$*
	$(if $(filter ccol,$*),$(call PNR_SYNTH,region,$(PNR_SDC_region),-))
	$(call PNR_SYNTH,$*,$(PNR_SDC_$*),$(if $(filter ccol,$*),$(PNR_DIR)/synth/region.v,-))
	yosys -q -p "read_verilog -lib -Irtl rtl/lroc_ccol.v; \
	  write_verilog -noattr -blackboxes $(PNR_DIR)/synth/lroc_ccol_empty.v" > /dev/null
	@start=$$SECONDS; \
	$(call PNR_FLOW,$*) > $(PNR_DIR)/$*/flow.log 2>&1; status=$$?; \
	echo "$$((SECONDS - start))" > $(PNR_DIR)/$*/seconds; \
	tail -5 $(PNR_DIR)/$*/flow.log; exit $$status
