#!/usr/bin/env python3
"""Stimulus and expected handovers for the erf_hd_in unit test, from the reference model's syndrome."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "model"))

from erf_model import hd  # noqa: E402

BEAT_BITS = 256
LIMIT_RESET = 0x200
CAP_RESET = 20


def random_table(rng, z):
    """Four distinct layers per block column and any shift, so every rotator stage is used."""
    rows = []
    for _ in range(hd.COLUMNS):
        layers = rng.choice(16, size=4, replace=False)
        for layer in layers:
            rows.append((int(layer), int(rng.integers(0, z))))
    return np.array(rows, dtype=np.int64)


class Stream:
    def __init__(self, z, table, rng):
        self.z = z
        self.n = hd.COLUMNS * z
        self.beats_per_frame = self.n // BEAT_BITS
        self.checks = hd.check_rows(z, table)
        self.rng = rng
        self.beats = []
        self.hands = []
        self.writes = []
        self.dropped = 0
        self.length_pulses = 0
        self.tag = 0x100
        self.open = False

    def beat(self, flag, last, data, phase, gap=0, enable_gap=1, enable_beat=1, settings=(0, 0, 0), hold=0):
        tag = self.tag if flag else 0
        cap, erased, zero = settings
        self.beats.append((gap, enable_gap, enable_beat, phase, flag, last, tag, cap, erased, zero, hold,
                           hd.bits_to_int(data)))

    def stray(self, count, phase, gap=0):
        assert not self.open
        for _ in range(count):
            data = self.rng.integers(0, 2, BEAT_BITS, dtype=np.uint8)
            self.beat(0, int(self.rng.integers(0, 2)), data, phase, gap=gap)
            self.dropped += 1

    def packet(self, bits, count, tlast, phase, gap=0, settings=None, hold=0, enable_gap=1, disable_mid=False,
               merged_pulse=False):
        """count beats of bits (beats past N/256 are random filler), ending in TLAST when tlast is set."""
        z = self.z
        if settings is None:
            settings = (int(self.rng.integers(1, 32)), LIMIT_RESET, LIMIT_RESET)
        cap, erased_limit, zero_limit = settings
        self.tag = (self.tag * 5 + 0x3A7) & 0xFFFF
        received = np.zeros(self.n, dtype=np.uint8)
        for index in range(count):
            if index < self.beats_per_frame:
                data = bits[index * BEAT_BITS:(index + 1) * BEAT_BITS]
                received[index * BEAT_BITS:(index + 1) * BEAT_BITS] = data
                self.writes.append((index // 4, index % 4, hd.bits_to_int(data)))
            else:
                data = self.rng.integers(0, 2, BEAT_BITS, dtype=np.uint8)
                self.dropped += 1
            last = int(tlast and index == count - 1)
            enable_beat = 0 if (disable_mid and index > 0) else 1
            self.beat(int(index == 0), last, data, phase, gap=gap if index == 0 else 0,
                      enable_gap=enable_gap if index == 0 else 1, enable_beat=enable_beat,
                      settings=settings if index == 0 else (int(self.rng.integers(1, 32)), 0xFFFF, 0xFFFF),
                      hold=hold)
        length = int(not (tlast and count == self.beats_per_frame))
        ones = int(received.sum())
        erased = int(not length and self.n - ones < erased_limit)
        all_zero = int(not length and not erased and ones < zero_limit)
        syndrome = hd.syndrome(self.checks, received, z)
        self.hands.append((self.tag, min(count, 0xFFFF), length, erased, all_zero, cap, hd.bits_to_int(syndrome)))
        if length and not merged_pulse:
            self.length_pulses += 1
        self.open = not tlast

    def write(self, folder):
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, "beats.txt"), "w", encoding="utf-8") as handle:
            for (gap, enable_gap, enable_beat, phase, flag, last, tag, cap, erased, zero, hold, data) in self.beats:
                handle.write(f"{gap} {enable_gap} {enable_beat} {phase} {flag} {last} {tag:x} {cap} {erased:x} "
                             f"{zero:x} {hold} {data:064x}\n")
        syndrome_digits = 16 * self.z // 4
        with open(os.path.join(folder, "hands.txt"), "w", encoding="utf-8") as handle:
            for (tag, beats, length, erased, all_zero, cap, syndrome) in self.hands:
                handle.write(f"{tag:x} {beats:x} {length} {erased} {all_zero} {cap} {syndrome:0{syndrome_digits}x}\n")
        with open(os.path.join(folder, "writes.txt"), "w", encoding="utf-8") as handle:
            for (word, bank, data) in self.writes:
                handle.write(f"{word} {bank} {data:064x}\n")
        with open(os.path.join(folder, "counts.txt"), "w", encoding="utf-8") as handle:
            handle.write(f"{len(self.beats)} {len(self.hands)} {len(self.writes)} {self.dropped} "
                         f"{self.length_pulses}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--circ", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    z = args.circ
    rng = np.random.default_rng(args.seed)
    table = random_table(rng, z)
    n = hd.COLUMNS * z
    frame_beats = n // BEAT_BITS
    stream = Stream(z, table, rng)

    def noise(density):
        return (rng.random(n) < density).astype(np.uint8)

    # phase 0: the producer was mid-packet when reset ended, so its beats are dropped until a flagged one
    stream.stray(3, phase=0)

    # phase 1: back-to-back good packets with the wait role always free, which must flow with no idle cycle
    for density in (0.5, 0.01, 0.5, 0.99, 0.2, 0.5):
        stream.packet(noise(density), frame_beats, True, phase=1)

    # phase 2: limits at their edges, sampled at the first beat
    sparse = np.zeros(n, dtype=np.uint8)
    sparse[rng.choice(n, size=40, replace=False)] = 1
    stream.packet(sparse, frame_beats, True, phase=2, settings=(7, 0, 41), gap=3)
    stream.packet(sparse, frame_beats, True, phase=2, settings=(7, 0, 40), gap=0)
    dense = 1 - sparse
    stream.packet(dense, frame_beats, True, phase=2, settings=(31, 41, 0), gap=2, hold=30)
    stream.packet(dense, frame_beats, True, phase=2, settings=(1, 40, 0), gap=0, hold=5)
    stream.packet(noise(0.5), frame_beats, True, phase=2, settings=(3, 0xFFFF, 0), hold=0)

    # phase 3: short, long and unterminated packets, with a slow wait role
    stream.packet(noise(0.5), 5, True, phase=3, gap=1, hold=40)
    stream.packet(noise(0.5), frame_beats + 3, True, phase=3, hold=3)
    stream.stray(2, phase=3, gap=2)
    stream.packet(noise(0.5), 7, False, phase=3, hold=25)
    stream.packet(noise(0.5), frame_beats, False, phase=3, hold=0)
    stream.packet(noise(0.5), 1, True, phase=3, hold=0, merged_pulse=True)
    stream.packet(noise(0.5), 1, True, phase=3, hold=60)
    stream.packet(noise(0.5), 1, False, phase=3, hold=0)
    stream.packet(noise(0.5), frame_beats, True, phase=3, hold=2)

    # phase 4: disabled between packets, and disabled while a packet is open
    stream.packet(noise(0.5), frame_beats, True, phase=4, gap=20, enable_gap=0)
    stream.packet(noise(0.5), frame_beats, True, phase=4, disable_mid=True)
    stream.packet(noise(0.3), frame_beats, True, phase=4, gap=4, hold=12)

    # phase 5: random traffic
    for _ in range(10):
        kind = rng.integers(0, 6)
        count = frame_beats
        if kind == 1:
            count = int(rng.integers(1, frame_beats))
        elif kind == 2:
            count = frame_beats + int(rng.integers(1, 5))
        stream.packet(noise(0.5), count, True, phase=5, gap=int(rng.integers(0, 3)), hold=int(rng.integers(0, 50)))

    stream.write(args.out)
    with open(os.path.join(args.out, "table.hex"), "w", encoding="utf-8") as handle:
        for word in hd.table_words(table):
            handle.write(f"{int(word):03x}\n")


if __name__ == "__main__":
    main()
