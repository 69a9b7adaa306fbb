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
MAX_BRANCHES = 8
CHIP_BRANCHES = 4
FADE_STEP = 64
FADE_SINUSOIDS = 32
RMS_TARGET = 4096.0


def parse_args(argv=None):
    parser = argparse.ArgumentParser(description="generate ADC waveforms and transmitted cells")
    parser.add_argument("--mode", choices=["2k", "8k"], default="2k")
    parser.add_argument("--guard", default="1/4", choices=["1/4", "1/8", "1/16", "1/32"])
    parser.add_argument("--branches", type=int, default=1, choices=range(1, MAX_BRANCHES + 1),
                        metavar="1..8", help="branches 4 to 7 go to adc_slave.hex")
    parser.add_argument("--channel", default="awgn", choices=["awgn", "two-path", "static-two-path"])
    parser.add_argument("--doppler", type=float, default=0.0, help="Doppler frequency in Hz")
    parser.add_argument("--snr", default="30", help="SNR in dB, one value or one per branch (20,14,8,2)")
    parser.add_argument("--cfo", type=float, default=0.0, help="carrier offset in Hz")
    parser.add_argument("--sfo", type=float, default=0.0, help="transmitter clock offset in ppm")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("-o", "--output", required=True)
    parser.add_argument("--symbols", type=int, default=None, help="OFDM symbols (default 40 in 2K, 24 in 8K)")
    parser.add_argument("--qam", type=int, default=16, choices=[4, 16, 64])
    parser.add_argument("--first-symbol", type=int, default=0, help="index of the first symbol")
    parser.add_argument("--dropout", action="append", default=[], metavar="BRANCH:FIRST:COUNT")
    parser.add_argument("--impulse", default=None, metavar="PERIOD_US:WIDTH_US:LEVEL[:JITTER_US[:BRANCHES]]",
                        help="bursts of RMS LEVEL x 4096, period jittered by up to JITTER_US, "
                             "on the branches listed as 0+2 or 0,2 (default all)")
    parser.add_argument("--die", action="append", default=[], metavar="BRANCH:SYMBOL.FRACTION[:COUNT]",
                        help="branch is zero from that point of the symbol on, for COUNT symbols or to the end")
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

    # Noise alone, output level and full-scale bursts
    parser.add_argument("--noise-only", action="store_true", help="send nothing, noise alone")
    parser.add_argument("--rms", type=float, default=RMS_TARGET,
                        help="RMS of every live branch in int16 LSB (4096)")
    parser.add_argument("--clip-bursts", default=None, metavar="FIRST:SPACING:COUNT:WIDTH[:SWING]",
                        help="full-scale bursts of WIDTH ADC samples on every branch, the first at "
                             "ADC sample FIRST, then every SPACING, odd ones moved by +SWING and "
                             "even ones after the first by -SWING")

    # Early path that grows in over a span of symbols
    parser.add_argument("--early-path", default=None, metavar="ADVANCE:FIRST:LAST[:DB]",
                        help="path ADVANCE elementary samples ahead of the first, its amplitude "
                             "ramping from 0 at symbol FIRST to DB (-3) at symbol LAST")
    parser.add_argument("--branch-phases", action="store_true",
                        help="static paths: every branch draws its own phase of both paths, branch 0 "
                             "keeps --path-phase between them")
    parser.add_argument("--branch-path-phases", default=None, metavar="FIRST,SECOND;...",
                        help="static paths: phases in degrees of the first and second path, one "
                             "pair per branch separated by semicolons (22.5,-159.9;-179.5,38.1), "
                             "in place of --path-phase and --branch-phases")
    parser.add_argument("--attenuate", action="append", default=[], metavar="BRANCH:FIRST:COUNT:DB",
                        help="branch input, signal and noise, lowered by DB for COUNT symbols")
    args = parser.parse_args(argv)
    if args.switch_mode_at is not None and args.mode != "8k":
        parser.error("--switch-mode-at needs --mode 8k")
    if args.symbols is None:
        args.symbols = 40 if args.mode == "2k" else 24
    try:
        snr = [float(v) for v in args.snr.split(",")]
    except ValueError:
        parser.error(f"--snr {args.snr}: expected numbers separated by commas")
    if len(snr) == 1:
        snr = snr * args.branches
    if len(snr) != args.branches:
        parser.error(f"--snr gives {len(snr)} values for {args.branches} branches")
    args.snr = np.array(snr)
    if args.branch_path_phases is not None:
        if args.channel != "static-two-path":
            parser.error("--branch-path-phases needs --channel static-two-path")
        if args.branch_phases:
            parser.error("--branch-path-phases and --branch-phases exclude each other")
    try:
        args.impulse = parse_impulse(args.impulse, args.branches)
        args.die = [parse_die(item) for item in args.die]
        args.dropout = [tuple(int(v) for v in item.split(":")) for item in args.dropout]
        args.clip_bursts = parse_clip_bursts(args.clip_bursts)
        args.early_path = parse_early_path(args.early_path, args.symbols)
        args.attenuate = [parse_attenuate(item) for item in args.attenuate]
        args.branch_path_phases = parse_path_phases(args.branch_path_phases, args.branches)
    except ValueError as error:
        parser.error(str(error))
    return args


