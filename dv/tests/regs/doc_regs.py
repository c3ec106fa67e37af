#!/usr/bin/env python3
"""Register header against the register tables of the interface document"""

import os
import re
import subprocess
import sys

FULL = 0xFFFFFFFF

# Document fields that the header gives no helper for, by register and field name
NO_HELPER = {
    ("COMMIT", "port"),
    ("LOAD", "utilization U charged to all ports"),
    ("BLOCKING", "blocking term of the last evaluation that reached the load checks"),
    ("IRQ_PORTS_LO", "ports 0-31 with an enabled flag set"),
    ("IRQ_PORTS_HI", "ports 32-47 with an enabled flag set"),
    ("PERIOD", "symbol period"),
    ("POOL_BASE", "first pool word of the region"),
    ("GAIN", "gain g"),
    ("OVERRUNS", "overrun count"),
    ("LOOP_INTEG", "phase loop integrator I"),
    ("LOOP_ACC", "phase accumulator A"),
    ("MSE", "MSE average"),
    ("RES_POWER", "residual power average"),
    ("EST_POWER", "echo-estimate power average"),
}

# Packing helpers: the field mask is the helper with that argument all ones
PACK = {
    ("TAPS", "Nec"): "CEC_TAPS_VALUE(~0u, 0, 0)",
    ("TAPS", "Nff"): "CEC_TAPS_VALUE(0, ~0u, 0)",
    ("TAPS", "Nfb"): "CEC_TAPS_VALUE(0, 0, ~0u)",
    ("MODE", "mode"): "CEC_MODE_VALUE(~0u, 0, 0, 0)",
    ("MODE", "PAM"): "CEC_MODE_VALUE(0, ~0u, 0, 0)",
    ("MODE", "decimation"): "CEC_MODE_VALUE(0, 0, ~0u, 0)",
    ("MODE", "freeze ec"): "CEC_MODE_VALUE(0, 0, 0, CEC_FREEZE_EC)",
    ("MODE", "freeze ff"): "CEC_MODE_VALUE(0, 0, 0, CEC_FREEZE_FF)",
    ("MODE", "freeze fb"): "CEC_MODE_VALUE(0, 0, 0, CEC_FREEZE_FB)",
    ("MODE", "REF"): "CEC_MODE_REF(~0u, 0)",
    ("MODE", "HOLD"): "CEC_MODE_REF(0, ~0u)",
    ("STEP", "ec start"): "CEC_STEP_VALUE(~0u, 0, 0, 0, 0, 0)",
    ("STEP", "ec final"): "CEC_STEP_VALUE(0, ~0u, 0, 0, 0, 0)",
    ("STEP", "ff start"): "CEC_STEP_VALUE(0, 0, ~0u, 0, 0, 0)",
    ("STEP", "ff final"): "CEC_STEP_VALUE(0, 0, 0, ~0u, 0, 0)",
    ("STEP", "fb start"): "CEC_STEP_VALUE(0, 0, 0, 0, ~0u, 0)",
    ("STEP", "fb final"): "CEC_STEP_VALUE(0, 0, 0, 0, 0, ~0u)",
    ("GEAR", "gear interval in blocks"): "CEC_GEAR_VALUE(~0u, 0)",
    ("GEAR", "leakage shift"): "CEC_GEAR_VALUE(0, ~0u)",
    ("LOOP", "KP"): "CEC_LOOP_VALUE(~0u, 0, 0, 0, 0, 0, 0)",
    ("LOOP", "KI"): "CEC_LOOP_VALUE(0, ~0u, 0, 0, 0, 0, 0)",
    ("LOOP", "AGC_STEP"): "CEC_LOOP_VALUE(0, 0, ~0u, 0, 0, 0, 0)",
    ("LOOP", "THRESH"): "CEC_LOOP_VALUE(0, 0, 0, ~0u, 0, 0, 0)",
    ("LOOP", "RAW_LOW"): "CEC_LOOP_VALUE(0, 0, 0, 0, ~0u, 0, 0)",
    ("LOOP", "RAW_HIGH"): "CEC_LOOP_VALUE(0, 0, 0, 0, 0, ~0u, 0)",
    ("LOOP", "PLL_ON"): "CEC_LOOP_VALUE(0, 0, 0, 0, 0, 0, CEC_LOOP_PLL_ON)",
    ("LOOP", "AGC_ON"): "CEC_LOOP_VALUE(0, 0, 0, 0, 0, 0, CEC_LOOP_AGC_ON)",
    ("LOOP", "AFE_GAIN_ON"): "CEC_LOOP_VALUE(0, 0, 0, 0, 0, 0, CEC_LOOP_AFE_GAIN_ON)",
    ("MON", "MSE_AVG"): "CEC_MON_VALUE(~0u, 0, 0, 0, 0)",
    ("MON", "RES_AVG"): "CEC_MON_VALUE(0, ~0u, 0, 0, 0)",
    ("MON", "FE_RATIO"): "CEC_MON_VALUE(0, 0, ~0u, 0, 0)",
    ("MON", "CONV_BLOCKS"): "CEC_MON_VALUE(0, 0, 0, ~0u, 0)",
    ("MON", "CONV_EXP"): "CEC_MON_VALUE(0, 0, 0, 0, ~0u)",
    ("LOCK", "WINDOW"): "CEC_LOCK_VALUE(~0u, 0)",
    ("LOCK", "CENTER"): "CEC_LOCK_VALUE(0, ~0u)",
    ("STATUS", "READY"): "CEC_STATUS_READY",
    ("STATUS", "EVALUATING"): "CEC_STATUS_EVALUATING",
    ("PORT_STATUS", "PENDING"): "CEC_PSTAT_PENDING",
    ("PORT_STATUS", "STOPPING"): "CEC_PSTAT_STOPPING",
    ("LOCK_STATUS", "EDGE"): "CEC_STAT_LOCK_EDGE",
    ("LOCK_STATUS", "CLAMP"): "CEC_STAT_LOCK_CLAMP",
    ("CONV", "MSE average below 2^CONV_EXP now"): "CEC_STAT_CONV_BELOW",
    ("RX_LEVEL", "VALID"): "CEC_RX_VALID",
}
for flag in ("OVERRUN", "SAT", "CLIP", "FAREND", "CONV", "LOCK"):
    PACK[("PORT_STATUS", flag)] = f"CEC_PSTAT_{flag}"
