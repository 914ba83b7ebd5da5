// top: tb_top_axis
+define+QPH_TB_FULL
-f dv/tb/top_axis/files.f