def parse_path_phases(text, branches):
    """FIRST,SECOND;... in degrees into a branches x 2 array, or None."""
    if text is None:
        return None
    pairs = [item.split(",") for item in text.split(";")]
    if len(pairs) != branches or any(len(pair) != 2 for pair in pairs):
        raise ValueError(f"--branch-path-phases {text}: expected {branches} pairs FIRST,SECOND "
                         "separated by semicolons")
    return np.array([[float(v) for v in pair] for pair in pairs])


def parse_impulse(text, branches):
    """PERIOD_US:WIDTH_US:LEVEL[:JITTER_US[:BRANCHES]] into a dict."""
    if text is None:
        return None
    fields = text.split(":")
    if not 3 <= len(fields) <= 5:
        raise ValueError(f"--impulse {text}: expected PERIOD_US:WIDTH_US:LEVEL[:JITTER_US[:BRANCHES]]")
    impulse = {"period_us": float(fields[0]), "width_us": float(fields[1]), "level": float(fields[2]),
               "jitter_us": float(fields[3]) if len(fields) > 3 and fields[3] else 0.0,
               "branches": list(range(branches))}
    if len(fields) > 4 and fields[4]:
        impulse["branches"] = sorted({int(v) for v in fields[4].replace("+", ",").split(",") if v})
    if impulse["period_us"] <= 0 or impulse["width_us"] <= 0:
        raise ValueError(f"--impulse {text}: period and width must be positive")
    if impulse["jitter_us"] * 2 >= impulse["period_us"]:
        raise ValueError(f"--impulse {text}: jitter must stay below half the period")
    return impulse


def parse_clip_bursts(text):
    """FIRST:SPACING:COUNT:WIDTH[:SWING] into a tuple of ints."""
    if text is None:
        return None
    fields = [int(v) for v in text.split(":")]
    if len(fields) == 4:
        fields.append(0)
    if len(fields) != 5 or fields[2] < 1 or fields[3] < 1 or fields[1] <= fields[3] + 2 * abs(fields[4]):
        raise ValueError(f"--clip-bursts {text}: expected FIRST:SPACING:COUNT:WIDTH[:SWING] "
                         "with bursts that do not overlap")
    return tuple(fields)


