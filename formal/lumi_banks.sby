# =============================================================================
# lumi_banks.sby : luminosity banks used by one side at a time, counts added once
# =============================================================================
[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D LROC_LUMI_AW=2 -I rtl rtl/lib/lroc_ram.v rtl/lib/lroc_fifo.v rtl/lib/lroc_ram_sp.v rtl/lroc_lumi_read.v rtl/lroc_lumi.v dv/checkers/lroc_lumi_chk.sv --top lroc_lumi -G K_MIN=0
prep -top lroc_lumi

# the bank contents do not matter here, so their read data is left free
cutpoint t:$mem_v2 r:MEMID=*g_bank* %i

# this proof's assertions, with the block FIFO and the unit state as helpers
select -set keep c:*f_lumi_bank_one c:*f_lumi_port_owner c:*f_lumi_rmw_count c:*f_lumi_rmw_read c:*f_lumi_rmw_write c:*f_lumi_clear_zero c:*f_lumi_read_clear c:*f_lumi_blk_hold c:*f_lumi_blk_reset c:*f_lumi_fifo c:*f_lumi_state %u %u %u %u %u %u %u %u %u %u
select -assert-count 11 @keep
chformal -assert -remove t:$check t:$assert %u @keep %d

[files]
rtl/lroc_defs.vh ../rtl/lroc_defs.vh
rtl/lib/lroc_ram.v ../rtl/lib/lroc_ram.v
rtl/lib/lroc_fifo.v ../rtl/lib/lroc_fifo.v
rtl/lib/lroc_ram_sp.v ../rtl/lib/lroc_ram_sp.v
rtl/lroc_lumi_read.v ../rtl/lroc_lumi_read.v
rtl/lroc_lumi.v ../rtl/lroc_lumi.v
dv/checkers/lroc_lumi_chk.sv ../dv/checkers/lroc_lumi_chk.sv
