# =============================================================================
# eoc_order.sby : end-of-column words leave in order, once
# =============================================================================
[options]
mode prove
depth 8
multiclock on

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D LROC_EOC_HIT_DEPTH=4 -D LROC_EOC_HIT_AW=2 -D LROC_EOC_MK_DEPTH=2 -D LROC_EOC_MK_AW=1 -I rtl rtl/lib/lroc_ram.v rtl/lib/lroc_sync_rst.v rtl/lroc_eoc.v dv/checkers/lroc_eoc_chk.sv formal/lroc_eoc_ftop.sv --top lroc_eoc_ftop
prep -top lroc_eoc_ftop

# this proof's assertions only
select -set keep c:*f_hit_order c:*f_hit_count c:*f_hit_offer c:*f_mk_order c:*f_mk_count c:*f_mk_offer c:*f_mk_after c:*f_hit_ptr c:*f_mk_ptr c:*f_mk_before c:*f_hit_seen c:*f_mk_seen c:*f_hit_slot c:*f_mk_slot c:*f_hit_place c:*f_mk_place c:*f_read_block %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u
select -assert-count 17 @keep
chformal -assert -remove t:$check t:$assert %u @keep %d

[files]
rtl/lroc_defs.vh ../rtl/lroc_defs.vh
rtl/lib/lroc_ram.v ../rtl/lib/lroc_ram.v
rtl/lib/lroc_sync_rst.v ../rtl/lib/lroc_sync_rst.v
rtl/lroc_eoc.v ../rtl/lroc_eoc.v
dv/checkers/lroc_eoc_chk.sv ../dv/checkers/lroc_eoc_chk.sv
formal/lroc_eoc_ftop.sv lroc_eoc_ftop.sv