def parse_early_path(text, symbols):
    """ADVANCE:FIRST:LAST[:DB] into (advance, first, last, amplitude)."""
    if text is None:
        return None
    fields = text.split(":")
    if not 3 <= len(fields) <= 4:
        raise ValueError(f"--early-path {text}: expected ADVANCE:FIRST:LAST[:DB]")
    advance, first, last = float(fields[0]), int(fields[1]), int(fields[2])
    level = float(fields[3]) if len(fields) == 4 else -3.0
    if advance <= 0 or not 0 <= first <= last < symbols:
        raise ValueError(f"--early-path {text}: needs a positive advance and 0 <= FIRST <= LAST < symbols")
    return advance, first, last, 10 ** (level / 20)
def parse_attenuate(text):
    """BRANCH:FIRST:COUNT:DB into (branch, first, count, dB)."""
    fields = text.split(":")
    if len(fields) != 4:
        raise ValueError(f"--attenuate {text}: expected BRANCH:FIRST:COUNT:DB")
    return int(fields[0]), int(fields[1]), int(fields[2]), float(fields[3])


def parse_die(text):
    """BRANCH:SYMBOL.FRACTION[:COUNT] into (branch, symbol, fraction, count or None)."""
    fields = text.split(":")
    if not 2 <= len(fields) <= 3:
        raise ValueError(f"--die {text}: expected BRANCH:SYMBOL.FRACTION[:COUNT]")
    point = float(fields[1])
    symbol = int(np.floor(point))
    count = int(fields[2]) if len(fields) == 3 else None
    return int(fields[0]), symbol, point - symbol, count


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


def symbol_of(edges, position):
    """Index of the symbol whose ADC span holds position, -1 outside the run."""
    index = int(np.searchsorted(edges, position, side="right")) - 1
    return index if 0 <= index < len(edges) - 1 else -1


