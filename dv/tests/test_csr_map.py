# Register map consistency: include file, software header and specification tables

import re
import shutil
import subprocess
import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))
sys.path.insert(0, str(ROOT / "scripts"))

import gen_csr_header  # noqa: E402
from dv.tlm.refmodel import load_localparams  # noqa: E402

CSR = load_localparams("mcb_csr_map.vh")
DEFS = load_localparams("mcb_defs.vh")
SPEC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "mcb_csr.h"


def spec_tables():
    """The list-tables of the specification's APB register section, as lists of rows of cells."""
    text = SPEC.read_text()
    start = text.index("\nAPB registers\n")
    end = text.index("\nReset\n", start)
    tables = []
    for block in re.split(r"\n\.\. list-table::", text[start:end])[1:]:
        rows = []
        for line in block.splitlines():
            if line.startswith("   * - "):
                rows.append([line[7:].strip()])
            elif line.startswith("     - ") and rows:
                rows[-1].append(line[7:].strip())
            elif line.startswith("       ") and rows and line.strip():
                rows[-1][-1] += " " + line.strip()
            elif line and not line.startswith(" "):
                break
        tables.append(rows[1:])
    return tables


def bit_fields(text):
    """Register bit ranges named in a Fields cell, as (low bit, width) pairs, leaving out address bits."""
    fields = []
    for high, low, single in re.findall(r"(?<!bits )\[(\d+):(\d+)\]|(?<!bits )\[(\d+)\]", text):
        if single:
            fields.append((int(single), 1))
        else:
            fields.append((int(low), int(high) - int(low) + 1))
    return fields


def number(text):
    return int(text.replace("_", ""), 0)


# Register fields as the include file gives them, in the order the specification lists them
FIELDS = {
    "ID": [(0, CSR["APB_DATA_W"])],
    "SOCKET": [(CSR["SOCKET_ID_LSB"], CSR["SOCKET_ID_W"]), (CSR["SOCKET_IS_4S_BIT"], 1)],
    "REPLAY_TIMER": [(0, CSR["REPLAY_TIMER_W"])],
    "REPLAY_LIMIT": [(0, CSR["REPLAY_LIMIT_W"])],
    "REQ_CREDIT_SPLIT": [(link * CSR["CREDIT_SPLIT_W"], CSR["CREDIT_SPLIT_W"]) for link in range(3)],
    "ERR_KIND": [(CSR["ERR_KIND_LSB"], CSR["ERR_KIND_W"]), (CSR["ERR_LINK_LSB"], CSR["ERR_LINK_W"]),
                 (CSR["ERR_VALID_BIT"], 1)],
    "ERR_ADDR_LO": [(0, CSR["APB_DATA_W"])],
    "ERR_ADDR_HI": [(0, CSR["ERR_ADDR_HI_W"])],
    "ERR_ID": [(0, CSR["ERR_ID_W"])],
}
KIND_BITS = ("IRQ_STATUS", "IRQ_ENABLE", "ERR_STATUS")
ERROR_KINDS = sorted(value for name, value in CSR.items() if name.startswith("ERR_") and not name.endswith(
    ("_W", "_LSB", "_BIT")) and name not in ("ERR_NONE",) and not name.startswith(("ERR_ADDR", "ERR_ID")))


def test_header_up_to_date():
    print(f"comparing {HEADER.relative_to(ROOT)} with the generator's output")
    assert HEADER.read_text() == gen_csr_header.render(*gen_csr_header.read_map()), \
        "sw/mcb_csr.h is out of date, run scripts/gen_csr_header.py"


