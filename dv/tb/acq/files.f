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
-f dv/model/files.f
dv/tb/acq/tb_acq_pkg.sv
dv/tb/acq/tb_acq_bench.sv
dv/tb/acq/tb_acq.sv