for flag in ("OVERRUN", "SAT", "CLIP", "FAREND", "COMMIT", "CONV", "LOCK"):
    PACK[("IRQ_STATUS", flag)] = f"CEC_IRQ_{flag}"

# Extracting helpers of a read word, as expressions of v
EXTRACT = {
    ("COMMIT_STATUS", "port"): "CEC_COMMIT_PORT(v)",
    ("COMMIT_STATUS", "result"): "CEC_COMMIT_RESULT(v)",
    ("COMMIT_STATUS", "reason"): "CEC_COMMIT_REASON(v)",
    ("PORT_STATUS", "mode"): "CEC_PSTAT_MODE(v)",
    ("LIVE_GAIN", "gain g in use"): "CEC_STAT_GAIN_G(v)",
    ("AFE_GAIN", "net AFE gain steps n"): "CEC_STAT_AFE_GAIN_N(v)",
    ("AFE_GAIN", "gain steps sent"): "CEC_STAT_STEPS_SENT(v)",
    ("PHASE_POS", "net phase steps"): "CEC_STAT_PHASE_NET(v)",
    ("PHASE_POS", "phase steps sent"): "CEC_STAT_STEPS_SENT(v)",
    ("CONV", "consecutive blocks below it"): "CEC_STAT_CONV_COUNT(v)",
    ("RX_LEVEL", "PEAK"): "CEC_RX_PEAK(v)",
    ("RX_LEVEL", "MEAN"): "CEC_RX_MEAN(v)",
    ("RX_LEVEL", "COUNT"): "CEC_RX_COUNT(v)",
    ("AFE_STATE", "N"): "CEC_AFE_N(v)",
    ("AFE_STATE", "PEND_EVEN"): "CEC_AFE_PENDING(v, 0)",
    ("AFE_STATE", "PEND_ODD"): "CEC_AFE_PENDING(v, 1)",
    ("AFE_STATE", "EVEN_PHASE"): "CEC_AFE_CMD_PHASE(CEC_AFE_COMMAND(v, 0))",
    ("AFE_STATE", "EVEN_GAIN"): "CEC_AFE_CMD_GAIN(CEC_AFE_COMMAND(v, 0))",
    ("AFE_STATE", "EVEN_BLOCK"): "CEC_AFE_CMD_BLOCK(CEC_AFE_COMMAND(v, 0))",
    ("AFE_STATE", "ODD_PHASE"): "CEC_AFE_CMD_PHASE(CEC_AFE_COMMAND(v, 1))",
    ("AFE_STATE", "ODD_GAIN"): "CEC_AFE_CMD_GAIN(CEC_AFE_COMMAND(v, 1))",
    ("AFE_STATE", "ODD_BLOCK"): "CEC_AFE_CMD_BLOCK(CEC_AFE_COMMAND(v, 1))",
}

