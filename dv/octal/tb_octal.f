// =============================================================================
// tb_octal.f : eight-lane testbench sources
// =============================================================================
+incdir+dv/octal
dv/octal/tb_octal_if.sv
dv/octal/tb_octal_pkg.sv
dv/octal/tb_octal.sv
dv/octal/tb_octal_chan.c
