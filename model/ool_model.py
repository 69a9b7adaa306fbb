"""Reference receiver model."""

import argparse
import json
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ool_hexio  # noqa: E402
import ool_tables as tb  # noqa: E402

RESAMPLE_TAPS = 64
RESAMPLE_PHASES = 1024
RESAMPLE_BETA = 7.5
BACKOFF = 16
PATH_FRACTION = 32 / 256
QUALITY_THR = 96 / 256
RECOVER_PASSES = 2
LOSS_SYMBOLS = 4
NOISE_SMOOTH = 0.25
FIR_TAPS = 49
FIR_BETA = 5.0
ADC_RMS = 360.0
GUARD_DENS = (32, 16, 8, 4)


# ---------------------------------------------------------------- input

def load_run(directory):
    """Read a generator folder, preferring gen.npz."""
    path = os.path.join(directory, "gen.npz")
    run = {}
    if os.path.exists(path):
        data = np.load(path)
        run["adc"] = data["adc"]
        run["cells"] = data["cells"]
        run["cell_offsets"] = data["cell_offsets"]
        run["symbol_modes"] = data["symbol_modes"]
        run["symbol_index"] = data["symbol_index"]
        run["start_adc"] = data["start_adc"]
        run["alive"] = data["alive"]
        run["channel"] = data["channel"]
        run["meta"] = json.loads(str(data["meta"]))
        run["tps_bits"] = data["tps_bits"]
        return run
    meta = {}
    with open(os.path.join(directory, "meta.txt")) as handle:
        for line in handle:
            key, _, value = line.strip().partition(" ")
            if key != "event":
                meta[key] = value
    for key in ("guard_den", "branches", "n_symbols", "n_adc", "qam", "first_symbol", "seed"):
        meta[key] = int(meta[key])
    for key in ("fs_adc", "fs_el", "if_hz", "cfo_hz", "sfo_ppm"):
        meta[key] = float(meta[key])
    meta["snr_db"] = [float(v) for v in meta["snr_db"].split()]
    truth = np.loadtxt(os.path.join(directory, "truth.txt"), dtype=str, ndmin=2)
    run["meta"] = meta
    run["adc"] = ool_hexio.read_adc_hex(os.path.join(directory, "adc.hex"))
    slave = os.path.join(directory, "adc_slave.hex")
    if os.path.exists(slave):
        run["adc"] = np.concatenate([run["adc"], ool_hexio.read_adc_hex(slave)], axis=1)
    run["start_adc"] = truth[:, 1].astype(float)
    run["symbol_index"] = truth[:, 0].astype(int)
    run["alive"] = np.array([[(int(m, 16) >> b) & 1 for b in range(8)] for m in truth[:, 2]], bool)
    run["tps_bits"] = truth[:, 3].astype(int)
    cells = ool_hexio.read_cells_hex(os.path.join(directory, "cells.hex"))
    sizes = split_cells(cells, meta, len(truth))
    run["cells"] = cells
    run["cell_offsets"] = np.cumsum([0] + sizes)
    run["symbol_modes"] = np.array([2048 if s == tb.MODES["2k"][1] else 8192 for s in sizes])
    return run


def split_cells(cells, meta, count):
    """Symbol sizes of cells.hex, allowing one switch from 8K to 2K."""
    k8, k2 = tb.MODES["8k"][1], tb.MODES["2k"][1]
    if meta["mode"] == "2k":
        return [k2] * count
    eights = (len(cells) - count * k2) // (k8 - k2)
    return [k8] * eights + [k2] * (count - eights)


def tx_cells(run, symbol):
    first, last = run["cell_offsets"][symbol], run["cell_offsets"][symbol + 1]
    return run["cells"][first:last]


# ---------------------------------------------------------------- quantization

def quantize(values, frac_bits, total_bits):
    """Round to frac_bits fractional bits and saturate to total_bits signed."""
    scale = float(1 << frac_bits)
    top = (1 << (total_bits - 1)) - 1
    if np.iscomplexobj(values):
        return (np.clip(np.round(values.real * scale), -top - 1, top)
                + 1j * np.clip(np.round(values.imag * scale), -top - 1, top)) / scale
    return np.clip(np.round(values * scale), -top - 1, top) / scale


def block_scale(values, bits):
    """Scale by a power of two so the peak fits bits, return scaled values and exponent."""
    peak = max(np.max(np.abs(values.real)), np.max(np.abs(values.imag)), 1e-30)
    exponent = int(np.floor(np.log2((1 << (bits - 1)) - 1) - np.log2(peak)))
    return values * 2.0 ** exponent, exponent


