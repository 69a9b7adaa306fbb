#!/usr/bin/env python3
"""Resampler test vectors and the check of the simulator's output against a double-precision model."""
import argparse
import sys
import numpy as np

ADC_RATE = 20.3685e6
IF_FREQ = 4.57e6
BAND = 0.4163
BRANCHES = 4
TONES = 16
AMPLITUDE = 150.0
ONE = 1 << 30
FARROW_TAPS = 8
HB_TAPS = 39


def steps(el_rate, ppm):
    nco = int(round(IF_FREQ / ADC_RATE * 2 ** 32))
    rate = int(round(ADC_RATE / (2 * el_rate * (1 + ppm * 1e-6)) * ONE))
    return nco, rate


def segment_tones(el_rate, segment):
    rng = np.random.default_rng(100 + segment)
    band = BAND * el_rate
    offsets = band * 0.97 * (2 * np.arange(TONES) + 1 - TONES) / TONES
    offsets = offsets + rng.uniform(-0.4, 0.4, TONES) * band / TONES
    phases = np.pi * np.arange(TONES) ** 2 / TONES + segment * 1.3
    return offsets, phases


def envelope(times, offsets, phases, branch):
    """Ideal complex envelope at instants in ADC sample units."""
    return AMPLITUDE * np.exp(1j * (2 * np.pi * np.outer(times, offsets) / ADC_RATE
                                    + phases + 0.7 * branch)).sum(axis=1)


def output_instants(samples, breaks, rate):
    """The accumulator rule: output instants and the segment of each elementary sample."""
    time = ONE
    fill = 0
    hb_fill = 0
    hb_phase = 0
    farrow = []
    result = []
    for n in range(samples):
        first = n in breaks
        shifted = 0 if first else time - ONE
        if first:
            fill, hb_fill, hb_phase, farrow = 0, 0, 0, []
        fill = min(fill + 1, FARROW_TAPS)
        hit = shifted < ONE
        time = shifted + rate if hit else shifted
        if hit and fill == FARROW_TAPS:
            farrow.append(n - FARROW_TAPS // 2 + shifted / ONE)
            hb_fill = min(hb_fill + 1, HB_TAPS)
            if hb_phase and hb_fill == HB_TAPS:
                result.append((farrow[-(HB_TAPS // 2 + 1)], sum(n >= b for b in breaks) - 1))
            hb_phase ^= 1
    return result


def generate(args):
    nco, rate = steps(args.el_rate, args.ppm)
    nco_freq = nco * ADC_RATE / 2 ** 32
    n = np.arange(args.samples)
    breaks = [0, args.samples // 2]
    data = np.zeros((args.samples, BRANCHES), dtype=int)
    for segment, start in enumerate(breaks):
        stop = breaks[segment + 1] if segment + 1 < len(breaks) else args.samples
        offsets, phases = segment_tones(args.el_rate, segment)
        times = n[start:stop]
        for branch in range(BRANCHES):
            real = AMPLITUDE * np.cos(2 * np.pi * np.outer(times, nco_freq + offsets) / ADC_RATE
                                      + phases + 0.7 * branch).sum(axis=1)
            data[start:stop, branch] = np.clip(np.round(real), -2048, 2047)
    with open(f"{args.out}/adc.hex", "w") as out:
        for row, n_index in zip(data, n):
            word = sum((int(v) & 0xFFF) << (12 * b) for b, v in enumerate(row))
            first = 1 if n_index in breaks else 0
            out.write(f"{first:x}{word:012x}\n")
    with open(f"{args.out}/steps.txt", "w") as out:
        out.write(f"{nco:08x}\n{rate:08x}\n{len(data):08x}\n")
    print(f"vectors: {args.samples} ADC samples, elementary rate {args.el_rate / 1e6:.6f} MS/s, "
          f"rate step {rate / ONE:.6f}, peak {np.abs(data).max()}")


def check(args):
    nco, rate = steps(args.el_rate, args.ppm)
    breaks = [0, args.samples // 2]
    instants = output_instants(args.samples, breaks, rate)
    rows = np.loadtxt(f"{args.out}/out.txt", dtype=int, ndmin=2)
    worst = -999.0
    ok = True
    for branch in range(BRANCHES):
        got = rows[rows[:, 0] == branch]
        if len(got) != len(instants):
            print(f"branch {branch}: {len(got)} outputs, model has {len(instants)}")
            ok = False
            continue
        values = got[:, 2] + 1j * got[:, 3]
        for segment in range(len(breaks)):
            index = np.array([k for k, (t, s) in enumerate(instants) if s == segment])
            index = index[8:]
            times = np.array([instants[k][0] for k in index])
            offsets, phases = segment_tones(args.el_rate, segment)
            reference = envelope(times, offsets, phases, branch)
            error = values[index] - reference
            window = np.blackman(len(index))
            spectrum_error = np.fft.fft(error * window)
            spectrum_signal = np.fft.fft(reference * window)
            freqs = np.fft.fftfreq(len(index), d=1.0 / args.el_rate)
            band = np.abs(freqs) < BAND * args.el_rate
            ratio = 10 * np.log10(np.sum(np.abs(spectrum_error[band]) ** 2)
                                  / np.sum(np.abs(spectrum_signal[band]) ** 2))
            worst = max(worst, ratio)
            print(f"branch {branch} segment {segment}: {len(index)} samples, error {ratio:.1f} dB")
    print(f"worst in-band error {worst:.1f} dB (limit {args.limit:.1f} dB)")
    ok = ok and worst <= args.limit
    with open(f"{args.out}/result.txt", "w") as out:
        out.write("PASS\n" if ok else "FAIL\n")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["generate", "check"])
    parser.add_argument("--el-rate", type=float, default=64e6 / 7)
    parser.add_argument("--ppm", type=float, default=0.0)
    parser.add_argument("--samples", type=int, default=12000)
    parser.add_argument("--limit", type=float, default=-45.0)
    parser.add_argument("--out", default=".")
    args = parser.parse_args()
    if args.command == "generate":
        generate(args)
    else:
        check(args)


if __name__ == "__main__":
    sys.exit(main())
