# =============================================================================
# m20.eqy : end-of-column FIFO with the m20 fault against the product
# =============================================================================
# Run from a folder where gold/ is the product and gate/ the mutated copy.
# The FIFOs are cut to four hit and two marker entries. Both clocks are
# turned into logic on one global clock before matching. The write pointer
# and the captured read pointer of the hit FIFO are left unmatched, so the
# partitions that read them hold both copies and the forced reset.

[gold]
read_verilog -sv -D LROC_EOC_HIT_DEPTH=4 -D LROC_EOC_HIT_AW=2 -D LROC_EOC_MK_DEPTH=2 -D LROC_EOC_MK_AW=1 -I gold/rtl gold/rtl/lib/lroc_ram.v gold/rtl/lib/lroc_sync_rst.v gold/rtl/lroc_eoc.v gold/dv/mutants/proofs/lroc_eoc_eqtop.sv
prep -top lroc_eoc_eqtop
flatten
clk2fflogic
opt_clean

[gate]
read_verilog -sv -D LROC_EOC_HIT_DEPTH=4 -D LROC_EOC_HIT_AW=2 -D LROC_EOC_MK_DEPTH=2 -D LROC_EOC_MK_AW=1 -I gate/rtl gate/rtl/lib/lroc_ram.v gate/rtl/lib/lroc_sync_rst.v gate/rtl/lroc_eoc.v gold/dv/mutants/proofs/lroc_eoc_eqtop.sv
prep -top lroc_eoc_eqtop
flatten
clk2fflogic
opt_clean

[match *]
nodefault
gold-match clk_bx
gold-match clk_per
gold-match rst_bx_in
gold-match rst_per_in
gold-match s_hit_valid
gold-match s_hit_data
gold-match s_hit_ready
gold-match s_mk_valid
gold-match s_mk_data
gold-match s_mk_ready
gold-match m_hit_valid
gold-match m_hit_shown
gold-match m_hit_ready
gold-match m_mk_valid
gold-match m_mk_shown
gold-match m_mk_ready
gold-nomatch u_eoc.hit_wr_ptr_reg
gold-nomatch u_eoc.hit_rd_seen_reg
gold-match u_eoc.*_reg

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 10
engine abc pdr
