#!/usr/bin/env python3
"""Stimulus and expected beats for the channel estimator testbench."""
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import chest_model as cm  # noqa: E402

NANT = 2

CASES = {
    # bursts: (seq, nsym, nfft, ant mask, bank, bound), events by burst index
    "main": dict(sets=[(0, 3, "exp")], bursts=[(5, 14, 1024, 3, 0, 1), (6, 6, 1024, 3, 0, 1)], weak=True),
    "head": dict(sets=[(1, 0, "two")], bursts=[(7, 4, 512, 3, 1, 1), (9, 4, 1024, 3, 1, 0), (8, 6, 1024, 1, 1, 1)],
                 weak=False),
    "abort": dict(sets=[(0, 3, "two"), (1, 0, "exp")], bursts=[(10, 14, 512, 3, 0, 1), (11, 6, 1024, 3, 1, 1),
                                                               (12, 5, 1024, 3, 0, 1)],
                  weak=True, kill=[(0, 7)], reset=(1, 5)),
    # stop: symbols sent before the trailer, as when the FFT drops the rest
    "kill": dict(sets=[(0, 3, "exp"), (1, 0, "two")],
                 bursts=[(20, 14, 1024, 3, 0, 1), (21, 8, 1024, 3, 0, 1), (22, 6, 512, 3, 1, 1),
                         (23, 5, 1024, 3, 0, 1)],
                 weak=False, kill=[(0, 9), (3, 0)], stop={0: 11, 1: 6, 3: 2}),
}


def channel(rng, nsym, nu, weak):
    taps = [(0.0, 1.0), (rng.uniform(5, 40), 0.5)]
    k = np.arange(nu)
    b = cm.bin_of(k, nu)
    h = np.zeros((NANT, nsym, nu), complex)
    for a in range(NANT):
        for delay, power in taps:
            freq = rng.uniform(-0.03, 0.03, 8)
            phase = rng.uniform(0, 2 * np.pi, 8)
            gain = np.sqrt(power / 8) * np.exp(1j * (phase[None, :] + 2 * np.pi * freq[None, :] * np.arange(nsym)[:, None])).sum(1)
            h[a] += gain[:, None] * np.exp(-2j * np.pi * b[None, :] * delay / 1024)
    h *= 2500
    if weak:
        h[1, :, : nu // 3] *= 10 ** (-30 / 20)
    return h


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", default="main")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=".")
    opts = parser.parse_args()
    case = CASES[opts.case]
    rng = np.random.default_rng(opts.seed)
    out = pathlib.Path(opts.out)

    sets = {}
    stim, exp = [], []
    for index, (bank, lookahead, kind) in enumerate(case["sets"]):
        profile = ([0.0, 8.0, 16.0, 24.0], [1.0, 0.6, 0.36, 0.2]) if kind == "exp" else ([0.0, 30.0], [1.0, 0.5])
        tt = cm.time_set(doppler=0.02, shift=0.004, noise=0.02)
        ft = cm.freq_set(profile, noise=0.02)
        w, tq, fq = cm.words(tt, ft)
        (out / f"coef{index}.hex").write_text("".join(f"{x:08x}\n" for x in w))
        sets[bank] = (lookahead, tq, fq, index)
        stim.append(f"6 {bank} {lookahead} {index}")

    for number, (seq, nsym, nfft, mask, bank, bound) in enumerate(case["bursts"]):
        lookahead, tq, fq, index = sets[bank]
        nu = cm.used(nfft)
        grid = nu // 3
        h = channel(rng, nsym, nu, case["weak"])
        noise = 25 * (rng.standard_normal(h.shape) + 1j * rng.standard_normal(h.shape))
        y = np.round(h + noise)
        pilots = np.zeros((NANT, nsym, grid), complex)
        stim.append(f"0 {seq} {nsym} {nfft} {mask} {bank} {bound}")
        if not bound:
            # a burst without a bound bank carries no data
            stim += ["3", "8"]
            exp += [f"0 {seq}", f"3 {seq} 0 {bank} 0"]
            continue
        phases = rng.integers(-32768, 32768, (nsym, 2))
        sent = case.get("stop", {}).get(number, nsym)
        for m in range(sent):
            for g in range(m % 4, grid, 4):
                values = []
                for a in range(NANT):
                    if (mask >> a) & 1:
                        pilots[a, m, g] = y[a, m, 3 * g]
                    values += [f"{int(pilots[a, m, g].real)}", f"{int(pilots[a, m, g].imag)}"]
                stim.append(f"1 {m} {g} " + " ".join(values))
                if (number, m) in case.get("kill", []) and g == m % 4 + 8:
                    stim.append("4")
            stim.append(f"2 {m} {phases[m, 0]} {phases[m, 1]}")
            if case.get("reset") == (number, m):
                stim.append("7 300")
                stim.append("5")
                break
        else:
            stim.append("3")
            stim.append("8")
        exp.append(f"0 {seq}")
        est = [cm.estimate(pilots[a], nsym, nfft, lookahead, tq, fq) for a in range(NANT)]
        bound_k = np.max([e[1] for e in est], axis=0)
        # one pass per symbol sent; a pass whose u(n) never came has no
        # defined estimates (tolerance -1)
        for n in range(sent):
            for p in range(nu // 2):
                values = []
                for a in range(NANT):
                    for c in range(2):
                        z = est[a][0][n, 2 * p + c] if (mask >> a) & 1 else 0
                        assert abs(z.real) < 32000 and abs(z.imag) < 32000
                        values += [f"{z.real:.3f}", f"{z.imag:.3f}"]
                tol = max(bound_k[2 * p], bound_k[2 * p + 1])
                if cm.newest(n, lookahead, nsym) >= sent:
                    tol = -1.0
                exp.append(f"1 {n} {p} {int(p == nu // 2 - 1)} {phases[n, 0]} {phases[n, 1]} {tol:.3f} " + " ".join(values))
        killed = 1 if number in [k[0] for k in case.get("kill", [])] else 0
        exp.append(f"3 {seq} {bound} {bank} {killed}")
        if case.get("reset", (None,))[0] == number:
            exp.append("5")
            # the burst is sent again after the reset, after a reload of every set
            stim.extend(f"6 {b} {sets[b][0]} {sets[b][3]}" for b in sorted(sets))
            stim.append(f"0 {seq} {nsym} {nfft} {mask} {bank} {bound}")
            for m in range(nsym):
                for g in range(m % 4, grid, 4):
                    values = [f"{int(f(pilots[a, m, g]))}" for a in range(NANT) for f in (np.real, np.imag)]
                    stim.append(f"1 {m} {g} " + " ".join(values))
                stim.append(f"2 {m} {phases[m, 0]} {phases[m, 1]}")
            stim.append("3")
            stim.append("8")
            exp.append(f"0 {seq}")
            for n in range(nsym):
                for p in range(nu // 2):
                    values = []
                    for a in range(NANT):
                        for c in range(2):
                            z = est[a][0][n, 2 * p + c] if (mask >> a) & 1 else 0
                            values += [f"{z.real:.3f}", f"{z.imag:.3f}"]
                    tol = max(bound_k[2 * p], bound_k[2 * p + 1])
                    exp.append(f"1 {n} {p} {int(p == nu // 2 - 1)} {phases[n, 0]} {phases[n, 1]} {tol:.3f} " + " ".join(values))
            exp.append(f"3 {seq} {bound} {bank} 0")
    stim.append("9")
    (out / "stim.txt").write_text("\n".join(stim) + "\n")
    (out / "exp.txt").write_text("\n".join(exp) + "\n9\n")


if __name__ == "__main__":
    main()
