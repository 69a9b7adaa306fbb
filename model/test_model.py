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