# Codes given in the document's text, with the header constant of each
CODE_TEXT = [
    (r"The commit result is (\d+) before the first commit, (\d+) while evaluating, (\d+) accepted\s+and (\d+) refused",
     ["CEC_RESULT_IDLE", "CEC_RESULT_EVALUATING", "CEC_RESULT_ACCEPTED", "CEC_RESULT_REFUSED"]),
    (r"Mode is (\d+) off, (\d+) echo training, (\d+) data", ["CEC_MODE_OFF", "CEC_MODE_TRAIN", "CEC_MODE_DATA"]),
    (r"\((\d\d) later or up, (\d\d) earlier or\s+down, (\d\d) none\)", ["CEC_CMD_UP", "CEC_CMD_DOWN", "CEC_CMD_NONE"]),
    (r"groups of\s+``CEC_RX_LEVEL_BLOCKS`` = (\d+)", ["CEC_RX_LEVEL_BLOCKS"]),
    (r"for A from 0 to (\d+)", ["CEC_POOL_WORDS"]),
    (r"with a port\s+number above (\d+)", ["CEC_NUM_PORTS"]),
]
# The last value of a range stands for the count
CODE_COUNTS = {"CEC_POOL_WORDS", "CEC_NUM_PORTS"}
CODE_BINARY = {"CEC_CMD_UP", "CEC_CMD_DOWN", "CEC_CMD_NONE"}

failures = []


def fail(text):
    failures.append(text)


def parse_tables(text):
    """Simple tables with the title of the section that holds each"""
    lines = text.splitlines()
    border = re.compile(r"^=+( +=+)*\s*$")
    tables = []
    title = ""
    i = 0
    while i < len(lines):
        line = lines[i]
        if i + 1 < len(lines) and line.strip() and re.match(r"^([-~^])\1+\s*$", lines[i + 1]) \
                and len(lines[i + 1].rstrip()) == len(line.rstrip()):
            title = line.strip()
        if not border.match(line) or (i > 0 and lines[i - 1].strip()):
            i += 1
            continue
        spans = [m.span() for m in re.finditer(r"=+", line)]
        marks = [i]
        j = i + 1
        while j < len(lines) and len(marks) < 3:
            if border.match(lines[j]):
                marks.append(j)
            j += 1
        if len(marks) < 3:
            fail(f"unterminated table at line {i + 1}")
            break

        def cells(row):
            out = []
            for k, (start, end) in enumerate(spans):
                stop = None if k == len(spans) - 1 else spans[k + 1][0]
                out.append(row[start:stop].strip())
            return out

        header = cells(lines[marks[0] + 1])
        rows = []
        for number in range(marks[1] + 1, marks[2]):
            row = lines[number]
            if not row.strip():
                continue
            values = cells(row)
            if values[0] or not rows:
                rows.append((number + 1, values))
            else:
                joined = [" ".join(v for v in (old, new) if v) for old, new in zip(rows[-1][1], values)]
                rows[-1] = (rows[-1][0], joined)
        tables.append((title, header, rows))
        i = marks[2] + 1
    return tables


