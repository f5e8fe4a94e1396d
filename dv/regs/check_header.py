#!/usr/bin/env python3
"""Checks sw/ssn_regs.h against rtl/common/ssn_pkg.sv and the field tables of doc/interface.rst."""

import os
import pathlib
import re
import sys

ROOT = pathlib.Path(os.environ.get("SSN_ROOT", pathlib.Path(__file__).resolve().parents[2]))


def parse_header(path):
    defines = {}
    for line in path.read_text().splitlines():
        match = re.match(r"#define\s+(SSN_\w+)\s+(.+?)\s*(/\*.*)?$", line)
        if not match or "(" in match.group(1):
            continue
        text = match.group(2).strip()
        flag = re.fullmatch(r"\(1u << (\d+)\)", text)
        if flag:
            defines[match.group(1)] = 1 << int(flag.group(1))
        elif re.fullmatch(r"(0x[0-9A-Fa-f]+|\d+)u?", text):
            defines[match.group(1)] = int(text.rstrip("u"), 0)
    return defines


def sv_number(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d+)?'([hdb])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(3), {"h": 16, "d": 10, "b": 2}[match.group(2)])
    return int(text)


def parse_package(path):
    text = path.read_text()
    params = {}
    for name, value in re.findall(r"localparam\s+(?:int unsigned|logic\s*\[[^\]]+\])\s+(\w+)\s*=\s*([^;]+);", text):
        params[name] = value.strip()
    enums = {}
    for body, name in re.findall(r"typedef enum logic \[[^\]]+\]\s*\{([^}]*)\}\s*(\w+);", text):
        enums[name] = {item: sv_number(value) for item, value in re.findall(r"(\w+)\s*=\s*([^,\s]+)", body)}
    flags = re.search(r"typedef struct packed \{([^}]*)\}\s*ssn_flags_t;", text).group(1)
    flag_order = list(reversed(re.findall(r"logic\s+(\w+);", flags)))
    return params, enums, flag_order


def evaluate(name, params):
    value = params[name]
    try:
        return sv_number(value)
    except ValueError:
        expression = value
        for other in sorted(params, key=len, reverse=True):
            if re.search(rf"\b{other}\b", expression):
                expression = re.sub(rf"\b{other}\b", str(evaluate(other, params)), expression)
        return int(eval(expression, {"__builtins__": {}}))


def parse_spec_fields(path):
    """Field name to (register, high, low) from the descriptor and completion tables."""
    fields = {}
    text = path.read_text()
    for name, register, high, low in re.findall(
            r"\* - ``(\w+)``\s*\n\s*- ``(DESC\d|CPL\d)\[(\d+)(?::(\d+))?\]``", text):
        fields[(register, name.upper())] = (int(high), int(low or high))
    return fields


def mask(high, low):
    return ((1 << (high - low + 1)) - 1) << low


