--timescale 1ps/1fs
-Irtl/common
rtl/pkg/qph_pkg.sv
rtl/common/qph_sync.sv
rtl/common/qph_cdc_link.sv
rtl/common/qph_async_fifo.sv
rtl/tx/qph_pcs_tx_pkg.sv
rtl/tx/qph_pcs_tx_writer.sv
rtl/tx/qph_pcs_tx_adapter.sv
rtl/tx/qph_pcs_tx_enc.sv
rtl/tx/qph_pcs_tx_gearbox.sv
rtl/tx/qph_pcs_tx.sv
dv/tb/pcs_tx/tb_pcs_tx_pkg.sv
dv/tb/pcs_tx/tb_pcs_tx.sv
