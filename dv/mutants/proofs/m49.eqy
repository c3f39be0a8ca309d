# =============================================================================
# m49.eqy : hit count sum with the m49 fault against the product
# =============================================================================
# Run from a folder where gold/ is the product and gate/ the mutated copy.
# The bunch count held for the BCR mark is left unmatched, so the partition
# of the orbit flag that reads it holds both copies. The wrapper's phase
# count and forced reset are matched and added to that partition alone,
# because every other partition is proved with them free, by induction.

[gold]
read_verilog -sv -I gold/rtl gold/rtl/lroc_lumi_sum.v gold/dv/mutants/proofs/lroc_lumi_sum_eqtop.sv
prep -top lroc_lumi_sum_eqtop
flatten
opt_clean

[gate]
read_verilog -sv -I gate/rtl gate/rtl/lroc_lumi_sum.v gold/dv/mutants/proofs/lroc_lumi_sum_eqtop.sv
prep -top lroc_lumi_sum_eqtop
flatten
opt_clean

[match *]
nodefault
gold-match clk_per
gold-match rst_in
gold-match bx_edge
gold-match rst_bx_per
gold-match col_hits
gold-match bcnt
gold-match bcr
gold-match orbit_written
gold-match m_cnt_valid
gold-match m_cnt_hits
gold-match m_cnt_bcnt
gold-match m_cnt_orbit
gold-match m_cnt_mreset
gold-match started_reg
gold-match phase_reg
gold-nomatch u_sum.bcnt_before_reg
gold-match u_sum.*_reg
gold-match u_sum.*_reg[]

[partition *]
amend started_reg u_sum.orbit_reg
amend phase_reg u_sum.orbit_reg

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 10
engine abc pdr
