rtl/pkg/qph_pkg.sv
rtl/tx/qph_pilot_gen.sv
rtl/tx/qph_hdr_builder.sv
rtl/tx/qph_tx_framer.sv
dv/tb/framer/tb_framer_bench.sv
dv/tb/framer/tb_framer.sv