def main(argv=None):
    args = parse_args(argv)
    started = time.time()
    rng = np.random.default_rng(args.seed)
    guard_den = int(args.guard.split("/")[1])
    tables = tb.load_tables()
    plans = {mode: tb.CarrierPlan(mode, tables) for mode in ("2k", "8k")}
    modes = symbol_modes(args)
    branches = args.branches
    os.makedirs(args.output, exist_ok=True)
    snr_text = ",".join(f"{v:g}" for v in args.snr)
    print(f"gen: {args.symbols} symbols {args.mode} guard 1/{guard_den} {branches} branches "
          f"{args.channel} snr {snr_text} dB cfo {args.cfo:g} Hz sfo {args.sfo:g} ppm seed {args.seed}")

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
    symbol_edges = np.append(start_adc, start_adc[-1] + (len(baseband) - tx_starts[-1]) / scale)
    guard0 = guard_len(modes[0], guard_den)
    events = []

    # Describe the propagation paths
    paths = [{"delay": np.zeros(1), "power": 1.0}]
    if args.channel != "awgn" or args.echo_move:
        delay = args.path_delay if args.path_delay is not None else guard0 / 4
        if args.echo_move:
            low, high = (float(v) for v in args.echo_move.split(":"))
            ramp = np.clip((tx_pos - tx_starts[0]) / max(len(baseband), 1), 0, 1)
            delay = guard0 * (low + (high - low) * ramp)

            # Find where the echo crosses the guard edge
            crossing = np.nonzero(np.diff(np.sign(delay - guard0)) != 0)[0]
            for sample in crossing:
                events.append(f"echo_cross {symbol_of(symbol_edges, sample)} adc {int(sample)} "
                              f"guard {guard0}")
        paths.append({"delay": np.atleast_1d(delay), "power": 10 ** (args.path_gain / 10)})
    total = sum(p["power"] for p in paths)
    for p in paths:
        p["power"] /= total

    # Draw gains per path and branch
    gains = []
    for index, p in enumerate(paths):
        if args.channel == "two-path":
            g = fading(rng, branches, times, args.doppler) * np.sqrt(p["power"])
        else:
            phase = 0.0 if index == 0 else np.deg2rad(args.path_phase)
            g = np.full((branches, 1), np.sqrt(p["power"]) * np.exp(1j * phase))
        gains.append(g)

    # Give every branch its own phases of the static paths
    if args.branch_phases and args.channel == "static-two-path":
        draw = np.random.default_rng([args.seed, 31])
        common = draw.uniform(0, 2 * np.pi, branches)
        relative = draw.uniform(0, 2 * np.pi, branches)
        relative[0] = 0.0
        for index, g in enumerate(gains):
            turn = common if index == 0 else common + relative
            gains[index] = g * np.exp(1j * turn)[:, None]

    # Set each branch's path phases as given
    if args.branch_path_phases is not None:
        for index, g in enumerate(gains):
            turn = np.deg2rad(args.branch_path_phases[:, index])
            gains[index] = np.abs(g) * np.exp(1j * turn)[:, None]
        for b in range(branches):
            phases = ", ".join(f"{np.rad2deg(np.angle(g[b, 0])):.1f}" for g in gains)
            amplitudes = ", ".join(f"{np.abs(g[b, 0]):.4f}" for g in gains)
            print(f"gen: branch {b} path phases {phases} deg, amplitudes {amplitudes}")

    # Resample every path through the interpolator and sum per branch
    received = np.zeros((branches, n_adc), dtype=np.complex128)
    for index, p in enumerate(paths):
        delayed = interpolate(baseband, tx_pos - p["delay"])
        received += gains[index] * delayed[None, :]
        print(f"gen: path {index} resampled, {time.time() - started:.1f} s")

    # Grow in the early path
    early_ramp = None
    if args.early_path:
        advance, first, last, amplitude = args.early_path
        span = max(tx_starts[last] - tx_starts[first], 1.0)
        early_ramp = amplitude * np.clip((tx_pos - tx_starts[first]) / span, 0, 1)
        received += early_ramp[None, :] * interpolate(baseband, tx_pos + advance)[None, :]
        events.append(f"early_path advance {advance:g} first {first} last {last} "
                      f"amplitude {amplitude:.4f}")
        print(f"gen: early path resampled, {time.time() - started:.1f} s")

    # Send nothing for a noise-only case
    if args.noise_only:
        received[:] = 0

    # Shift up to IF with the carrier offset and add noise over the occupied band
    k_active = plans[modes[0]].k_active
    bandwidth = k_active * args.fs_el / plans[modes[0]].n_fft
    carrier = np.exp(2j * np.pi * (args.if_hz + args.cfo) * times)
    sigma = np.sqrt(tx_power * args.fs_adc / (4 * bandwidth * 10 ** (args.snr / 10)))
    real = (received * carrier[None, :]).real
    real += rng.normal(0, 1, real.shape) * sigma[:, None]

    # Zero dropped and dead branches
    alive = np.ones((args.symbols, MAX_BRANCHES), dtype=bool)
    alive[:, branches:] = False
    live = np.ones(real.shape, dtype=bool)
    live[:, :args.lead_in] = False
    for branch, first, count in args.dropout:
        if branch >= branches or first >= args.symbols:
            continue
        last = min(first + count, args.symbols)
        lo = int(np.floor(symbol_edges[first]))
        hi = int(np.ceil(symbol_edges[last]))
        real[branch, lo:hi] = 0
        live[branch, lo:hi] = False
        alive[first:last, branch] = False
        events.append(f"dropout {branch} {first} {count} adc {lo} {hi}")
    for branch, symbol, fraction, count in args.die:
        if branch >= branches or symbol >= args.symbols:
            continue
        length = symbol_edges[symbol + 1] - symbol_edges[symbol]
        lo = int(np.ceil(symbol_edges[symbol] + fraction * length))
        if count is None:
            hi = n_adc
        else:
            hi = int(np.ceil(lo + symbol_edges[min(symbol + count, args.symbols)] - symbol_edges[symbol]))
            hi = min(hi, n_adc)
        real[branch, lo:hi] = 0
        live[branch, lo:hi] = False
        last = symbol_of(symbol_edges, hi - 1)
        alive[symbol:(args.symbols if last < 0 else last + 1), branch] = False
        events.append(f"die {branch} {symbol + fraction:.4f} {count if count is not None else 'end'} "
                      f"adc {lo} {hi}")

    # Scale each live branch to the target RMS
    for branch in range(branches):
        rms = np.sqrt(np.mean(real[branch, live[branch]] ** 2))
        real[branch] *= args.rms / rms

    # Lower the chosen branches' inputs for a run of symbols
    for branch, first, count, loss_db in args.attenuate:
        if branch >= branches or first >= args.symbols:
            continue
        last = min(first + count, args.symbols)
        lo = int(np.floor(symbol_edges[first]))
        hi = int(np.ceil(symbol_edges[last]))
        real[branch, lo:hi] *= 10 ** (-loss_db / 20)
        events.append(f"attenuate {branch} {first} {count} {loss_db:g} adc {lo} {hi}")

    # Add the impulse train on the chosen branches, only where they are live
    bursts = []
    if args.impulse:
        impulse = args.impulse
        period = impulse["period_us"] * 1e-6 * args.fs_adc
        jitter = impulse["jitter_us"] * 1e-6 * args.fs_adc
        width = max(1, int(round(impulse["width_us"] * 1e-6 * args.fs_adc)))
        chosen = [b for b in impulse["branches"] if b < branches]
        mask = sum(1 << b for b in chosen)
        nominal = np.arange(args.lead_in + period / 3, n_adc - width - jitter, period)
        for centre in nominal:
            lo = int(round(centre + rng.uniform(-jitter, jitter)))
            burst = rng.normal(0, impulse["level"] * RMS_TARGET, (len(chosen), width))
            real[chosen, lo:lo + width] += burst * live[chosen, lo:lo + width]
            first, last = symbol_of(symbol_edges, lo), symbol_of(symbol_edges, lo + width - 1)
            bursts.append((lo, width, mask, first, int(first != last)))
        events.append(f"impulse period_us {impulse['period_us']:g} width_us {impulse['width_us']:g} "
                      f"level {impulse['level']:g} jitter_us {impulse['jitter_us']:g} mask {mask:x} "
                      f"count {len(bursts)}")
        for lo, width, mask, first, straddle in bursts:
            events.append(f"impulse_burst adc {lo} width {width} mask {mask:x} symbol {first} "
                          f"straddle {straddle}")

    # Overwrite the full-scale bursts, alternating in sign
    if args.clip_bursts:
        first, spacing, count, width, swing = args.clip_bursts
        mask = (1 << branches) - 1
        pattern = np.where(np.arange(width) % 2 == 0, 32767.0, -32767.0)
        for n in range(count):
            lo = first + n * spacing + (0 if n == 0 else (swing if n % 2 else -swing))
            if lo + width > n_adc:
                raise SystemExit(f"gen: burst {n} at ADC sample {lo} lies past the end ({n_adc})")
            real[:, lo:lo + width] = pattern[None, :]
            symbol = symbol_of(symbol_edges, lo)
            straddle = int(symbol != symbol_of(symbol_edges, lo + width - 1))
            events.append(f"impulse_burst adc {lo} width {width} mask {mask:x} symbol {symbol} "
                          f"straddle {straddle}")

    if args.switch_mode_at is not None:
        events.append(f"switch_mode {args.switch_mode_at} 2k adc {int(round(start_adc[args.switch_mode_at]))}")
    if args.echo_move:
        events.append(f"echo_move guard_fraction {args.echo_move}")

    width = CHIP_BRANCHES * (2 if branches > CHIP_BRANCHES else 1)
    samples = np.zeros((n_adc, width), dtype=np.int16)
    samples[:, :branches] = np.clip(np.round(real.T), -32768, 32767).astype(np.int16)
    print(f"gen: {n_adc} ADC samples per branch, {time.time() - started:.1f} s")

    # Record the true channel per symbol at every carrier
    channel = []
    echo_delay = np.zeros(args.symbols)
    for index, mode in enumerate(modes):
        plan = plans[mode]
        freq = (np.arange(plan.k_active) - plan.kc) / plan.n_fft
        middle = int(min(n_adc - 1, round(start_adc[index])))
        response = np.zeros((branches, plan.k_active), dtype=np.complex128)
        for p, g in zip(paths, gains):
            d = p["delay"][min(middle, len(p["delay"]) - 1)]
            gain = g[:, min(middle, g.shape[1] - 1)]
            response += gain[:, None] * np.exp(-2j * np.pi * freq * d)[None, :]
        if early_ramp is not None:
            response += early_ramp[middle] * np.exp(2j * np.pi * freq * args.early_path[0])[None, :]
        if args.noise_only:
            response[:] = 0
        channel.append(response)
        if len(paths) > 1:
            echo_delay[index] = paths[-1]["delay"][min(middle, len(paths[-1]["delay"]) - 1)]

    meta = {
        "mode": args.mode, "guard_den": guard_den, "branches": branches,
        "adc_branches": min(branches, CHIP_BRANCHES),
        "adc_slave_branches": max(0, branches - CHIP_BRANCHES),
        "fs_adc": args.fs_adc, "fs_el": args.fs_el, "if_hz": args.if_hz,
        "cfo_hz": args.cfo, "sfo_ppm": args.sfo, "snr_db": [float(v) for v in args.snr],
        "n_symbols": args.symbols, "n_adc": n_adc, "qam": args.qam,
        "first_symbol": args.first_symbol, "seed": args.seed,
        "channel": args.channel, "doppler_hz": args.doppler, "lead_in": args.lead_in,
        "path_delay": float(paths[-1]["delay"][0]) if len(paths) > 1 else 0.0,
        "path_gain_db": args.path_gain if len(paths) > 1 else None,
    }
    with open(os.path.join(args.output, "meta.txt"), "w") as handle:
        for key, value in meta.items():
            if isinstance(value, list):
                value = " ".join(f"{v:g}" for v in value)
            handle.write(f"{key} {value}\n")
        for event in events:
            handle.write(f"event {event}\n")

    with open(os.path.join(args.output, "truth.txt"), "w") as handle:
        for index in range(args.symbols):
            mask = int(sum(1 << b for b in range(MAX_BRANCHES) if alive[index, b]))
            handle.write(f"{args.first_symbol + index} {start_adc[index]:.4f} {mask:x} {tps_bits[index]}\n")

    flat = np.concatenate(cells)
    if not args.no_hex:
        ool_hexio.write_adc_hex(os.path.join(args.output, "adc.hex"), samples[:, :CHIP_BRANCHES])
        if branches > CHIP_BRANCHES:
            ool_hexio.write_adc_hex(os.path.join(args.output, "adc_slave.hex"), samples[:, CHIP_BRANCHES:])
        ool_hexio.write_cells_hex(os.path.join(args.output, "cells.hex"), flat)
        print(f"gen: hex files written, {time.time() - started:.1f} s")

    offsets = np.cumsum([0] + [len(c) for c in cells])
    np.savez(os.path.join(args.output, "gen.npz"),
             adc=samples, cells=flat, cell_offsets=offsets,
             symbol_modes=np.array([tb.MODES[m][0] for m in modes]),
             symbol_index=args.first_symbol + np.arange(args.symbols),
             start_adc=start_adc, alive=alive, tps_bits=tps_bits,
             channel=np.concatenate(channel, axis=1), noise_sigma=sigma, snr_db=args.snr,
             echo_delay=echo_delay, impulse_bursts=np.array(bursts, dtype=np.int64).reshape(-1, 5),
             tx_power=tx_power, meta=json.dumps(meta), events=json.dumps(events))
    print(f"gen: done, output in {args.output}, {time.time() - started:.1f} s")


if __name__ == "__main__":
    main()
