dv/coverage/qph_cover.sv
