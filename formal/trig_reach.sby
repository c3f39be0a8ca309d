# =============================================================================
# trig_reach.sby : trigger table cases reached by the proofs
# =============================================================================
[options]
mode cover
depth 60

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D LROC_FORMAL_COVER -D LROC_TAG_W=2 -D LROC_TAGS=4 -D LROC_BUSY_SLOTS=3 -I rtl rtl/lib/lroc_fifo.v rtl/lib/lroc_ram.v rtl/lroc_trig.v rtl/lroc_trig_drain.v rtl/lroc_trig_queue.v rtl/lroc_trig_window.v rtl/lroc_trig_timeout.v dv/checkers/lroc_trig_chk.sv formal/lroc_trig_ftop.sv --top lroc_trig_ftop
prep -top lroc_trig_ftop

# Indexed part-selects give undefined bits past the end of a vector. No
# reachable index reads them, so they are tied to zero.
techmap t:$shiftx
setundef -zero

# the assertions are proved by the other proofs
chformal -assert -remove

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