class FloatHooks:
    """Quantization hooks of the floating-point receiver (identity)."""

    name = "float"

    def adc(self, samples):
        return samples.astype(np.float64)

    def mixer(self, values):
        return values

    def resampler(self, values):
        return values

    def fft(self, window, n_fft):
        return np.fft.fft(window, axis=-1) / np.sqrt(n_fft)

    def delay_line(self, cells):
        return cells

    def channel(self, estimate):
        return estimate

    def fir(self, taps):
        return taps

    def weight(self, weights):
        return weights

    def output(self, cells, csi):
        return cells, csi


class FixedHooks(FloatHooks):
    """Fixed-point formats of the datapath."""

    name = "fixed"

    def __init__(self, adc_rms=ADC_RMS):
        self.adc_rms = adc_rms
        self.gain = None

    def adc(self, samples):
        # Stand in for the settled AGC with one gain per branch
        samples = samples.astype(np.float64)
        rms = np.sqrt(np.mean(samples ** 2, axis=0)) + 1e-12
        self.gain = self.adc_rms / rms
        return np.clip(np.round(samples * self.gain), -2048, 2047)

    def mixer(self, values):
        return quantize(values, 0, 12)

    def resampler(self, values):
        return quantize(values, 0, 12)

    def fft(self, window, n_fft):
        # Scale the window into 18 bits, run radix-2 stages with 16-bit twiddles
        # Leave two bits of headroom for growth the shift schedule does not remove
        scaled, exponent = block_scale(window, 16)
        data = quantize(scaled, 0, 18)
        out = fixed_fft(data, n_fft)
        return out * 2.0 ** (-exponent) / np.sqrt(n_fft) * self.fft_gain

    fft_gain = 1.0

    def delay_line(self, cells):
        scaled, exponent = block_scale(cells, 16)
        return quantize(scaled, 0, 16) * 2.0 ** (-exponent)

    def channel(self, estimate):
        scaled, exponent = block_scale(estimate, 16)
        return quantize(scaled, 0, 16) * 2.0 ** (-exponent)

    def fir(self, taps):
        return quantize(taps, 14, 16)

    def weight(self, weights):
        scaled, exponent = block_scale(weights.astype(np.complex128), 16)
        return (quantize(scaled, 0, 16) * 2.0 ** (-exponent)).real

    def output(self, cells, csi):
        return quantize(cells, 12, 16), np.clip(np.round(csi * 16), 0, 65535) / 16


_TWIDDLES = {}


