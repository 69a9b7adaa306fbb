"""Model self-test."""

import filecmp
import inspect
import os
import pathlib
import sys
import tempfile
import traceback

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ool_gen  # noqa: E402
import ool_hexio  # noqa: E402
import ool_model  # noqa: E402
import ool_tables as tb  # noqa: E402


def generate(directory, seed, snr=30.0):
    ool_gen.main(["--mode", "2k", "--guard", "1/4", "--branches", "1", "--channel", "awgn",
                  "--snr", str(snr), "--symbols", "20", "--seed", str(seed), "-o", str(directory)])


def test_tables():
    tables = tb.load_tables()
    for mode in ("2k", "8k"):
        plan = tb.CarrierPlan(mode, tables)
        print(f"tables: {mode}")
        assert len(plan.cp) == tb.CP_COUNT[mode]
        assert len(plan.tps) == tb.TPS_COUNT[mode]
        assert plan.cp[0] == 0 and plan.cp[-1] == plan.k_active - 1
        assert np.all(np.diff(plan.cp) > 0) and np.all(np.diff(plan.tps) > 0)
        assert not set(plan.cp) & set(plan.tps)
        counts = {int(plan.data_mask(symbol).sum()) for symbol in range(4)}
        assert len(counts) == 1
    assert np.array_equal(tables["2k"]["cp"], tb.build_tables()["2k"]["cp"])
    signs = tb.lfsr_signs(4094)
    assert np.array_equal(signs[:2047], signs[2047:])


def test_generator_determinism(tmp_path):
    generate(tmp_path / "a", 7)
    generate(tmp_path / "b", 7)
    for name in ("adc.hex", "cells.hex", "truth.txt", "meta.txt"):
        print(f"determinism: {name}")
        assert filecmp.cmp(tmp_path / "a" / name, tmp_path / "b" / name, shallow=False)


def test_float_mer(tmp_path):
    generate(tmp_path, 11)
    result = ool_model.run_model(str(tmp_path), genie=True)
    print(f"float MER {result['mer']['combined']:.2f} dB")
    assert result["mer"]["combined"] > 25.0


def read_meta(directory):
    meta = {}
    events = []
    with open(directory / "meta.txt") as handle:
        for line in handle:
            key, _, value = line.strip().partition(" ")
            if key == "event":
                events.append(value.split())
            else:
                meta[key] = value
    return meta, events


def test_generator_options(tmp_path):
    ool_gen.main(["--mode", "2k", "--guard", "1/4", "--branches", "8", "--channel", "two-path",
                  "--doppler", "80", "--snr", "20,14,8,2,20,14,8,2", "--symbols", "12",
                  "--impulse", "300:1:8:20:0+2", "--die", "5:6.5:2", "--die", "7:9.25",
                  "--dropout", "6:2:3", "--seed", "5", "-o", str(tmp_path)])
    meta, events = read_meta(tmp_path)
    print(f"options: meta {meta['branches']} branches, {len(events)} events")
    assert meta["adc_branches"] == "4" and meta["adc_slave_branches"] == "4"
    assert meta["snr_db"].split() == ["20", "14", "8", "2", "20", "14", "8", "2"]
    run = ool_model.load_run(str(tmp_path))
    hex_run = ool_hexio.read_adc_hex(str(tmp_path / "adc_slave.hex"))
    assert np.array_equal(hex_run, run["adc"][:, 4:8])

    # Check the dead spans and the alive masks
    for kind, branch, first, count in (("die", 5, 6.5, 2), ("die", 7, 9.25, None), ("dropout", 6, 2, 3)):
        row = next(e for e in events if e[0] == kind and int(e[1]) == branch)
        lo, hi = int(row[5]), int(row[6])
        print(f"options: {kind} branch {branch} zero from {lo} to {hi}")
        assert np.all(run["adc"][lo:hi, branch] == 0)
        assert np.any(run["adc"][lo - 64:lo, branch] != 0)
        dead = [s for s in range(12) if not run["alive"][s, branch]]
        start = int(first)
        stop = 12 if count is None else int(np.ceil(first + count))
        assert dead == list(range(start, stop)), dead

    # Check that every burst sits on branches 0 and 2 only
    bursts = [e for e in events if e[0] == "impulse_burst"]
    assert len(bursts) >= 8
    for burst in bursts:
        lo, width = int(burst[2]), int(burst[4])
        peak = np.abs(run["adc"][lo:lo + width].astype(float)).max(axis=0)
        assert peak[0] > 16000 and peak[2] > 16000 and peak[1] < 16000