def bit_range(text):
    found = re.fullmatch(r"(\d+)(?::(\d+))?", text.strip())
    if not found:
        return None
    high = int(found.group(1))
    low = int(found.group(2)) if found.group(2) else high
    return high, low


def parse_fields(text):
    """Fields of a Fields cell as [high:low] name, the name ending at a comma, semicolon or colon"""
    fields = []
    for found in re.finditer(r"\[(\d+)(?::(\d+))?\]\s*([^\[]*)", text):
        high = int(found.group(1))
        low = int(found.group(2)) if found.group(2) else high
        name = re.split(r"[,;:]", found.group(3))[0]
        name = re.sub(r"\s+", " ", name).strip()
        fields.append((high, low, name))
    return fields


def mask_of(high, low):
    return ((1 << (high - low + 1)) - 1) << low


def header_values(header, build):
    """Offsets and helper values, taken from the header by a compiled program"""
    text = open(header).read()
    globals_ = [(name, value) for name, value in re.findall(r"^#define (CEC_\w+) (0x[0-9a-fA-F]+)u\s*$", text, re.M)
                if not name.endswith("_RESET")]
    port_regs = re.findall(r"^#define (CEC_\w+)\(p\) \(CEC_PORT_BASE\(p\) \+ 0x[0-9a-fA-F]+u\)", text, re.M)
    stat_regs = re.findall(r"^#define (CEC_STAT_\w+)\(p\) \(CEC_STAT_BASE\(p\) \+ 0x[0-9a-fA-F]+u\)", text, re.M)
    program = ["#include <stdio.h>", "#include <stdint.h>", '#include "cec_regs.h"', "int main(void) {",
               "  uint32_t v;", "  unsigned p;"]

    def emit(key, expr):
        program.append(f'  printf("{key} %lld\\n", (long long)({expr}));')

    for name, _ in globals_:
        emit(name, name)
    for name in re.findall(r"^#define (CEC_REASON_\w+) \d+u\s*$", text, re.M):
        emit(name, name)
    for name in port_regs + stat_regs:
        emit(name, f"{name}(0) - {'CEC_STAT_BASE' if name in stat_regs else 'CEC_PORT_BASE'}(0)")
    for kind in ("CEC_PORT_BASE", "CEC_STAT_BASE"):
        program.append(f"  for (p = 0; p < 64u; p++) printf(\"{kind}/%u %lld\\n\", p, (long long){kind}(p));")
    program.append('  for (p = 0; p < 8u; p++) printf("CEC_POOL_WORD/%u %lld\\n", p * 1000u, '
                   "(long long)CEC_POOL_WORD(p * 1000u));")
    for key, expr in PACK.items():
        emit("PACK/" + "/".join(key), expr)
    for key, expr in EXTRACT.items():
        tag = "EXTRACT/" + "/".join(key)
        program.append(f'  for (p = 0; p < 32u; p++) {{ v = 1u << p; printf("{tag}/bit%u %lld\\n", p, '
                       f"(long long)({expr})); }}")
        program.append(f'  v = 0xffffffffu; printf("{tag}/all %lld\\n", (long long)({expr}));')
    for _, names in CODE_TEXT:
        for name in names:
            emit(name, name)
    resets = re.findall(r"^#define (CEC_\w+_RESET) ", text, re.M)
    for name in resets:
        emit(name, name)
    program += ["  return 0;", "}", ""]

    os.makedirs(build, exist_ok=True)
    source = os.path.join(build, "doc_regs.c")
    binary = os.path.join(build, "doc_regs")
    with open(source, "w") as handle:
        handle.write("\n".join(program))
    include = os.path.dirname(os.path.abspath(header))
    compiled = subprocess.run(["gcc", "-std=c99", "-Wall", "-Werror", "-I", include, "-o", binary, source],
                              capture_output=True, text=True)
    if compiled.returncode != 0:
        print(compiled.stdout + compiled.stderr)
        sys.exit("doc_regs: the header probe does not compile")
    run = subprocess.run([binary], capture_output=True, text=True, check=True)
    values = {}
    for line in run.stdout.splitlines():
        key, value = line.rsplit(" ", 1)
        values[key] = int(value)
    return values, [n for n, _ in globals_], port_regs, stat_regs, resets


