rtl/pkg/qph_pkg.sv
rtl/tx/qph_bch_enc.sv
rtl/tx/qph_mlcc_enc.sv
dv/tb/mlcc_enc/tb_mlcc_enc.sv
