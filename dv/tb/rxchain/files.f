--timescale 1ps/1fs
-Irtl/common
-f rtl/qph_gmii_top.f
-f dv/model/files.f
dv/tb/rxchain/tb_rxchain_bench.sv
dv/tb/rxchain/tb_rxchain.sv
