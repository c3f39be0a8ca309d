# =============================================================================
# slot_step.sby : slot steps of the specification
# =============================================================================
[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D LROC_TAG_W=2 -D LROC_TAGS=4 -D LROC_BUSY_SLOTS=3 -I rtl rtl/lib/lroc_fifo.v rtl/lib/lroc_ram.v rtl/lroc_trig.v rtl/lroc_trig_drain.v rtl/lroc_trig_queue.v rtl/lroc_trig_window.v rtl/lroc_trig_timeout.v dv/checkers/lroc_trig_chk.sv formal/lroc_trig_ftop.sv --top lroc_trig_ftop
prep -top lroc_trig_ftop

# Indexed part-selects give undefined bits past the end of a vector. No
# reachable index reads them, so they are tied to zero.
techmap t:$shiftx
setundef -zero

# this proof's assertions, the old-head rule and the slot-proof invariants
select -set keep c:*f_slot_step c:*f_slot_inv_* %u c:*f_old_due %u
select -assert-count 9 @keep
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
