# =============================================================================
# m80.eqy : merging receiver with the m80 fault against the product
# =============================================================================
# Run from a folder where gold/ is the product and gate/ the mutated copy.
# The invalid-header count is left unmatched with the lock flag, so the
# partitions that read them hold both copies, the phase count and the
# crossing-aligned reset.

[gold]
read_verilog -sv -I gold/rtl gold/rtl/lroc_merge_rx.v gold/dv/mutants/proofs/lroc_merge_rx_eqtop.sv
prep -top lroc_merge_rx_eqtop
flatten
opt_clean

[gate]
read_verilog -sv -I gate/rtl gate/rtl/lroc_merge_rx.v gold/dv/mutants/proofs/lroc_merge_rx_eqtop.sv
prep -top lroc_merge_rx_eqtop
flatten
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
gold-nomatch u_rx.inv_reg
gold-nomatch u_rx.locked_reg
gold-match u_rx.*_reg

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 10
engine abc pdr