def test_branch_path_phases(tmp_path):
    phases = np.array([[22.5, -159.9], [-179.5, 38.1]])
    ool_gen.main(["--mode", "2k", "--guard", "1/4", "--branches", "2", "--channel", "static-two-path",
                  "--path-delay", "256", "--path-gain", "6", "--snr", "22", "--symbols", "4",
                  "--branch-path-phases", "22.5,-159.9;-179.5,38.1", "--no-hex", "-o", str(tmp_path)])

    # Fit both paths to each branch's channel, with the phase taken at the centre carrier
    plan = tb.CarrierPlan("2k")
    channel = np.load(tmp_path / "gen.npz")["channel"].reshape(2, -1, plan.k_active)
    offset = np.asarray(plan.carriers, dtype=float) - (plan.k_active - 1) / 2
    basis = np.stack([np.ones_like(offset), np.exp(-2j * np.pi * offset * 256 / 2048)], axis=1)
    for branch in range(2):
        gains = np.linalg.lstsq(basis, channel[branch, 1], rcond=None)[0]
        found = np.rad2deg(np.angle(gains))
        print(f"phases: branch {branch} paths at {found[0]:.2f} and {found[1]:.2f} degrees, "
              f"amplitude ratio {abs(gains[1] / gains[0]):.4f}")
        assert np.allclose(found, phases[branch], atol=0.01)
        assert abs(abs(gains[1] / gains[0]) - 10 ** (6 / 20)) < 1e-3


def test_mode_switch_and_echo(tmp_path):
    ool_gen.main(["--mode", "8k", "--guard", "1/8", "--branches", "2", "--channel", "two-path",
                  "--doppler", "80", "--snr", "25", "--symbols", "10", "--switch-mode-at", "6",
                  "--echo-move", "0.5:1.5", "--dropout", "1:2:2", "--seed", "8", "-o", str(tmp_path)])
    meta, events = read_meta(tmp_path)
    kinds = [e[0] for e in events]
    print(f"switch: events {kinds}")
    assert "switch_mode" in kinds and "echo_cross" in kinds and "dropout" in kinds
    run = ool_model.load_run(str(tmp_path))
    assert list(run["symbol_modes"]) == [8192] * 6 + [2048] * 4



def quiet(*args):
    pass


