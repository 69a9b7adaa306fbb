"""Model self-test."""

import filecmp
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ool_gen  # noqa: E402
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
