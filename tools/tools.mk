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
