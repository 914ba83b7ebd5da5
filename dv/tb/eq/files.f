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
rtl/rx/qph_eq_presence.sv
rtl/rx/qph_eq_train.sv
rtl/rx/qph_eq_est.sv
rtl/rx/qph_eq.sv
-f dv/model/files.f
dv/tb/eq/tb_eq.sv
dv/tb/eq/eq_ref.c
