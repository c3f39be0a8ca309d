// =============================================================================
// tb_mon.f : monitoring testbench sources
// =============================================================================
+incdir+rtl

// design
rtl/lroc_mon_bunch.v
rtl/lroc_mon_stamp.v
rtl/lroc_mon_inj.v
rtl/lroc_mon_cnt.v
rtl/lroc_mon_svc.v
rtl/lroc_mon.v

// checkers
dv/checkers/lroc_mon_chk.sv

// testbench
dv/unit/mon/tb_mon.sv
