# =============================================================================
# region_reach.sby : region buffer cases reached by the proofs
# =============================================================================
[options]
mode cover
depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D LROC_FORMAL_COVER -I rtl rtl/lib/lroc_sync.v rtl/lroc_region.v rtl/lroc_rbuf.v dv/checkers/lroc_rbuf_chk.sv --top lroc_region
prep -top lroc_region

# the assertions are proved by the other proofs
chformal -assert -remove

[files]
rtl/lroc_defs.vh ../rtl/lroc_defs.vh
rtl/lib/lroc_sync.v ../rtl/lib/lroc_sync.v
rtl/lroc_region.v ../rtl/lroc_region.v
rtl/lroc_rbuf.v ../rtl/lroc_rbuf.v
dv/checkers/lroc_rbuf_chk.sv ../dv/checkers/lroc_rbuf_chk.sv