def check_field(values, register, high, low, name, signed):
    key = (register, name)
    want = mask_of(high, low)
    if key in PACK:
        got = values["PACK/" + "/".join(key)] & FULL
        if got != want:
            fail(f"{register}.{name}: document bits [{high}:{low}] (0x{want:08x}), header 0x{got:08x}")
        return True
    if key in EXTRACT:
        tag = "EXTRACT/" + "/".join(key)
        seen = sum(1 << b for b in range(32) if values[f"{tag}/bit{b}"] != 0)
        width = high - low + 1
        top = values[f"{tag}/bit{high}"]
        full = values[f"{tag}/all"]
        if seen != want:
            fail(f"{register}.{name}: document bits [{high}:{low}] (0x{want:08x}), header reads 0x{seen:08x}")
        elif width > 1 and values[f"{tag}/bit{low}"] != 1:
            fail(f"{register}.{name}: header does not read bit {low} as the field's lowest bit")
        elif signed and (top != -(1 << (width - 1)) or full != -1):
            fail(f"{register}.{name}: document says signed, header reads bit {high} as {top}")
        elif not signed and full != (1 << width) - 1:
            fail(f"{register}.{name}: document says unsigned, header reads all ones as {full}")
        return True
    return key in NO_HELPER


def field_list(cell):
    """Fields of a register cell, each marked signed where the document says so"""
    signed_names = re.findall(r"\[[\d:]+\]\s*([^;\[]*?),\s*signed", cell)
    marked = {re.sub(r"\s+", " ", name).strip() for name in signed_names}
    return [(high, low, name, name in marked) for high, low, name in parse_fields(cell)]


# Names in a Reset cell that stand for a field of another name
RESET_ALIASES = {"D": "decimation"}
ORDINALS = {"first": 1, "second": 2, "fourth": 4, "eighth": 8}


def reset_codes(flat):
    """Codes of the MODE fields named in a Reset cell, from the text below the per-port table"""
    codes = {}
    found = re.search(r"Mode is (\d+) off, (\d+) echo training, (\d+) data", flat)
    if found:
        for name, code in zip(("off", "echo training", "data"), found.groups()):
            codes[("mode", name)] = int(code)
    found = re.search(r"PAM codes (\d+) to \d+ select PAM-(\d+), (\d+), (\d+) and (\d+)", flat)
    if found:
        for code, order in enumerate(found.groups()[1:], int(found.group(1))):
            codes[("PAM", int(order))] = code
    found = re.search(r"Decimation codes (\d+) to \d+ keep every (\w+), (\w+), (\w+) or (\w+) error", flat)
    if found:
        for code, word in enumerate(found.groups()[1:], int(found.group(1))):
            if word in ORDINALS:
                codes[("decimation", ORDINALS[word])] = code
    return codes


