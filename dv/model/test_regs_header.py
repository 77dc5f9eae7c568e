"""Register header against the register table."""

import re
import shutil
import subprocess
from pathlib import Path

import pytest

from model import cfl_model
from model.cfl_model import COUNTERS, ID_VALUE, counter_address, read_write_registers
from model.encodings import STATUS_NAMES, TEST_GEOMETRY, Geometry

HEADER = Path(__file__).resolve().parents[2] / "sw" / "cfl_regs.h"

# Field masks of the specification's register table
FIELDS = {
    "CFL_CTRL_ROTATE": 1 << 0,
    "CFL_CTRL_CLEAR_MAP_LOSS": 1 << 1,
    "CFL_STATUS_SWEEP_DONE": 1 << 0,
    "CFL_STATUS_FLASH_LIVE": 1 << 1,
    "CFL_STATUS_READ_ONLY": 1 << 2,
    "CFL_STATUS_GC_ACTIVE": 1 << 3,
    "CFL_STATUS_MAP_LOSS": 1 << 4,
    "CFL_STATUS_KEY_STATE_SHIFT": 5,
    "CFL_STATUS_KEY_STATE_MASK": 0x3 << 5,
    "CFL_STATUS_GEN_EXHAUSTED": 1 << 7,
    "CFL_KEY_STATE_UNSET": 0,
    "CFL_KEY_STATE_LOADED": 1,
    "CFL_KEY_STATE_ROTATING": 2,
    "CFL_POOL_FREE_SHIFT": 0,
    "CFL_POOL_FREE_MASK": 0x7FF,
    "CFL_POOL_RETIRED_SHIFT": 16,
    "CFL_POOL_RETIRED_MASK": 0x7FF << 16,
    "CFL_EPOCH_MASK": 0xFFFF,
    "CFL_GENERATION_MASK": 0xFFFF,
    "CFL_COUNTER_HIGH_MASK": 0xFFFF,
    "CFL_KEY_WORDS": 8,
}

RW_NAMES = {
    cfl_model.REG_GC_START: "GC_START", cfl_model.REG_GC_STOP: "GC_STOP",
    cfl_model.REG_GC_RESERVE: "GC_RESERVE", cfl_model.REG_GC_LOW: "GC_LOW",
    cfl_model.REG_WL_LIMIT: "WL_LIMIT", cfl_model.REG_WL_INTERVAL: "WL_INTERVAL",
    cfl_model.REG_AGING_LIMIT: "AGING_LIMIT", cfl_model.REG_HINT_THRESHOLD: "HINT_THRESHOLD",
}
POOL_THRESHOLDS = {"GC_START", "GC_STOP", "GC_RESERVE", "GC_LOW"}


def expected_values():
    """Every value the header must give, by C expression."""
    values = {f"CFL_{name[4:]}": getattr(cfl_model, name)
              for name in dir(cfl_model) if name.startswith("REG_") and name != "REG_COUNTERS"}
    values.pop("CFL_KEY0")
    values["CFL_ID_VALUE"] = ID_VALUE
    values.update(FIELDS)
    for index in range(8):
        values[f"CFL_KEY({index})"] = cfl_model.REG_KEY0 + 4 * index
    for index, name in enumerate(COUNTERS):
        values[f"CFL_CNT_{name}"] = index
        values[f"CFL_COUNTER_LOW(CFL_CNT_{name})"] = counter_address(index)
        values[f"CFL_COUNTER_HIGH(CFL_CNT_{name})"] = counter_address(index) + 4
    values["CFL_COUNTERS"] = len(COUNTERS)
    for code, name in enumerate(STATUS_NAMES[:8]):
        values[f"CFL_ST_{name}"] = code

    # Masks and reset values of the read-write registers, at both map page sizes
    for units in (1, 4):
        for address, (reset, mask) in read_write_registers(units).items():
            name = RW_NAMES[address]
            values[f"CFL_{name}_MASK"] = mask
            if name in POOL_THRESHOLDS:
                values[f"CFL_{name}_RESET({units}u)"] = reset
            else:
                values[f"CFL_{name}_RESET"] = reset

    # GEOMETRY fields, packed from the header's macros for two geometries
    full = Geometry(dies=8, planes=4, pages=1152, superblocks=1024, user_lbas=1 << 27,
                    seg_entries=4096, segments=32768, map_page_units=4)
    for label, geometry in (("TEST", TEST_GEOMETRY), ("FULL", full)):
        expression = (
            f"((({geometry.dies}u << CFL_GEOMETRY_DIES_SHIFT) & CFL_GEOMETRY_DIES_MASK)"
            f" | (({geometry.planes}u << CFL_GEOMETRY_PLANES_SHIFT) & CFL_GEOMETRY_PLANES_MASK)"
            f" | ({geometry.host_map_en}u ? CFL_GEOMETRY_HOST_MAP_EN : 0u)"
            f" | ({geometry.cold_stream_en}u ? CFL_GEOMETRY_COLD_STREAM_EN : 0u)"
            f" | ({int(geometry.map_page_units == 4)}u ? CFL_GEOMETRY_MAP_PAGE_UNITS_4 : 0u)"
            f" | (({geometry.superblocks}u << CFL_GEOMETRY_SUPERBLOCKS_SHIFT)"
            f" & CFL_GEOMETRY_SUPERBLOCKS_MASK))")
        values[expression] = geometry.geometry_register()
    return values


def header_macros():
    """Names of the object-like and function-like macros that the header defines."""
    names = set()
    for line in HEADER.read_text().splitlines():
        match = re.match(r"#define\s+(CFL_\w+)(\()?", line)
        if match and match.group(1) != "CFL_REGS_H":
            names.add(match.group(1) + ("(" if match.group(2) else ""))
    return names


@pytest.fixture(scope="module")
def compiled(tmp_path_factory):
    """Compile a program that includes the header and prints every expected value."""
    compiler = shutil.which("cc")
    if compiler is None:
        pytest.fail("no C compiler (cc) on PATH, so the header cannot be checked")
    expected = expected_values()
    folder = tmp_path_factory.mktemp("header")
    lines = ["#include <stdio.h>", f'#include "{HEADER}"', "int main(void)", "{"]
    for expression in expected:
        lines.append(f'    printf("%lu\\n", (unsigned long)({expression}));')
    lines += ["    return 0;", "}"]
    source = folder / "regs.c"
    source.write_text("\n".join(lines) + "\n")
    program = folder / "regs"
    build = subprocess.run([compiler, "-std=c99", "-Wall", "-Wextra", "-pedantic", "-Werror",
                            "-o", str(program), str(source)], capture_output=True, text=True)
    assert build.returncode == 0, f"header does not compile:\n{build.stderr}"
    run = subprocess.run([str(program)], capture_output=True, text=True, check=True)
    seen = [int(value) for value in run.stdout.split()]
    return dict(zip(expected, seen)), expected


def test_header_values_match_the_register_table(compiled):
    seen, expected = compiled
    mismatches = [f"{expression}: header {seen[expression]:#x}, table {value:#x}"
                  for expression, value in expected.items() if seen[expression] != value]
    assert not mismatches, "\n".join(mismatches)


def test_header_defines_nothing_unchecked():
    checked = set()
    for expression in expected_values():
        for name, call in re.findall(r"(CFL_\w+)(\()?", expression):
            checked.add(name + ("(" if call else ""))
    unchecked = header_macros() - checked
    assert not unchecked, f"header macros the check does not cover: {sorted(unchecked)}"
