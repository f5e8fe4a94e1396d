#!/usr/bin/env python3
"""Frame error rate of the decoder at every LLR width against floating-point layered min-sum,
with one transmission and with two combined in the soft buffer."""

import argparse
import concurrent.futures as futures
import json
import os
import pathlib
import subprocess
import sys
import time

os.environ.setdefault("OMP_NUM_THREADS", "1")
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.dont_write_bytecode = True
ROOT = pathlib.Path(os.environ.get("SSN_ROOT", pathlib.Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(ROOT / "dv" / "model"))

import fer  # noqa: E402
from ssn_model import ldpc, soft  # noqa: E402

LANES = 96
WIDTHS = (5, 6, 7)
TOP = "tb_fer"
FLIST = ROOT / "dv" / "fer" / "tb_fer.f"
VLT = ROOT / "dv" / "vlt.sh"
Z_CODE = {48: 0, 96: 1, 192: 2, 384: 3}
GAP_LIMIT_DB = 0.2
# The decoder's offset, 2^(D-6) LSBs of 2^(5-D) nats, is 0.5 nat at every width
OFFSET_NATS = 0.5
TARGET = 1e-2

# SNR points in dB per QAM symbol, on both sides of FER 1e-2 for every decoder
POINTS = {
    "qpsk_r1_5": [-3.3, -3.2, -3.1, -3.0, -2.9, -2.8, -2.7],
    "qam256_r2_3": [19.0, 19.2, 19.4, 19.6, 19.8, 20.0],
}
# Plain min-sum falls far later at QPSK
MINSUM_POINTS = {"qpsk_r1_5": [-2.4, -2.0, -1.6]}
# Two transmissions at the same SNR, the second combined with the first in the
# soft buffer; the points lie about 3 dB below those of one transmission
COMBINED_POINTS = {
    "qpsk_r1_5": [-6.3, -6.2, -6.1, -6.0, -5.9, -5.8, -5.7, -5.6, -5.5],
    "qam256_r2_3": [16.4, 16.6, 16.8, 17.0, 17.2, 17.4, 17.6],
}
SWEEPS = ("single", "combined")


def hex_rows(values, width):
    """Hex words of rows of signed values, element k in bits [k·width +: width]."""
    values = np.asarray(values, dtype=np.int64)
    bits = (values[..., None] >> np.arange(width)) & 1
    bits = bits.reshape(values.shape[0], -1)
    pad = -bits.shape[1] % 8
    bits = np.concatenate([bits, np.zeros((bits.shape[0], pad), dtype=bits.dtype)], axis=1)
    packed = np.packbits(bits[:, ::-1].astype(np.uint8), axis=1)
    return [row.tobytes().hex() for row in packed]


def write_frames(folder, point, llr_w, bursts):
    """Testbench stimulus and the model's beats for a list of bursts.

    Each burst is (soft mode, own inputs of its frames, the model's decode of
    them as hard, count, conv, and the model's combined and soft_mismatch
    flags). A soft burst starts at entry 0.
    """
    z, kb, e = point.z, point.kb, point.e
    assert e <= ldpc.ncb(z, kb)
    stored = -(-e // z)
    cols = ldpc.buffer_columns(kb)[:stored]
    codewords = sum(app.shape[0] for _, app, _, _ in bursts)
    lines = [f"{Z_CODE[z]} {kb} {e} {fer.ITERS} {len(bursts)} {codewords} {stored} {point.layers}"]
    expect = []
    for b, (mode, app, decoded, flags) in enumerate(bursts):
        frames = app.shape[0]
        lines.append(f"{mode} 0 {frames}")
        lines += hex_rows(app[:, cols].reshape(-1, z), llr_w)
        hard, count, conv = decoded
        words = hex_rows(hard.reshape(frames, ldpc.COLS, z)[:, :kb].reshape(-1, z), 1)
        for f in range(frames):
            for c in range(kb):
                expect.append(f"D {b} {f} {c} {int(count[f])} {int(conv[f])} {words[f * kb + c]}")
        expect.append(f"T {b} {int(flags[0])} {int(flags[1])}")
    (folder / "frames.txt").write_text("\n".join(lines) + "\n")
    (folder / "expect.txt").write_text("\n".join(expect) + "\n")


def read_decisions(folder, sizes, kb, z):
    """Hard decisions of the information columns per burst, shape (frames, kb·z), and the
    trailers' combined and soft_mismatch flags."""
    hard = [np.full((n, kb, z), 2, dtype=np.uint8) for n in sizes]
    flags = [None] * len(sizes)
    for line in (folder / "decisions.txt").read_text().split("\n"):
        if not line:
            continue
        fields = line.split()
        if fields[0] == "T":
            flags[int(fields[1])] = (int(fields[2]), int(fields[3]))
            continue
        burst, cw, col, _, _, word = fields
        value = int(word, 16)
        hard[int(burst)][int(cw), int(col)] = [(value >> r) & 1 for r in range(z)]
    if any(np.any(h == 2) for h in hard) or None in flags:
        raise RuntimeError(f"{folder}: decisions or trailers missing for some bursts")
    return [h.reshape(h.shape[0], kb * z) for h in hard], flags


def build(build_dir, llr_w, jobs):
    obj = build_dir / f"obj_llr{llr_w}"
    log = build_dir / f"build_llr{llr_w}.log"
    with open(log, "w") as handle:
        code = subprocess.run(["bash", str(VLT), "build", str(obj), TOP, str(FLIST),
                               f"-GLANES={LANES}", f"-GLLR_W={llr_w}", "-j", str(jobs)],
                              cwd=build_dir, stdout=handle, stderr=subprocess.STDOUT,
                              check=False).returncode
    if code != 0:
        raise RuntimeError(f"Verilator build failed, see {log}")


def run_rtl(obj, folder, point, llr_w, bursts):
    """The RTL on the given bursts, checked beat by beat against the model."""
    folder.mkdir(parents=True, exist_ok=True)
    write_frames(folder, point, llr_w, bursts)
    start = time.monotonic()
    with open(folder / "sim.log", "w") as handle:
        exit_code = subprocess.run(["bash", str(VLT), "run", str(obj), TOP, "1", str(folder),
                                    f"+data={folder}"], stdout=handle, stderr=subprocess.STDOUT,
                                   check=False).returncode
    seconds = time.monotonic() - start
    log = (folder / "sim.log").read_text(errors="replace")
    if exit_code != 0 or "%Error" in log or "codewords decoded" not in log:
        raise RuntimeError(f"simulation of {folder} failed, see {folder / 'sim.log'}")
    rtl, flags = read_decisions(folder, [app.shape[0] for _, app, _, _ in bursts], point.kb,
                                point.z)
    return rtl, flags, "TEST PASSED" in log, seconds


def info_columns(point, hard):
    frames = hard.shape[0]
    return hard.reshape(frames, ldpc.COLS, point.z)[:, :point.kb].reshape(frames, -1)


def run_point(build_dir, code, snr, frames, rtl_frames, widths, seed, minsum):
    """One code and SNR: the floating-point decoders once, then every width."""
    start = time.monotonic()
    point = fer.Point(code, snr, frames, None, seed)
    result = {"sweep": "single", "code": code, "snr": snr, "frames": frames,
              "rtl_frames": rtl_frames, "seed": seed,
              "sync_noise": point.header[0], "halvings": point.header[1],
              "float": int(point.frame_errors(point.decode_float(OFFSET_NATS)).sum()),
              "minsum": int(point.frame_errors(point.decode_float()).sum()) if minsum else None,
              "widths": {}}
    model_s = time.monotonic() - start
    sim_s = 0.0
    for llr_w in widths:
        begin = time.monotonic()
        app_fixed = point.fixed(llr_w)
        hard, count, conv = point.decode_model(llr_w, app_fixed)
        model = info_columns(point, hard)
        model_s += time.monotonic() - begin
        entry = {"model": int(point.frame_errors(model).sum())}
        if rtl_frames:
            part = slice(0, rtl_frames)
            folder = build_dir / f"{code}_{snr:+.2f}_llr{llr_w}"
            burst = (soft.OFF, app_fixed[part], (hard[part], count[part], conv[part]), (0, 0))
            rtl, flags, beats_equal, seconds = run_rtl(build_dir / f"obj_llr{llr_w}", folder,
                                                       point, llr_w, [burst])
            sim_s += seconds
            entry.update({
                "rtl": int(np.any(rtl[0] != point.info[part], axis=1).sum()),
                "differ": int(np.any(rtl[0] != model[part], axis=1).sum()),
                "beats_equal": beats_equal and flags == [(0, 0)],
            })
        result["widths"][str(llr_w)] = entry
    result["model_s"] = round(model_s, 1)
    result["sim_s"] = round(sim_s, 1)
    (build_dir / result_name("single", code, snr)).write_text(json.dumps(result) + "\n")
    return result


def result_name(sweep, code, snr):
    return f"{code}_{snr:+.2f}.json" if sweep == "single" else f"{sweep}_{code}_{snr:+.2f}.json"


def combined_bursts(point, llr_w, sent, rtl_frames):
    """Store and combine bursts of the first frames, with the model's decodes and flags."""
    part = slice(0, rtl_frames)
    inputs, flags = point.through_buffer(sent[:, part], llr_w)
    decoded = [point.decode_model(llr_w, inputs[t]) for t in range(2)]
    bursts = []
    for mode, first, ncw, combined, mismatch in flags:
        t = 0 if mode == soft.STORE else 1
        rows = slice(first, first + ncw)
        bursts.append((mode, sent[t, rows], tuple(d[rows] for d in decoded[t]),
                       (combined, mismatch)))
    return bursts, flags, inputs, decoded


def run_combined_point(build_dir, code, snr, frames, rtl_frames, widths, seed):
    """One code and SNR with two transmissions of every frame, the second combined with the
    first in the soft buffer."""
    start = time.monotonic()
    point = fer.Point(code, snr, frames, None, seed, transmissions=2)
    result = {"sweep": "combined", "code": code, "snr": snr, "frames": frames,
              "rtl_frames": rtl_frames, "seed": seed,
              "sync_noise": point.header[0], "halvings": point.header[1],
              "float": int(point.frame_errors(point.decode_float(OFFSET_NATS)).sum()),
              "widths": {}}
    model_s = time.monotonic() - start
    sim_s = 0.0
    for llr_w in widths:
        begin = time.monotonic()
        sent, inputs, flags = point.combined(llr_w)

        # The soft buffer's model against the specification's rule, sat(e + x)
        top = 2 ** (llr_w - 1) - 1
        if not (np.array_equal(inputs[0], sent[0]) and
                np.array_equal(inputs[1], np.clip(sent[0] + sent[1], -top, top))):
            raise RuntimeError(f"LLR_W={llr_w}: soft buffer model differs from sat(e + x)")
        if any(combined != (mode == soft.COMBINE) or mismatch
               for mode, _, _, combined, mismatch in flags):
            raise RuntimeError(f"LLR_W={llr_w}: a combine burst did not combine in the model")

        hard, count, conv = point.decode_model(llr_w, inputs[1])
        model = info_columns(point, hard)
        model_s += time.monotonic() - begin
        entry = {"model": int(point.frame_errors(model).sum())}
        if rtl_frames:
            begin = time.monotonic()
            bursts, rtl_flags, rtl_inputs, decoded = combined_bursts(point, llr_w, sent,
                                                                      rtl_frames)
            assert np.array_equal(rtl_inputs, inputs[:, :rtl_frames])
            model_s += time.monotonic() - begin
            folder = build_dir / f"combined_{code}_{snr:+.2f}_llr{llr_w}"
            rtl, flags_seen, beats_equal, seconds = run_rtl(build_dir / f"obj_llr{llr_w}",
                                                            folder, point, llr_w, bursts)
            sim_s += seconds
            by_burst = {soft.STORE: [], soft.COMBINE: []}
            for (mode, *_), decisions in zip(rtl_flags, rtl):
                by_burst[mode].append(decisions)
            first = np.concatenate(by_burst[soft.STORE])
            both = np.concatenate(by_burst[soft.COMBINE])
            part = slice(0, rtl_frames)
            entry.update({
                "rtl": int(np.any(both != point.info[part], axis=1).sum()),
                "rtl_first": int(np.any(first != point.info[part], axis=1).sum()),
                "differ": int(np.any(both != model[part], axis=1).sum()),
                "differ_first": int(np.any(first != info_columns(point, decoded[0][0]),
                                           axis=1).sum()),
                "bursts": len(bursts),
                "beats_equal": beats_equal and
                flags_seen == [(int(f[3]), int(f[4])) for f in rtl_flags],
            })
        result["widths"][str(llr_w)] = entry
    result["model_s"] = round(model_s, 1)
    result["sim_s"] = round(sim_s, 1)
    (build_dir / result_name("combined", code, snr)).write_text(json.dumps(result) + "\n")
    return result


def crossing(rows, key):
    return fer.snr_at([(r["snr"], key(r), r["frames"]) for r in rows], TARGET)


def rtl_line(rows, w, combined):
    """RTL comparison of one width over the points of one code, and whether it is clean."""
    checked = [r["widths"][str(w)] for r in rows]
    frames = sum(r["rtl_frames"] for r in rows)
    differ = sum(c["differ"] for c in checked)
    unequal = [r["snr"] for r, c in zip(rows, checked) if not c["beats_equal"]]
    if combined:
        differ += sum(c["differ_first"] for c in checked)
        text = (f"RTL on {frames} frames, each stored and then combined: "
                f"{sum(c['rtl'] for c in checked)} frame errors combined, "
                f"{differ} decodes differ from the model")
    else:
        text = (f"RTL on {frames} frames: {sum(c['rtl'] for c in checked)} frame errors, "
                f"{differ} frames differ from the model")
    if unequal:
        text += f", counts or flags differ at {unequal} dB"
    ok = not differ and not unequal
    return "           " + text + ("" if ok else ": FAIL"), ok


def gap_line(w, at, at_float):
    if at is None or at_float is None:
        return (f"  LLR_W={w}: FER 1e-2 not bracketed with errors on both sides: "
                f"model {at}, float {at_float}. FAIL"), False, None
    gap = at - at_float
    verdict = "pass" if gap <= GAP_LIMIT_DB else "FAIL"
    return (f"  LLR_W={w}: FER 1e-2 at {at:.2f} dB against {at_float:.2f} dB "
            f"(float), gap {gap:+.2f} dB, limit {GAP_LIMIT_DB} dB: {verdict}"), \
        gap <= GAP_LIMIT_DB, gap


def summary_single(results, codes, widths, rtl_frames):
    """Report lines of one transmission, the pass decision and the crossings."""
    lines = [f"One transmission, LANES={LANES}, {fer.ITERS} iterations",
             "Es/N0 per QAM symbol in dB and frame errors per decoder:",
             "  wN      the bit-exact model of the LLR_W=N decoder on the demapper's "
             "fixed-point LLRs",
             f"  float   floating-point layered offset min-sum, offset {OFFSET_NATS} nat "
             "(the decoder's offset), on exact max-log LLRs",
             "  minsum  the same without offset (when run)", ""]
    if rtl_frames:
        lines[-1:-1] = [f"The RTL of every width decoded the first {rtl_frames} frames of every "
                        "point, and its decisions, iteration counts and flags were compared "
                        "with the model's."]
    ok = True
    crossings = {}
    for code in codes:
        qm, z, kb, e = fer.CODES[code]
        rows = sorted((r for r in results if r["code"] == code), key=lambda r: r["snr"])
        lines.append(f"{code}: Qm={qm} Z={z} kb={kb} E={e} rate={kb * z / e:.3f} "
                     f"layers={ldpc.layers_run(z, kb, e)} frames={rows[0]['frames']} per point")
        lines.append("  snr_db " + "".join(f"{'w' + str(w):>7}" for w in widths) +
                     "  float minsum")
        for r in rows:
            minsum = "-" if r["minsum"] is None else str(r["minsum"])
            lines.append(f"  {r['snr']:6.2f} " +
                         "".join(f"{r['widths'][str(w)]['model']:7d}" for w in widths) +
                         f" {r['float']:6d} {minsum:>6}")
        at_float = crossing(rows, lambda r: r["float"])
        crossings[code, "float"] = at_float
        for w in widths:
            at = crossing(rows, lambda r, w=w: r["widths"][str(w)]["model"])
            crossings[code, w] = at
            text, passed, _ = gap_line(w, at, at_float)
            lines.append(text)
            ok &= passed
            if rtl_frames:
                text, passed = rtl_line(rows, w, False)
                lines.append(text)
                ok &= passed
        minsum = [(r["snr"], r["minsum"], r["frames"]) for r in rows if r["minsum"] is not None]
        if minsum:
            at_minsum = fer.snr_at(minsum, TARGET)
            lines.append("  FER 1e-2 of minsum " + ("not bracketed by these points"
                                                    if at_minsum is None
                                                    else f"at {at_minsum:.2f} dB"))
        lines.append("")
    return lines, ok, crossings


def summary_combined(results, codes, widths, rtl_frames, single):
    """Report lines of two combined transmissions, with the crossing table, and the pass
    decision. single holds the crossings of one transmission where they were measured."""
    lines = [f"Two transmissions combined in the soft buffer, LANES={LANES}, "
             f"{fer.SOFT_ENTRIES} entries, {fer.ITERS} iterations",
             "Every frame is sent twice at the same code and SNR with noise of its own.",
             "  wN      the bit-exact model: both transmissions' LLR_W=N LLRs, the second added "
             "to the stored first with saturation, then the LLR_W=N decoder",
             "  float   the same floating-point decoder as above on the sum of both "
             "transmissions' exact max-log LLRs", ""]
    if rtl_frames:
        lines[-1:-1] = [f"The RTL of every width decoded the first {rtl_frames} frames of every "
                        f"point twice, in store bursts and then in combine bursts of "
                        f"{fer.SOFT_ENTRIES} frames through its soft buffer, and its decisions, "
                        "iteration counts, flags and trailer flags were compared with the "
                        "model's."]
    ok = True
    table = []
    for code in codes:
        qm, z, kb, e = fer.CODES[code]
        rows = sorted((r for r in results if r["code"] == code), key=lambda r: r["snr"])
        lines.append(f"{code}: Qm={qm} Z={z} kb={kb} E={e} twice, "
                     f"layers={ldpc.layers_run(z, kb, e)} frames={rows[0]['frames']} per point")
        lines.append("  snr_db " + "".join(f"{'w' + str(w):>7}" for w in widths) + "  float")
        for r in rows:
            lines.append(f"  {r['snr']:6.2f} " +
                         "".join(f"{r['widths'][str(w)]['model']:7d}" for w in widths) +
                         f" {r['float']:6d}")
        at_float = crossing(rows, lambda r: r["float"])
        for w in widths:
            at = crossing(rows, lambda r, w=w: r["widths"][str(w)]["model"])
            text, passed, gap = gap_line(w, at, at_float)
            lines.append(text)
            ok &= passed
            rtl_text = "-"
            if rtl_frames:
                text, passed = rtl_line(rows, w, True)
                lines.append(text)
                ok &= passed
                checked = [r["widths"][str(w)] for r in rows]
                rtl_text = (f"{sum(r['rtl_frames'] for r in rows)}/"
                            f"{sum(c['differ'] + c['differ_first'] for c in checked)}"
                            + ("" if passed else " FAIL"))
            one = single.get((code, w))
            table.append((code, w, at, at_float, gap, one,
                          None if one is None or at is None else one - at, rtl_text))
        lines.append("")

    def db(value, signed=False):
        return "-" if value is None else (f"{value:+.2f}" if signed else f"{value:.2f}")

    lines.append("FER 1e-2 crossings in dB, combined against one transmission "
                 "(gain = one transmission's crossing less the combined one, both fixed point; "
                 "RTL = frames compared / decodes that differ):")
    lines.append(f"  {'code':<12} {'LLR_W':>5} {'combined':>9} {'float':>7} {'gap':>6} "
                 f"{'single':>7} {'gain':>6}  RTL")
    for code, w, at, at_float, gap, one, gain, rtl_text in table:
        lines.append(f"  {code:<12} {w:>5} {db(at):>9} {db(at_float):>7} {db(gap, True):>6} "
                     f"{db(one):>7} {db(gain):>6}  {rtl_text}")
    lines.append("")
    return lines, ok


def smoke(folder, seed):
    """A few frames near the waterfall, with the model's decisions for the testbench to compare."""
    point = fer.Point("qpsk_r1_5", -3.0, 6, None, seed)
    folder.mkdir(parents=True, exist_ok=True)
    app_fixed = point.fixed(6)
    write_frames(folder, point, 6, [(soft.OFF, app_fixed, point.decode_model(6, app_fixed),
                                     (0, 0))])


def smoke_combined(folder, seed):
    """Smoke stimulus of the soft buffer: a few frames stored, then combined."""
    point = fer.Point("qpsk_r1_5", -6.0, 10, None, seed, transmissions=2)
    folder.mkdir(parents=True, exist_ok=True)
    sent = np.stack([point.fixed(6, t) for t in range(2)])
    write_frames(folder, point, 6, combined_bursts(point, 6, sent, 10)[0])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--smoke", metavar="DIR", help="write the smoke test's stimulus and stop")
    parser.add_argument("--smoke-combined", metavar="DIR",
                        help="write the combined smoke test's stimulus and stop")
    parser.add_argument("--build", default=str(ROOT / "build" / "fer"))
    parser.add_argument("--sweep", choices=SWEEPS + ("both",), default="both",
                        help="one transmission, two combined in the soft buffer, or both")
    parser.add_argument("--frames", type=int, default=2000)
    parser.add_argument("--rtl-frames", type=int, default=200,
                        help="frames of every point that the RTL decodes (0 for none)")
    parser.add_argument("--widths", default=",".join(str(w) for w in WIDTHS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("-j", "--jobs", type=int, default=3)
    parser.add_argument("--code", action="append", choices=list(fer.CODES))
    parser.add_argument("--snr", help="comma-separated points instead of the list, with one --code "
                        "and one sweep")
    parser.add_argument("--minsum", action="store_true", help="also run plain min-sum")
    parser.add_argument("--no-build", action="store_true")
    parser.add_argument("--report-only", action="store_true",
                        help="summarize the points already in the build folder")
    opts = parser.parse_args()

    if opts.smoke:
        smoke(pathlib.Path(opts.smoke), opts.seed)
        return 0
    if opts.smoke_combined:
        smoke_combined(pathlib.Path(opts.smoke_combined), opts.seed)
        return 0

    build_dir = pathlib.Path(opts.build).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    widths = [int(w) for w in opts.widths.split(",")]
    rtl_frames = min(opts.rtl_frames, opts.frames)
    codes = opts.code or list(fer.CODES)
    sweeps = SWEEPS if opts.sweep == "both" else (opts.sweep,)
    points = {
        "single": {c: POINTS[c] + (MINSUM_POINTS.get(c, []) if opts.minsum else [])
                   for c in codes},
        "combined": {c: COMBINED_POINTS[c] for c in codes},
    }
    if opts.snr:
        if len(codes) != 1 or len(sweeps) != 1:
            sys.exit("--snr needs exactly one --code and one sweep")
        points[sweeps[0]] = {codes[0]: [float(s) for s in opts.snr.split(",")]}
    jobs = [(w, c, s) for w in sweeps for c in codes for s in points[w][c]]
    # Longest points first, so that the pool drains evenly
    jobs.sort(key=lambda job: fer.CODES[job[1]][3] * (2 if job[0] == "combined" else 1),
              reverse=True)

    results = []
    failed = []
    begin = time.monotonic()
    with futures.ProcessPoolExecutor(max_workers=opts.jobs) as pool:
        if rtl_frames and not (opts.no_build or opts.report_only):
            builds = {pool.submit(build, build_dir, w, 1): w for w in widths}
            for done in futures.as_completed(builds):
                done.result()
        if opts.report_only:
            for w, c, s in jobs:
                path = build_dir / result_name(w, c, s)
                if path.exists():
                    results.append(json.loads(path.read_text()))
                else:
                    failed.append(f"{w} {c} {s:+.2f} dB: no {path.name}")
            running = {}
        else:
            running = {}
            for w, c, s in jobs:
                if w == "single":
                    job = pool.submit(run_point, build_dir, c, s, opts.frames, rtl_frames, widths,
                                      opts.seed, opts.minsum)
                else:
                    job = pool.submit(run_combined_point, build_dir, c, s, opts.frames,
                                      rtl_frames, widths, opts.seed)
                running[job] = (w, c, s)
        for done in futures.as_completed(running):
            try:
                r = done.result()
            except Exception as error:  # pylint: disable=broad-except
                failed.append(" ".join(str(v) for v in running[done]) + f" dB: {error}")
                print(f"FAILED {failed[-1]}", flush=True)
                continue
            results.append(r)
            print(f"{r['sweep']} {r['code']} {r['snr']:+.2f} dB: float {r['float']}, " +
                  ", ".join(f"w{w} {e['model']}" + (f" (RTL {e['rtl']} of {rtl_frames}, "
                                                      f"differ {e['differ']})" if "rtl" in e
                                                      else "")
                            for w, e in r["widths"].items()) +
                  f" (model {r['model_s']} s, simulation {r['sim_s']} s)", flush=True)

    ok = True
    lines = [f"Decoder frame error rate at FER {TARGET:g}, {opts.frames} frames per point", ""]
    single = [r for r in results if r.get("sweep", "single") == "single"]
    crossings = {}
    if "single" in sweeps:
        part, passed, crossings = summary_single(
            single, [c for c in codes if any(r["code"] == c for r in single)], widths, rtl_frames)
        lines += part
        ok &= passed
    if "combined" in sweeps:
        if "single" not in sweeps:
            # Gains against one transmission from points of an earlier run, when present
            earlier = [build_dir / result_name("single", c, s) for c in codes for s in POINTS[c]]
            if all(path.exists() for path in earlier):
                rows = [json.loads(path.read_text()) for path in earlier]
                if all(r["frames"] == opts.frames and r.get("seed") == opts.seed for r in rows):
                    crossings = summary_single(rows, codes, widths, 0)[2]
                    lines.append("One transmission's crossings are taken from the points of an "
                                 "earlier run in the build folder.")
        combined = [r for r in results if r.get("sweep") == "combined"]
        part, passed = summary_combined(
            combined, [c for c in codes if any(r["code"] == c for r in combined)], widths,
            rtl_frames, crossings)
        lines += part
        ok &= passed
    for text in failed:
        lines.append(f"point not measured, {text}")
    ok &= not failed and len(results) == len(jobs)
    rtl_total = sum(r["rtl_frames"] * (2 if r.get("sweep") == "combined" else 1)
                    for r in results) * len(widths)
    seconds = sum(r["sim_s"] for r in results)
    if seconds:
        lines.append(f"RTL simulation: {rtl_total} decodes in {seconds:.0f} s, "
                     f"{rtl_total / seconds:.1f} per second")
    lines.append(f"Model and floating-point decoders: {sum(r['model_s'] for r in results):.0f} s")
    if not opts.report_only:
        lines.append(f"Wall time: {time.monotonic() - begin:.0f} s with {opts.jobs} jobs")
    lines.append("RESULT: " + ("PASS" if ok else "FAIL"))
    text = "\n".join(lines) + "\n"
    (build_dir / "fer.txt").write_text(text)
    print(text, end="")
    print(f"written to {build_dir / 'fer.txt'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
