// =============================================================================
// tb_netlist.f : top-level testbench around the synthesized netlist
// =============================================================================
// The netlist and the cell models are added on the command line. No checker
// is bound, since the units they bind into are flattened or renamed there.
--timescale 1ns/1ps
+incdir+rtl
+incdir+dv/tb
+define+LROC_TB_NETLIST
dv/models/fakeram7_2048x39.v
dv/tb/lroc_tb_pkg.sv
dv/tb/lroc_tb_deser.sv
dv/tb/lroc_tb.sv
