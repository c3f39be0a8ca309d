# =============================================================================
# entry_state.sby : entry never Free and Tagged
# =============================================================================
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I rtl rtl/lib/lroc_sync.v rtl/lroc_region.v rtl/lroc_rbuf.v dv/checkers/lroc_rbuf_chk.sv --top lroc_region
prep -top lroc_region

# this proof's assertions only
select -set keep c:*f_state_legal c:*f_free_view c:*f_tagged_no_hit %u %u
select -assert-count 3 @keep
chformal -assert -remove t:$check t:$assert %u @keep %d

[files]
rtl/lroc_defs.vh ../rtl/lroc_defs.vh
rtl/lib/lroc_sync.v ../rtl/lib/lroc_sync.v
rtl/lroc_region.v ../rtl/lroc_region.v
rtl/lroc_rbuf.v ../rtl/lroc_rbuf.v
dv/checkers/lroc_rbuf_chk.sv ../dv/checkers/lroc_rbuf_chk.sv
