rtl/pkg/qph_pkg.sv
rtl/rx/qph_bch_dec_pkg.sv
rtl/common/qph_ram_1p.sv
rtl/macro/fakeram7_128x64.sv
rtl/macro/fakeram7_256x32.sv
rtl/rx/qph_bch_syndrome.sv
rtl/rx/qph_bch_bm.sv
rtl/rx/qph_bch_chien.sv
rtl/rx/qph_bch_dec.sv
dv/formal/qph_bch_dec_sva.sv
dv/tb/bch_dec/tb_bch_dec.sv
