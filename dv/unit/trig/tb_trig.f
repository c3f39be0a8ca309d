// =============================================================================
// tb_trig.f : trigger table testbench sources
// =============================================================================
+incdir+rtl

// design
rtl/lib/lroc_ram.v
rtl/lib/lroc_fifo.v
rtl/lroc_trig_queue.v
rtl/lroc_trig_timeout.v
rtl/lroc_trig_window.v
rtl/lroc_trig_drain.v
rtl/lroc_trig.v

// checkers
dv/checkers/lroc_trig_chk.sv

// testbench
+incdir+dv/unit/trig
dv/unit/trig/lroc_trig_model.sv
dv/unit/trig/tb_trig.sv
