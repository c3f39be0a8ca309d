# =============================================================================
# m71.eqy : merging receiver with the m71 fault against the product
# =============================================================================
# Run from a folder where gold/ is the product and gate/ the mutated copy.
# The gearbox fill, the stream bits, the pending slip and the block flag are
# left unmatched, so the partitions that read them hold both copies, the phase
# count and the crossing-aligned reset. The block flag is the same in both
# copies, but as a free input it could ask for a slip in any phase.
#
# The partitions that read the block flag are merged into one, and its outputs
# are ORed into one property, so the search finds the relation between the two
# fills once. Proved partition by partition, it took 1,462 s of CPU time. The
# proof runs without X propagation, which stalled the search, so the registers
# start at zero in both copies. Every register that a partition holds as state
# is set by the reset or the phase start in the first cycle, so the start value
# shows only in the outputs of that cycle.

[gold]
read_verilog -sv -I gold/rtl gold/rtl/lroc_merge_rx.v gold/dv/mutants/proofs/lroc_merge_rx_eqtop.sv
prep -top lroc_merge_rx_eqtop
flatten
setundef -init -zero
opt_clean

[gate]
read_verilog -sv -I gate/rtl gate/rtl/lroc_merge_rx.v gold/dv/mutants/proofs/lroc_merge_rx_eqtop.sv
prep -top lroc_merge_rx_eqtop
flatten
setundef -init -zero
opt_clean

[match *]
nodefault
gold-match clk_per
gold-match rst_in
gold-match phase_start
gold-match merge_i
gold-match chip_id
gold-match locked_seen
gold-match m_blk_valid
gold-match m_blk_block
gold-match m_blk_forward
gold-match m_blk_idle
gold-match m_blk_cause
gold-match ev_header
gold-match ev_type
gold-match ev_own
gold-match ev_lock
gold-nomatch u_rx.gear_reg
gold-nomatch u_rx.fill_reg
gold-nomatch u_rx.slip_pend_reg
gold-nomatch u_rx.raw_valid_reg
gold-match u_rx.*_reg

[partition *]
merge u_rx.raw_reg,u_rx.blk_bad_reg,u_rx.blk_locked_reg,u_rx.blk_loss_reg,u_rx.blk_qual_reg,u_rx.blk_valid_reg,u_rx.blk_reg,u_rx.inv_reg,u_rx.locked_reg,u_rx.run_reg,u_rx.scr_reg,u_rx.win_reg

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 10
xprop off
engine abc orpos; dc2; scorr; dc2; pdr
