#!/usr/bin/env python3
"""Vectors for the acquisition unit test: elementary-rate taps and FFT outputs."""

import argparse
import os
import sys
import types

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "model"))
import ool_gen  # noqa: E402
import ool_tables as tb  # noqa: E402

FS_EL = 64e6 / 7
SAMPLE_RMS = 512.0
SAMPLE_MAX = 2047
FFT_HEADROOM = 2 ** 16
BRANCH_MASKS = {1: 0x4, 2: 0x9, 3: 0xB, 4: 0xF}
GUARD_CODES = {32: 0, 16: 1, 8: 2, 4: 3}
SEARCH_RANGE = {"2k": 63, "8k": 251}
TAP_BRANCHES = 4
SEARCH_ATTEMPTS = 3
FIRST_SEARCH_SYMBOL = 3
# Transforms per search attempt: an 8K search at a clock offset takes four
SEARCH_SYMBOLS = {"2k": 2, "8k": 4}


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--mode", choices=["2k", "8k"], default="2k")
    parser.add_argument("--guard", type=int, choices=[4, 8, 16, 32], default=4)
    parser.add_argument("--switch-guard", type=int, nargs=2, metavar=("SYMBOL", "GUARD"),
                        help="change the guard from this symbol on")
    parser.add_argument("--branches", type=int, choices=[1, 2, 3, 4], default=1)
    parser.add_argument("--mask", type=lambda text: int(text, 0), default=None,
                        help="enabled branches, instead of the default mask for --branches")
    parser.add_argument("--cfo", default="0", help="carrier offset in Hz, or +S / -S plus a fraction")
    parser.add_argument("--sfo", type=float, default=150.0, help="clock offset in ppm")
    parser.add_argument("--snr", type=float, default=10.0)
    parser.add_argument("--symbols", type=int, default=None)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--margin", type=int, default=8)
    parser.add_argument("--force-mode", action="store_true")
    parser.add_argument("--force-guard", action="store_true")
    parser.add_argument("--monitor-symbols", type=int, default=2)
    parser.add_argument("--echo-delay", type=float, default=0.25,
                        help="delay of the second path as a fraction of the guard")
    parser.add_argument("--echo-db", type=float, default=None,
                        help="power of the second path against the first, -6 dB by default")
    parser.add_argument("-o", "--output", required=True)
    return parser.parse_args()


def carrier_offset(text, mode):
    """Offset in Hz; '+S:0.2' means the search limit plus 0.2 carriers."""
    n_fft = tb.MODES[mode][0]
    spacing = FS_EL / n_fft
    if text.startswith(("+S", "-S")):
        sign = 1 if text[0] == "+" else -1
        fraction = float(text.split(":")[1]) if ":" in text else 0.0
        return (sign * SEARCH_RANGE[mode] + fraction) * spacing
    return float(text)


def bit_reverse(value, bits):
    out = 0
    for _ in range(bits):
        out = (out << 1) | (value & 1)
        value >>= 1
    return out


