#!/usr/bin/env python3
"""Frame error rate of the decoder RTL against floating-point layered min-sum."""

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
LLR_W = 6
TOP = "tb_fer"
FLIST = ROOT / "dv" / "fer" / "tb_fer.f"
VLT = ROOT / "dv" / "vlt.sh"
Z_CODE = {48: 0, 96: 1, 192: 2, 384: 3}
GAP_LIMIT_DB = 0.2
# The decoder's offset of one LSB, in nats of channel LLR
OFFSET_NATS = 2.0 ** (5 - LLR_W)
TARGET = 1e-2

# SNR points in dB per QAM symbol, on both sides of FER 1e-2 for both decoders.
# The last three QPSK points are there for plain min-sum, which falls far later.
POINTS = {
    "qpsk_r1_5": [-3.3, -3.2, -3.1, -3.0, -2.9, -2.8, -2.7, -2.4, -2.0, -1.6],
    "qam256_r2_3": [19.0, 19.2, 19.4, 19.6, 19.8, 20.0],
}


def hex_rows(values, width):
    """Hex words of rows of signed values, element k in bits [k·width +: width]."""
    values = np.asarray(values, dtype=np.int64)
    bits = (values[..., None] >> np.arange(width)) & 1
    bits = bits.reshape(values.shape[0], -1)
    pad = -bits.shape[1] % 8
    bits = np.concatenate([bits, np.zeros((bits.shape[0], pad), dtype=bits.dtype)], axis=1)
    packed = np.packbits(bits[:, ::-1].astype(np.uint8), axis=1)
    return [row.tobytes().hex() for row in packed]


