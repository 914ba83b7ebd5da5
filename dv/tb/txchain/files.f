--timescale 1ps/1fs
-Irtl/common
-f rtl/qph_gmii_top.f
-f dv/model/files.f
dv/tb/txchain/tb_txchain_bench.sv
dv/tb/txchain/tb_txchain.sv