def main():
    header = parse_header(ROOT / "sw" / "ssn_regs.h")
    params, enums, flag_order = parse_package(ROOT / "rtl" / "common" / "ssn_pkg.sv")
    spec = parse_spec_fields(ROOT / "doc" / "interface.rst")
    checked = set()
    failures = []

    def expect(name, value, source):
        checked.add(name)
        if name not in header:
            failures.append(f"{name} missing from the header ({source})")
        elif header[name] != value:
            failures.append(f"{name} = {header[name]:#x}, {source} says {value:#x}")

    def field(name, high, low, source):
        expect(f"{name}_SHIFT", low, source)
        expect(f"{name}_MASK", mask(high, low), source)

    # Offsets and values from the package
    for param in params:
        if param.startswith("REG_"):
            expect("SSN_" + param, evaluate(param, params), "ssn_pkg " + param)
    expect("SSN_ID_VALUE", evaluate("SSN_ID", params), "ssn_pkg SSN_ID")
    expect("SSN_COEF_WORDS", evaluate("COEF_WORDS", params), "ssn_pkg COEF_WORDS")
    expect("SSN_COEF_TIME_BASE", evaluate("COEF_TIME_BASE", params), "ssn_pkg COEF_TIME_BASE")
    expect("SSN_COEF_FREQ_BASE", evaluate("COEF_FREQ_BASE", params), "ssn_pkg COEF_FREQ_BASE")
    for param in params:
        if param.startswith("IRQ_") and param != "IRQ_W":
            expect("SSN_" + param, 1 << evaluate(param, params), "ssn_pkg " + param)
        if param.startswith("ERR_") and param != "ERR_W":
            expect("SSN_" + param, 1 << evaluate(param, params), "ssn_pkg " + param)
    for item, value in enums["status_e"].items():
        expect("SSN_STATUS_" + item[3:], value, "ssn_pkg status_e")
    for bit, name in enumerate(flag_order):
        expect("SSN_FLAG_" + name.upper(), 1 << bit, "ssn_pkg ssn_flags_t")
    for enum, prefix in (("nfft_e", "NFFT"), ("cp_e", "CP"), ("qam_e", "QAM"), ("lift_e", "LIFT"),
                         ("soft_e", "SOFT")):
        for item, value in enums[enum].items():
            name = "SSN_" + prefix + item[len(prefix):]
            if name.endswith("RSVD"):
                continue
            expect(name, value, "ssn_pkg " + enum)

    # Field positions from the specification's tables, widths from the package
    widths = {"SLOT": "SLOT_W", "NSYM": "SYM_W", "ANT": "NANT_MAX", "KB": "KB_W", "COEF": "SET_W",
              "E": "E_W", "ITERS": "ITER_W", "NCW": "NCW_W", "SEQ": "SEQ_W", "ITERS_MAX": "ITER_W",
              "CRC_PASS": "NCW_W", "CW_DONE": "NCW_W", "SNR_DB": "SNR_W", "CFO": "CFO_W",
              "T_DONE": "TIME_W", "NOISE": "NOISE_W", "SAT_COUNT": "SAT_W", "SBUF": "SBUF_W",
              "FLAGS": "ssn_flags_t"}
    for (register, name), (high, low) in spec.items():
        field(f"SSN_{register}_{name}", high, low, f"interface table {register}.{name}")
        if name in widths:
            width = len(flag_order) if widths[name] == "ssn_flags_t" else evaluate(widths[name], params)
            if high - low + 1 != width:
                failures.append(f"{register}.{name} is {high - low + 1} bits, ssn_pkg {widths[name]} is {width}")

    # Register fields of the register map, as its Fields column lists them
    register_fields = {
        "SSN_BUILD_NANT": (2, 0), "SSN_BUILD_LLR_W": (7, 4), "SSN_BUILD_LANES48": (15, 8),
        "SSN_BUILD_DESC_DEPTH": (23, 16), "SSN_BUILD_SOFT_ENTRIES": (28, 24), "SSN_SLOT_NEXT": (15, 0), "SSN_SLOT_LEN": (15, 0),
        "SSN_TIME_SAMPLE": (15, 0), "SSN_TIME_SLOT": (31, 16), "SSN_BACKOFF": (10, 0),
        "SSN_DETECT_THRESHOLD": (15, 0), "SSN_DETECT_MIN_POWER": (31, 16),
        "SSN_QUEUE_QUEUED": (5, 0), "SSN_QUEUE_OUTSTANDING": (13, 8), "SSN_QUEUE_WAITING": (21, 16),
        "SSN_QUEUE_LAST_SEQ": (31, 24), "SSN_ABORT_SEQ": (7, 0), "SSN_ABORT_RESULT_RESULT": (1, 0),
        "SSN_ABORT_RESULT_SEQ": (15, 8), "SSN_COEF_BANK": (0, 0), "SSN_COEF_COMMIT_SET": (3, 0),
        "SSN_COEF_COMMIT_LOOKAHEAD": (9, 8), "SSN_COEF_STATUS_SET": (5, 2),
        "SSN_COEF_STATUS_LOOKAHEAD": (7, 6),
    }
    for name, (high, low) in register_fields.items():
        field(name, high, low, "register map")
    expect("SSN_COEF_STATUS_VALID", 1, "register map")
    expect("SSN_COEF_STATUS_BOUND", 2, "register map")
    expect("SSN_SLOT_LEN_RESET", 15360, "register map")
    expect("SSN_BACKOFF_RESET", 8, "register map")
    expect("SSN_DETECT_RESET", 0x00108000, "register map")
    for result, value in (("UNKNOWN", 0), ("QUEUED", 1), ("CHAIN", 2), ("COMPLETED", 3)):
        expect("SSN_ABORT_" + result, value, "register map")
    if evaluate("SET_W", params) != 4 or evaluate("SEQ_W", params) != 8:
        failures.append("set or sequence width in ssn_pkg differs from the register map")
    if (1 << 5) - 1 < evaluate("SOFT_ENTRIES_MAX", params):
        failures.append("BUILD.SOFT_ENTRIES cannot hold ssn_pkg SOFT_ENTRIES_MAX")

    unchecked = sorted(set(header) - checked)
    for name in unchecked:
        failures.append(f"{name} is in the header but nothing checks it")
    if len(spec) < 20:
        failures.append(f"only {len(spec)} fields found in the specification's tables")

    for failure in failures:
        print("MISMATCH:", failure)
    print(f"{len(checked)} definitions checked, {len(failures)} mismatches")
    if failures:
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
