--timescale 1ps/1fs
-Irtl/common
-Idv/tb/axis
-f rtl/qph_axis_top.f
dv/tb/axis/tb_axis_pkg.sv
dv/tb/axis/tb_axis_top_check.sv
dv/tb/axis/tb_axis.sv