def write_point(point, folder):
    """Stimulus for the testbench and the model's decisions, beat by beat."""
    z, kb, e = point.z, point.kb, point.e
    frames = point.info.shape[0]
    assert e <= ldpc.ncb(z, kb)
    stored = -(-e // z)
    cols = ldpc.buffer_columns(kb)[:stored]
    lines = [f"{Z_CODE[z]} {kb} {e} {fer.ITERS} {frames} {stored} {point.layers}"]
    lines += hex_rows(point.app_fixed[:, cols].reshape(-1, z), point.llr_w)
    (folder / "frames.txt").write_text("\n".join(lines) + "\n")

    hard, count, conv = point.decode_model()
    hard = hard.reshape(frames, ldpc.COLS, z)
    words = hex_rows(hard[:, :kb].reshape(-1, z), 1)
    expect = []
    for f in range(frames):
        for c in range(kb):
            expect.append(f"{f} {c} {int(count[f])} {int(conv[f])} {words[f * kb + c]}")
    (folder / "expect.txt").write_text("\n".join(expect) + "\n")
    return hard


def read_decisions(folder, point):
    """Hard decisions of the information columns from the testbench, shape (frames, kb·z)."""
    frames, kb, z = point.info.shape[0], point.kb, point.z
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


def build(obj):
    log = obj.parent / "build.log"
    with open(log, "w") as handle:
        code = subprocess.run(["bash", str(VLT), "build", str(obj), TOP, str(FLIST),
                               f"-GLANES={LANES}", f"-GLLR_W={LLR_W}", "-j", "3"],
                              cwd=obj.parent, stdout=handle, stderr=subprocess.STDOUT,
                              check=False).returncode
    if code != 0:
        raise RuntimeError(f"Verilator build failed, see {log}")


def run_point(obj, folder, code, snr, frames, seed):
    folder.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    point = fer.Point(code, snr, frames, LLR_W, seed)
    model_hard = write_point(point, folder)
    gen_time = time.monotonic() - start

    start = time.monotonic()
    with open(folder / "sim.log", "w") as handle:
        exit_code = subprocess.run(["bash", str(VLT), "run", str(obj), TOP, "1", str(folder),
                                    f"+data={folder}"], stdout=handle, stderr=subprocess.STDOUT,
                                   check=False).returncode
    sim_time = time.monotonic() - start
    log = (folder / "sim.log").read_text(errors="replace")
    if exit_code != 0 or "%Error" in log or "codewords decoded" not in log:
        raise RuntimeError(f"simulation of {folder.name} failed, see {folder / 'sim.log'}")
    rtl = read_decisions(folder, point)

    float_hard = point.decode_float(OFFSET_NATS)
    minsum_hard = point.decode_float()
    model = model_hard[:, :point.kb].reshape(frames, -1)
    result = {
        "code": code,
        "snr": snr,
        "frames": frames,
        "rtl": int(point.frame_errors(rtl).sum()),
        "model": int(point.frame_errors(model).sum()),
        "float": int(point.frame_errors(float_hard).sum()),
        "minsum": int(point.frame_errors(minsum_hard).sum()),
        "differ": int(np.any(rtl != model, axis=1).sum()),
        "beats_equal": "TEST PASSED" in log,
        "sync_noise": point.header[0],
        "halvings": point.header[1],
        "gen_s": round(gen_time, 1),
        "sim_s": round(sim_time, 1),
    }
    (folder / "result.json").write_text(json.dumps(result) + "\n")
    return result


def summary(results, codes):
    """Report lines and the pass decision."""
    lines = [f"Decoder frame error rate, LANES={LANES}, LLR_W={LLR_W}, {fer.ITERS} iterations",
             "Es/N0 per QAM symbol in dB and frame errors per decoder:",
             "  rtl     the decoder RTL on the demapper's fixed-point LLRs",
             f"  float   floating-point layered offset min-sum, offset {OFFSET_NATS} nat "
             "(the decoder's one LSB), on exact max-log LLRs",
             "  minsum  the same without offset",
             "  model   the bit-exact model on the RTL's input",
             "  differ  frames where the RTL's decisions differ from the model's", ""]
    ok = True
    for code in codes:
        qm, z, kb, e = fer.CODES[code]
        rows = sorted((r for r in results if r["code"] == code), key=lambda r: r["snr"])
        frames = rows[0]["frames"]
        lines.append(f"{code}: Qm={qm} Z={z} kb={kb} E={e} rate={kb * z / e:.3f} "
                     f"layers={ldpc.layers_run(z, kb, e)} frames={frames} per point")
        lines.append("  snr_db    rtl  float minsum  model  differ")
        for r in rows:
            lines.append(f"  {r['snr']:6.2f} {r['rtl']:6d} {r['float']:6d} {r['minsum']:6d} "
                         f"{r['model']:6d} {r['differ']:7d}")
        at_rtl = fer.snr_at([(r["snr"], r["rtl"], r["frames"]) for r in rows], TARGET)
        at_float = fer.snr_at([(r["snr"], r["float"], r["frames"]) for r in rows], TARGET)
        at_minsum = fer.snr_at([(r["snr"], r["minsum"], r["frames"]) for r in rows], TARGET)
        differ = sum(r["differ"] for r in rows)
        if at_rtl is None or at_float is None:
            ok = False
            lines.append("  FER 1e-2 not bracketed with errors on both sides: "
                         f"rtl {at_rtl}, float {at_float}. FAIL")
        else:
            gap = at_rtl - at_float
            verdict = "pass" if gap <= GAP_LIMIT_DB else "FAIL"
            ok &= gap <= GAP_LIMIT_DB
            lines.append(f"  FER 1e-2 at {at_rtl:.2f} dB (rtl), {at_float:.2f} dB (float), "
                         f"gap {gap:+.2f} dB, limit {GAP_LIMIT_DB} dB: {verdict}")
        lines.append("  FER 1e-2 of minsum " + ("not bracketed by these points" if at_minsum is None
                                              else f"at {at_minsum:.2f} dB"))
        if differ:
            ok = False
            lines.append(f"  {differ} frames where the RTL differs from the bit-exact model: FAIL")
        unequal = [r["snr"] for r in rows if not r["beats_equal"]]
        if unequal:
            ok = False
            lines.append("  iteration counts or flags differ from the bit-exact model at "
                         f"{unequal} dB (see sim.log): FAIL")
        lines.append("")
    frames = sum(r["frames"] for r in results)
    seconds = sum(r["sim_s"] for r in results)
    if seconds:
        lines.append(f"Simulation: {frames} frames in {seconds:.0f} s, {frames / seconds:.1f} "
                     "frames per second")
    lines.append("RESULT: " + ("PASS" if ok else "FAIL"))
    return lines, ok


def smoke(folder, seed):
    """A few frames near the waterfall, with the model's decisions for the testbench to compare."""
    point = fer.Point("qpsk_r1_5", -3.0, 6, LLR_W, seed)
    folder.mkdir(parents=True, exist_ok=True)
    write_point(point, folder)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--smoke", metavar="DIR", help="write the smoke test's stimulus and stop")
    parser.add_argument("--build", default=str(ROOT / "build" / "fer"))
    parser.add_argument("--frames", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("-j", "--jobs", type=int, default=3)
    parser.add_argument("--code", action="append", choices=list(fer.CODES))
    parser.add_argument("--snr", help="comma-separated points instead of the list, with one --code")
    parser.add_argument("--no-build", action="store_true")
    parser.add_argument("--report-only", action="store_true",
                        help="summarize the points already in the build folder")
    opts = parser.parse_args()

    if opts.smoke:
        smoke(pathlib.Path(opts.smoke), opts.seed)
        return 0

    build_dir = pathlib.Path(opts.build).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    obj = build_dir / "obj"
    codes = opts.code or list(fer.CODES)
    points = {c: POINTS[c] for c in codes}
    if opts.snr:
        if len(codes) != 1:
            sys.exit("--snr needs exactly one --code")
        points = {codes[0]: [float(s) for s in opts.snr.split(",")]}
    if not (opts.no_build or opts.report_only):
        build(obj)

    jobs = [(c, s) for c in codes for s in points[c]]
    results = []
    failed = []
    if opts.report_only:
        for c, s in jobs:
            path = build_dir / f"{c}_{s:+.2f}" / "result.json"
            if path.exists():
                result = json.loads(path.read_text())
                log = (path.parent / "sim.log").read_text(errors="replace")
                result.setdefault("beats_equal", "TEST PASSED" in log)
                results.append(result)
            else:
                failed.append(f"{c} {s:+.2f} dB: no {path.name}")
        jobs = results + failed
    with futures.ProcessPoolExecutor(max_workers=opts.jobs) as pool:
        running = {} if opts.report_only else {
            pool.submit(run_point, obj, build_dir / f"{c}_{s:+.2f}", c, s, opts.frames,
                        opts.seed): (c, s) for c, s in jobs}
        for done in futures.as_completed(running):
            try:
                r = done.result()
            except Exception as error:  # pylint: disable=broad-except
                failed.append(f"{running[done][0]} {running[done][1]:+.2f} dB: {error}")
                print(f"FAILED {failed[-1]}", flush=True)
                continue
            results.append(r)
            print(f"{r['code']} {r['snr']:+.2f} dB: rtl {r['rtl']}, float {r['float']}, "
                  f"minsum {r['minsum']}, model {r['model']}, differ {r['differ']} "
                  f"(stimulus {r['gen_s']} s, simulation {r['sim_s']} s)", flush=True)

    lines, ok = summary(results, [c for c in codes if any(r["code"] == c for r in results)])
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
