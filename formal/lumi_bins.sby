# =============================================================================
# lumi_bins.sby : luminosity bins sent as counted, banks zero at a nibble start
# =============================================================================
[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D LROC_LUMI_AW=2 -I rtl rtl/lib/lroc_ram.v rtl/lib/lroc_fifo.v rtl/lib/lroc_ram_sp.v rtl/lroc_lumi_read.v rtl/lroc_lumi.v dv/checkers/lroc_lumi_chk.sv --top lroc_lumi -G K_MIN=0
prep -top lroc_lumi


# this proof's assertions, with the bank proof's and five of its own as helpers
select -set keep c:*f_lumi_acc_model c:*f_lumi_value c:*f_lumi_start_zero c:*f_lumi_read_known c:*f_lumi_range c:*f_lumi_seq c:*f_lumi_blk_form c:*f_lumi_bank_one c:*f_lumi_port_owner c:*f_lumi_rmw_count c:*f_lumi_rmw_read c:*f_lumi_rmw_write c:*f_lumi_clear_zero c:*f_lumi_read_clear c:*f_lumi_fifo c:*f_lumi_state c:*f_lumi_h_mem c:*f_lumi_h_sweep c:*f_lumi_h_read c:*f_lumi_h_acc c:*f_lumi_h_out c:*f_lumi_h_head c:*f_lumi_h_seq %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u
select -assert-count 23 @keep
chformal -assert -remove t:$check t:$assert %u @keep %d

[files]
rtl/lroc_defs.vh ../rtl/lroc_defs.vh
rtl/lib/lroc_ram.v ../rtl/lib/lroc_ram.v
rtl/lib/lroc_fifo.v ../rtl/lib/lroc_fifo.v
rtl/lib/lroc_ram_sp.v ../rtl/lib/lroc_ram_sp.v
rtl/lroc_lumi_read.v ../rtl/lroc_lumi_read.v
rtl/lroc_lumi.v ../rtl/lroc_lumi.v
dv/checkers/lroc_lumi_chk.sv ../dv/checkers/lroc_lumi_chk.sv
