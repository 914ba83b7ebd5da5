--timescale 1ps/1fs
-Irtl/common
-Idv/tb/top
+define+QPH_VARIANT_B
-f rtl/qph_axis_top.f
dv/model/qph_model_dpi.sv
dv/channel/qph_channel_dpi.sv
dv/tb/common_bfm/qph_mdio_bfm.sv
dv/tb/common_bfm/qph_frame_pkg.sv
dv/tb/common_bfm/qph_axis_bfm.sv
dv/tb/top/tb_top_pkg.sv
dv/tb/top/tb_top_pair.sv
dv/tb/top/tb_top.sv
dv/model/qph_util.c
dv/model/qph_bch.c
dv/model/qph_header.c
dv/model/qph_mlcc.c
dv/model/qph_pcs.c
dv/model/qph_thp.c
dv/model/qph_tx.c
dv/model/qph_rx.c
dv/model/qph_coef.c
dv/model/qph_eq_adapt.c
dv/model/qph_timing.c
dv/model/qph_acq.c
dv/model/qph_dpi.c
dv/channel/qph_channel.c
dv/channel/qph_channel_dpi.c
