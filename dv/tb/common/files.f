--timescale 1ps/1ps
-Wno-ZERODLY
+define+QPH_SIM_CDC_JITTER=2500
-Irtl/common
rtl/pkg/qph_pkg.sv
rtl/common/qph_sync.sv
rtl/common/qph_reset_sync.sv
rtl/common/qph_cdc_link.sv
rtl/common/qph_cdc_handshake.sv
rtl/common/qph_async_fifo.sv
rtl/common/qph_ram_1p.sv
rtl/common/qph_ram_1r1w.sv
dv/formal/qph_cdc_handshake_sva.sv
dv/formal/qph_async_fifo_sva.sv
// Behavioural models of the memory macros, left out of synthesis
rtl/macro/fakeram7_128x64.sv
rtl/macro/fakeram7_256x32.sv
rtl/macro/fakeregfile_64x64.sv
rtl/macro/fakeregfile_128x64.sv
dv/tb/common/tb_common_pkg.sv
dv/tb/common/tb_fifo_env.sv
dv/tb/common/tb_hs_env.sv
dv/tb/common/tb_rsync_env.sv
dv/tb/common/tb_sync_env.sv
dv/tb/common/tb_ram_env.sv
dv/tb/common/tb_common.sv