def ofdm_window(rng, n_fft, active, level):
    spectrum = np.zeros(n_fft, dtype=complex)
    spectrum[(np.arange(active) - active // 2) % n_fft] = np.exp(2j * np.pi * rng.random(active))
    window = np.fft.ifft(spectrum)
    peak = max(np.abs(window.real).max(), np.abs(window.imag).max())
    return np.round(window / peak * 131071 * level)


def sqnr_db(output, reference):
    return 10 * np.log10(np.sum(np.abs(reference) ** 2) / np.sum(np.abs(output - reference) ** 2))


def test_fixed_fft():
    rng = np.random.default_rng(4)
    for n_fft in (2048, 8192):
        window = rng.normal(size=n_fft) * 300 + 1j * rng.normal(size=n_fft) * 300
        window = np.clip(np.round(window.real), -2048, 2047) + 1j * np.clip(np.round(window.imag), -2048, 2047)
        shift = ool_model.fft_input_shift(window)
        data = window * 2.0 ** shift
        assert max(np.abs(data.real).max(), np.abs(data.imag).max()) <= 131072
        bins, scale = ool_model.fixed_fft(data, n_fft)
        sqnr = sqnr_db(bins * 2.0 ** scale, np.fft.fft(data))
        print(f"fft: {n_fft} points, shift {shift}, SQNR {sqnr:.1f} dB")
        assert sqnr > 50.0
        tone = 65536 * np.exp(2j * np.pi * 37 * np.arange(n_fft) / n_fft)
        assert np.argmax(np.abs(ool_model.fixed_fft(np.round(tone), n_fft)[0])) == 37


def test_fixed_fft_schedule():
    rng = np.random.default_rng(5)
    for n_fft, active in ((2048, 1705), (8192, 6817)):
        log2n = int(np.log2(n_fft))

        # Check the forward growth: shift log2n - 2 and saturation above a quarter of full range
        constant = np.full(n_fft, 131071.0)
        bins, scale = ool_model.fixed_fft(constant, n_fft)
        print(f"fft schedule: {n_fft} forward shift {scale}, constant DC bin {bins[0].real:.0f}")
        assert scale == log2n - 2 and bins[0] == 131071
        quarter = np.full(n_fft, 32000.0)
        assert ool_model.fixed_fft(quarter, n_fft)[0][0] == 32000 * n_fft / 2 ** scale

        # Check the inverse: shift log2n + 1, a constant and a tone come out at half their value
        bins, scale = ool_model.fixed_fft(constant, n_fft, inverse=True)
        print(f"fft schedule: {n_fft} inverse shift {scale}, constant DC bin {bins[0].real:.0f}")
        assert scale == log2n + 1 and abs(bins[0] - 65536) <= 1
        tone = 131071 * np.exp(2j * np.pi * 5 * np.arange(n_fft) / n_fft)
        bins, _ = ool_model.fixed_fft(np.round(tone.real) + 1j * np.round(tone.imag), n_fft, inverse=True)
        assert np.argmax(np.abs(bins)) == n_fft - 5 and abs(np.abs(bins[n_fft - 5]) - 65536) <= 4

        # Check the growth's accuracy on an OFDM window whose peak sits just above half range
        window = ofdm_window(rng, n_fft, active, 0.51)
        bins, scale = ool_model.fixed_fft(window, n_fft)
        sqnr = sqnr_db(bins * 2.0 ** scale, np.fft.fft(window))
        print(f"fft schedule: {n_fft} forward at half range, SQNR {sqnr:.1f} dB")
        assert sqnr > 50.0


def pilot_bands(plan, drift, phase=0.0):
    """Ideal continual-pilot products of a signal drifting by drift samples per symbol."""
    geometry = ool_model.band_geometry(plan)
    products = np.exp(1j * phase - 2j * np.pi * (plan.cp - plan.kc) * drift / plan.n_fft)
    return geometry, products, [products[mask].sum() for mask in geometry["masks"]]


def test_clock_detector():
    plans = {mode: tb.CarrierPlan(mode) for mode in ("2k", "8k")}
    for integer in (False, True):
        # Quarters read 8K drifts beyond the half-band range
        for drift in (-2.0, -0.7, 0.3, 1.5, 2.0):
            geometry, _, bands = pilot_bands(plans["8k"], drift)
            quarters = ool_model.clock_residual(bands, geometry, True, integer)
            halves = ool_model.clock_residual(bands, geometry, False, integer)
            print(f"clock: 8K drift {drift:+.2f}, quarters {quarters:+.4f}, halves {halves:+.4f}")
            assert abs(quarters - drift) < 0.01
        assert abs(halves - drift) > 0.5

        # Half bands in 2K
        for drift in (-0.5, -0.2, 0.3, 0.5):
            geometry, _, bands = pilot_bands(plans["2k"], drift)
            halves = ool_model.clock_residual(bands, geometry, False, integer)
            print(f"clock: 2K drift {drift:+.2f}, halves {halves:+.4f}")
            assert abs(halves - drift) < 0.01

        # Correct the carrier angle for the residual at the pilots' mean carrier
        for mode in ("2k", "8k"):
            geometry, products, _ = pilot_bands(plans[mode], 0.4, phase=0.3)
            angle = ool_model.angle_turns(products.sum(), integer)
            corrected = angle + ool_model.carrier_correction(0.4, geometry, integer)
            print(f"clock: {mode} carrier angle {angle:+.4f} turn, corrected {corrected:+.4f} of {0.3 / (2 * np.pi):.4f}")
            assert abs(corrected - 0.3 / (2 * np.pi)) < 0.002

    # Take a difference that noise carried past half a turn back to its neighbours
    assert np.allclose(ool_model.unwrap_majority([0.45, 0.47, -0.52]), [0.45, 0.47, 0.48])
    assert np.allclose(ool_model.unwrap_majority([-0.49, 0.48, 0.47]), [0.51, 0.48, 0.47])


def test_default_detectors(tmp_path):
    ool_gen.main(["--mode", "8k", "--guard", "1/8", "--branches", "1", "--channel", "static-two-path",
                  "--snr", "25", "--sfo", "60", "--symbols", "24", "--seed", "2", "-o", str(tmp_path)])
    used = []
    original = ool_model.clock_residual

    def spy(bands, geometry, quarters, integer):
        used.append((geometry["n_fft"], quarters, integer))
        return original(bands, geometry, quarters, integer)

    ool_model.clock_residual = spy
    try:
        result = ool_model.run_model(str(tmp_path), fixed=True, log=quiet)
    finally:
        ool_model.clock_residual = original
    rates = result["rate_ppm"]
    print(f"detectors: {len(used)} drifts, modes {sorted(set(used))}, events "
          f"{[e['event'].split(' ')[0] for e in result['events']]}, last rate {rates[-1]:.1f} ppm")
    assert used and all(entry == (8192, True, True) for entry in used)
    assert "LOCK" in [e["event"] for e in result["events"]]
    assert abs(-rates[-1] - 60) < 10


def test_acquisition_start_before_samples(tmp_path):
    # The guard correlation at lag N fades at +150 ppm in 8K, so this case is never acquired
    ool_gen.main(["--mode", "8k", "--guard", "1/8", "--branches", "1", "--channel", "static-two-path",
                  "--snr", "25", "--sfo", "150", "--symbols", "24", "--seed", "1", "-o", str(tmp_path)])
    result = ool_model.run_model(str(tmp_path), log=quiet)
    events = [e["event"].split(" ")[0] for e in result["events"]]
    print(f"acquisition: {len(events)} events, last {events[-1]}")
    assert events[-1] in ("acquisition", "ACQUISITION_FAIL", "DRAIN_DONE")


def test_fixed_against_float(tmp_path):
    ool_gen.main(["--mode", "2k", "--guard", "1/8", "--branches", "2", "--channel", "static-two-path",
                  "--snr", "25", "--symbols", "36", "--seed", "6", "-o", str(tmp_path)])
    results = [ool_model.run_model(str(tmp_path), fixed=fixed, log=quiet) for fixed in (False, True)]
    mer = [r["mer"]["combined"] for r in results]
    print(f"fixed: float {mer[0]:.2f} dB, fixed {mer[1]:.2f} dB")
    assert mer[0] > 24.0
    assert mer[0] - mer[1] < 0.3


def test_command_case_tracks(tmp_path):
    ool_gen.main(["--mode", "2k", "--guard", "1/4", "--branches", "4", "--channel", "two-path",
                  "--doppler", "80", "--snr", "12", "--cfo", "250e3", "--sfo", "150", "--seed", "3",
                  "-o", str(tmp_path)])
    result = ool_model.run_model(str(tmp_path), fixed=True, log=quiet)
    genie = ool_model.run_model(str(tmp_path), fixed=True, genie=True, log=quiet)
    events = [e["event"] for e in result["events"]]
    print(f"tracking: events {events}")
    assert "LOCK" in events and "LOSS" not in events
    mine = {o["tx"]: o for o in result["outputs"] if o["tx"] >= 0}
    truth = {o["tx"]: o for o in genie["outputs"] if o["tx"] >= 0}
    common = sorted(set(mine) & set(truth))
    assert len(common) >= 10
    run = ool_model.load_run(str(tmp_path))
    plans = {m: tb.CarrierPlan(m) for m in ("2k", "8k")}
    loss = [ool_model.symbol_mer(run, truth[t], plans) - ool_model.symbol_mer(run, mine[t], plans) for t in common]
    print(f"tracking: {len(common)} symbols, worst loss against genie timing {max(loss):.2f} dB")
    assert max(loss) < 1.0


def test_mode_switch_relocks(tmp_path):
    ool_gen.main(["--mode", "8k", "--guard", "1/8", "--branches", "2", "--channel", "static-two-path",
                  "--snr", "25", "--symbols", "60", "--switch-mode-at", "18", "--seed", "2", "-o", str(tmp_path)])
    result = ool_model.run_model(str(tmp_path), log=quiet)
    events = [e["event"].split(" ")[0] for e in result["events"]]
    modes = [s["mode"] for s in result["segments"]]
    print(f"switch: events {events}, segments {modes}")
    assert modes[:2] == ["8k", "2k"] and events.count("LOCK") == 2 and "LOSS" in events
    assert any(len(o["cells"]) == 1705 and o["tx"] >= 18 for o in result["outputs"])


def test_combining_gain(tmp_path):
    ool_gen.main(["--mode", "2k", "--guard", "1/8", "--branches", "8", "--channel", "awgn",
                  "--snr", "20,14,8,2,20,14,8,2", "--symbols", "30", "--seed", "9", "-o", str(tmp_path)])
    mer = ool_model.run_model(str(tmp_path), log=quiet)["mer"]
    print(f"combining: combined {mer['combined']:.2f} dB, ideal {mer['ideal']:.2f} dB, "
          f"true channel {mer['bound']:.2f} dB")
    assert abs(mer["combined"] - mer["ideal"]) < 0.5



def test_blanker(tmp_path):
    ool_gen.main(["--mode", "2k", "--guard", "1/4", "--branches", "2", "--channel", "awgn", "--snr", "25",
                  "--symbols", "12", "--impulse", "300:1:16:0:1", "--seed", "4", "-o", str(tmp_path)])
    _, events = read_meta(tmp_path)
    bursts = [(int(e[2]), int(e[4])) for e in events if e[0] == "impulse_burst"]
    run = ool_model.load_run(str(tmp_path))
    receiver = ool_model.Receiver(run, ool_model.FloatHooks(), log=quiet)
    covered = [receiver.blank[1, lo:lo + width].all() for lo, width in bursts]
    print(f"blanker: {len(bursts)} bursts, {sum(covered)} blanked whole on branch 1, "
          f"{int(receiver.blank[0].sum())} samples flagged on branch 0")
    assert len(bursts) >= 8 and all(covered[4:])
    assert receiver.blank[0, 2048:].sum() == 0


def main():
    """Run every test in a temporary folder, without pytest."""
    failed = 0
    tests = [(name, func) for name, func in globals().items() if name.startswith("test_")]
    for name, func in tests:
        print(f"== {name}", flush=True)
        with tempfile.TemporaryDirectory() as folder:
            try:
                if "tmp_path" in inspect.signature(func).parameters:
                    func(pathlib.Path(folder))
                else:
                    func()
                print(f"== {name} PASS")
            except Exception:
                traceback.print_exc()
                print(f"== {name} FAIL")
                failed += 1
    print(f"test_model: {len(tests) - failed} of {len(tests)} passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
