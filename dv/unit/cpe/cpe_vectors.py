#!/usr/bin/env python3
"""Stimulus and expected output for the bcr_cpe unit testbench, from the carrier phase rules."""

import argparse
import math
import os
from pathlib import Path

import numpy as np

SYM_W = 10
SQ_SHIFT, SQ_W, Z_SHIFT, Z_W = 8, 12, 7, 12
L_MIN, L_MAX = 4, 16
GROUP = 8
CENTER = 3
PA_W = 12
TRACK_W = 14
CPE_ITERS = 12
SLIP_LIMIT = 3 << (PA_W - 3)
SLIP_MAX = 255
LUT_IDX_W = 10
LUT_AMP = 2047
ROT_SHIFT = 11
AMPLITUDE = 128
START_SPACING = 3

ATAN = [round(math.atan(2.0 ** -i) / (2 * math.pi) * (1 << PA_W)) for i in range(CPE_ITERS)]
TURN = np.arange(1 << LUT_IDX_W) * 2 * np.pi / (1 << LUT_IDX_W)
COS = np.round(LUT_AMP * np.cos(TURN)).astype(np.int64)
SIN = np.round(LUT_AMP * np.sin(TURN)).astype(np.int64)


def sat(width, value):
    return np.clip(value, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def wrap(width, value):
    value %= 1 << width
    return value - (1 << width) if value >= 1 << (width - 1) else value


def fourth_power(re, im):
    u_re = sat(SQ_W, (re * re - im * im + (1 << (SQ_SHIFT - 1))) >> SQ_SHIFT)
    u_im = sat(SQ_W, (2 * re * im + (1 << (SQ_SHIFT - 1))) >> SQ_SHIFT)
    z_re = sat(Z_W, (u_re * u_re - u_im * u_im + (1 << (Z_SHIFT - 1))) >> Z_SHIFT)
    z_im = sat(Z_W, (2 * u_re * u_im + (1 << (Z_SHIFT - 1))) >> Z_SHIFT)
    return z_re, z_im


def angle(x, y):
    x, y = int(x), int(y)
    a = 0
    if x < 0:
        x, y, a = -x, -y, 1 << (PA_W - 1)
    for i in range(CPE_ITERS):
        if y < 0:
            x, y, a = x - (y >> i), y + (x >> i), a - ATAN[i]
        else:
            x, y, a = x + (y >> i), y - (x >> i), a + ATAN[i]
    return wrap(PA_W, a)


def derotate(re, im, track):
    index = ((track + 8) >> (TRACK_W - LUT_IDX_W)) % (1 << LUT_IDX_W)
    c, s = COS[index], SIN[index]
    out_re = sat(SYM_W, (re * c + im * s + (1 << (ROT_SHIFT - 1))) >> ROT_SHIFT)
    out_im = sat(SYM_W, (im * c - re * s + (1 << (ROT_SHIFT - 1))) >> ROT_SHIFT)
    return out_re, out_im


def correct(re, im, length, l_value):
    """One polarization of a burst: corrected symbols and suspected slips."""
    z_re, z_im = fourth_power(re, im)
    out_re = np.zeros_like(re)
    out_im = np.zeros_like(im)
    track = None
    previous = None
    slips = 0
    for k0 in range(0, length, GROUP):
        low = max(0, k0 + CENTER - l_value)
        high = min(length - 1, k0 + CENTER + l_value)
        theta4 = angle(-int(z_re[low:high + 1].sum()), -int(z_im[low:high + 1].sum()))
        if track is None:
            track = theta4 % (1 << TRACK_W)
        else:
            step = wrap(PA_W, theta4 - previous)
            if abs(step) > SLIP_LIMIT:
                slips += 1
            track = (track + step) % (1 << TRACK_W)
        previous = theta4
        end = min(k0 + GROUP, length)
        out_re[k0:end], out_im[k0:end] = derotate(re[k0:end], im[k0:end], track)
    return out_re, out_im, slips


class Burst:
    def __init__(self, rng, kind, lanes, length):
        self.kind = kind
        self.x = make_symbols(rng, kind, length)
        self.y = make_symbols(rng, kind, length)
        self.beats = -(-length // lanes)


def make_symbols(rng, kind, length):
    if kind == "zero":
        return np.zeros(length, np.int64), np.zeros(length, np.int64)
    if kind == "full":
        values = rng.integers(-(1 << (SYM_W - 1)), 1 << (SYM_W - 1), size=(2, length))
        corners = rng.random((2, length)) < 0.1
        values[corners] = rng.choice([-(1 << (SYM_W - 1)), (1 << (SYM_W - 1)) - 1], size=corners.sum())
        return values[0].astype(np.int64), values[1].astype(np.int64)
    bits = rng.integers(0, 4, size=length)
    symbols = AMPLITUDE * ((1 - 2 * (bits & 1)) + 1j * (1 - 2 * (bits >> 1)))
    phase = rng.uniform(0, 2 * np.pi) + np.zeros(length)
    sigma = 0.0
    if kind in ("noisy", "drift", "jump"):
        sigma = rng.uniform(8, 30)
    if kind == "drift":
        phase += 2 * np.pi * rng.uniform(-2e-4, 2e-4) * np.arange(length)
    if kind == "flip":
        # 45 degrees on every other group is half a fourth-power turn, so every group slips
        phase += np.deg2rad(45) * ((np.arange(length) // GROUP) % 2)
    if kind == "jump":
        sigma = rng.uniform(0, 6)
        for position in rng.integers(1, max(2, length), size=rng.integers(1, 4)):
            phase[position:] += np.deg2rad(rng.choice([-1, 1]) * rng.uniform(38, 44))
    received = symbols * np.exp(1j * phase)
    received += sigma * (rng.standard_normal(length) + 1j * rng.standard_normal(length))
    if kind == "lead":
        # the first groups see only zeros, so their window sum is exactly zero
        received[:rng.integers(CENTER + L_MAX + 1, 3 * GROUP + 1)] = 0
    limit = (1 << (SYM_W - 1))
    re = np.clip(np.round(received.real), -limit, limit - 1).astype(np.int64)
    im = np.clip(np.round(received.imag), -limit, limit - 1).astype(np.int64)
    return re, im


def pack(re, im, lanes):
    value = 0
    for lane in range(lanes - 1, -1, -1):
        value = (value << (2 * SYM_W)) | ((int(im[lane]) & 0x3FF) << SYM_W) | (int(re[lane]) & 0x3FF)
    return value


def beat_value(x, y, lanes):
    return (pack(*y, lanes) << (2 * SYM_W * lanes)) | pack(*x, lanes)


MIXES = {
    "static": ["static"],
    "noisy": ["noisy", "static"],
    "drift": ["drift", "noisy"],
    "edge": ["zero", "full", "static", "noisy"],
    "jump": ["jump"],
    "mixed": ["static", "noisy", "drift", "zero", "full", "jump"],
    "saturate": ["flip"],
    "lead": ["lead"],
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=64)
    parser.add_argument("--bursts", type=int, default=60)
    parser.add_argument("--mix", choices=sorted(MIXES), default="mixed")
    parser.add_argument("--l-values", default="4,8,16", help="comma list, or 'all'")
    parser.add_argument("--max-beats", type=int, default=10)
    parser.add_argument("--min-beats", type=int, default=1)
    parser.add_argument("--short", action="store_true", help="mostly one-beat bursts, back to back")
    parser.add_argument("--out", default=os.environ.get("BUILD", "."))
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    lanes = args.lanes
    l_values = list(range(L_MIN, L_MAX + 1)) if args.l_values == "all" else [int(v) for v in args.l_values.split(",")]
    lane_field_w = (lanes).bit_length()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    stim = [f"lanes {lanes}"]
    expect = [f"lanes {lanes}"]
    total_slips = 0
    saturated = False
    cycles = 0
    for _ in range(args.bursts):
        kind = rng.choice(MIXES[args.mix])
        beats = 1 if args.short and rng.random() < 0.7 else int(rng.integers(args.min_beats, args.max_beats + 1))
        length = (beats - 1) * lanes + int(rng.integers(1, lanes + 1))
        if rng.random() < 0.3:
            length = beats * lanes
        l_value = int(rng.choice(l_values))
        burst = Burst(rng, kind, lanes, length)

        # model
        slips = 0
        outputs = []
        for re, im in (burst.x, burst.y):
            out_re, out_im, count = correct(re, im, length, l_value)
            outputs.append((out_re, out_im))
            slips += count
        saturated = saturated or slips > SLIP_MAX
        slips = min(slips, SLIP_MAX)
        total_slips += slips

        for beat in range(burst.beats):
            first = int(beat == 0)
            last = int(beat == burst.beats - 1)
            lo = beat * lanes
            count = min(lanes, length - lo)
            lane_field = int(rng.integers(0, 1 << lane_field_w))
            if last:
                lane_field = count
                if count == lanes and rng.random() < 0.5:
                    lane_field = int(rng.choice([0, int(rng.integers(lanes + 1, 1 << lane_field_w))]))
            cpe_l = l_value if first else int(rng.integers(L_MIN, L_MAX + 1))
            fill = int(rng.integers(0, 1 << 62)) << 64 | int(rng.integers(0, 1 << 62))

            def beat_of(pair):
                re = np.zeros(lanes, np.int64)
                im = np.zeros(lanes, np.int64)
                re[:count] = pair[0][lo:lo + count]
                im[:count] = pair[1][lo:lo + count]
                # masked lanes carry junk at the input to show they are ignored
                if beat == burst.beats - 1 and count < lanes and burst.kind != "zero":
                    re[count:] = rng.integers(-512, 512, size=lanes - count)
                    im[count:] = rng.integers(-512, 512, size=lanes - count)
                return re, im

            data_in = beat_value(beat_of(burst.x), beat_of(burst.y), lanes)
            data_out_x = (np.pad(outputs[0][0][lo:lo + count], (0, lanes - count)),
                          np.pad(outputs[0][1][lo:lo + count], (0, lanes - count)))
            data_out_y = (np.pad(outputs[1][0][lo:lo + count], (0, lanes - count)),
                          np.pad(outputs[1][1][lo:lo + count], (0, lanes - count)))
            data_out = beat_value(data_out_x, data_out_y, lanes)
            stim.append(f"1 {cpe_l} {first} {last} {lane_field:x} {fill:x} {data_in:x}")
            expect.append(f"{slips if last else 0} {data_out:x}")
            cycles += 1

        gap = int(rng.integers(0, 4)) if rng.random() < 0.7 else int(rng.integers(4, 12))
        if args.short:
            gap = int(rng.integers(0, 3))
        gap = max(gap, START_SPACING - burst.beats)
        for _ in range(gap):
            junk = int(rng.integers(0, 1 << 62))
            stim.append(f"0 {int(rng.integers(L_MIN, L_MAX + 1))} {junk & 1} {junk >> 1 & 1} 0 {junk:x} {junk:x}")
            cycles += 1

    if args.mix == "jump":
        assert total_slips > 0, "the jump mix made no slips"
    if args.mix == "saturate":
        assert saturated, "no burst reached the saturated slip count"
    (out / "cpe_stim.txt").write_text("\n".join(stim) + "\n")
    (out / "cpe_expect.txt").write_text("\n".join(expect) + "\n")
    print(f"cpe vectors: {args.bursts} bursts, {len(expect) - 1} beats, {cycles} cycles, {total_slips} slips")


if __name__ == "__main__":
    main()
