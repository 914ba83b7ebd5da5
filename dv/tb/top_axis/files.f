// top: tb_top
+define+QPH_VARIANT_B
-f rtl/qph_axis_top.f
-f dv/tb/top/bench.f
