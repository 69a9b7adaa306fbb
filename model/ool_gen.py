"""OFDM test signal generator."""

import argparse
import json
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ool_hexio  # noqa: E402
import ool_tables as tb  # noqa: E402

INTERP_TAPS = 40
INTERP_PHASES = 1024
INTERP_BETA = 10.0
FADE_STEP = 64
FADE_SINUSOIDS = 32
RMS_TARGET = 4096.0


def parse_args(argv=None):
    parser = argparse.ArgumentParser(description="generate ADC waveforms and transmitted cells")
    parser.add_argument("--mode", choices=["2k", "8k"], default="2k")
    parser.add_argument("--guard", default="1/4", choices=["1/4", "1/8", "1/16", "1/32"])
    parser.add_argument("--branches", type=int, default=1, choices=[1, 2, 3, 4])
    parser.add_argument("--channel", default="awgn", choices=["awgn", "two-path", "static-two-path"])
    parser.add_argument("--doppler", type=float, default=0.0, help="Doppler frequency in Hz")
    parser.add_argument("--snr", type=float, default=30.0, help="SNR per branch in dB")
    parser.add_argument("--cfo", type=float, default=0.0, help="carrier offset in Hz")
    parser.add_argument("--sfo", type=float, default=0.0, help="transmitter clock offset in ppm")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("-o", "--output", required=True)
    parser.add_argument("--symbols", type=int, default=None, help="OFDM symbols (default 40 in 2K, 24 in 8K)")
    parser.add_argument("--qam", type=int, default=16, choices=[4, 16, 64])
    parser.add_argument("--first-symbol", type=int, default=0, help="index of the first symbol")
    parser.add_argument("--dropout", action="append", default=[], metavar="BRANCH:FIRST:COUNT")
    parser.add_argument("--impulse", default=None, metavar="PERIOD_US:WIDTH_US:LEVEL")
    parser.add_argument("--echo-move", nargs="?", const="0.5:1.25", default=None, metavar="START:END",
                        help="second path delay ramps between these fractions of the guard")
    parser.add_argument("--switch-mode-at", type=int, default=None, metavar="SYMBOL")
    parser.add_argument("--lead-in", type=int, default=512, metavar="SAMPLES")
    parser.add_argument("--fs-el", type=float, default=tb.FS_EL)
    parser.add_argument("--fs-adc", type=float, default=tb.FS_ADC)
    parser.add_argument("--if-hz", type=float, default=tb.IF_HZ)
    parser.add_argument("--path-delay", type=float, default=None,
                        help="second path delay in elementary samples (default a quarter guard)")
    parser.add_argument("--path-gain", type=float, default=-6.0, help="second path power in dB")
    parser.add_argument("--path-phase", type=float, default=60.0, help="second path phase in degrees (static)")
    parser.add_argument("--no-hex", action="store_true", help="write gen.npz and meta only")
    args = parser.parse_args(argv)
    if args.switch_mode_at is not None and args.mode != "8k":
        parser.error("--switch-mode-at needs --mode 8k")
    if args.symbols is None:
        args.symbols = 40 if args.mode == "2k" else 24
    return args


def qam_points(order):
    side = int(round(np.sqrt(order)))
    levels = np.arange(-(side - 1), side, 2, dtype=np.float64)
    points = (levels[:, None] + 1j * levels[None, :]).ravel()
    return points / np.sqrt(np.mean(np.abs(points) ** 2))


def symbol_modes(args):
    modes = []
    for index in range(args.symbols):
        switched = args.switch_mode_at is not None and index >= args.switch_mode_at
        modes.append("2k" if switched else args.mode)
    return modes


def guard_len(mode, guard_den):
    return tb.MODES[mode][0] // guard_den


