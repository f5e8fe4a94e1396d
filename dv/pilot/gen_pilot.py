#!/usr/bin/env python3
"""Stimulus and expected beats for the pilot estimator testbench."""
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import pilot_model as pm  # noqa: E402

NANT = 2

CASES = {
    # bursts: (seq, nsym, nfft, mask, snr_db, kill after symbol or None)
    "clean": dict(bursts=[(3, 8, 1024, 3, 30, None), (4, 6, 1024, 3, 30, 2), (5, 5, 512, 2, 30, None)],
                  cpe_tol=(12, 4), slope_tol=(8, 1), true_cpe=0.04, true_slope=2.5e-4, doppler=0.0,
                  offset=1e-4, reset=(0, 3)),
    # kill_mid: the kill lands half way through the pilots of that symbol
    "kill": dict(bursts=[(6, 8, 1024, 3, 30, None), (7, 6, 1024, 1, 30, None)], cpe_tol=(12, 4), slope_tol=(8, 1),
                 true_cpe=0.04, true_slope=2.5e-4, doppler=0.0, offset=1e-4, kill_mid=(0, 4)),
    "drift": dict(bursts=[(9, 14, 1024, 3, -6, None)], cpe_tol=(40, 8), slope_tol=(12, 2), true_cpe=0.6, true_slope=2e-3,
                  doppler=0.004, offset=2e-4),
    # slope: a steep sampling-offset ramp at 40 dB, so that a wrong bin above DC moves cpe and estimates
    "slope": dict(bursts=[(10, 14, 1024, 3, 40, None), (11, 12, 512, 3, 40, None)], cpe_tol=(6, 1), slope_tol=(2, 0),
                  true_cpe=0.04, true_slope=2e-3, doppler=0.0, offset=1e-3, offset_min=8e-4),
}


