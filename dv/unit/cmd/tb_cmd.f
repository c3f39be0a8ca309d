// =============================================================================
// tb_cmd.f : command decoder testbench sources
// =============================================================================
+incdir+rtl

// design
rtl/lroc_cmd.v

// checkers
dv/checkers/lroc_cmd_chk.sv

// testbench
+incdir+dv/unit/cmd
dv/unit/cmd/lroc_cmd_model.sv
dv/unit/cmd/tb_cmd.sv
