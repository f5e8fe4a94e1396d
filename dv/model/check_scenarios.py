#!/usr/bin/env python3
"""Generates every named scenario and checks that the model's receiver recovers it."""

import json
import os
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
SCENARIOS = ("qpsk", "qpsk_awgn", "qpsk_rayleigh", "b2b", "b2b_max", "qam64", "missed",
             "window_end", "cfo_pos", "cfo_neg", "fade", "nonconv", "rayleigh_weak_first",
             "rayleigh_weak_second", "evm", "qam256_rayleigh", "doppler_sfo", "n512", "cp", "formats", "corners",
             "late", "drop")


def main():
    # With --snr-accuracy only the SNR report against the true SNR is judged
    accuracy = "--snr-accuracy" in sys.argv[1:]
    # With --only NAME a scenario outside the list runs alone
    names = SCENARIOS
    if "--only" in sys.argv[1:]:
        names = (sys.argv[sys.argv.index("--only") + 1],)
    seed = int(os.environ.get("SSN_SEED", "1"))
    failed = 0
    for name in names:
        with tempfile.TemporaryDirectory() as folder:
            run = subprocess.run([sys.executable, os.path.join(HERE, "gen_burst.py"), "--scenario", name,
                                  "--seed", str(seed)], cwd=folder, capture_output=True, text=True)
            ok = run.returncode == 0 and "warning" not in run.stdout
            notes = []
            if ok:
                summary = json.load(open(os.path.join(folder, "summary.json")))
                for burst in summary["bursts"]:
                    model = burst.get("model", {})
                    if burst["status"] == "OK":
                        snr_err = model["snr_db"] - burst["snr_true_db"]
                        cfo_err = model["cfo"] - burst["cfo_field"]
                        notes.append(f"evm {model['evm_db']} dB, snr error {snr_err:+.2f} dB, "
                                     f"cfo error {cfo_err:+d}, iterations {model['fixed_iters']}")
                        if accuracy:
                            if 0 <= burst["snr_db"] <= 30:
                                ok &= abs(snr_err) <= 1.0
                            continue
                        if burst["cfo_tol"] >= 0:
                            ok &= abs(cfo_err) <= burst["cfo_tol"]
                        ok &= all(model["fixed_ok"]) != bool(burst.get("undecodable"))
            else:
                notes.append(run.stdout[-400:] + run.stderr[-400:])
            failed += not ok
            print(f"{'PASS' if ok else 'FAIL'} {name}: {'; '.join(notes)}")
    print("TEST PASSED" if not failed else "TEST FAILED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