def main():
    args = parse_args()
    rng = np.random.default_rng(args.seed)
    plans = {mode: tb.CarrierPlan(mode, tb.load_tables()) for mode in ("2k", "8k")}
    plan = plans[args.mode]
    n_fft, k_active = plan.n_fft, plan.k_active
    log2n = n_fft.bit_length() - 1
    search_symbols = SEARCH_SYMBOLS[args.mode] * SEARCH_ATTEMPTS
    symbols = args.symbols or FIRST_SEARCH_SYMBOL + search_symbols + 3
    guards = [n_fft // args.guard] * symbols
    if args.switch_guard:
        first, den = args.switch_guard
        guards[first:] = [n_fft // den] * (symbols - first)
    mask = args.mask if args.mask is not None else BRANCH_MASKS[args.branches]
    cfo = carrier_offset(args.cfo, args.mode)
    spacing = FS_EL / n_fft
    print(f"gen_acq: {args.mode} guard 1/{args.guard} mask {mask:x} cfo {cfo:.1f} Hz "
          f"sfo {args.sfo} ppm snr {args.snr} dB, {symbols} symbols")

    # Transmitted baseband
    params = types.SimpleNamespace(first_symbol=0, qam=16, symbols=symbols)
    cells, _ = ool_gen.build_cells(params, [args.mode] * symbols, plans, rng)
    pieces, tx_starts, position = [], [], 0
    for cell, guard in zip(cells, guards):
        spectrum = np.zeros(n_fft, dtype=np.complex128)
        spectrum[plan.bins] = cell
        useful = np.fft.ifft(spectrum) * np.sqrt(n_fft)
        pieces.append(np.concatenate([useful[-guard:], useful]))
        tx_starts.append(position)
        position += n_fft + guard
    baseband = np.concatenate(pieces)
    tx_power = np.mean(np.abs(baseband) ** 2)

    # Receiver timing: start part-way into the first symbol, clock offset
    ratio = 1 + args.sfo * 1e-6
    lead = float(rng.uniform(0.2, 0.9) * (n_fft + guards[0]))
    n_rx = int((len(baseband) - lead) / ratio) - 64
    tx_pos = lead + np.arange(n_rx) * ratio
    delay = guards[0] * args.echo_delay
    first_path = ool_gen.interpolate(baseband, tx_pos)
    second_path = ool_gen.interpolate(baseband, tx_pos - delay)
    times = np.arange(n_rx) / FS_EL
    rotor = np.exp(2j * np.pi * cfo * times)

    # Branches: two static paths, by default at 0 and -6 dB, with their own
    # phases, noise in band
    if args.echo_db is None:
        powers = [0.8, 0.2]
    else:
        ratio_echo = 10 ** (args.echo_db / 10)
        powers = [1 / (1 + ratio_echo), ratio_echo / (1 + ratio_echo)]
    sigma = np.sqrt(tx_power * n_fft / (k_active * 10 ** (args.snr / 10)))
    samples = np.zeros((TAP_BRANCHES, n_rx), dtype=np.int64)
    for branch in range(TAP_BRANCHES):
        if mask >> branch & 1:
            gains = np.sqrt(powers) * np.exp(2j * np.pi * rng.uniform(0, 1, 2))
            signal = (gains[0] * first_path + gains[1] * second_path) * rotor
        else:
            signal = np.zeros(n_rx, dtype=np.complex128)
        noise = (rng.normal(0, 1, n_rx) + 1j * rng.normal(0, 1, n_rx)) * sigma / np.sqrt(2)
        total = signal + noise
        total *= SAMPLE_RMS / np.sqrt(np.mean(np.abs(total) ** 2))
        re = np.clip(np.round(total.real), -SAMPLE_MAX, SAMPLE_MAX).astype(np.int64)
        im = np.clip(np.round(total.imag), -SAMPLE_MAX, SAMPLE_MAX).astype(np.int64)
        samples[branch] = (re & 0xFFF) | ((im & 0xFFF) << 12)

    os.makedirs(args.output, exist_ok=True)
    with open(os.path.join(args.output, "taps.hex"), "w") as handle:
        columns = [samples[branch] for branch in reversed(range(TAP_BRANCHES))]
        handle.write("".join(f"{a:06x}{b:06x}{c:06x}{d:06x}\n" for a, b, c, d in zip(*columns)))
    print(f"gen_acq: {n_rx} samples per branch written")

    # Window starts of the first path in receiver samples. Until the tracking
    # loops run, windows are placed at the nominal spacing from the detection,
    # so they drift with the clock offset
    window_starts = [(tx_starts[l] + guards[l] - lead) / ratio for l in range(symbols)]
    anchor = FIRST_SEARCH_SYMBOL
    nominal_starts = [window_starts[anchor] + tx_starts[l] + guards[l] - tx_starts[anchor]
                      - guards[anchor] for l in range(symbols)]
    period = (n_fft + guards[0]) / ratio

    # Lag of the guard copy in receiver samples, as the index of the nearest
    # 8K lag from N - 2 to N + 2
    lag_index = n_fft / ratio - n_fft + 2

    # Expected offsets
    offset = cfo / spacing
    integer = int(np.round(offset))
    fraction = offset - integer

    # FFT outputs after the fractional offset is removed: two symbols for the
    # search, one for the phase, every tap branch plus one inverse transform
    def received(branch, first, correction):
        word = samples[branch, first:first + n_fft]
        re = ((word & 0xFFF) ^ 0x800) - 0x800
        im = (((word >> 12) & 0xFFF) ^ 0x800) - 0x800
        n = np.arange(first, first + n_fft)
        return (re + 1j * im) * np.exp(-2j * np.pi * correction * spacing * n / FS_EL)

    symbol_base = int(rng.integers(0, 1 << 16))
    order = np.array([bit_reverse(m, log2n) for m in range(n_fft)])
    words = []
    word_count = [0]
    transforms = []

    def emit(spectrum, kind, branch, symbol):
        peak = max(np.max(np.abs(spectrum.real)), np.max(np.abs(spectrum.imag)), 1.0)
        exponent = int(np.ceil(np.log2(peak / FFT_HEADROOM)))
        mant = spectrum / 2.0 ** exponent
        re = np.clip(np.round(mant.real), -(1 << 17), (1 << 17) - 1).astype(np.int64)
        im = np.clip(np.round(mant.imag), -(1 << 17), (1 << 17) - 1).astype(np.int64)
        tag = int((kind << 18) | (branch << 16) | (symbol & 0xFFFF))
        # Words of 80 bits, kept as the top and bottom 40 bits
        low = (re[order] & 0x3FFFF) | ((im[order] & 0x3FFFF) << 18) | (order.astype(np.int64) << 36)
        low[-1] |= 1 << 49
        low[0] |= 1 << 50
        low |= ((exponent & 0x3F) << 51) | (log2n << 57)
        words.append(((tag << 21) | (low >> 40), low & ((1 << 40) - 1)))
        word_count[0] += n_fft
        transforms.append((kind, branch, symbol))

    # Symbols for the search and its retries after int_fail, each marked, then
    # one for the phase
    backoff = guards[0] // 8
    marks = [0]
    for step in range(search_symbols + 1):
        l = FIRST_SEARCH_SYMBOL + step
        start = int(np.round(nominal_starts[l])) - backoff
        # The phase step runs after the integer offset has been applied too
        correction = fraction if step < search_symbols else offset
        for branch in range(TAP_BRANCHES):
            emit(np.fft.fft(received(branch, start, correction)), 0, branch, symbol_base + l)
        if step == 0:
            emit(np.fft.fft(received(0, start, correction)) * 8, 1, 0, symbol_base + l)
        marks.append(word_count[0])
    phase_symbol = FIRST_SEARCH_SYMBOL + search_symbols
    phase_expect = (phase_symbol - (symbol_base + phase_symbol)) % 4

    with open(os.path.join(args.output, "bins.hex"), "w") as handle:
        for top, bottom in words:
            handle.write("".join(f"{a:010x}{b:010x}\n" for a, b in zip(top.tolist(),
                                                                      bottom.tolist())))
    print(f"gen_acq: {len(transforms)} transforms written")

    count_base = (1 << 32) - int(rng.integers(1000, 30000))
    guard_code = GUARD_CODES[args.guard]
    # A weaker late path moves the trailing edge of the correlation by its
    # delay less (G/8)(first / echo - 1), as the acquisition note states
    tail_expect = -1
    if args.echo_db is not None and args.echo_db <= 0:
        tail_expect = int(round(delay - guards[0] / 8 * (10 ** (-args.echo_db / 10) - 1)))
        tail_expect = min(max(tail_expect, 0), guards[0])

    case = {
        "mode": int(args.mode == "8k"),
        "guard": guard_code,
        "branch_mask": mask,
        "samples": n_rx,
        "count_base": count_base,
        "window0_x1024": int(np.round(window_starts[0] * 1024)),
        "period_x1024": int(np.round(period * 1024)),
        "guard_len": guards[0],
        "symbol_len": n_fft + guards[0],
        "cfo_expect": int(np.round(fraction * 65536)),
        "offset_x65536": int(np.round(offset * 65536)),
        "n_fft": n_fft,
        "cfo_tolerance": int(0.03 * 65536),
        "int_expect": integer,
        "tail_expect": tail_expect,
        "range_2k": SEARCH_RANGE["2k"],
        "range_8k": SEARCH_RANGE["8k"],
        "margin": args.margin,
        "attempts": SEARCH_ATTEMPTS,
        "search_symbols": search_symbols,
        **{f"words_{index}": mark for index, mark in enumerate(marks)},
        "phase_expect": phase_expect,
        "lag_expect_x1024": int(np.round(lag_index * 1024)),
        "force_mode_en": int(args.force_mode),
        "force_guard_en": int(args.force_guard),
        "expect_mismatch": int(args.switch_guard is not None),
        "monitor_samples": args.monitor_symbols * (n_fft + guards[0]),
    }
    with open(os.path.join(args.output, "case.txt"), "w") as handle:
        for key, value in case.items():
            handle.write(f"{key} {value}\n")
    print(f"gen_acq: expect int {integer} fraction {fraction:+.4f} phase {phase_expect} "
          f"lag index {lag_index:.2f}")


if __name__ == "__main__":
    main()
