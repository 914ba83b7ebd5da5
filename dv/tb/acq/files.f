-Irtl/common
rtl/pkg/qph_pkg.sv
rtl/rx/qph_acq_pkg.sv
rtl/rx/qph_acq_corr.sv
rtl/rx/qph_acq_phase.sv
rtl/rx/qph_acq_tag.sv
rtl/rx/qph_acq_agc.sv
rtl/rx/qph_acq.sv
rtl/rx/qph_timing_ted.sv
rtl/rx/qph_timing_dd.sv
rtl/rx/qph_timing.sv
dv/model/qph_model_dpi.sv
dv/channel/qph_channel_dpi.sv
dv/tb/acq/tb_acq_pkg.sv
dv/tb/acq/tb_acq_bench.sv
dv/tb/acq/tb_acq.sv
dv/model/qph_util.c
dv/model/qph_coef.c
dv/model/qph_bch.c
dv/model/qph_header.c
dv/model/qph_mlcc.c
dv/model/qph_pcs.c
dv/model/qph_thp.c
dv/model/qph_tx.c
dv/model/qph_rx.c
dv/model/qph_timing.c
dv/model/qph_acq.c
dv/model/qph_eq_adapt.c
dv/model/qph_dpi.c
dv/channel/qph_channel.c
dv/channel/qph_channel_dpi.c
