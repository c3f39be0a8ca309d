# =============================================================================
# tree_count.sby : tree unit hands each hit on once, no region twice in a record
# =============================================================================
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I rtl rtl/lroc_evb_tree_enc.v rtl/lroc_evb_tree.v dv/checkers/lroc_evb_tree_chk.sv --top lroc_evb_tree
prep -top lroc_evb_tree

# this proof's assertions and their four helpers
select -set keep c:*f_tree_event c:*f_tree_region c:*f_tree_balance c:*f_tree_map c:*f_tree_hold c:*f_tree_flush %u %u %u %u %u
select -assert-count 6 @keep
chformal -assert -remove t:$check t:$assert %u @keep %d

[files]
rtl/lroc_defs.vh ../rtl/lroc_defs.vh
rtl/lroc_evb_tree_enc.v ../rtl/lroc_evb_tree_enc.v
rtl/lroc_evb_tree.v ../rtl/lroc_evb_tree.v
dv/checkers/lroc_evb_tree_chk.sv ../dv/checkers/lroc_evb_tree_chk.sv
