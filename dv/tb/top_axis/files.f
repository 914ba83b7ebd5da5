// top: tb_top
+define+QPH_VARIANT_B
-f rtl/qph_axis_top.f
-f dv/tb/top/bench.f
dv/tb/top_axis/tb_top_axis_hold.sv
