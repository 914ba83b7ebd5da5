#!/usr/bin/env python3
"""Write the block vectors that drive tb_framer.

Each scenario is a run of transmit blocks. For every block the file gives the
framer inputs, the THP commit that the testbench makes during the block, the
expected switch status, and the 1,792 header symbols that the block must carry.
The header is built here from the specification (field layout, CRC-16, the
BCH(127, 113) code with its overall parity bit, and the header scrambler), with
galois for the code, so it shares nothing with the RTL.

One line per block, all values hexadecimal:

    rst state mode pilot_amp hdr_amp offer_valid offer_set link_quality
    fallback_req rx_up commit commit_at_start commit_set commit_len clear
    restart_set exp_tx_set exp_switch exp_countdown exp_pending exp_refused
    offer_taps header

rst asks for a framer reset late in the previous block. commit_at_start moves
the commit from the middle of the block to its first cycle. restart_set is
the live set that management offers during the block. It is the set in use
before a reset, or any set at block 0, and a random value elsewhere, which the
framer must ignore. exp_pending and
exp_refused are the status at the end of the block. offer_taps holds tap b1 in
its low 14 bits. header has the first symbol of PHS0 in its most significant
bit, and a 1 bit is sent as the negative level.

Run it from the repository root to rewrite the files:

    python3 dv/tb/framer/gen_header.py
"""

import pathlib
import random

import galois
import numpy as np

NUM_PHS = 14
INFO_BITS = 113
MSG_BITS = NUM_PHS * INFO_BITS
CRC_LSB = MSG_BITS - 16
TAP_BITS = 14
NUM_TAPS = 16

GF = galois.GF(2**7, irreducible_poly="x^7+x^3+1")
BCH = galois.BCH(127, 113, extension_field=GF)
assert int(BCH.generator_poly) == 0x4377

HERE = pathlib.Path(__file__).resolve().parent
OUT = HERE.parent.parent / "tests" / "cases" / "framer"


def lfsr_bits(seed, length, tap, count):
    """Fibonacci register of 1 + x^tap + x^length, seed MSB in r[0]."""
    reg = [(seed >> (length - 1 - i)) & 1 for i in range(length)]
    out = []
    for _ in range(count):
        out.append(reg[0])
        reg = [reg[tap - 1] ^ reg[length - 1]] + reg[:-1]
    return out


def phase_step(cw_per_sb):
    return (28 * cw_per_sb * 3150) % 65


def put_field(bits, lsb, width, value):
    for i in range(width):
        bits[lsb + i] = (value >> i) & 1


def crc16(bits):
    reg = 0xFFFF
    for b in bits:
        feedback = b ^ (reg >> 15)
        reg = (reg << 1) & 0xFFFF
        if feedback:
            reg ^= 0x1021
    return reg


def build_message(fields):
    bits = [0] * MSG_BITS
    put_field(bits, 0, 3, fields["state"])
    put_field(bits, 3, 16, fields["blk_count"])
    put_field(bits, 19, 7, fields["phase65"])
    put_field(bits, 26, 4, fields["tx_set"])
    put_field(bits, 30, 4, fields["next_set"])
    put_field(bits, 34, 4, fields["countdown"])
    put_field(bits, 38, 4, fields["offer_set"])
    for t, tap in enumerate(fields["offer_taps"]):
        put_field(bits, 42 + TAP_BITS * t, TAP_BITS, tap)
    put_field(bits, 266, 8, fields["link_quality"])
    bits[274] = fields["offer_valid"]
    bits[275] = fields["fallback_req"]
    bits[276] = fields["rx_up"]
    crc = crc16(bits[:CRC_LSB])
    for i in range(16):
        bits[CRC_LSB + i] = (crc >> (15 - i)) & 1
    assert crc16(bits) == 0
    return bits


def header_symbols(message):
    code = []
    for k in range(NUM_PHS):
        info = galois.GF2(np.array(message[INFO_BITS * k:INFO_BITS * (k + 1)], dtype=int))
        word = BCH.encode(info)
        assert not BCH.detect(word)
        word = [int(x) for x in word]
        code += word + [sum(word) % 2]
    scrambler = lfsr_bits(0x51C3A7, 23, 18, len(code))
    return [c ^ s for c, s in zip(code, scrambler)]


class FramerModel:
    """Block counter, phase and THP switch countdown as the specification states them."""

    def __init__(self, cw_per_sb):
        self.step = phase_step(cw_per_sb)
        self.reset(0)

    def reset(self, restart_set):
        self.block = 0
        self.armed = None
        self.countdown = 0
        self.next_set = restart_set
        self.tx_set = restart_set
        self.refused = 0
        self.first = True

    def start_block(self):
        switch = 0
        if self.first:
            # The first block after a reset switches to the restart set
            self.first = False
            switch = 1
        elif self.countdown == 1:
            self.countdown = 0
            self.tx_set = self.next_set
            switch = 1
        elif self.countdown > 1:
            self.countdown -= 1
        elif self.armed is not None:
            self.next_set, self.countdown = self.armed
            self.armed = None
        fields = {
            "blk_count": self.block & 0xFFFF,
            "phase65": ((self.block + 1) * self.step) % 65,
            "tx_set": self.tx_set,
            "next_set": self.next_set,
            "countdown": self.countdown,
        }
        self.block += 1
        return fields, switch

    def commit(self, new_set, length):
        if self.armed is not None or self.countdown != 0:
            self.refused = 1
        else:
            self.armed = (new_set, max(length, 1))

    def pending(self):
        return int(self.armed is not None or self.countdown != 0)


