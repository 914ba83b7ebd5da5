-Irtl/common
rtl/pkg/qph_pkg.sv
rtl/common/qph_ram_1p.sv
rtl/macro/fakeram7_128x64.sv
rtl/macro/fakeram7_256x32.sv
rtl/rx/qph_msd1_l2buf.sv
rtl/rx/qph_msd1.sv
dv/tb/msd1/tb_msd1.sv
dv/tb/msd1/msd1_ref.c
