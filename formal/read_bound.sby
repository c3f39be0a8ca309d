# =============================================================================
# read_bound.sby : Requested slot read and Reading slot freed in bounds
# =============================================================================
[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -D FORMAL -D LROC_TAG_W=1 -D LROC_TAGS=2 -D LROC_BUSY_SLOTS=1 -D LROC_FORMAL_LIVE -D LROC_DRAIN_BOUND=2 -D LROC_READ_BOUND=8 -D LROC_BUILD_BOUND=1 -D LROC_FREE_BOUND=6 -I rtl rtl/lib/lroc_fifo.v rtl/lib/lroc_ram.v rtl/lroc_trig.v rtl/lroc_trig_drain.v rtl/lroc_trig_queue.v rtl/lroc_trig_window.v rtl/lroc_trig_timeout.v dv/checkers/lroc_trig_chk.sv formal/lroc_trig_ftop.sv --top lroc_trig_ftop -G N_COL=1 -G COL_BOUND=0 -G READY_BOUND=1 -G BUILD_BOUND=2
prep -top lroc_trig_ftop

# Indexed part-selects give undefined bits past the end of a vector. No
# reachable index reads them, so they are tied to zero.
techmap t:$shiftx
setundef -zero

# this proof's two bounds and the helpers proved with them
select -set keep c:*f_read_bound c:*f_free_bound c:*f_read_slot c:*f_read_window c:*f_read_queue c:*f_read_head c:*f_read_drain %u %u %u %u %u %u
select -assert-count 7 @keep
chformal -assert -remove t:$check t:$assert %u @keep %d

[files]
rtl/lroc_defs.vh ../rtl/lroc_defs.vh
rtl/lib/lroc_fifo.v ../rtl/lib/lroc_fifo.v
rtl/lib/lroc_ram.v ../rtl/lib/lroc_ram.v
rtl/lroc_trig.v ../rtl/lroc_trig.v
rtl/lroc_trig_drain.v ../rtl/lroc_trig_drain.v
rtl/lroc_trig_queue.v ../rtl/lroc_trig_queue.v
rtl/lroc_trig_window.v ../rtl/lroc_trig_window.v
rtl/lroc_trig_timeout.v ../rtl/lroc_trig_timeout.v
dv/checkers/lroc_trig_chk.sv ../dv/checkers/lroc_trig_chk.sv
formal/lroc_trig_ftop.sv lroc_trig_ftop.sv
