rtl/pkg/qph_pkg.sv
-f dv/model/files.f
dv/tb/model/tb_model.sv