def reset_word(fields, cell, codes):
    """Reset word of a register from its Reset cell, or None for a write-only register that reads a constant.
    Returns (word, error)."""
    cell = re.sub(r"\s+", " ", cell).strip()
    if re.fullmatch(r"reads \S+", cell):
        return None, None
    cell = re.sub(r" \([^)]*\)$", "", cell)
    cell = re.sub(r", counting$", "", cell)
    number = r"0x[0-9A-Fa-f]+|\d+"
    parts = [part.strip() for part in cell.split(",")]
    values = {}
    if len(parts) == 1 and re.fullmatch(number, parts[0]):
        value = int(parts[0], 0)
        if len(fields) == 0:
            return value, None
        if len(fields) == 1:
            values[fields[0][2]] = value
        elif value != 0:
            return None, f"a single reset value {cell} for {len(fields)} fields"
        else:
            return 0, None
    elif all(re.fullmatch(number, part) for part in parts):
        if len(parts) != len(fields):
            return None, f"{len(parts)} reset values for {len(fields)} fields"
        for (_, _, name, _), part in zip(fields, parts):
            values[name] = int(part, 0)
    else:
        names = [name for _, _, name, _ in fields]
        for part in parts:
            named = re.fullmatch(r"(\w+) = (" + number + r")", part)
            pam = re.fullmatch(r"PAM-(\d+)", part)
            if named:
                name = RESET_ALIASES.get(named.group(1), named.group(1))
                value = int(named.group(2), 0)
                if name == "decimation":
                    if ("decimation", value) not in codes:
                        return None, f"no decimation code for D = {value}"
                    value = codes[("decimation", value)]
                values[name] = value
            elif pam:
                if ("PAM", int(pam.group(1))) not in codes:
                    return None, f"no PAM code for {part}"
                values["PAM"] = codes[("PAM", int(pam.group(1)))]
            elif part == "no freeze":
                for name in names:
                    if name.startswith("freeze "):
                        values[name] = 0
            elif ("mode", part) in codes:
                values["mode"] = codes[("mode", part)]
            else:
                return None, f"reset item '{part}' does not parse"
        missing = [name for name in names if name not in values]
        if missing:
            return None, f"no reset value for {', '.join(missing)}"
    word = 0
    for high, low, name, _ in fields:
        if name not in values:
            return None, f"no reset value for {name}"
        value = values.pop(name)
        if value < 0 or value >= 1 << (high - low + 1):
            return None, f"reset value {value} of {name} does not fit bits [{high}:{low}]"
        word |= value << low
    if values:
        return None, f"reset value for unknown field {', '.join(values)}"
    return word, None


