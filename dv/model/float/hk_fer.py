#!/usr/bin/env python3
"""Frame error rates of the float model and the bit-exact model.

The code is the accuracy target's: QPSK with Gray labels, K = 1024, 8 states
(FB 1011, FF 1101), terminated, rate 1/3 (every non-null bit sent once, so
E = 3K + 12), CRC-24 with stop on CRC pass, at most 16 half-iterations.
Eb/N0 counts the K - F bits of a block as information bits."""

import argparse
import math
import os
import re
import subprocess
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import hk_float  # noqa: E402


def target_code():
    code = hk_float.Code(1024, nu=3, fb=0b1011, ff=0b1101, term=1, f1=31, f2=64, filler=0,
                         crc_len=24, crc_poly=0x864CFB, modulation=0, amp=512)
    code.labels = [0, 1, 3, 2] + list(range(4, 16))
    return code


def float_fer(ebn0, frames, seed, max_half, batch=500):
    code = target_code()
    rng = np.random.default_rng([seed, int(round(ebn0 * 1000))])
    start = time.time()
    errors = 0
    halves = []
    done = 0
    while done < frames:
        count = min(batch, frames - done)
        frame_errors, half = hk_float.simulate_frames(code, count, ebn0, rng, max_half=max_half)
        errors += frame_errors
        halves.append(half)
        done += count
    return errors, float(np.concatenate(halves).mean()), time.time() - start


def fixed_start(sim, ebn0, frames, seed, args):
    command = [sim, "+mode=fer", f"+frames={frames}", f"+ebn0_mdb={int(round(ebn0 * 1000))}",
               f"+seed={seed}", f"+p={args.p}", f"+win={args.win}", f"+scale={args.scale}",
               f"+frac={args.frac}", f"+llr_w={args.llr_w}", f"+max_half={args.max_half}"]
    return subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)


def fixed_finish(process, started):
    output, _ = process.communicate()
    match = re.search(r"fer ebn0 \S+ nv \d+ frames (\d+) errors (\d+) half (\S+)", output)
    if process.returncode != 0 or not match:
        raise RuntimeError(f"bit-exact model run failed:\n{output}")
    return int(match.group(2)), float(match.group(3)), time.time() - started


def row(ebn0, model, frames, errors, half, seconds):
    print(f"{ebn0:6.2f}  {model:6s}  {frames:6d}  {errors:6d}  {errors / frames:8.5f}  "
          f"{half:6.2f}  {seconds:8.1f}", flush=True)


def header():
    print("Eb/N0   model   frames  errors       FER  half it   seconds", flush=True)


def sweep(args):
    header()
    for ebn0 in args.ebn0:
        running = None
        if args.model in ("fixed", "both"):
            running = (fixed_start(args.sim, ebn0, args.frames, args.seed, args), time.time())
        if args.model in ("float", "both"):
            errors, half, seconds = float_fer(ebn0, args.frames, args.seed, args.max_half)
            row(ebn0, "float", args.frames, errors, half, seconds)
        if running:
            errors, half, seconds = fixed_finish(*running)
            row(ebn0, "fixed", args.frames, errors, half, seconds)
    return 0


def target(args):
    """Find the float model's 1 % point E1 on a 0.05 dB grid, then compare the
    bit-exact FER at E1 with the float FER at E1 - 0.3 dB."""
    header()
    points = []
    for ebn0 in args.ebn0:
        errors, half, seconds = float_fer(ebn0, args.locate_frames, args.seed + 7, args.max_half)
        row(ebn0, "float", args.locate_frames, errors, half, seconds)
        points.append((ebn0, max(errors, 0.5) / args.locate_frames))
    guess = None
    for (e_low, f_low), (e_high, f_high) in zip(points, points[1:]):
        if f_low >= 0.01 >= f_high:
            share = (math.log(f_low) - math.log(0.01)) / (math.log(f_low) - math.log(f_high))
            guess = round((e_low + share * (e_high - e_low)) * 20) / 20
            break
    if guess is None:
        print("the float FER does not cross 1 % in the given range")
        return 1

    # walk the grid with full-size runs until 1 % is bracketed
    measured = {}
    ebn0 = guess
    while True:
        errors, half, seconds = float_fer(ebn0, args.frames, args.seed, args.max_half)
        row(ebn0, "float", args.frames, errors, half, seconds)
        measured[ebn0] = errors / args.frames
        step = 0.05 if measured[ebn0] > 0.01 else -0.05
        neighbour = round((ebn0 + step) * 20) / 20
        if neighbour in measured or len(measured) >= 6:
            break
        ebn0 = neighbour
    e1 = min(measured, key=lambda e: abs(math.log(max(measured[e], 0.5 / args.frames) / 0.01)))
    print(f"float 1 % point E1 = {e1:.2f} dB (float FER {measured[e1]:.5f})", flush=True)

    running = (fixed_start(args.sim, e1, args.frames, args.seed, args), time.time())
    float_low, half, seconds = float_fer(e1 - 0.3, args.frames, args.seed, args.max_half)
    row(e1 - 0.3, "float", args.frames, float_low, half, seconds)
    fixed_errors, half, seconds = fixed_finish(*running)
    row(e1, "fixed", args.frames, fixed_errors, half, seconds)
    met = fixed_errors <= float_low
    print(f"target 2: fixed FER {fixed_errors / args.frames:.5f} at {e1:.2f} dB, float FER "
          f"{float_low / args.frames:.5f} at {e1 - 0.3:.2f} dB: {'met' if met else 'missed'}")
    return 0 if met else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=["sweep", "target"])
    parser.add_argument("--ebn0", type=lambda text: [float(v) for v in text.split(",")],
                        default=[0.4, 0.6, 0.8, 1.0, 1.2])
    parser.add_argument("--frames", type=int, default=2000)
    parser.add_argument("--locate-frames", type=int, default=500)
    parser.add_argument("--model", choices=["float", "fixed", "both"], default="both")
    parser.add_argument("--sim", default="build/model/run/sim")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--p", type=int, default=8)
    parser.add_argument("--win", type=int, default=32)
    parser.add_argument("--scale", type=int, default=11)
    parser.add_argument("--frac", type=int, default=2)
    parser.add_argument("--llr-w", dest="llr_w", type=int, default=6)
    parser.add_argument("--max-half", dest="max_half", type=int, default=16)
    args = parser.parse_args()
    return sweep(args) if args.mode == "sweep" else target(args)


if __name__ == "__main__":
    sys.exit(main())