def build_cells(args, modes, plans, rng):
    """Return per-symbol cell vectors and TPS bits."""
    points = qam_points(args.qam)
    cells = []
    tps_bits = []
    tps_prev = None
    for index, mode in enumerate(modes):
        plan = plans[mode]
        symbol = args.first_symbol + index
        kind = plan.kinds(symbol)
        cell = np.zeros(plan.k_active, dtype=np.complex128)
        data = kind == tb.DATA
        cell[data] = points[rng.integers(0, len(points), int(data.sum()))]
        pilots = (kind == tb.SP) | (kind == tb.CP)
        cell[pilots] = plan.pilot_value()[pilots]

        # Run the TPS DBPSK chain and restart it at every frame start or mode change
        bit = int(plan.tps_frame[symbol % tb.TPS_FRAME_LEN])
        restart = symbol % tb.TPS_FRAME_LEN == 0 or index == 0 or modes[index - 1] != mode
        if restart:
            tps_now = plan.ref[plan.tps].astype(np.complex128)
        else:
            tps_now = tps_prev * (1 - 2 * bit)
        cell[plan.tps] = tps_now
        tps_prev = tps_now
        cells.append(cell)
        tps_bits.append(bit)
    return cells, np.array(tps_bits)


def build_baseband(cells, modes, plans, guard_den):
    """IFFT each symbol and prepend its guard; return samples and symbol starts."""
    pieces = []
    starts = []
    position = 0
    for cell, mode in zip(cells, modes):
        plan = plans[mode]
        spectrum = np.zeros(plan.n_fft, dtype=np.complex128)
        spectrum[plan.bins] = cell
        useful = np.fft.ifft(spectrum) * np.sqrt(plan.n_fft)
        guard = guard_len(mode, guard_den)
        pieces.append(np.concatenate([useful[-guard:], useful]))
        starts.append(position)
        position += plan.n_fft + guard
    return np.concatenate(pieces), np.array(starts, dtype=np.float64)


def interp_table():
    """Kaiser-windowed sinc kernel sampled at INTERP_PHASES + 1 fractional phases."""
    half = INTERP_TAPS // 2
    frac = np.arange(INTERP_PHASES + 1) / INTERP_PHASES
    offsets = np.arange(-half + 1, half + 1)
    t = offsets[None, :] - frac[:, None]
    window = np.i0(INTERP_BETA * np.sqrt(np.clip(1 - (t / half) ** 2, 0, None))) / np.i0(INTERP_BETA)
    return np.sinc(t) * window, offsets


_TABLE = None


def interpolate(signal, positions, chunk=1 << 16):
    """Band-limited value of signal at fractional sample positions, zero outside."""
    global _TABLE
    if _TABLE is None:
        _TABLE = interp_table()
    table, offsets = _TABLE
    pad = INTERP_TAPS
    padded = np.concatenate([np.zeros(pad, signal.dtype), signal, np.zeros(pad, signal.dtype)])
    out = np.zeros(len(positions), dtype=np.complex128)
    for first in range(0, len(positions), chunk):
        pos = positions[first:first + chunk]
        base = np.floor(pos)
        frac = (pos - base) * INTERP_PHASES
        phase = np.floor(frac).astype(np.intp)
        alpha = (frac - phase)[:, None]
        weights = (1 - alpha) * table[phase] + alpha * table[phase + 1]
        index = base.astype(np.int64)[:, None] + offsets[None, :] + pad
        valid = (index >= 0) & (index < len(padded))
        taps = padded[np.clip(index, 0, len(padded) - 1)] * valid
        out[first:first + chunk] = np.einsum("ij,ij->i", taps, weights)
    return out


def fading(rng, count_branches, times, doppler):
    """Unit-power Rayleigh gains per branch from a sum of sinusoids."""
    coarse = times[::FADE_STEP]
    if coarse[-1] != times[-1]:
        coarse = np.append(coarse, times[-1])
    gains = np.empty((count_branches, len(times)), dtype=np.complex128)
    for branch in range(count_branches):
        angle = rng.uniform(0, 2 * np.pi, FADE_SINUSOIDS)
        phase = rng.uniform(0, 2 * np.pi, FADE_SINUSOIDS)
        freq = doppler * np.cos(angle)
        slow = np.exp(1j * (2 * np.pi * np.outer(coarse, freq) + phase)).sum(axis=1)
        slow /= np.sqrt(FADE_SINUSOIDS)
        gains[branch] = np.interp(times, coarse, slow.real) + 1j * np.interp(times, coarse, slow.imag)
    return gains


