#!/usr/bin/env python3
"""Writes plan.txt, the model's summary in a form the testbench reads with $sscanf."""

import argparse
import json
import math
import os

CHANNELS = {"qpsk_rayleigh": "rayleigh", "cfo_pos": "cfo", "cfo_neg": "cfo", "fade": "fade"}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", default=".")
    opts = parser.parse_args()
    with open(os.path.join(opts.dir, "summary.json")) as f:
        summary = json.load(f)

    lines = [f"slot_len {summary['slot_len']}",
             f"first_slot {summary['first_slot']}",
             f"first_mark {summary['first_mark']}",
             f"detect {summary['detect']}",
             f"backoff {summary['backoff']}",
             f"samples {summary['samples']}"]
    for number, entry in sorted(summary["coef_sets"].items(), key=lambda item: int(item[0])):
        lines.append(f"coef {number} {entry['bank']} {entry['lookahead']}")
    for burst in summary["bursts"]:
        start = burst["preamble_start"]
        kind = "none" if start is None else burst.get("channel", CHANNELS.get(summary["scenario"], "awgn"))
        last = burst.get("last_sample")
        # The block never looks at a late burst, so it has no timing
        if "post_at" in burst:
            start = last = None
        lines.append(f"burst {burst['seq']} {kind} {burst['window_start']} "
                     f"{-1 if start is None else start} {-1 if last is None else last}")
        if "post_at" in burst:
            lines.append(f"late {burst['seq']} {burst['post_at']}")
        if burst.get("hold"):
            lines.append(f"hold {burst['seq']}")
        if burst.get("abort_at") is not None:
            lines.append(f"abort {burst['seq']} chain {burst['abort_at']}")
        if burst.get("abort_load") is not None:
            lines.append(f"abort {burst['seq']} load {burst['abort_load']}")
        if burst.get("drop_from") is not None:
            lines.append(f"drop_from {burst['seq']} {burst['drop_from']}")
        if burst.get("spread"):
            lines.append(f"spread {burst['seq']} {round(burst['snr_true_db'] * 1000)}")
    if "reset_burst" in summary:
        lines.append(f"reset {summary['reset_burst']}")
    if "snr_spread" in summary:
        # bounds of the sample standard deviation of snr_db, in 1/1000 dB
        spread = summary["snr_spread"]
        lines.append(f"spread_bounds {math.floor(spread['low_db'] * 1000)} {math.ceil(spread['high_db'] * 1000)}")

    # queue aborts and timeouts
    for burst in summary["bursts"]:
        if burst.get("abort_queue"):
            lines.append(f"abort {burst['seq']} queue 0")
        if burst.get("timeout_cycles") is not None:
            lines.append(f"timeout {burst['seq']} {burst['timeout_cycles']}")
        if burst.get("timeout_groups") is not None:
            lines.append(f"timeout_groups {burst['seq']} {burst['timeout_groups']}")
    with open(os.path.join(opts.dir, "plan.txt"), "w") as f:
        f.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
