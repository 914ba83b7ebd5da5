// Variant A: GMII client port
rtl/pkg/qph_pkg.sv
rtl/rx/qph_eq_pkg.sv
rtl/rx/qph_msd2_pkg.sv
rtl/rx/qph_bch_dec_pkg.sv
rtl/tx/qph_pcs_tx_pkg.sv
rtl/mgmt/qph_regs_pkg.sv
rtl/mgmt/qph_mgmt_pkg.sv
rtl/mgmt/qph_stats_pkg.sv
rtl/rx/qph_acq_pkg.sv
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
rtl/tx/qph_bch_enc.sv
rtl/tx/qph_mlcc_enc.sv
rtl/tx/qph_thp.sv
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
rtl/rx/qph_msd1_l2buf.sv
rtl/rx/qph_msd1.sv
rtl/rx/qph_msd2_detect.sv
rtl/rx/qph_msd2_align.sv
rtl/rx/qph_msd2_dec65.sv
rtl/rx/qph_msd2_client.sv
rtl/rx/qph_msd2.sv
rtl/rx/qph_bch_syndrome.sv
rtl/rx/qph_bch_bm.sv
rtl/rx/qph_bch_chien.sv
rtl/rx/qph_bch_dec.sv
rtl/tx/qph_pcs_tx_writer.sv
rtl/tx/qph_pcs_tx_adapter.sv
rtl/tx/qph_pcs_tx_enc.sv
rtl/tx/qph_pcs_tx_gearbox.sv
rtl/tx/qph_pcs_tx.sv
rtl/tx/qph_prbs_gen.sv
rtl/tx/qph_pilot_gen.sv
rtl/tx/qph_hdr_builder.sv
rtl/tx/qph_tx_framer.sv
rtl/rx/qph_hdr_bch_dec.sv
rtl/rx/qph_hdr_receiver.sv
rtl/rx/qph_link_fsm.sv
rtl/rx/qph_link.sv
rtl/rx/qph_prbs_check.sv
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
rtl/rx/qph_acq_corr.sv
rtl/rx/qph_acq_phase.sv
rtl/rx/qph_acq_tag.sv
rtl/rx/qph_acq_agc.sv
rtl/rx/qph_acq.sv
rtl/rx/qph_timing_ted.sv
rtl/rx/qph_timing_dd.sv
rtl/rx/qph_timing.sv
rtl/top/qph_core.sv
rtl/top/qph_gmii_top.sv