def test_header_values(tmp_path):
    compiler = shutil.which("gcc") or shutil.which("cc")
    assert compiler, "no C compiler on PATH"
    items, _ = gen_csr_header.read_map()
    names = [item[1] for item in items if item[0] == "param"]
    masks = [name[:-2] for name in names if name.endswith("_W") and name[:-2] + "_LSB" in names]
    program = ["#include <stdio.h>", f'#include "{HEADER}"', "int main(void) {"]
    program += [f'  printf("{name} %lu\\n", (unsigned long)({name}));' for name in names]
    program += [f'  printf("{base}_MASK %lu\\n", (unsigned long)({base}_MASK));' for base in masks]
    program += ['  printf("CNT_3_2 %lu\\n", (unsigned long)MCB_CSR_CNT(3u, 2u));',
                '  printf("RANGE_5_12 %lu\\n", (unsigned long)MCB_CSR_RANGE(5u, MCB_RANGE_LIMIT_HI));',
                '  printf("LINK_2_DOWN %lu\\n", (unsigned long)MCB_LINK_STATUS_BIT(2u, MCB_LINK_STATUS_DOWN_BIT));',
                '  printf("CREDIT_2 %lu\\n", (unsigned long)MCB_CREDIT_SPLIT_LSB(2u));',
                '  return 0;', "}"]
    source = tmp_path / "values.c"
    source.write_text("\n".join(program) + "\n")
    binary = tmp_path / "values"
    print(f"compiling {len(names)} register constants with {compiler}")
    subprocess.run([compiler, "-std=c99", "-Wall", "-Wextra", "-pedantic", "-Werror", "-o", str(binary), str(source)],
                   check=True)
    seen = dict(line.split() for line in subprocess.run([str(binary)], capture_output=True, text=True,
                                                          check=True).stdout.splitlines())
    expected = {f"MCB_{name}": value for name, value in CSR.items()}
    expected.update({f"MCB_{name[:-2]}_MASK": ((1 << CSR[name]) - 1) << CSR[name[:-2] + "_LSB"]
                     for name in CSR if name.endswith("_W") and name[:-2] + "_LSB" in CSR})
    expected["CNT_3_2"] = CSR["CSR_CNT_BASE"] + 4 * (3 * 4 + 2)
    expected["RANGE_5_12"] = CSR["CSR_RANGE_BASE"] + 16 * 5 + 0xC
    expected["LINK_2_DOWN"] = 1 << (4 * 2 + 1)
    expected["CREDIT_2"] = 16
    wrong = {name: (int(value), expected.get(name)) for name, value in seen.items() if int(value) != expected.get(name)}
    assert not wrong, f"header values differ from the include file (seen, expected): {wrong}"
    assert set(seen) == set(expected), f"names missing from the header: {sorted(set(expected) - set(seen))}"