def main(argv=None):
    args = parse_args(argv)
    started = time.time()
    rng = np.random.default_rng(args.seed)
    guard_den = int(args.guard.split("/")[1])
    tables = tb.load_tables()
    plans = {mode: tb.CarrierPlan(mode, tables) for mode in ("2k", "8k")}
    modes = symbol_modes(args)
    os.makedirs(args.output, exist_ok=True)
    print(f"gen: {args.symbols} symbols {args.mode} guard 1/{guard_den} {args.branches} branches "
          f"{args.channel} snr {args.snr} dB cfo {args.cfo:g} Hz sfo {args.sfo:g} ppm seed {args.seed}")

    # Build cells and the transmitted baseband
    cells, tps_bits = build_cells(args, modes, plans, rng)
    baseband, tx_starts = build_baseband(cells, modes, plans, guard_den)
    tx_power = np.mean(np.abs(baseband) ** 2)
    print(f"gen: baseband {len(baseband)} samples, {time.time() - started:.1f} s")

    # Map ADC instants to transmitter sample positions
    scale = args.fs_el * (1 + args.sfo * 1e-6) / args.fs_adc
    tail = 2 * INTERP_TAPS
    n_adc = int(np.ceil(args.lead_in + (len(baseband) + tail) / scale))
    times = np.arange(n_adc) / args.fs_adc
    tx_pos = (np.arange(n_adc) - args.lead_in) * scale
    start_adc = args.lead_in + tx_starts / scale
    guard0 = guard_len(modes[0], guard_den)

    # Describe the propagation paths
    paths = [{"delay": np.zeros(1), "power": 1.0}]
    if args.channel != "awgn" or args.echo_move:
        delay = args.path_delay if args.path_delay is not None else guard0 / 4
        if args.echo_move:
            low, high = (float(v) for v in args.echo_move.split(":"))
            ramp = np.clip((tx_pos - tx_starts[0]) / max(len(baseband), 1), 0, 1)
            delay = guard0 * (low + (high - low) * ramp)
        paths.append({"delay": np.atleast_1d(delay), "power": 10 ** (args.path_gain / 10)})
    total = sum(p["power"] for p in paths)
    for p in paths:
        p["power"] /= total

    # Draw gains per path and branch
    gains = []
    for index, p in enumerate(paths):
        if args.channel == "two-path":
            g = fading(rng, args.branches, times, args.doppler) * np.sqrt(p["power"])
        else:
            phase = 0.0 if index == 0 else np.deg2rad(args.path_phase)
            g = np.full((args.branches, 1), np.sqrt(p["power"]) * np.exp(1j * phase))
        gains.append(g)

    # Resample every path through the interpolator and sum per branch
    received = np.zeros((args.branches, n_adc), dtype=np.complex128)
    for index, p in enumerate(paths):
        delayed = interpolate(baseband, tx_pos - p["delay"])
        received += gains[index] * delayed[None, :]
        print(f"gen: path {index} resampled, {time.time() - started:.1f} s")

    # Shift up to IF with the carrier offset and add noise over the occupied band
    k_active = plans[modes[0]].k_active
    bandwidth = k_active * args.fs_el / plans[modes[0]].n_fft
    carrier = np.exp(2j * np.pi * (args.if_hz + args.cfo) * times)
    sigma = np.sqrt(tx_power * args.fs_adc / (4 * bandwidth * 10 ** (args.snr / 10)))
    real = (received * carrier[None, :]).real
    real += rng.normal(0, sigma, real.shape)

    # Zero dropped branches for their symbols
    events = []
    alive = np.ones((args.symbols, 4), dtype=bool)
    alive[:, args.branches:] = False
    live = np.ones(real.shape, dtype=bool)
    live[:, :args.lead_in] = False
    symbol_edges = np.append(start_adc, start_adc[-1] + (len(baseband) - tx_starts[-1]) / scale)
    for item in args.dropout:
        branch, first, count = (int(v) for v in item.split(":"))
        if branch >= args.branches:
            continue
        last = min(first + count, args.symbols)
        lo = int(np.floor(symbol_edges[first]))
        hi = int(np.ceil(symbol_edges[last]))
        real[branch, lo:hi] = 0
        live[branch, lo:hi] = False
        alive[first:last, branch] = False
        events.append(f"dropout {branch} {first} {count} adc {lo} {hi}")

    # Scale each live branch to the target RMS
    for branch in range(args.branches):
        rms = np.sqrt(np.mean(real[branch, live[branch]] ** 2))
        real[branch] *= RMS_TARGET / rms

    # Add the impulse train on every branch
    if args.impulse:
        period_us, width_us, level = (float(v) for v in args.impulse.split(":"))
        period = period_us * 1e-6 * args.fs_adc
        width = max(1, int(round(width_us * 1e-6 * args.fs_adc)))
        first = args.lead_in + period / 3
        bursts = np.arange(first, n_adc - width, period)
        for start in bursts:
            lo = int(round(start))
            burst = rng.normal(0, level * RMS_TARGET, (args.branches, width))
            real[:, lo:lo + width] += burst
        events.append(f"impulse period_us {period_us:g} width_us {width_us:g} level {level:g} "
                      f"first_adc {int(round(first))} count {len(bursts)}")

    if args.switch_mode_at is not None:
        events.append(f"switch_mode {args.switch_mode_at} 2k adc {int(round(start_adc[args.switch_mode_at]))}")
    if args.echo_move:
        events.append(f"echo_move guard_fraction {args.echo_move}")

    samples = np.zeros((n_adc, 4), dtype=np.int16)
    samples[:, :args.branches] = np.clip(np.round(real.T), -32768, 32767).astype(np.int16)
    print(f"gen: {n_adc} ADC samples per branch, {time.time() - started:.1f} s")

    # Record the true channel per symbol at every carrier
    channel = []
    for index, mode in enumerate(modes):
        plan = plans[mode]
        freq = (np.arange(plan.k_active) - plan.kc) / plan.n_fft
        middle = int(min(n_adc - 1, round(start_adc[index])))
        response = np.zeros((args.branches, plan.k_active), dtype=np.complex128)
        for p, g in zip(paths, gains):
            d = p["delay"][min(middle, len(p["delay"]) - 1)]
            gain = g[:, min(middle, g.shape[1] - 1)]
            response += gain[:, None] * np.exp(-2j * np.pi * freq * d)[None, :]
        channel.append(response)

    meta = {
        "mode": args.mode, "guard_den": guard_den, "branches": args.branches,
        "fs_adc": args.fs_adc, "fs_el": args.fs_el, "if_hz": args.if_hz,
        "cfo_hz": args.cfo, "sfo_ppm": args.sfo, "snr_db": args.snr,
        "n_symbols": args.symbols, "n_adc": n_adc, "qam": args.qam,
        "first_symbol": args.first_symbol, "seed": args.seed,
        "channel": args.channel, "doppler_hz": args.doppler, "lead_in": args.lead_in,
        "path_delay": float(paths[-1]["delay"][0]) if len(paths) > 1 else 0.0,
        "path_gain_db": args.path_gain if len(paths) > 1 else None,
    }
    with open(os.path.join(args.output, "meta.txt"), "w") as handle:
        for key, value in meta.items():
            handle.write(f"{key} {value}\n")
        for event in events:
            handle.write(f"event {event}\n")

    with open(os.path.join(args.output, "truth.txt"), "w") as handle:
        for index in range(args.symbols):
            mask = int(sum(1 << b for b in range(4) if alive[index, b]))
            handle.write(f"{args.first_symbol + index} {start_adc[index]:.4f} {mask:x} {tps_bits[index]}\n")

    flat = np.concatenate(cells)
    if not args.no_hex:
        ool_hexio.write_adc_hex(os.path.join(args.output, "adc.hex"), samples)
        ool_hexio.write_cells_hex(os.path.join(args.output, "cells.hex"), flat)
        print(f"gen: hex files written, {time.time() - started:.1f} s")

    offsets = np.cumsum([0] + [len(c) for c in cells])
    np.savez(os.path.join(args.output, "gen.npz"),
             adc=samples, cells=flat, cell_offsets=offsets,
             symbol_modes=np.array([tb.MODES[m][0] for m in modes]),
             symbol_index=args.first_symbol + np.arange(args.symbols),
             start_adc=start_adc, alive=alive, tps_bits=tps_bits,
             channel=np.concatenate(channel, axis=1), noise_sigma=sigma,
             tx_power=tx_power, meta=json.dumps(meta), events=json.dumps(events))
    print(f"gen: done, output in {args.output}, {time.time() - started:.1f} s")


if __name__ == "__main__":
    main()
