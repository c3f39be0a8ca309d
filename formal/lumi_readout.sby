# =============================================================================
# lumi_readout.sby : luminosity readout sends each word up to the bin count once
# =============================================================================
[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D LROC_LUMI_AW=2 -I rtl rtl/lib/lroc_ram.v rtl/lib/lroc_fifo.v rtl/lib/lroc_ram_sp.v rtl/lroc_lumi_read.v rtl/lroc_lumi.v dv/checkers/lroc_lumi_chk.sv --top lroc_lumi -G K_MIN=0
prep -top lroc_lumi

# the bank contents do not matter here, so their read data is left free
cutpoint t:$mem_v2 r:MEMID=*g_bank* %i

# this proof's assertions, with the readout's blocks in flight, the header,
# the block FIFO and the unit state as helpers
select -set keep c:*f_lumi_seq c:*f_lumi_blk_form c:*f_lumi_h_seq c:*f_lumi_h_head c:*f_lumi_fifo c:*f_lumi_state %u %u %u %u %u
select -assert-count 6 @keep
chformal -assert -remove t:$check t:$assert %u @keep %d

[files]
rtl/lroc_defs.vh ../rtl/lroc_defs.vh
rtl/lib/lroc_ram.v ../rtl/lib/lroc_ram.v
rtl/lib/lroc_fifo.v ../rtl/lib/lroc_fifo.v
rtl/lib/lroc_ram_sp.v ../rtl/lib/lroc_ram_sp.v
rtl/lroc_lumi_read.v ../rtl/lroc_lumi_read.v
rtl/lroc_lumi.v ../rtl/lroc_lumi.v
dv/checkers/lroc_lumi_chk.sv ../dv/checkers/lroc_lumi_chk.sv
