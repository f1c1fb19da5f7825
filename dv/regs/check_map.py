#!/usr/bin/env python3
# =============================================================================
# check_map.py : register datasheet against C header and testbench map
# =============================================================================
"""Compares doc/registers.rst with include/cpd_regs.h and dv/regs/regs_map.svh.

Offsets, reset values, access types, field positions and static scopes are taken
from the datasheet's tables and must match the header and the testbench's table.
Exits 1 on any difference, printing each one.
"""
import os
import re
import sys

import docutils.core
import docutils.nodes

ROOT = os.environ.get("CPD_ROOT", os.path.dirname(os.path.dirname(os.path.dirname(
    os.path.abspath(__file__)))))
NUM_NOTCH = 8
ACCESS_TO_TB = {"RO": "ACC_RO", "RW": "ACC_RW", "W1C": "ACC_W1C", "WC": "ACC_WC",
                "RO, W1C": "ACC_ST"}

errors = []


def fail(msg):
    errors.append(msg)
    print("FAIL", msg)


# -----------------------------------------------------------------------------
# Datasheet
# -----------------------------------------------------------------------------
def doc_tables(path):
    text = open(path).read()
    tree = docutils.core.publish_doctree(text, settings_overrides={"report_level": 5})
    tables = []
    for table in tree.traverse(docutils.nodes.table):
        rows = []
        for row in table.traverse(docutils.nodes.row):
            rows.append([" ".join(e.astext().split()) for e in row.traverse(docutils.nodes.entry)])
        tables.append(rows)
    return text, tables


def find_table(tables, header):
    for rows in tables:
        if rows and rows[0][:len(header)] == header:
            return rows[1:]
    fail("no datasheet table with columns %s" % header)
    return []


def expand(name):
    if name.endswith("_n"):
        return [name[:-1] + str(n) for n in range(NUM_NOTCH)]
    return [name]


def bits_mask(bits):
    high, _, low = bits.partition(":")
    low = low or high
    high, low = int(high), int(low)
    return low, ((1 << (high - low + 1)) - 1) << low


text, tables = doc_tables(os.path.join(ROOT, "doc", "registers.rst"))

registers = {}
for offset, name, access, reset, scope, _ in find_table(
        tables, ["Offset", "Name", "Access", "Reset", "Scope", "Description"]):
    names = name.split()
    if names[0] == "NOTCH_START_n":
        for n in range(1, NUM_NOTCH):
            registers["NOTCH_START_%d" % n] = dict(offset=0x020 + 8 * n, access=access,
                                                   reset=int(reset.replace("_", ""), 16))
            registers["NOTCH_STOP_%d" % n] = dict(offset=0x024 + 8 * n, access=access,
                                                  reset=int(reset.replace("_", ""), 16))
        continue
    reset_value = int(reset.replace("_", ""), 16) if reset.startswith("0x") else None
    registers[names[0]] = dict(offset=int(offset, 16), access=access, reset=reset_value)

fields = []
for reg, bits, field, access, scope, _ in find_table(
        tables, ["Register", "Bits", "Field", "Access", "Scope", "Description"]):
    fields.append((reg, bits, field, access, scope))
for reg, bits, field, access, _ in find_table(
        tables, ["Register", "Bits", "Field", "Access", "Description"]):
    fields.append((reg, bits, field, access, ""))

# per register: writable mask, static flag, fields
for info in registers.values():
    info.update(mask=0, static=False, fields={})
for reg, bits, field, access, scope in fields:
    if reg.endswith("*"):
        targets = [r for r in registers if r.startswith(reg[:-1])]
    else:
        targets = expand(reg)
    for target in targets:
        if target not in registers:
            fail("field %s.%s of an unlisted register" % (reg, field))
            continue
        low, mask = bits_mask(bits)
        info = registers[target]
        info["fields"][field] = (low, mask)
        if access in ("RW", "W1C"):
            info["mask"] |= mask
        if scope == "S":
            info["static"] = True

match = re.search(r"STATUS reads (0x[0-9A-F_]+)", text)
if match:
    registers["STATUS"]["reset"] = int(match.group(1).replace("_", ""), 16)
else:
    fail("no STATUS reset value in the datasheet")

# -----------------------------------------------------------------------------
# C header
# -----------------------------------------------------------------------------
header = open(os.path.join(ROOT, "include", "cpd_regs.h")).read()
defines = {m.group(1): m.group(2) for m in
           re.finditer(r"^#define\s+(CPD_\w+(?:\(n\))?)\s+(.+?)\s*$", header, re.M)}


def header_value(name):
    if name not in defines:
        fail("header has no %s" % name)
        return None
    return int(re.sub(r"[uU()]", "", defines[name]), 0)


for name, info in registers.items():
    notch = re.fullmatch(r"(NOTCH_START|NOTCH_STOP)_(\d)", name)
    if notch:
        macro = "CPD_%s_OFFSET(n)" % notch.group(1)
        base = 0x020 if notch.group(1) == "NOTCH_START" else 0x024
        if macro not in defines:
            fail("header has no %s" % macro)
        elif re.sub(r"[\su]", "", defines[macro]) != "(0x%03X+8*(n))" % base:
            fail("%s is %s" % (macro, defines[macro]))
        prefix = notch.group(1)
    else:
        if header_value("CPD_%s_OFFSET" % name) not in (None, info["offset"]):
            fail("CPD_%s_OFFSET differs from 0x%03X" % (name, info["offset"]))
        prefix = name
    if info["reset"] is not None and name != "STATUS":
        value = header_value("CPD_%s_RESET" % prefix)
        if value is not None and value != info["reset"]:
            fail("CPD_%s_RESET is 0x%08X, datasheet 0x%08X" % (prefix, value, info["reset"]))
    for field, (low, mask) in info["fields"].items():
        shift = header_value("CPD_%s_%s_SHIFT" % (prefix, field))
        hmask = header_value("CPD_%s_%s_MASK" % (prefix, field))
        if shift is not None and shift != low:
            fail("CPD_%s_%s_SHIFT is %d, datasheet %d" % (prefix, field, shift, low))
        if hmask is not None and hmask != mask:
            fail("CPD_%s_%s_MASK is 0x%08X, datasheet 0x%08X" % (prefix, field, hmask, mask))

# -----------------------------------------------------------------------------
# Testbench map
# -----------------------------------------------------------------------------
tb = open(os.path.join(ROOT, "dv", "regs", "regs_map.svh")).read()
entries = re.findall(r"'\{\"(\w+)\",\s*'h([0-9A-F]+),\s*(ACC_\w+),\s*32'h([0-9A-F_]+),"
                     r"\s*32'h([0-9A-F_]+),\s*1'b([01])\}", tb)
seen = set()
for name, offset, access, reset, mask, static in entries:
    seen.add(name)
    if name not in registers:
        fail("testbench register %s is not in the datasheet" % name)
        continue
    info = registers[name]
    checks = [("offset", int(offset, 16), info["offset"]),
              ("access", access, ACCESS_TO_TB.get(info["access"])),
              ("reset", int(reset.replace("_", ""), 16), info["reset"]),
              ("mask", int(mask.replace("_", ""), 16), info["mask"]),
              ("static", static == "1", info["static"])]
    for what, got, want in checks:
        if got != want:
            fail("testbench %s %s is %s, datasheet %s" % (name, what, got, want))
for name in registers:
    if name not in seen:
        fail("datasheet register %s is missing from the testbench map" % name)

print("checked %d registers and %d field rows" % (len(registers), len(fields)))
sys.exit(1 if errors else 0)