def fixed_fft(data, n_fft):
    """Radix-2 decimation-in-frequency FFT with 16-bit twiddles and a shift per two stages."""
    if n_fft not in _TWIDDLES:
        _TWIDDLES[n_fft] = quantize(np.exp(-2j * np.pi * np.arange(n_fft // 2) / n_fft), 14, 16)
    twiddle = _TWIDDLES[n_fft]
    stages = int(np.log2(n_fft))
    x = data.reshape(-1, n_fft).copy()
    for stage in range(stages):
        span = n_fft >> (stage + 1)
        x = x.reshape(x.shape[0], -1, 2, span)
        top = x[:, :, 0, :]
        bottom = x[:, :, 1, :]
        tw = twiddle[:: (1 << stage)][:span]
        upper = top + bottom
        lower = (top - bottom) * tw
        x = np.stack([upper, lower], axis=2).reshape(x.shape[0], n_fft)
        # Drop one bit on odd stages to keep the 18-bit range
        if stage % 2 == 1:
            x = quantize(x / 2, 0, 18)
        else:
            x = quantize(x, 0, 18)
    shift = stages // 2
    order = bit_reverse(n_fft)
    return x[:, order].reshape(data.shape) * 2.0 ** shift


_BITREV = {}


def bit_reverse(n_fft):
    if n_fft not in _BITREV:
        bits = int(np.log2(n_fft))
        index = np.arange(n_fft)
        rev = np.zeros(n_fft, dtype=np.int64)
        for b in range(bits):
            rev |= ((index >> b) & 1) << (bits - 1 - b)
        _BITREV[n_fft] = rev
    return _BITREV[n_fft]


# ---------------------------------------------------------------- resampler

def resample_table(cutoff):
    half = RESAMPLE_TAPS // 2
    frac = np.arange(RESAMPLE_PHASES + 1) / RESAMPLE_PHASES
    offsets = np.arange(-half + 1, half + 1)
    t = offsets[None, :] - frac[:, None]
    window = np.i0(RESAMPLE_BETA * np.sqrt(np.clip(1 - (t / half) ** 2, 0, None))) / np.i0(RESAMPLE_BETA)
    kernel = 2 * cutoff * np.sinc(2 * cutoff * t) * window
    kernel /= kernel.sum(axis=1, keepdims=True)
    return kernel, offsets


class Resampler:
    """Ideal low-pass resampler from the ADC rate to the elementary rate."""

    def __init__(self, fs_adc, fs_el):
        self.table, self.offsets = resample_table(0.5 * fs_el / fs_adc)

    def __call__(self, signal, positions, chunk=1 << 15):
        out = np.zeros(signal.shape[:-1] + (len(positions),), dtype=np.complex128)
        length = signal.shape[-1]
        for first in range(0, len(positions), chunk):
            pos = positions[first:first + chunk]
            base = np.floor(pos)
            frac = (pos - base) * RESAMPLE_PHASES
            phase = np.floor(frac).astype(np.intp)
            alpha = (frac - phase)[:, None]
            weights = (1 - alpha) * self.table[phase] + alpha * self.table[phase + 1]
            index = base.astype(np.int64)[:, None] + self.offsets[None, :]
            valid = (index >= 0) & (index < length)
            taps = signal[..., np.clip(index, 0, length - 1)] * valid
            out[..., first:first + chunk] = np.einsum("...ij,ij->...i", taps, weights)
        return out


# ---------------------------------------------------------------- frequency FIR

def fir_prototype(guard_den, n_fft):
    """Real 49-tap interpolate-by-3 prototype for a guard ratio, each phase of unit gain."""
    guard = n_fft // guard_den
    passband = (guard / 2 + BACKOFF) / n_fft
    stop = min(1.0 / 3.0 - passband, passband + 0.08)
    # Keep the cutoff below a third of the column rate, else the set is a Nyquist
    # filter and the residual at the pilots carries no noise.
    cutoff = passband + 0.3 * (stop - passband)
    j = np.arange(FIR_TAPS) - FIR_TAPS // 2
    taps = 2 * cutoff * np.sinc(2 * cutoff * j) * np.kaiser(FIR_TAPS, FIR_BETA)
    for phase in range(3):
        sel = (j - phase) % 3 == 0
        taps[sel] /= taps[sel].sum()
    return taps


def fir_centre(guard_den, n_fft):
    return n_fft / guard_den / 2


def fir_noise_factor(taps):
    """Ratio of raw-pilot noise to the residual noise after filtering, equal column noise."""
    centre = FIR_TAPS // 2
    column_taps = taps[centre % 3::3]
    middle = np.argmin(np.abs(np.arange(centre % 3, FIR_TAPS, 3) - centre))
    residual = np.sum(column_taps ** 2) - 2 * column_taps[middle] + 1
    return 1.0 / residual


def frequency_interp(columns, taps, centre, n_fft, kc):
    """Interpolate column estimates (.., C) at carriers 3c onto every carrier."""
    count = columns.shape[-1]
    k_active = 3 * (count - 1) + 1
    freq_col = 3 * np.arange(count) - kc
    derot = columns * np.exp(2j * np.pi * freq_col * centre / n_fft)
    half = FIR_TAPS // 2
    out = np.zeros(columns.shape[:-1] + (k_active,), dtype=np.complex128)
    carriers = np.arange(k_active)
    for j in range(-half, half + 1):
        source = carriers - j
        on_column = source % 3 == 0
        col = np.clip(source // 3, 0, count - 1)
        out[..., on_column] += taps[j + half] * derot[..., col[on_column]]
    freq = carriers - kc
    return out * np.exp(-2j * np.pi * freq * centre / n_fft)


# ---------------------------------------------------------------- receiver

class Receiver:
    """Floating or fixed-point receiver over one generator run."""

    def __init__(self, run, hooks, genie=False, interp="linear", log=print):
        self.run = run
        self.meta = run["meta"]
        self.hooks = hooks
        self.genie = genie
        self.interp = interp
        self.log = log
        self.events = []
        self.fs_adc = self.meta["fs_adc"]
        self.fs_el = self.meta["fs_el"]
        self.if_hz = self.meta["if_hz"]
        self.branches = int(self.meta["branches"])
        self.tables = tb.load_tables()
        self.plans = {m: tb.CarrierPlan(m, self.tables) for m in ("2k", "8k")}
        self.resampler = Resampler(self.fs_adc, self.fs_el)
        adc = run["adc"][:, :self.branches]
        self.adc = hooks.adc(adc).T / 16.0

    def event(self, symbol, text):
        self.events.append({"symbol": int(symbol), "event": text})
        self.log(f"model: symbol {symbol}: {text}")

    # mixing
    def mix(self, lo, hi, freq, phase):
        m = np.arange(lo, hi)
        nco = np.exp(-1j * (phase[:, None] + 2 * np.pi * (self.if_hz + freq[:, None]) * (m[None, :] - lo) / self.fs_adc))
        return self.hooks.mixer(2 * self.adc[:, lo:hi] * nco)

    # acquisition
    def acquire(self, start_adc=0):
        """Guard correlation, integer search and pilot phase on a nominal-rate stream."""
        step = self.fs_adc / self.fs_el
        span = int(min(self.adc.shape[1] - start_adc - RESAMPLE_TAPS, 6 * 10240 * step))
        positions = start_adc + np.arange(int(span / step))
        positions = start_adc + np.arange(int(span / step)) * step
        lo = start_adc
        hi = int(np.ceil(positions[-1])) + RESAMPLE_TAPS
        zero = np.zeros(self.branches)
        mixed = self.mix(lo, hi, zero, zero)
        stream = self.resampler(mixed, positions - lo)

        best = None
        for mode in ("2k", "8k"):
            n_fft = tb.MODES[mode][0]
            if len(positions) < 4 * (n_fft + n_fft // 4):
                continue
            product = (stream[:, n_fft:] * np.conj(stream[:, :-n_fft])).sum(axis=0)
            energy = 0.5 * (np.abs(stream[:, n_fft:]) ** 2 + np.abs(stream[:, :-n_fft]) ** 2).sum(axis=0)
            cum_p = np.concatenate([[0], np.cumsum(product)])
            cum_e = np.concatenate([[0], np.cumsum(energy)])
            for guard_den in GUARD_DENS:
                guard = n_fft // guard_den
                total = n_fft + guard
                corr = cum_p[guard:] - cum_p[:-guard]
                power = cum_e[guard:] - cum_e[:-guard]
                metric = np.abs(corr) / np.maximum(power, 1e-30)
                periods = len(metric) // total
                if periods < 3:
                    continue
                peaks = [p * total + int(np.argmax(metric[p * total:(p + 1) * total])) for p in range(periods)]
                spacing = np.diff(peaks)
                tolerance = max(2, guard // 16)
                repeats = np.abs(spacing - total) <= tolerance
                run_ok = any(repeats[i:i + 2].all() for i in range(len(repeats) - 1))
                value = float(np.median([metric[p] for p in peaks]))
                score = value if run_ok else value * 0.1
                if best is None or score > best["score"]:
                    best = {"score": score, "mode": mode, "guard_den": guard_den, "peaks": peaks,
                            "corr": corr, "value": value}
        if best is None:
            return None
        mode, guard_den = best["mode"], best["guard_den"]
        n_fft = tb.MODES[mode][0]
        guard = n_fft // guard_den
        # The moving sum starting at the guard start covers the whole guard copy
        peaks = np.array(best["peaks"])
        phase_sum = sum(best["corr"][p] for p in peaks)
        frac_cfo = np.angle(phase_sum) / (2 * np.pi * n_fft) * self.fs_el
        start = int(peaks[0])
        return {"mode": mode, "guard_den": guard_den, "start_el": start, "frac_cfo": frac_cfo,
                "metric": best["value"], "stream_start": start_adc}

    def integer_search(self, mode, guard_den, start_adc, cfo, count=2):
        plan = self.plans[mode]
        n_fft = plan.n_fft
        guard = n_fft // guard_den
        step = self.fs_adc / self.fs_el
        accum = np.zeros(n_fft)
        spectra = []
        phase = np.zeros(self.branches)
        freq = np.full(self.branches, cfo)
        for symbol in range(count + 2):
            pos = start_adc + (symbol * (n_fft + guard) + guard - BACKOFF + np.arange(n_fft)) * step
            lo = int(np.floor(pos[0])) - RESAMPLE_TAPS
            hi = int(np.ceil(pos[-1])) + RESAMPLE_TAPS
            mixed = self.mix(lo, hi, freq, phase + 2 * np.pi * (self.if_hz + cfo) * lo / self.fs_adc)
            window = self.resampler(mixed, pos - lo)
            spectrum = np.fft.fft(window, axis=-1)
            spectra.append(spectrum)
            if symbol < count:
                accum += (np.abs(spectrum) ** 2).sum(axis=0)
        limit = int(np.ceil(280e3 / (self.fs_el / n_fft)))
        scores = []
        for shift in range(-limit, limit + 1):
            scores.append(accum[(plan.bins[plan.cp] + shift) % n_fft].sum())
        scores = np.array(scores)
        order = np.argsort(scores)[::-1]
        shift = int(order[0]) - limit
        margin = scores[order[0]] / max(scores[order[1]], 1e-30)

        # Pick the scattered-pilot phase with the most power
        power = []
        for phase_index in range(4):
            sp = (plan.carriers % tb.SP_SPACING == tb.SP_STEP * phase_index) & ~plan.cp_mask
            bins = (plan.bins[sp] + shift) % n_fft
            power.append((np.abs(spectra[0][:, bins]) ** 2).sum())
        pilot_phase = int(np.argmax(power))
        return shift, margin, pilot_phase

    # main symbol loop
    def run_symbols(self):
        run = self.run
        meta = self.meta
        starts = run["start_adc"]
        n_tx = len(starts)
        tx_modes = ["2k" if n == 2048 else "8k" for n in run["symbol_modes"]]
        guard_den = int(meta["guard_den"])
        if self.genie:
            mode = tx_modes[0]
            step = self.fs_adc / (self.fs_el * (1 + meta["sfo_ppm"] * 1e-6))
            pos = starts[0]
            freq = np.full(self.branches, meta["cfo_hz"])
            first_tx = 0
            rx_index = int(run["symbol_index"][0])
            self.event(rx_index, f"genie start mode {mode} guard 1/{guard_den}")
            lock_symbol = rx_index
        else:
            acq = self.acquire()
            if acq is None:
                self.event(0, "acquisition failed")
                return None
            mode, guard_den = acq["mode"], acq["guard_den"]
            step = self.fs_adc / self.fs_el
            pos = acq["stream_start"] + acq["start_el"] * step
            shift, margin, pilot_phase = self.integer_search(mode, guard_den, pos, acq["frac_cfo"])
            n_fft = tb.MODES[mode][0]
            cfo = acq["frac_cfo"] + shift * self.fs_el / n_fft
            freq = np.full(self.branches, cfo)
            # Skip the symbols spent on acquisition
            acq_symbols = 6
            pos += acq_symbols * (n_fft + n_fft // guard_den) * step
            rx_index = pilot_phase + acq_symbols
            first_tx = None
            self.event(rx_index, f"acquired mode {mode} guard 1/{guard_den} cfo {cfo:.0f} Hz "
                       f"integer {shift} margin {margin:.2f} pilot phase {pilot_phase}")
            lock_symbol = None

        plan = self.plans[mode]
        n_fft, k_active, kc = plan.n_fft, plan.k_active, plan.kc
        guard = n_fft // guard_den
        total = n_fft + guard
        phase = np.zeros(self.branches)
        phase_ref = int(np.floor(pos)) - RESAMPLE_TAPS

        records = []
        offset = 0
        prev_cp = None
        prev_sp_sum = None
        freq_int = np.zeros(self.branches)
        states = ["VALID"] * self.branches
        passes = [0] * self.branches
        fail_run = 0
        track_count = 0
        carrier_kp, carrier_ki = 2.0 ** -3, 2.0 ** -6
        clock_gain = 0.125
        while True:
            window_pos = pos + (guard - BACKOFF + np.arange(n_fft)) * step
            lo = int(np.floor(window_pos[0])) - RESAMPLE_TAPS
            hi = int(np.ceil(window_pos[-1])) + RESAMPLE_TAPS
            if hi >= self.adc.shape[1]:
                break
            # Advance each NCO phase to this window, then mix and resample
            phase = phase + 2 * np.pi * (self.if_hz + freq) * (lo - phase_ref) / self.fs_adc
            phase_ref = lo
            mixed = self.mix(lo, hi, freq, phase)
            window = self.hooks.resampler(self.resampler(mixed, window_pos - lo))
            spectrum = self.hooks.fft(window, n_fft)
            cells = spectrum[:, plan.bins]
            energy = np.mean(np.abs(window) ** 2, axis=1)

            # Find the transmitted symbol this window belongs to
            tx = int(np.argmin(np.abs(starts - pos)))
            if self.genie:
                tx = first_tx + len(records)
            if tx >= n_tx or abs(starts[tx] - pos) > guard * step:
                tx = -1
            if not self.genie and tx >= 0 and (run["symbol_index"][tx] - rx_index) % 4 != 0:
                tx = -1

            # Score each branch on the continual pilots
            sp_mask = plan.sp_mask(rx_index)
            cp_now = cells[:, plan.cp]
            valid = np.ones(self.branches, bool)
            if prev_cp is not None:
                rotate = np.exp(2j * np.pi * (plan.cp - kc) * records[-1]["move"] / n_fft)
                product = (cp_now * np.conj(prev_cp * rotate)).sum(axis=1)
                cp_energy = 0.5 * (np.abs(cp_now) ** 2 + np.abs(prev_cp) ** 2).sum(axis=1)
                valid = np.abs(product) > QUALITY_THR * cp_energy
            else:
                product = np.zeros(self.branches, complex)
            floor = 1e-3 * np.median(energy) if np.median(energy) > 0 else 1e-12
            valid &= energy > floor
            prev_cp = cp_now

            # Update branch states
            admitted_now = np.zeros(self.branches, bool)
            for b in range(self.branches):
                if states[b] == "VALID":
                    if valid[b]:
                        admitted_now[b] = True
                    else:
                        states[b] = "LOST"
                        passes[b] = 0
                        self.event(rx_index, f"branch {b} excluded")
                elif states[b] == "LOST":
                    passes[b] = passes[b] + 1 if valid[b] else 0
                    if passes[b] >= RECOVER_PASSES:
                        states[b] = "RECOVERING"
                        self.event(rx_index, f"branch {b} recovering")
                elif states[b] == "RECOVERING" and not valid[b]:
                    states[b] = "LOST"
                    passes[b] = 0

            # Track carrier and clock once acquired
            sp_sum = None
            if not self.genie and prev_sp_sum is not None or not self.genie:
                sp_carriers = np.nonzero(sp_mask)[0]
                pilots = cells[:, sp_carriers] / plan.pilot_value()[sp_carriers]
                sp_sum = (pilots[:, 1:] * np.conj(pilots[:, :-1]) * valid[:, None]).sum()
            if not self.genie:
                t_sym = total / self.fs_el
                if len(records) > 0:
                    theta = np.angle(product)
                    error = theta / (2 * np.pi * t_sym) * valid
                    freq_int += carrier_ki * error
                    freq = freq + carrier_kp * error + carrier_ki * error
                    # Take a lost branch's carrier offset from the surviving branches
                    lost = np.array([st != "VALID" for st in states])
                    if lost.any() and (~lost).any():
                        freq[lost] = freq[~lost].mean()
                if prev_sp_sum is not None:
                    drift = -np.angle(sp_sum * np.conj(prev_sp_sum)) * n_fft / (2 * np.pi * tb.SP_SPACING)
                    drift += records[-1]["move"]
                    step = step * (1 + clock_gain * drift / total)
                prev_sp_sum = sp_sum
                track_count += 1
                if lock_symbol is None and track_count >= 6:
                    lock_symbol = rx_index
                    self.event(rx_index, "LOCK")

            records.append({"rx": rx_index, "tx": tx, "cells": self.hooks.delay_line(cells),
                            "valid": valid.copy(), "offset": offset, "move": 0, "pos": pos,
                            "state": list(states)})

            # Place the next window, following the first path of the pilot snapshot
            move = 0
            if len(records) >= 4 and not self.genie:
                move = self.window_move(records, plan, guard)
            records[-1]["move"] = move
            offset += move
            pos += (total + move) * step
            rx_index += 1

        self.lock_symbol = lock_symbol
        self.mode = mode
        self.guard_den = guard_den
        return records

    def window_move(self, records, plan, guard):
        """Move the window so that the first path sits BACKOFF samples into it."""
        n_fft, kc = plan.n_fft, plan.kc
        count = (plan.k_active - 1) // 3 + 1
        columns = np.zeros(count, dtype=np.complex128)
        latest = records[-1]
        # Use the combined column power profile of all branches
        profile = np.zeros(n_fft // 3 + 1)
        for b in range(records[-1]["cells"].shape[0]):
            columns[:] = 0
            for record in records[-4:]:
                if not record["valid"][b]:
                    continue
                sel = plan.carriers % tb.SP_SPACING == tb.SP_STEP * (record["rx"] % 4)
                k = plan.carriers[sel]
                rotate = np.exp(2j * np.pi * (k - kc) * (latest["offset"] - record["offset"]) / n_fft)
                columns[k // 3] = record["cells"][b, k] / plan.pilot_value()[k] * rotate
            spectrum = np.zeros(n_fft // 3 + 1, dtype=np.complex128)
            spectrum[(np.arange(count) * 1 - kc // 3) % len(spectrum)] = columns
            profile += np.abs(np.fft.ifft(spectrum)) ** 2
        length = len(profile)
        delays = np.arange(length)
        delays = np.where(delays > length * 3 // 4, delays - length, delays)
        peak = profile.max()
        if peak <= 0:
            return 0
        candidates = delays[profile > PATH_FRACTION * peak]
        first = candidates.min() * n_fft / (3 * length)
        target = first - BACKOFF
        if abs(target) <= 2:
            return 0
        return int(np.clip(target, -guard // 8, guard // 8))

    # channel estimation and combining
    def equalize(self, records):
        plan = self.plans[self.mode]
        n_fft, k_active, kc = plan.n_fft, plan.k_active, plan.kc
        count = (k_active - 1) // 3 + 1
        n_sym = len(records)
        branches = self.branches
        taps = self.hooks.fir(fir_prototype(self.guard_den, n_fft))
        centre = fir_centre(self.guard_den, n_fft)
        factor = fir_noise_factor(taps)
        pilot = plan.pilot_value()
        col_freq = 3 * np.arange(count) - kc

        # Collect pilot nodes per symbol and column
        nodes = np.zeros((n_sym, branches, count), dtype=np.complex128)
        node_ok = np.zeros((n_sym, branches, count), dtype=bool)
        offsets = np.array([r["offset"] for r in records], dtype=float)
        for j, record in enumerate(records):
            sel = plan.sp_mask(record["rx"])
            k = plan.carriers[sel]
            nodes[j][:, k // 3] = record["cells"][:, k] / pilot[k]
            node_ok[j][:, k // 3] = record["valid"][:, None]

        results = []
        noise = np.full(branches, np.nan)
        for m, record in enumerate(records):
            rx = record["rx"]
            column_phase = (rx - np.arange(count)) % 4
            j0 = m - column_phase
            estimate = np.zeros((branches, count), dtype=np.complex128)
            usable = np.ones(branches, bool)

            # Interpolate every column in time from rotated nodes
            def node(index):
                index = np.asarray(index)
                inside = (index >= 0) & (index < n_sym)
                clipped = np.clip(index, 0, n_sym - 1)
                rot = np.exp(2j * np.pi * col_freq * (offsets[m] - offsets[clipped]) / n_fft)
                cols = np.arange(count)
                value = nodes[clipped, :, cols].T * rot[None, :]
                ok = node_ok[clipped, :, cols].T & inside[None, :]
                return value, ok

            v0, ok0 = node(j0)
            v1, ok1 = node(j0 + 4)
            t = (m - j0) / 4.0
            linear = v0 + t[None, :] * (v1 - v0)
            both = ok0 & ok1
            if self.interp == "cubic":
                vm, okm = node(j0 - 4)
                v2, ok2 = node(j0 + 8)
                x = t
                cubic = (-x * (x - 1) * (x - 2) / 6 * vm + (x + 1) * (x - 1) * (x - 2) / 2 * v0
                         - (x + 1) * x * (x - 2) / 2 * v1 + (x + 1) * x * (x - 1) / 6 * v2)
                four = both & okm & ok2
                estimate = np.where(four, cubic, np.where(both, linear, np.where(ok0, v0, v1)))
            else:
                estimate = np.where(both, linear, np.where(t[None, :] < 0.5, np.where(ok0, v0, v1), np.where(ok1, v1, v0)))
            any_node = ok0 | ok1
            usable = any_node.all(axis=1)
            estimate = self.hooks.channel(estimate)

            # Interpolate across frequency and estimate the noise
            h = self.hooks.channel(frequency_interp(estimate, taps, centre, n_fft, kc))
            sel = plan.sp_mask(rx)
            k = plan.carriers[sel]
            raw = record["cells"][:, k] / pilot[k]
            residual = np.mean(np.abs(raw - h[:, k]) ** 2, axis=1) * factor
            sigma2 = residual * (16.0 / 9.0)
            for b in range(branches):
                if record["valid"][b]:
                    if np.isnan(noise[b]):
                        noise[b] = sigma2[b]
                    else:
                        noise[b] += NOISE_SMOOTH * (sigma2[b] - noise[b])
            results.append({"h": h, "noise": noise.copy(), "linear_ok": (both.all(axis=1))})

        # Admit branches and combine
        out = []
        admitted_prev = np.ones(branches, bool)
        state = ["VALID"] * branches
        for m, record in enumerate(records):
            h = results[m]["h"]
            noise_m = results[m]["noise"]
            admitted = np.zeros(branches, bool)
            for b in range(branches):
                rec_state = record["state"][b]
                if rec_state == "VALID":
                    admitted[b] = record["valid"][b]
                    if state[b] != "VALID" and admitted[b]:
                        state[b] = "VALID"
                elif rec_state == "RECOVERING":
                    ready = all(records[i]["valid"][b] for i in range(max(0, m - 3), min(n_sym, m + 4)))
                    if ready and record["valid"][b]:
                        admitted[b] = True
                        if state[b] != "VALID":
                            self.event(record["rx"], f"branch {b} readmitted")
                            # Later symbols see the branch as valid again
                            for later in records[m + 1:]:
                                if later["state"][b] == "RECOVERING":
                                    later["state"][b] = "VALID"
                            state[b] = "VALID"
                else:
                    state[b] = "LOST"
            weight = self.hooks.weight(np.where(admitted & np.isfinite(noise_m), 1.0 / np.maximum(noise_m, 1e-30), 0.0))
            y = record["cells"]
            num = (weight[:, None] * np.conj(h) * y).sum(axis=0)
            den = (weight[:, None] * np.abs(h) ** 2).sum(axis=0)
            with np.errstate(divide="ignore", invalid="ignore"):
                cell = np.where(den > 0, num / np.maximum(den, 1e-30), 0)
                per_branch = np.where(np.abs(h) > 0, y / np.where(np.abs(h) > 0, h, 1), 0)
            cell, csi = self.hooks.output(cell, den)
            out.append({"rx": record["rx"], "tx": record["tx"], "cells": cell, "csi": csi,
                        "branch_cells": per_branch, "admitted": admitted})
        return out


# ---------------------------------------------------------------- MER

def mer_db(received, reference):
    error = np.sum(np.abs(received - reference) ** 2)
    signal = np.sum(np.abs(reference) ** 2)
    return float(10 * np.log10(signal / max(error, 1e-30)))


def measure(run, outputs, plans, skip, count=None, branches=1):
    """MER per branch and combined over data cells of the symbols after skip."""
    chosen = [o for o in outputs if o["tx"] >= 0][skip:]
    if count:
        chosen = chosen[:count]
    if not chosen:
        return None
    combined_rx, combined_tx = [], []
    branch_rx = [[] for _ in range(branches)]
    branch_tx = [[] for _ in range(branches)]
    for o in chosen:
        mode = "2k" if run["symbol_modes"][o["tx"]] == 2048 else "8k"
        plan = plans[mode]
        if len(o["cells"]) != plan.k_active:
            continue
        data = plan.data_mask(run["symbol_index"][o["tx"]])
        ref = tx_cells(run, o["tx"])[data]
        combined_rx.append(o["cells"][data])
        combined_tx.append(ref)
        for b in range(branches):
            if o["admitted"][b]:
                branch_rx[b].append(o["branch_cells"][b][data])
                branch_tx[b].append(ref)
    result = {"symbols": len(combined_rx), "first_rx": chosen[0]["rx"], "first_tx": int(chosen[0]["tx"]),
              "combined": mer_db(np.concatenate(combined_rx), np.concatenate(combined_tx)), "branch": []}
    for b in range(branches):
        if branch_rx[b]:
            result["branch"].append(mer_db(np.concatenate(branch_rx[b]), np.concatenate(branch_tx[b])))
        else:
            result["branch"].append(None)
    return result


def run_model(directory, fixed=False, genie=False, interp="linear", skip=None, count=None, log=print):
    started = time.time()
    run = load_run(directory)
    hooks = FixedHooks() if fixed else FloatHooks()
    receiver = Receiver(run, hooks, genie=genie, interp=interp, log=log)
    log(f"model: {directory} {hooks.name}{' genie' if genie else ''} {interp} interpolation, "
        f"{receiver.branches} branches, {run['adc'].shape[0]} ADC samples")
    records = receiver.run_symbols()
    if records is None:
        return {"events": receiver.events, "mer": None}
    log(f"model: {len(records)} symbols demodulated, {time.time() - started:.1f} s")
    outputs = receiver.equalize(records)
    # Skip the time-interpolation fill and loop settling
    if skip is None:
        skip = 8
        if receiver.lock_symbol is not None:
            skip = max(skip, sum(1 for o in outputs if o["rx"] < receiver.lock_symbol + 7))
    result = measure(run, outputs, receiver.plans, skip, count, receiver.branches)
    if result:
        text = " ".join(f"b{b} {m:.2f}" for b, m in enumerate(result["branch"]) if m is not None)
        log(f"model: MER over {result['symbols']} symbols from rx {result['first_rx']} "
            f"(tx {result['first_tx']}): combined {result['combined']:.2f} dB, {text}")
    log(f"model: done, {time.time() - started:.1f} s")
    return {"directory": directory, "fixed": fixed, "genie": genie, "interp": interp,
            "mode": receiver.mode, "guard_den": receiver.guard_den,
            "mer": result, "events": receiver.events, "outputs": outputs}


def main():
    parser = argparse.ArgumentParser(description="reference receiver")
    parser.add_argument("directory")
    parser.add_argument("--fixed", action="store_true", help="apply the fixed-point formats")
    parser.add_argument("--genie", action="store_true", help="take timing and offsets from the truth")
    parser.add_argument("--interp", choices=["linear", "cubic"], default="linear")
    parser.add_argument("--skip", type=int, default=None, help="symbols to skip after lock before measuring")
    parser.add_argument("--count", type=int, default=None, help="symbols to measure")
    parser.add_argument("--json", metavar="OUT", help="write MER figures and events as JSON")
    parser.add_argument("--dump", metavar="OUT", help="write output cells as `sym carrier I Q csi flags`")
    args = parser.parse_args()
    result = run_model(args.directory, args.fixed, args.genie, args.interp, args.skip, args.count)
    if args.json:
        with open(args.json, "w") as handle:
            json.dump({k: v for k, v in result.items() if k != "outputs"}, handle, indent=1)
        print(f"model: wrote {args.json}")
    if args.dump:
        write_dump(args.dump, result)
        print(f"model: wrote {args.dump}")


def write_dump(path, result):
    tables = tb.load_tables()
    plan = tb.CarrierPlan(result["mode"], tables)
    with open(path, "w") as handle:
        for o in result["outputs"]:
            data = np.nonzero(plan.data_mask(o["rx"]))[0]
            i = np.round(o["cells"][data].real * 4096).astype(int)
            q = np.round(o["cells"][data].imag * 4096).astype(int)
            csi = np.clip(np.round(o["csi"][data] * 16), 0, 65535).astype(int)
            flags = 0 if o["admitted"].any() else 2
            for k, a, c, s in zip(data, i, q, csi):
                handle.write(f"{o['rx']} {k} {a} {c} {s} {flags}\n")


if __name__ == "__main__":
    main()