def test_register_table():
    registers = spec_tables()[0]
    print(f"checking {len(registers)} rows of the APB register table")
    offsets = {name.removeprefix("CSR_"): value for name, value in CSR.items() if name.startswith("CSR_")
               and not name.endswith(("_BASE", "_STRIDE", "_END", "_VALUE"))}
    listed = set()
    for offset, name, access, reset, fields in registers:
        if name == "counters":
            entries = (CSR["CNT_DECODE"] + 1) * CSR["CNT_LINK_SLOTS"]
            assert offset == f"0x{CSR['CSR_CNT_BASE']:03X} to 0x{CSR['CSR_CNT_BASE'] + 4 * (entries - 1):03X}"
            continue
        if name == "range table":
            last = CSR["CSR_RANGE_BASE"] + CSR["CSR_RANGE_STRIDE"] * DEFS["RANGE_ENTRIES"] - 4
            assert offset == f"0x{CSR['CSR_RANGE_BASE']:03X} to 0x{last:03X}"
            assert last <= CSR["CSR_RANGE_END"]
            continue
        assert name in offsets, f"register {name} of the specification has no offset in mcb_csr_map.vh"
        assert number(offset) == offsets[name], f"{name}: specification offset {offset}, include {offsets[name]:#x}"
        listed.add(name)

        # Reset values
        if name == "ID":
            assert number(reset) == CSR["CSR_ID_VALUE"]
        elif name == "REPLAY_TIMER":
            assert number(reset) == CSR["REPLAY_TIMER_RESET"]
        elif name == "REPLAY_LIMIT":
            assert number(reset) == CSR["REPLAY_LIMIT_RESET"]
        elif name == "REQ_CREDIT_SPLIT":
            split_4s = sum(DEFS[f"REQ_CREDITS_4S_LINK{link}"] << (8 * link) for link in range(3))
            assert reset == f"0x0000_{DEFS['REQ_CREDITS_2S']:04X} (2S), 0x{split_4s >> 16:04X}_{split_4s & 0xFFFF:04X} (4S)"
        elif name == "SOCKET":
            assert reset == f"0 (2S), 0x{1 << CSR['SOCKET_IS_4S_BIT']:X} (4S)"
        else:
            assert reset == "0", f"{name}: reset {reset}"

        # Fields
        if name in FIELDS:
            assert bit_fields(fields) == FIELDS[name], f"{name}: fields {fields!r} against {FIELDS[name]}"
        elif name in KIND_BITS:
            span = re.search(r"bits (\d+) to (\d+)", fields)
            assert span and (int(span.group(1)), int(span.group(2))) == (ERROR_KINDS[0], ERROR_KINDS[-1]), \
                f"{name}: {fields!r} against error kinds {ERROR_KINDS[0]} to {ERROR_KINDS[-1]}"
        elif name == "LINK_CTRL":
            assert "[k]" in fields and CSR["LINK_CTRL_STRIDE"] == 1
        elif name == "LINK_STATUS":
            stride = CSR["LINK_STATUS_STRIDE"]
            bits = [int(extra or 0) for extra in re.findall(rf"\[{stride}k(?:\+(\d))?\]", fields)]
            assert bits == [CSR["LINK_STATUS_UP_BIT"], CSR["LINK_STATUS_DOWN_BIT"], CSR["LINK_STATUS_INIT_SEEN_BIT"],
                            CSR["LINK_STATUS_REPLAY_WAIT_BIT"]], f"LINK_STATUS: {fields!r}"
        else:
            pytest.fail(f"register {name} has no field check")
    assert listed == set(offsets), f"registers without a table row: {sorted(set(offsets) - listed)}"


def test_counter_and_range_tables():
    _, counters, ranges = spec_tables()[:3]
    print(f"checking {len(counters)} counters and {len(ranges)} range entry words")
    for index, name, _ in counters:
        assert CSR[f"CNT_{name}"] == int(index), f"counter {name}: specification {index}, include {CSR[f'CNT_{name}']}"
    assert len(counters) == CSR["CNT_DECODE"] + 1
    words = {"base low": ("RANGE_BASE_LO", [(CSR["RANGE_ADDR_LO_LSB"], 32 - CSR["RANGE_ADDR_LO_LSB"])]),
             "base high": ("RANGE_BASE_HI", [(0, CSR["RANGE_ADDR_HI_W"])]),
             "limit low": ("RANGE_LIMIT_LO", [(CSR["RANGE_ADDR_LO_LSB"], 32 - CSR["RANGE_ADDR_LO_LSB"])]),
             "limit high": ("RANGE_LIMIT_HI", [(0, CSR["RANGE_ADDR_HI_W"]), (CSR["RANGE_HOME_LSB"], CSR["RANGE_HOME_W"]),
                                               (CSR["RANGE_VALID_BIT"], 1)])}
    assert len(ranges) == len(words)
    for offset, name, fields in ranges:
        key, expected = words[name]
        assert number(offset.lstrip("+")) == CSR[key], f"range word {name}: {offset}"
        found = [field for field in bit_fields(fields) if field != (0, CSR["RANGE_ADDR_LO_LSB"])]
        assert found == expected, f"range word {name}: fields {fields!r} against {expected}"
    assert CSR["RANGE_ADDR_LO_LSB"] == DEFS["LINE_OFFSET_W"]
    assert CSR["RANGE_HOME_W"] == CSR["SOCKET_ID_W"] == DEFS["SOCKET_W"]
    assert CSR["ERR_ID_W"] == DEFS["TXNID_W"] and CSR["ERR_ADDR_HI_W"] == DEFS["ADDR_W"] - 32
