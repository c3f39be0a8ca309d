// =============================================================================
// tb_svc.f : service stream and lane 0 testbench sources
// =============================================================================
+incdir+rtl

// design
rtl/lib/lroc_ram.v
rtl/lib/lroc_fifo.v
rtl/lroc_mon_svc.v
rtl/lroc_lane.v

// checkers
dv/checkers/lroc_lane_chk.sv

// testbench
dv/unit/svc/tb_svc.sv
