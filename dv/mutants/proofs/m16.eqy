# =============================================================================
# m16.eqy : packer with the m16 fault against the product
# =============================================================================
# Run from a folder where gold/ is the product and gate/ the mutated copy.
# Only the ports and the named registers are matched. The previous-hit flag
# and column are left unmatched, so the partitions that read them hold both
# registers and the forced reset, and are proved sequentially.

[gold]
read_verilog -sv -I gold/rtl gold/rtl/lib/lroc_ram.v gold/rtl/lib/lroc_fifo.v gold/rtl/lroc_evb_pack.v gold/dv/mutants/proofs/lroc_evb_pack_eqtop.sv
prep -top lroc_evb_pack_eqtop
flatten
opt_clean

[gate]
read_verilog -sv -I gate/rtl gate/rtl/lib/lroc_ram.v gate/rtl/lib/lroc_fifo.v gate/rtl/lroc_evb_pack.v gold/dv/mutants/proofs/lroc_evb_pack_eqtop.sv
prep -top lroc_evb_pack_eqtop
flatten
opt_clean

[match *]
nodefault
gold-match clk_per
gold-match rst_in
gold-match bx_phase
gold-match cfg_pack_hold
gold-match chip_tagged
gold-match chip_id
gold-match s_item_valid
gold-match s_item_data
gold-match s_item_ready
gold-match m_block_valid
gold-match m_block_shown
gold-match m_block_ready
gold-match trailer_mreset
gold-match ev_done
gold-match hdr_open
gold-nomatch u_pack.prev_valid_reg
gold-nomatch u_pack.prev_col_reg
gold-match u_pack.*_reg

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 10
engine abc pdr