def random_inputs(rng, state=None):
    return {
        "rst": 0,
        "state": state if state is not None else rng.choice([1, 2, 3]),
        "mode": 0,
        "pilot_amp": 144,
        "hdr_amp": 144,
        "offer_valid": rng.randrange(2),
        "offer_set": rng.randrange(16),
        "link_quality": rng.randrange(256),
        "fallback_req": rng.randrange(2),
        "rx_up": rng.randrange(2),
        "offer_taps": [rng.randrange(1 << TAP_BITS) for _ in range(NUM_TAPS)],
        "commit": 0,
        "commit_at_start": 0,
        "commit_set": 0,
        "commit_len": 0,
        "clear": 0,
    }


def render(blocks, cw_per_sb):
    model = FramerModel(cw_per_sb)
    restart_rng = random.Random(len(blocks) * 16 + cw_per_sb)
    lines = []
    for index, inputs in enumerate(blocks):
        restart_set = restart_rng.randrange(16)
        if index == 0:
            restart_set = restart_rng.randrange(1, 16)
        elif inputs["rst"]:
            restart_set = model.tx_set
        if index == 0 or inputs["rst"]:
            model.reset(restart_set)
        fields, switch = model.start_block()
        fields.update({k: inputs[k] for k in ("state", "offer_set", "offer_taps",
                                              "link_quality", "offer_valid",
                                              "fallback_req", "rx_up")})
        header = header_symbols(build_message(fields))
        if inputs["commit"]:
            model.commit(inputs["commit_set"], inputs["commit_len"])
        if inputs["clear"]:
            model.refused = 0
        taps = sum(t << (TAP_BITS * i) for i, t in enumerate(inputs["offer_taps"]))
        header_value = int("".join(map(str, header)), 2)
        columns = [inputs[k] for k in ("rst", "state", "mode", "pilot_amp", "hdr_amp",
                                       "offer_valid", "offer_set", "link_quality",
                                       "fallback_req", "rx_up", "commit", "commit_at_start",
                                       "commit_set", "commit_len", "clear")]
        columns += [restart_set, fields["tx_set"], switch, fields["countdown"], model.pending(),
                    model.refused]
        text = " ".join(f"{c:x}" for c in columns)
        lines.append(f"{text} {taps:056x} {header_value:0448x}")
    return "\n".join(lines) + "\n"


def scenario_header(rng):
    blocks = []
    for b in range(10):
        inputs = random_inputs(rng)
        blocks.append(inputs)
    blocks[0]["offer_taps"] = [0] * NUM_TAPS
    blocks[0].update(link_quality=0, rx_up=0)
    blocks[1]["offer_taps"] = [(1 << TAP_BITS) - 1] * NUM_TAPS
    blocks[1].update(offer_valid=1, fallback_req=1, rx_up=1, offer_set=15, link_quality=255)
    blocks[2]["state"] = 0
    blocks[3].update(pilot_amp=300, hdr_amp=511)
    blocks[4].update(pilot_amp=256, hdr_amp=255)
    blocks[5].update(pilot_amp=0, hdr_amp=1)
    blocks[6]["rst"] = 1
    blocks[7].update(hdr_amp=257)
    return blocks


def scenario_countdown(rng):
    blocks = [random_inputs(rng, state=3) for _ in range(16)]
    blocks[0].update(commit=1, commit_at_start=1, commit_set=5, commit_len=3)
    blocks[1].update(commit=1, commit_set=9, commit_len=2)
    blocks[3].update(commit=1, commit_set=2, commit_len=1)
    blocks[4].update(commit=1, commit_set=7, commit_len=2)
    blocks[5].update(clear=1)
    blocks[6].update(commit=1, commit_set=12, commit_len=3)
    blocks[7].update(commit=1, commit_at_start=1, commit_set=13, commit_len=0)
    blocks[8].update(commit=1, commit_set=3, commit_len=15)
    blocks[10]["rst"] = 1
    blocks[10].update(commit=1, commit_at_start=1, commit_set=6, commit_len=2)
    blocks[12].update(commit=1, commit_set=11, commit_len=4)
    blocks[13].update(commit=1, commit_set=1, commit_len=1)
    return blocks


def scenario_modes(rng):
    blocks = [random_inputs(rng) for _ in range(12)]
    plan = [(3, 0), (1, 2), (0, 2), (3, 3), (3, 3), (2, 0), (3, 4), (3, 1),
            (2, 2), (0, 0), (3, 3), (1, 0)]
    for inputs, (state, mode) in zip(blocks, plan):
        inputs.update(state=state, mode=mode)
    blocks[4]["pilot_amp"] = 400
    blocks[8]["rst"] = 1
    return blocks


def scenario_full(rng):
    blocks = [random_inputs(rng, state=3) for _ in range(3)]
    blocks[0].update(commit=1, commit_set=4, commit_len=1)
    return blocks


def main():
    scenarios = [
        ("header_cw1.txt", scenario_header, 1, 11),
        ("countdown_cw1.txt", scenario_countdown, 1, 12),
        ("modes_cw1.txt", scenario_modes, 1, 13),
        ("full_cw8.txt", scenario_full, 8, 14),
    ]
    for name, build, cw_per_sb, seed in scenarios:
        rng = random.Random(seed)
        text = render(build(rng), cw_per_sb)
        OUT.mkdir(parents=True, exist_ok=True)
        (OUT / name).write_text("# Generated by dv/tb/framer/gen_header.py, do not edit\n" + text)
        print(f"wrote {name}: {len(text.splitlines())} blocks")


if __name__ == "__main__":
    main()
