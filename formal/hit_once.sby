# =============================================================================
# hit_once.sby : stored hit drained once, dropped or counted
# =============================================================================
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I rtl rtl/lib/lroc_sync.v rtl/lroc_region.v rtl/lroc_rbuf.v dv/checkers/lroc_rbuf_chk.sv --top lroc_region
prep -top lroc_region

# this proof's assertions, with the entry state as a helper
select -set keep c:*f_grant_free c:*f_grant_once c:*f_drop_count c:*f_loss_count %u %u %u c:*f_state_legal %u
select -assert-count 5 @keep
chformal -assert -remove t:$check t:$assert %u @keep %d

[files]
rtl/lroc_defs.vh ../rtl/lroc_defs.vh
rtl/lib/lroc_sync.v ../rtl/lib/lroc_sync.v
rtl/lroc_region.v ../rtl/lroc_region.v
rtl/lroc_rbuf.v ../rtl/lroc_rbuf.v
dv/checkers/lroc_rbuf_chk.sv ../dv/checkers/lroc_rbuf_chk.sv
