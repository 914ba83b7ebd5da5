--timescale 1ps/1fs
-Irtl/common
-Idv/tb/top
-f dv/model/files.f
dv/tb/common_bfm/qph_frame_pkg.sv
dv/tb/common_bfm/qph_mdio_bfm.sv
dv/tb/common_bfm/qph_gmii_bfm.sv
dv/tb/common_bfm/qph_axis_bfm.sv
dv/tb/top/tb_top_pkg.sv
dv/tb/top/tb_top.sv
dv/tb/top/tb_top_pair.sv
