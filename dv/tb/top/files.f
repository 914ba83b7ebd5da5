-f rtl/qph_gmii_top.f
-f dv/tb/top/bench.f
