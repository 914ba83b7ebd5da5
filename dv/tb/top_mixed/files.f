// top: tb_top
+define+QPH_VARIANT_MIXED
-f rtl/qph_axis_top.f
rtl/top/qph_gmii_top.sv
-f dv/tb/top/bench.f
