rtl/pkg/qph_pkg.sv
rtl/tx/qph_thp.sv
dv/tb/thp/tb_thp.sv
dv/tb/thp/thp_ref.c