def channel(rng, nsym, nu, doppler):
    k = np.arange(nu)
    b = pm.bin_of(k, nu)
    h = np.zeros((NANT, nsym + 1, nu), complex)
    for a in range(NANT):
        for delay, power in [(0.0, 1.0), (rng.uniform(4, 30), 0.5)]:
            freq = rng.uniform(-doppler, doppler, 8)
            phase = rng.uniform(0, 2 * np.pi, 8)
            t = np.arange(nsym + 1)
            gain = np.sqrt(power / 8) * np.exp(1j * (phase[None, :] + 2 * np.pi * freq[None, :] * t[:, None])).sum(1)
            h[a] += gain[:, None] * np.exp(-2j * np.pi * b[None, :] * delay / 1024)
    return 2000 * h


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", default="clean")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=".")
    opts = parser.parse_args()
    case = CASES[opts.case]
    rng = np.random.default_rng(opts.seed)
    out = pathlib.Path(opts.out)
    stim, exp = [], []
    for number, (seq, nsym, nfft, mask, snr, kill_after) in enumerate(case["bursts"]):
        stim_start, exp_start = len(stim), len(exp)
        reset_after = case["reset"][1] if case.get("reset", (None,))[0] == number else None
        nu = pm.used(nfft)
        b = pm.bin_of(np.arange(nu), nu)
        h = channel(rng, nsym, nu, case["doppler"])
        sigma = np.sqrt(np.mean(np.abs(h) ** 2) / 10 ** (snr / 10) / 2)
        phi = rng.uniform(0.05, 0.2) * np.arange(1, nsym + 1)
        # offset_min keeps the ramp steep, with either sign
        if "offset_min" in case:
            rate = rng.choice([-1, 1]) * rng.uniform(case["offset_min"], case["offset"])
        else:
            rate = rng.uniform(-case["offset"], case["offset"])
        tau = rate * np.arange(1, nsym + 1)
        x = pm.preamble_symbol(nu)
        y_pre = np.round(h[:, 0] * x + sigma * (rng.standard_normal((NANT, nu)) + 1j * rng.standard_normal((NANT, nu))))
        y_pre = np.clip(y_pre.real, -32768, 32767) + 1j * np.clip(y_pre.imag, -32768, 32767)
        y_data = []
        for m in range(nsym):
            rot = np.exp(1j * (phi[m] + tau[m] * b))
            sign = 1 - 2 * pm.PILOT[np.arange(nu)]
            y = h[:, m + 1] * sign * rot + sigma * (rng.standard_normal((NANT, nu)) + 1j * rng.standard_normal((NANT, nu)))
            y_data.append(np.round(y))
        ref = pm.track(y_pre, y_data, nfft, mask)
        old = pm.track_previous_pilot(y_pre, y_data, nfft, mask)
        ants = [a for a in range(NANT) if (mask >> a) & 1]

        stim.append(f"0 {seq} {nsym} {nfft} {mask}")
        exp.append(f"0 {seq}")
        for a in ants:
            for k in pm.even_carriers(nu):
                stim.append(f"1 {a} 1 0 {k} {int(y_pre[a, k].real)} {int(y_pre[a, k].imag)}")
        stim.append("2 1 0")
        errors, errors_old, edge, edge_old = [], [], [], []
        if case.get("kill_mid", (None,))[0] == number:
            kill_after = case["kill_mid"][1] - 1
        for m in range(nsym):
            ks = pm.pilot_carriers(m, nu)
            for k in ks:
                for a in ants:
                    v = y_data[m][a, k]
                    stim.append(f"1 {a} 0 {m} {k} {int(v.real)} {int(v.imag)}")
                if case.get("kill_mid") == (number, m) and k == ks[len(ks) // 2]:
                    stim.append("4")
            stim.append(f"2 0 {m}")
            if m == reset_after:
                cut = len(stim)
            r = ref[m]
            truth = h[:, m + 1][:, ks]
            acc = sum(np.sum(r["c"][a] * np.conj(truth[a])) for a in ants)
            acc_old = sum(np.sum(old[m]["c"][a] * np.conj(truth[a])) for a in ants)
            errors.append(np.angle(acc))
            errors_old.append(np.angle(acc_old))
            outer = np.abs(pm.bin_of(ks, nu)) > 0.8 * nu / 2
            edge.append(np.angle(sum(np.sum((r["c"][a] * np.conj(truth[a]))[outer]) for a in ants)))
            edge_old.append(np.angle(sum(np.sum((old[m]["c"][a] * np.conj(truth[a]))[outer]) for a in ants)))
            if kill_after is not None and m > kill_after:
                # the SYM beat of a killed symbol still hands its ring slot on
                exp.append(f"6 {m}")
                continue
            # model and design share no rounding, and the reference loop integrates
            # their differences, so the tolerance grows with the symbol index
            cpe_tol = case["cpe_tol"][0] + case["cpe_tol"][1] * (m + 1)
            slope_tol = case["slope_tol"][0] + case["slope_tol"][1] * (m + 1)
            turn = 2 * np.pi * (cpe_tol * 2.0 ** -16 + slope_tol * 2.0 ** -22 * np.abs(pm.bin_of(ks, nu)))
            # one beat per grid point carries every active antenna
            for i, g in enumerate(r["grid"]):
                fields = []
                for a in ants:
                    c = r["c"][a][i]
                    tol = 2.5 + np.abs(r["ls"][a][i]) * turn[i] * 1.05
                    fields.append(f"{a} {c.real:.3f} {c.imag:.3f} {tol:.3f} "
                                  f"{truth[a][i].real:.3f} {truth[a][i].imag:.3f}")
                exp.append(f"1 {m} {g} {len(ants)} " + " ".join(fields))
            true_cpe = phi[m] / (2 * np.pi) * 2 ** 16
            true_slope = tau[m] / (2 * np.pi) * 2 ** 22
            exp.append(f"2 {m} {r['cpe']} {r['slope']} {cpe_tol} {slope_tol} "
                       f"{true_cpe:.2f} {true_slope:.2f} {case['true_cpe'] / (2 * np.pi) * 2 ** 16:.2f} "
                       f"{case['true_slope'] / (2 * np.pi) * 2 ** 22:.2f} {errors[-1]:.4f}")
            if kill_after is not None and m == kill_after and "kill_mid" not in case:
                stim.append("4")
        stim.append("3")
        exp.append(f"3 {seq} {int(kill_after is not None)}")
        if reset_after is not None:
            # reset after that symbol's SYM beat, then the whole burst again
            burst_stim, burst_exp = stim[stim_start:], exp[exp_start:]
            del stim[stim_start:]
            stim += burst_stim[:cut - stim_start] + ["7 60", "5"] + burst_stim
            exp += burst_exp + ["5"] + burst_exp
        spread = max(np.ptp(np.unwrap(errors[i:i + 4])) for i in range(max(1, len(errors) - 3)))
        spread_old = max(np.ptp(np.unwrap(errors_old[i:i + 4])) for i in range(max(1, len(errors_old) - 3)))
        print(f"burst {seq}: chain phase error spread over 4 symbols {spread:.3f} rad "
              f"(previous-pilot rule {spread_old:.3f} rad), largest error {np.max(np.abs(errors)):.3f} rad, "
              f"band-edge mean square {np.mean(np.square(edge)):.3f} rad2 "
              f"(previous-pilot rule {np.mean(np.square(edge_old)):.3f} rad2)")
    stim.append("9")
    (out / "stim.txt").write_text("\n".join(stim) + "\n")
    (out / "exp.txt").write_text("\n".join(exp) + "\n9\n")


if __name__ == "__main__":
    main()
