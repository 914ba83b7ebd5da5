# Quince-PHY

Quince-PHY is a full-duplex 1 Gb/s transceiver DSP and PCS for plastic optical
fiber, written as synthesizable SystemVerilog. It sends PAM16 at 325 MBd with a
two-level coset code (a shortened BCH code with t = 28 on level 1),
Tomlinson-Harashima precoding, and pilot-aided timing recovery and
equalization. The client side is GMII at 125 MHz. The line follows the
reference document *1000BASE-RH PHY system simulations* but is a link of its
own and claims no interoperability with 1000BASE-RH.

```
            clk_client                 clk_tx (325 MHz)
 GMII tx --> qph_pcs_tx --> qph_mlcc_enc --> qph_thp --> qph_tx_framer --> DAC
             (client FIFO,   (BCH, 16-QAM,    (scrambler,  (S1, S2, header,
              64B/65B,        8-QAM, PAM16)    THP, scale)  test patterns)
              scrambler)
                                                   qph_mgmt (MDIO, registers)

            clk_rx (325 MHz from the PLL)
 ADC --> qph_acq --> qph_eq --> qph_msd1 --> qph_bch_dec --> qph_msd2 --> GMII rx
         (AGC, S1,   (FFE,      (16-QAM,     (syndromes,     (8-QAM, merge,
          tag)        feedback)  buffer)      BM, Chien)      64B/65B, buffer)
           |            |
      qph_timing     qph_link (header receiver, startup, partner countdown)
      (PLL word)
```

## Features

- Transmit block of 225,792 symbols with S1, 13 S2 pilots and 14 header
  sub-blocks, 224 codewords of 3,150 payload bits, exactly 1 Gb/s after 64B/65B.
- Level-1 BCH(1976, 1668, t = 28) over GF(2^11) with a pipelined decoder
  (syndromes, inversionless Berlekamp-Massey, four-position Chien search).
- THP with 16 taps, only the first tap in the one-cycle loop, tap sets switched
  at a block announced in the header.
- Client FIFO and elastic buffer with idle insertion and deletion for clocks up
  to 200 ppm apart.
- Clause 22 MDIO register file with coefficient shadows, counters and a C
  register header.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | design, one module per file, with file lists |
| `dv/` | testbenches, C reference model, C channel model, test runner |
| `doc/` | specification, interface, unit guides, verification plan, known issues |
| `sw/` | C register header and its generator |
| `syn/` | synthesis and layout configuration |

## Running

```
make lint elab test
```

`make test` builds one Verilator model per testbench and runs every case in
`dv/tb/*/cases.txt` in parallel. It prints one line per case and ends with a
line `N passed, N failed`. Known failures are listed in
`dv/known_failures.txt` and in `doc/known_issues.rst`. `bash .ci/run` installs
the Python packages it needs (galois) and runs the three targets.
