# =============================================================================
# merge_order.sby : forwarded blocks in order, once, one break per gap
# =============================================================================
# The whole unit runs with a queue of four entries, and merge_i, FORWARD,
# CNT_CLEAR and the lane's take are free in every cycle after the reset.
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D LROC_MERGE_DEPTH=4 -I rtl rtl/lroc_merge_rx.v rtl/lroc_merge_queue.v rtl/lroc_merge.v dv/checkers/lroc_merge_chk.sv formal/lroc_merge_ftop.sv --top lroc_merge_ftop
prep -top lroc_merge_ftop

# this proof's assertions and its helpers
select -set keep c:*f_order c:*f_head c:*f_gap_out c:*f_brk_owed c:*f_fwd_clear c:*f_brk_prompt c:*f_gap_in c:*f_brk_out c:*f_place c:*f_slot c:*f_expect c:*f_brk_in c:*f_kinds c:*f_model c:*f_used c:*f_hold_room c:*f_break_form c:*f_fwd_hold c:*f_counts c:*f_full_count %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u
select -assert-count 20 @keep
chformal -assert -remove t:$check t:$assert %u @keep %d

[files]
rtl/lroc_defs.vh ../rtl/lroc_defs.vh
rtl/lroc_merge_rx.v ../rtl/lroc_merge_rx.v
rtl/lroc_merge_queue.v ../rtl/lroc_merge_queue.v
rtl/lroc_merge.v ../rtl/lroc_merge.v
dv/checkers/lroc_merge_chk.sv ../dv/checkers/lroc_merge_chk.sv
formal/lroc_merge_ftop.sv lroc_merge_ftop.sv