def check_reset(values, register, word, line):
    macro = f"CEC_{register}_RESET"
    if macro not in values:
        fail(f"line {line}: {register} has a reset value in the document and no {macro} in the header")
    elif values[macro] & FULL != word:
        fail(f"{register}: document reset 0x{word:08x}, header {macro} 0x{values[macro] & FULL:08x}")


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: doc_regs.py DOCUMENT HEADER BUILD_DIR")
    document, header, build = sys.argv[1:]
    text = open(document).read()
    tables = parse_tables(text)
    values, header_globals, header_ports, header_stats, header_resets = header_values(header, build)
    codes = reset_codes(re.sub(r"\s+", " ", text))
    reset_rows = set()
    checked = 0

    def table(title, first):
        found = [t for t in tables if t[0] == title and t[1] and t[1][0] == first]
        if len(found) != 1:
            fail(f"no single table '{first}' under '{title}' in the document")
            return []
        if not found[0][2]:
            fail(f"table '{first}' under '{title}' has no rows")
        return found[0][2]

    # Global registers
    seen_globals = set()
    for line, row in table("Global registers", "Offset"):
        offset, name, access, cell = row[:4]
        macro = "CEC_" + name
        if len(row) != 5 or not row[4]:
            fail(f"line {line}: global register {name} has no reset value")
        seen_globals.add(macro)
        if not re.fullmatch(r"0x[0-9A-F]+", offset):
            fail(f"line {line}: offset '{offset}' of {name} does not parse")
            continue
        if macro not in values:
            fail(f"line {line}: global register {name} has no {macro} in the header")
        elif values[macro] != int(offset, 16):
            fail(f"{name}: document offset {offset}, header 0x{values[macro]:04x}")
        if access not in ("RO", "WO", "RW"):
            fail(f"line {line}: access '{access}' of {name} does not parse")
        checked += 1
        if len(row) == 5 and row[4]:
            word, error = reset_word([] if name == "ID" else field_list(cell), row[4], codes)
            if error:
                fail(f"line {line}: reset of {name}: {error}")
            elif word is None and access != "WO":
                fail(f"line {line}: {name} is not write-only but has no reset value")
            elif word is not None:
                checked += 1
                reset_rows.add(f"CEC_{name}_RESET")
                check_reset(values, name, word, line)
        if name == "ID":
            if values.get("CEC_ID_VALUE") != int(cell, 16):
                fail(f"ID: document value {cell}, header {values.get('CEC_ID_VALUE')}")
            continue
        fields = field_list(cell)
        if not fields and name not in ("PERF_CYCLES", "PERF_BUSY", "PERF_LANES", "PERF_CLEAR"):
            fail(f"line {line}: no field of {name} parses")
        for high, low, field, signed in fields:
            checked += 1
            if name == "IRQ_ENABLE":
                enables = 0
                for flag in ("OVERRUN", "SAT", "CLIP", "FAREND", "COMMIT", "CONV", "LOCK"):
                    enables |= values["PACK/IRQ_STATUS/" + flag]
                if enables != mask_of(high, low):
                    fail(f"IRQ_ENABLE: document bits [{high}:{low}], header IRQ bits 0x{enables:08x}")
                continue
            if not check_field(values, name, high, low, field, signed):
                fail(f"line {line}: field '{field}' of {name} has no header helper and is not listed as such")
    for macro in header_globals:
        if macro not in seen_globals and macro != "CEC_ID_VALUE":
            fail(f"header register {macro} is not in the document's global registers")

    # Per-port registers and the status block, base and stride from the text
    for kind, pattern in (("CEC_PORT_BASE", r"Port p has 16 words at (0x[0-9A-F]+) \+ (0x[0-9A-F]+) p"),
                          ("CEC_STAT_BASE", r"Port p has 16 read-only words at (0x[0-9A-F]+) \+ (0x[0-9A-F]+) p")):
        found = re.search(pattern, text)
        if not found:
            fail(f"no base and stride for {kind} in the document")
            continue
        base, stride = int(found.group(1), 16), int(found.group(2), 16)
        for port in range(64):
            if values[f"{kind}/{port}"] != base + stride * port:
                fail(f"{kind}({port}): document 0x{base + stride * port:04x}, header 0x{values[f'{kind}/{port}']:04x}")
                break
        checked += 1
    found = re.search(r"pool window at (0x[0-9A-F]+) \+ (\d+)A", text)
    if not found:
        fail("no pool window address in the document")
    else:
        base, stride = int(found.group(1), 16), int(found.group(2))
        for word in range(0, 8000, 1000):
            if values[f"CEC_POOL_WORD/{word}"] != base + stride * word:
                fail(f"CEC_POOL_WORD({word}): document 0x{base + stride * word:04x}")
        checked += 1

    for title, prefix, listed in (("Per-port registers", "CEC_", header_ports),
                                  ("Status block", "CEC_STAT_", header_stats)):
        seen = set()
        for line, row in table(title, "Offset"):
            offset, name, cell = row[0], row[1], row[-2] if title == "Per-port registers" else row[2]
            macro = prefix + name
            seen.add(macro)
            checked += 1
            if not re.fullmatch(r"0x[0-9A-F]+", offset):
                fail(f"line {line}: offset '{offset}' of {name} does not parse")
            elif macro not in values:
                fail(f"line {line}: {title.lower()} word {name} has no {macro}(p) in the header")
            elif values[macro] != int(offset, 16):
                fail(f"{name}: document offset {offset}, header 0x{values[macro]:02x}")
            if title == "Per-port registers" and row[2] not in ("RO", "WO", "RW"):
                fail(f"line {line}: access '{row[2]}' of {name} does not parse")
            if title == "Per-port registers":
                word, error = reset_word(field_list(cell), row[4] if len(row) == 5 else "", codes)
                if error:
                    fail(f"line {line}: reset of {name}: {error}")
                elif word is None and row[2] != "WO":
                    fail(f"line {line}: {name} is not write-only but has no reset value")
                elif word is not None:
                    checked += 1
                    reset_rows.add(f"CEC_{name}_RESET")
                    check_reset(values, name, word, line)
            # AFE_STATE and RX_LEVEL are checked against their own tables below
            if name in ("AFE_STATE", "RX_LEVEL"):
                continue
            fields = field_list(cell)
            if not fields:
                fail(f"line {line}: no field of {name} parses")
            for high, low, field, signed in fields:
                checked += 1
                if not check_field(values, name, high, low, field, signed):
                    fail(f"line {line}: field '{field}' of {name} has no header helper and is not listed as such")
        for macro in listed:
            if macro not in seen and not (prefix == "CEC_" and macro.startswith("CEC_STAT_")):
                fail(f"header word {macro}(p) is not in the document's {title.lower()}")

    # Status words with a field table of their own
    summary = {row[1]: row[2] for _, row in table("Status block", "Offset")}
    for name in ("AFE_STATE", "RX_LEVEL"):
        rows = table(name, "Bits")
        in_table = set()
        for line, (bits, field, reset, meaning) in rows:
            span = bit_range(bits)
            if span is None:
                fail(f"line {line}: bits '{bits}' of {name}.{field} do not parse")
                continue
            in_table.add(span)
            checked += 1
            if reset != "0":
                fail(f"line {line}: {name}.{field} resets to '{reset}', every status word reads zero after reset")
            if not check_field(values, name, span[0], span[1], field, "signed" in meaning):
                fail(f"line {line}: field '{field}' of {name} has no header helper and is not listed as such")
        if name == "RX_LEVEL":
            for high, low, field, _ in field_list(summary.get(name, "")):
                if (high, low) not in in_table:
                    fail(f"RX_LEVEL.{field}: bits [{high}:{low}] of the status block are not in the RX_LEVEL table")

    for macro in header_resets:
        if macro not in reset_rows:
            fail(f"header {macro} has no reset value in the document's global or per-port registers")
    if not codes:
        fail("no mode, PAM or decimation codes in the document's text")

    # Refusal reasons
    for line, (number, reason, _) in table("Commit and admission", "#"):
        macro = "CEC_REASON_" + reason
        checked += 1
        if not number.isdigit():
            fail(f"line {line}: reason number '{number}' does not parse")
        elif macro not in values:
            fail(f"line {line}: reason {reason} has no {macro} in the header")
        elif values[macro] != int(number):
            fail(f"{reason}: document code {number}, header {values[macro]}")

    # Codes given in the text
    flat = re.sub(r"\s+", " ", text)
    for pattern, names in CODE_TEXT:
        found = re.search(pattern.replace(r"\s+", " "), flat)
        if not found:
            fail(f"no text in the document for {', '.join(names)}")
            continue
        for name, code in zip(names, found.groups()):
            checked += 1
            want = int(code, 2) if name in CODE_BINARY else int(code)
            if name in CODE_COUNTS:
                want += 1
            if values.get(name) != want:
                fail(f"{name}: document {want}, header {values.get(name)}")

    for text_line in failures:
        print("FAIL " + text_line)
    print(f"doc_regs: {checked} register items of the interface document checked, {len(failures)} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
