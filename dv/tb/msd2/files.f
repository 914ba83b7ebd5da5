--timescale 1ps/1fs
+define+QPH_SIM_CDC_JITTER=1000
-Irtl/common
rtl/pkg/qph_pkg.sv
rtl/common/qph_sync.sv
rtl/common/qph_cdc_link.sv
rtl/common/qph_async_fifo.sv
rtl/rx/qph_msd2_pkg.sv
rtl/rx/qph_msd2_detect.sv
rtl/rx/qph_msd2_align.sv
rtl/rx/qph_msd2_dec65.sv
rtl/rx/qph_msd2_client.sv
rtl/rx/qph_msd2.sv
-f dv/model/files.f
dv/formal/qph_async_fifo_sva.sv
dv/formal/qph_msd2_client_sva.sv
dv/tb/msd2/tb_msd2_pkg.sv
dv/tb/msd2/tb_msd2.sv
