-Irtl/common
rtl/pkg/qph_pkg.sv
rtl/rx/qph_acq_pkg.sv
rtl/rx/qph_eq_pkg.sv
rtl/rx/qph_eq_coef.sv
rtl/rx/qph_eq_ffe.sv
rtl/rx/qph_eq_fbf.sv
rtl/rx/qph_eq_pilot.sv
rtl/rx/qph_eq_bank.sv
rtl/rx/qph_eq_lms.sv
rtl/rx/qph_eq_train.sv
rtl/rx/qph_eq_est.sv
rtl/rx/qph_eq.sv
dv/model/qph_model_dpi.sv
dv/channel/qph_channel_dpi.sv
dv/tb/eq/tb_eq.sv
dv/tb/eq/eq_ref.c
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
