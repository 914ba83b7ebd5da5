// top: tb_top
+define+QPH_TB_FULL
-f dv/tb/top_axis/files.f
