// Every module of the design, for unit lint and elaboration
rtl/pkg/qph_pkg.sv
rtl/rx/qph_acq_pkg.sv
// unit: qph_mlcc_enc
rtl/tx/qph_bch_enc.sv
rtl/tx/qph_mlcc_enc.sv
// unit: qph_thp
rtl/tx/qph_thp.sv
// unit: qph_eq
rtl/rx/qph_eq_pkg.sv
rtl/rx/qph_eq_coef.sv
rtl/rx/qph_eq_ffe.sv
rtl/rx/qph_eq_fbf.sv
rtl/rx/qph_eq_pilot.sv
rtl/rx/qph_eq_bank.sv
rtl/rx/qph_eq_lms.sv
rtl/rx/qph_eq_presence.sv
rtl/rx/qph_eq_train.sv
rtl/rx/qph_eq_est.sv
rtl/rx/qph_eq.sv
rtl/common/qph_sync.sv
rtl/common/qph_reset_sync.sv
rtl/common/qph_cdc_link.sv
rtl/common/qph_cdc_handshake.sv
rtl/common/qph_async_fifo.sv
rtl/common/qph_ram_1p.sv
rtl/common/qph_ram_1r1w.sv
// Behavioural models of the memory macros, left out of synthesis
rtl/macro/fakeram7_128x64.sv
rtl/macro/fakeram7_256x32.sv
rtl/macro/fakeregfile_64x64.sv
rtl/macro/fakeregfile_128x64.sv
// unit: qph_sync
// unit: qph_reset_sync
// unit: qph_cdc_link
// unit: qph_cdc_handshake
// unit: qph_async_fifo
// unit: qph_ram_1p
// unit: qph_ram_1r1w
// unit: qph_msd1
rtl/rx/qph_msd1_l2buf.sv
rtl/rx/qph_msd1.sv
// unit: qph_msd2
rtl/rx/qph_msd2_pkg.sv
rtl/rx/qph_msd2_detect.sv
rtl/rx/qph_msd2_align.sv
rtl/rx/qph_msd2_dec65.sv
rtl/rx/qph_msd2_client.sv
rtl/rx/qph_msd2.sv
// unit: qph_bch_dec
rtl/rx/qph_bch_dec_pkg.sv
rtl/rx/qph_bch_syndrome.sv
rtl/rx/qph_bch_bm.sv
rtl/rx/qph_bch_chien.sv
rtl/rx/qph_bch_dec.sv
// unit: qph_pcs_tx
rtl/tx/qph_pcs_tx_pkg.sv
rtl/tx/qph_pcs_tx_writer.sv
rtl/tx/qph_pcs_tx_adapter.sv
rtl/tx/qph_pcs_tx_enc.sv
rtl/tx/qph_pcs_tx_gearbox.sv
rtl/tx/qph_pcs_tx.sv
// unit: qph_tx_framer
rtl/tx/qph_pilot_gen.sv
rtl/tx/qph_hdr_builder.sv
rtl/tx/qph_tx_framer.sv
// unit: qph_link
rtl/rx/qph_hdr_bch_dec.sv
rtl/rx/qph_hdr_receiver.sv
rtl/rx/qph_link_fsm.sv
rtl/rx/qph_link.sv
// unit: qph_mgmt
rtl/mgmt/qph_regs_pkg.sv
rtl/mgmt/qph_mgmt_pkg.sv
rtl/mgmt/qph_stats_pkg.sv
rtl/mgmt/qph_mgmt_counter.sv
rtl/mgmt/qph_mdio_slave.sv
rtl/mgmt/qph_regfile.sv
rtl/mgmt/qph_mgmt_coef.sv
rtl/mgmt/qph_mgmt_eq_cfg.sv
rtl/mgmt/qph_mgmt_eq_adapt.sv
rtl/mgmt/qph_stats_client.sv
rtl/mgmt/qph_stats_rx.sv
rtl/mgmt/qph_mgmt_stats.sv
rtl/mgmt/qph_mgmt_timing.sv
rtl/mgmt/qph_mgmt.sv
// unit: qph_prbs_gen
// unit: qph_prbs_check
rtl/tx/qph_prbs_gen.sv
rtl/rx/qph_prbs_check.sv
// unit: qph_stats_rx
// unit: qph_stats_client
// unit: qph_mgmt_stats
// unit: qph_acq
rtl/rx/qph_acq_corr.sv
rtl/rx/qph_acq_phase.sv
rtl/rx/qph_acq_tag.sv
rtl/rx/qph_acq_agc.sv
rtl/rx/qph_acq.sv
// unit: qph_timing
rtl/rx/qph_timing_ted.sv
rtl/rx/qph_timing_dd.sv
rtl/rx/qph_timing.sv
// unit: qph_axis_tx_adapter
// unit: qph_axis_rx_adapter
rtl/top/qph_axis_pkg.sv
rtl/top/qph_axis_tx_adapter.sv
rtl/top/qph_axis_rx_adapter.sv
