#!/usr/bin/env python3
"""Frame error rate of the decoder at every LLR width against floating-point layered min-sum."""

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
from ssn_model import ldpc  # noqa: E402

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


def hex_rows(values, width):
    """Hex words of rows of signed values, element k in bits [k·width +: width]."""
    values = np.asarray(values, dtype=np.int64)
    bits = (values[..., None] >> np.arange(width)) & 1
    bits = bits.reshape(values.shape[0], -1)
    pad = -bits.shape[1] % 8
    bits = np.concatenate([bits, np.zeros((bits.shape[0], pad), dtype=bits.dtype)], axis=1)
    packed = np.packbits(bits[:, ::-1].astype(np.uint8), axis=1)
    return [row.tobytes().hex() for row in packed]


def write_frames(folder, point, llr_w, app_fixed, decoded):
    """Testbench stimulus and the model's decisions, beat by beat, for the given frames."""
    z, kb, e = point.z, point.kb, point.e
    hard, count, conv = decoded
    frames = app_fixed.shape[0]
    assert e <= ldpc.ncb(z, kb)
    stored = -(-e // z)
    cols = ldpc.buffer_columns(kb)[:stored]
    lines = [f"{Z_CODE[z]} {kb} {e} {fer.ITERS} {frames} {stored} {point.layers}"]
    lines += hex_rows(app_fixed[:, cols].reshape(-1, z), llr_w)
    (folder / "frames.txt").write_text("\n".join(lines) + "\n")

    words = hex_rows(hard.reshape(frames, ldpc.COLS, z)[:, :kb].reshape(-1, z), 1)
    expect = []
    for f in range(frames):
        for c in range(kb):
            expect.append(f"{f} {c} {int(count[f])} {int(conv[f])} {words[f * kb + c]}")
    (folder / "expect.txt").write_text("\n".join(expect) + "\n")


def read_decisions(folder, frames, kb, z):
    """Hard decisions of the information columns from the testbench, shape (frames, kb·z)."""
    hard = np.full((frames, kb, z), 2, dtype=np.uint8)
    for line in (folder / "decisions.txt").read_text().split("\n"):
        if not line:
            continue
        cw, col, _, _, word = line.split()
        value = int(word, 16)
        hard[int(cw), int(col)] = [(value >> r) & 1 for r in range(z)]
    if np.any(hard == 2):
        raise RuntimeError(f"{folder}: decisions missing for some codewords")
    return hard.reshape(frames, kb * z)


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


def run_rtl(obj, folder, point, llr_w, app_fixed, decoded):
    """The RTL on the given frames, checked beat by beat against the model's decisions."""
    folder.mkdir(parents=True, exist_ok=True)
    write_frames(folder, point, llr_w, app_fixed, decoded)
    start = time.monotonic()
    with open(folder / "sim.log", "w") as handle:
        exit_code = subprocess.run(["bash", str(VLT), "run", str(obj), TOP, "1", str(folder),
                                    f"+data={folder}"], stdout=handle, stderr=subprocess.STDOUT,
                                   check=False).returncode
    seconds = time.monotonic() - start
    log = (folder / "sim.log").read_text(errors="replace")
    if exit_code != 0 or "%Error" in log or "codewords decoded" not in log:
        raise RuntimeError(f"simulation of {folder} failed, see {folder / 'sim.log'}")
    rtl = read_decisions(folder, app_fixed.shape[0], point.kb, point.z)
    return rtl, "TEST PASSED" in log, seconds


def run_point(build_dir, code, snr, frames, rtl_frames, widths, seed, minsum):
    """One code and SNR: the floating-point decoders once, then every width."""
    start = time.monotonic()
    point = fer.Point(code, snr, frames, None, seed)
    result = {"code": code, "snr": snr, "frames": frames, "rtl_frames": rtl_frames,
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
        model = hard.reshape(frames, ldpc.COLS, point.z)[:, :point.kb].reshape(frames, -1)
        model_s += time.monotonic() - begin
        entry = {"model": int(point.frame_errors(model).sum())}
        if rtl_frames:
            part = slice(0, rtl_frames)
            folder = build_dir / f"{code}_{snr:+.2f}_llr{llr_w}"
            rtl, beats_equal, seconds = run_rtl(build_dir / f"obj_llr{llr_w}", folder, point,
                                                llr_w, app_fixed[part],
                                                (hard[part], count[part], conv[part]))
            sim_s += seconds
            entry.update({
                "rtl": int(np.any(rtl != point.info[part], axis=1).sum()),
                "differ": int(np.any(rtl != model[part], axis=1).sum()),
                "beats_equal": beats_equal,
            })
        result["widths"][str(llr_w)] = entry
    result["model_s"] = round(model_s, 1)
    result["sim_s"] = round(sim_s, 1)
    (build_dir / f"{code}_{snr:+.2f}.json").write_text(json.dumps(result) + "\n")
    return result


def summary(results, codes, widths, rtl_frames):
    """Report lines and the pass decision."""
    lines = [f"Decoder frame error rate, LANES={LANES}, {fer.ITERS} iterations",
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
    for code in codes:
        qm, z, kb, e = fer.CODES[code]
        rows = sorted((r for r in results if r["code"] == code), key=lambda r: r["snr"])
        frames = rows[0]["frames"]
        lines.append(f"{code}: Qm={qm} Z={z} kb={kb} E={e} rate={kb * z / e:.3f} "
                     f"layers={ldpc.layers_run(z, kb, e)} frames={frames} per point")
        lines.append("  snr_db " + "".join(f"{'w' + str(w):>7}" for w in widths) +
                     "  float minsum")
        for r in rows:
            minsum = "-" if r["minsum"] is None else str(r["minsum"])
            lines.append(f"  {r['snr']:6.2f} " +
                         "".join(f"{r['widths'][str(w)]['model']:7d}" for w in widths) +
                         f" {r['float']:6d} {minsum:>6}")
        at_float = fer.snr_at([(r["snr"], r["float"], r["frames"]) for r in rows], TARGET)
        for w in widths:
            at = fer.snr_at([(r["snr"], r["widths"][str(w)]["model"], r["frames"])
                             for r in rows], TARGET)
            if at is None or at_float is None:
                ok = False
                lines.append(f"  LLR_W={w}: FER 1e-2 not bracketed with errors on both sides: "
                             f"model {at}, float {at_float}. FAIL")
            else:
                gap = at - at_float
                verdict = "pass" if gap <= GAP_LIMIT_DB else "FAIL"
                ok &= gap <= GAP_LIMIT_DB
                lines.append(f"  LLR_W={w}: FER 1e-2 at {at:.2f} dB against {at_float:.2f} dB "
                             f"(float), gap {gap:+.2f} dB, limit {GAP_LIMIT_DB} dB: {verdict}")
            if rtl_frames:
                checked = [r["widths"][str(w)] for r in rows]
                differ = sum(c["differ"] for c in checked)
                unequal = [r["snr"] for r, c in zip(rows, checked) if not c["beats_equal"]]
                rtl_errors = sum(c["rtl"] for c in checked)
                lines.append(f"           RTL on {rtl_frames * len(rows)} frames: {rtl_errors} "
                             f"frame errors, {differ} frames differ from the model" +
                             ("" if not unequal else
                              f", counts or flags differ at {unequal} dB") +
                             (": FAIL" if differ or unequal else ""))
                ok &= not differ and not unequal
        minsum = [(r["snr"], r["minsum"], r["frames"]) for r in rows if r["minsum"] is not None]
        if minsum:
            at_minsum = fer.snr_at(minsum, TARGET)
            lines.append("  FER 1e-2 of minsum " + ("not bracketed by these points"
                                                    if at_minsum is None
                                                    else f"at {at_minsum:.2f} dB"))
        lines.append("")
    rtl_total = sum(r["rtl_frames"] for r in results) * len(widths)
    seconds = sum(r["sim_s"] for r in results)
    if seconds:
        lines.append(f"RTL simulation: {rtl_total} frames in {seconds:.0f} s, "
                     f"{rtl_total / seconds:.1f} frames per second")
    lines.append(f"Model and floating-point decoders: {sum(r['model_s'] for r in results):.0f} s")
    lines.append("RESULT: " + ("PASS" if ok else "FAIL"))
    return lines, ok


def smoke(folder, seed):
    """A few frames near the waterfall, with the model's decisions for the testbench to compare."""
    point = fer.Point("qpsk_r1_5", -3.0, 6, None, seed)
    folder.mkdir(parents=True, exist_ok=True)
    app_fixed = point.fixed(6)
    write_frames(folder, point, 6, app_fixed, point.decode_model(6, app_fixed))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--smoke", metavar="DIR", help="write the smoke test's stimulus and stop")
    parser.add_argument("--build", default=str(ROOT / "build" / "fer"))
    parser.add_argument("--frames", type=int, default=2000)
    parser.add_argument("--rtl-frames", type=int, default=200,
                        help="frames of every point that the RTL decodes (0 for none)")
    parser.add_argument("--widths", default=",".join(str(w) for w in WIDTHS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("-j", "--jobs", type=int, default=3)
    parser.add_argument("--code", action="append", choices=list(fer.CODES))
    parser.add_argument("--snr", help="comma-separated points instead of the list, with one --code")
    parser.add_argument("--minsum", action="store_true", help="also run plain min-sum")
    parser.add_argument("--no-build", action="store_true")
    parser.add_argument("--report-only", action="store_true",
                        help="summarize the points already in the build folder")
    opts = parser.parse_args()

    if opts.smoke:
        smoke(pathlib.Path(opts.smoke), opts.seed)
        return 0

    build_dir = pathlib.Path(opts.build).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    widths = [int(w) for w in opts.widths.split(",")]
    rtl_frames = min(opts.rtl_frames, opts.frames)
    codes = opts.code or list(fer.CODES)
    points = {c: POINTS[c] + (MINSUM_POINTS.get(c, []) if opts.minsum else []) for c in codes}
    if opts.snr:
        if len(codes) != 1:
            sys.exit("--snr needs exactly one --code")
        points = {codes[0]: [float(s) for s in opts.snr.split(",")]}
    jobs = [(c, s) for c in codes for s in points[c]]
    # Longest points first, so that the pool drains evenly
    jobs.sort(key=lambda job: fer.CODES[job[0]][3], reverse=True)

    results = []
    failed = []
    with futures.ProcessPoolExecutor(max_workers=opts.jobs) as pool:
        if rtl_frames and not (opts.no_build or opts.report_only):
            builds = {pool.submit(build, build_dir, w, 1): w for w in widths}
            for done in futures.as_completed(builds):
                done.result()
        if opts.report_only:
            for c, s in jobs:
                path = build_dir / f"{c}_{s:+.2f}.json"
                if path.exists():
                    results.append(json.loads(path.read_text()))
                else:
                    failed.append(f"{c} {s:+.2f} dB: no {path.name}")
            running = {}
        else:
            running = {pool.submit(run_point, build_dir, c, s, opts.frames, rtl_frames, widths,
                                   opts.seed, opts.minsum): (c, s) for c, s in jobs}
        for done in futures.as_completed(running):
            try:
                r = done.result()
            except Exception as error:  # pylint: disable=broad-except
                failed.append(f"{running[done][0]} {running[done][1]:+.2f} dB: {error}")
                print(f"FAILED {failed[-1]}", flush=True)
                continue
            results.append(r)
            print(f"{r['code']} {r['snr']:+.2f} dB: float {r['float']}, " +
                  ", ".join(f"w{w} {e['model']}" + (f" (RTL {e['rtl']} of {rtl_frames}, "
                                                      f"differ {e['differ']})" if "rtl" in e
                                                      else "")
                            for w, e in r["widths"].items()) +
                  f" (model {r['model_s']} s, simulation {r['sim_s']} s)", flush=True)

    lines, ok = summary(results, [c for c in codes if any(r["code"] == c for r in results)],
                        widths, rtl_frames)
    for text in failed:
        lines.insert(-1, f"point not measured, {text}")
    ok &= not failed and len(results) == len(jobs)
    text = "\n".join(lines) + "\n"
    (build_dir / "fer.txt").write_text(text)
    print(text, end="")
    print(f"written to {build_dir / 'fer.txt'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
