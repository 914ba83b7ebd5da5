`verilator_config
// The package holds constants for every unit; a unit linted alone uses few of them
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/qph_pkg.sv"
// The package waiver above needs a pattern that also matches a relative path
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/qph_pkg.sv"
// Assertions sample the asynchronous reset in disable iff
lint_off -rule SYNCASYNCNET -file "*rtl/tx/qph_mlcc_enc.sv" -match "*rst_ni*"
lint_off -rule SYNCASYNCNET -file "*rtl/tx/qph_thp.sv" -match "*rst_ni*"
// Low bits of the THP loop sum only carry into the output slice
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx/qph_thp.sv" -match "*loop_sum*"
// Assertions in the header units disable on the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*rtl/tx/qph_tx_framer.sv" -match "*rst_ni*"
lint_off -rule SYNCASYNCNET -file "*rtl/rx/qph_link.sv" -match "*rst_ni*"
// Only the field bits of the header layout are sampled; reserved bits and the CRC are fixed zero
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx/qph_tx_framer.sv" -match "*hdr_fields*"
// Assertions in the PCS transmit units disable on the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*rtl/tx/qph_pcs_tx*.sv"
// Each PCS transmit unit uses only part of its shared package
lint_off -rule UNUSEDPARAM -file "*rtl/tx/qph_pcs_tx_pkg.sv"
// Assertions in the level-1 BCH decoder disable on the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*rtl/rx/qph_bch_*.sv" -match "*rst_ni*"
// Assertions in the equalizer and level-1 detector disable on the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*rtl/rx/qph_eq*.sv" -match "*rst_ni*"
lint_off -rule SYNCASYNCNET -file "*rtl/rx/qph_msd1*.sv" -match "*rst_ni*"
// Assertions in the CDC wrappers disable on the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*rtl/common/qph_cdc_*.sv" -match "*rst_*"
lint_off -rule SYNCASYNCNET -file "*rtl/common/qph_async_fifo.sv" -match "*rst_*"
// The header receiver reads only the small sub-block fields of the position tag
lint_off -rule UNUSEDSIGNAL -file "*rtl/rx/qph_hdr_receiver.sv" -match "*eq_tag_i*"
// Assertions in the level-2 detector and receive PCS disable on the asynchronous resets
lint_off -rule SYNCASYNCNET -file "*rtl/rx/qph_msd2*.sv" -match "*rst_*"
// The decoder package is compiled with every unit; the other units use none of it
lint_off -rule UNUSEDPARAM -file "*rtl/rx/qph_bch_dec_pkg.sv"
// The management unit takes only the configuration and fill types of the equalizer and level-2 packages
lint_off -rule UNUSEDPARAM -file "*rtl/rx/qph_eq_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/rx/qph_msd2_pkg.sv"
// Each management module uses only part of the generated address table
lint_off -rule UNUSEDPARAM -file "*rtl/mgmt/qph_regs_pkg.sv"
// Only the low bits of a running total are needed to find its increment
lint_off -rule UNUSEDSIGNAL -file "*rtl/mgmt/qph_stats_*.sv" -match "*count_i*"
// Assertions in the management unit disable on its asynchronous resets
lint_off -rule SYNCASYNCNET -file "*rtl/mgmt/qph_*.sv" -match "*rst_*"
lint_off -rule SYNCASYNCNET -file "*rtl/common/qph_reset_sync.sv" -match "*u_*_stats_rst.sync_q*"
// A receive or client counter block linted alone uses few of the management constants
lint_off -rule UNUSEDPARAM -file "*rtl/mgmt/qph_mgmt_pkg.sv"
// Assertions in the acquisition and timing units disable on the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*rtl/rx/qph_acq*.sv" -match "*rst_ni*"
lint_off -rule SYNCASYNCNET -file "*rtl/rx/qph_timing*.sv" -match "*rst_ni*"
// The acquisition package serves both units, and each uses only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/rx/qph_acq_pkg.sv"
// The timing detector reads only the small sub-block fields of the position tag
lint_off -rule UNUSEDSIGNAL -file "*rtl/rx/qph_timing_ted.sv" -match "*smp_tag_i*"
// The partner pilot detector reads only the kind and symbol of the position tag
lint_off -rule UNUSEDSIGNAL -file "*rtl/rx/qph_eq_presence.sv" -match "*smp_tag_i*"
// The decision-directed detector reads only the kind, sub-block and symbol of the tag, and
// only the whole part of an FFE output decides its symbol
lint_off -rule UNUSEDSIGNAL -file "*rtl/rx/qph_timing_dd.sv" -match "*ffe_tag_i*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rx/qph_timing_dd.sv" -match "*value*"
// Assertions in the AXI4-Stream adapters disable on the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*rtl/top/qph_axis_*.sv" -match "*rst_ni*"
// The adapter reset of the AXI4-Stream top also feeds those assertions
lint_off -rule SYNCASYNCNET -file "*rtl/common/qph_reset_sync.sv" -match "*qph_axis_top.u_rst_client.*"
// S1 events, the correlation peak and both detector outputs serve the acq unit testbench only
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/qph_core.sv" -match "*'s1_hit'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/qph_core.sv" -match "*'s1_miss'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/qph_core.sv" -match "*'s1_lost'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/qph_core.sv" -match "*'peak'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/qph_core.sv" -match "*'ted_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/qph_core.sv" -match "*'ted'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/qph_core.sv" -match "*'dd_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/qph_core.sv" -match "*'dd'*"
// qph_link acts on the header messages inside, and the core has no other reader for them
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/qph_core.sv" -match "*'hdr_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/qph_core.sv" -match "*'hdr_msg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/qph_core.sv" -match "*'hdr_fail'*"
// The DAC request and the live tap set of qph_thp serve the thp unit testbench only
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/qph_core.sv" -match "*'thp_req'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/qph_core.sv" -match "*'thp_taps_active'*"
// The PRBS checker takes the merged bits and their count, not the codeword flags of the chunk
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/qph_core.sv" -match "*'chunk'*"
// The state and offer crossings send by themselves whenever their word changes, so no
// sender waits on busy, and the framer reads the state as a level without its update flag
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/qph_core.sv" -match "*'src_busy_o'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/qph_core.sv" -match "*'dst_updated_o'*"
// The elastic buffer releases every word as it reads it, so its unreleased count is the fill
lint_off -rule PINCONNECTEMPTY -file "*rtl/rx/qph_msd2.sv" -match "*'wr_unreleased_o'*"
// Without the release pointer the FIFO ignores its release input
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/qph_async_fifo.sv" -match "*'rd_release_i'*"
// The synchronized reset also feeds the assertion macros of every unit
lint_off -rule SYNCASYNCNET -file "*rtl/common/qph_reset_sync.sv" -match "*sync_q*"
// Assertions in the startup machine disable on the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*rtl/rx/qph_link_fsm.sv" -match "*rst_ni*"
// The coefficient unit takes only the load fields of the startup machine's word; the framer takes the rest
lint_off -rule UNUSEDSIGNAL -file "*rtl/mgmt/qph_mgmt_coef.sv" -match "*link_tx_i*"
// Equalizer adaptation: the last update stage needs only the update fields of the control word
lint_off -rule UNUSEDSIGNAL -file "*rtl/rx/qph_eq_lms.sv" -match "*ctl4_q*"
// Equalizer adaptation: the step and estimate settings are read by the datapath, not the control
lint_off -rule UNUSEDSIGNAL -file "*rtl/rx/qph_eq_train.sv" -match "*cfg_i*"
// Equalizer estimate: only the kind, symbol and block start of the tag are needed
lint_off -rule UNUSEDSIGNAL -file "*rtl/rx/qph_eq_est.sv" -match "*tag_i*"
// The statistics package serves units in three domains; a unit linted alone uses few of its constants
lint_off -rule UNUSEDPARAM -file "*rtl/mgmt/qph_stats_pkg.sv"
// Assertions in the payload test and statistics units disable on the asynchronous resets
lint_off -rule SYNCASYNCNET -file "*rtl/tx/qph_prbs_gen.sv" -match "*rst_ni*"
lint_off -rule SYNCASYNCNET -file "*rtl/rx/qph_prbs_check.sv" -match "*rst_ni*"
lint_off -rule SYNCASYNCNET -file "*rtl/mgmt/qph_stats_*.sv" -match "*rst_*"
lint_off -rule SYNCASYNCNET -file "*rtl/mgmt/qph_mgmt_stats.sv" -match "*rst_*"
