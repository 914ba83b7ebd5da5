rtl/pkg/qph_pkg.sv
rtl/rx/qph_bch_dec_pkg.sv
rtl/tx/qph_pilot_gen.sv
rtl/tx/qph_hdr_builder.sv
rtl/tx/qph_tx_framer.sv
rtl/rx/qph_hdr_bch_dec.sv
rtl/rx/qph_hdr_receiver.sv
rtl/rx/qph_link_fsm.sv
rtl/rx/qph_link.sv
dv/formal/qph_link_fsm_sva.sv
-Idv/tb/link
dv/tb/link/tb_link.sv
