# sw/irb_regs.h against the constants of the RTL and the tables of doc/interface.rst
import re
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
HEADER = ROOT / "sw" / "irb_regs.h"
HOST_PKG = ROOT / "rtl" / "irb_host_pkg.sv"
CFG_PKG = ROOT / "rtl" / "cfg" / "irb_cfg_{build}_pkg.sv"
INTERFACE = ROOT / "doc" / "interface.rst"
DMA_PKG = ROOT / "rtl" / "irb_dma_pkg.sv"
CODE_LOAD = ROOT / "rtl" / "irb_code_load.sv"

# Error details that engines set from their own constants
ENGINE_DETAILS = {
    "READ_IMAGE": (CODE_LOAD, "READ_DETAIL_IMAGE"),
    "READ_SAMPLES": (ROOT / "rtl" / "irb_harq_job.sv", "DETAIL_READ_SAMPLES"),
    "READ_HARQ": (ROOT / "rtl" / "irb_harq_job.sv", "DETAIL_READ_HARQ"),
    "WRITE_HARQ": (ROOT / "rtl" / "irb_harq_job.sv", "DETAIL_WRITE_HARQ"),
    "READ_INFORMATION": (ROOT / "rtl" / "irb_enc.sv", "DETAIL_READ_INFO"),
    "WRITE_OUTPUT": (ROOT / "rtl" / "irb_enc.sv", "DETAIL_WRITE_OUT"),
}

# Release 1.0
VERSION_MAJOR = 1
VERSION_MINOR = 1

# Doc field names that the header spells differently
FIELD_NAMES = {
    ("BUILD", "GF(64) supported"): "GF64",
    ("BUILD", "GF(256) supported"): "GF256",
    ("BUILD", "table slots"): "SLOTS",
    ("LIMITS", "HARQ processes"): "HARQ",
}

# Error details of irb_host_pkg as the header names them
PACKAGE_DETAILS = {
    "DETAIL_READ_DESC": "READ_DESCRIPTOR",
    "DETAIL_WRITE_OUTPUT": "WRITE_OUTPUT",
    "DETAIL_LOAD_BY_TAIL": "LOAD_DB_NOT_ANNOUNCED",
    "DETAIL_LOAD_NOT_LOAD": "LOAD_DB_NOT_LOAD",
    "DETAIL_LOAD_OTHER_SLOT": "LOAD_DB_OTHER_SLOT",
    "DETAIL_MISSING_LATER": "MISSING_SKIPPED",
    "DETAIL_MISSING_DEADLINE": "MISSING_DEADLINE",
    "DETAIL_PASSED_WAITING": "PASSED_WAITING",
    "DETAIL_PASSED_LOADED": "PASSED_LOADED",
}

# Read clients of irb_dma_pkg as the header names their IDs
READ_CLIENTS = {"RD_DESC": "DESCRIPTOR", "RD_CODE": "TABLE", "RD_HARQ": "SAMPLES", "RD_ENC": "ENCODER"}

# Fields named in the register map's Meaning column, in order, as the header names them
MAP_FIELDS = {
    "SEQ": ["SEQ_VALUE"],
    "SLOTS": ["SLOTS_VALID", "SLOTS_GF256"],
    "BULK_BASE": ["RING_BULK_BASE"],
    "URG_BASE": ["RING_URG_BASE"],
    "CPL_BASE": ["RING_CPL_BASE"],
    "BULK_SIZE": ["RING_SIZE"],
    "URG_SIZE": ["RING_SIZE"],
    "CPL_SIZE": ["RING_SIZE"],
    "BULK_HEAD": ["RING_INDEX"],
    "BULK_TAIL": ["RING_INDEX"],
    "URG_HEAD": ["RING_INDEX"],
    "URG_TAIL": ["RING_INDEX"],
    "CPL_HEAD": ["RING_INDEX"],
    "CPL_TAIL": ["RING_INDEX"],
    "BULK_LOAD": ["BULK_LOAD_SLOT"],
    "IRQ_THRESH": ["IRQ_THRESH"],
    "IRQ_COUNT": ["IRQ_COUNT"],
    "IRQ_ACK": ["IRQ_ACK"],
    "HARQ_BASE[p]": ["HARQ_BASE"],
}

# Descriptor and record words as the header names them
DESC_WORDS = {"DEADLINE": "DEADLINE", "SRC_ADDR": "SRC_ADDR", "SRC_LEN": "SRC_LEN", "DST_ADDR": "DST_ADDR"}
CPL_WORDS = {"START_TS": "START_TS", "STOP_TS": "STOP_TS", "END_TS": "END_TS"}


def header_defines():
    values = {}
    pattern = re.compile(r"^#define\s+IRB_(\w+)\s+\(?(0x[0-9A-Fa-f]+|\d+)u?\)?\s*(/\*.*\*/)?$")
    for line in HEADER.read_text().splitlines():
        match = pattern.match(line.strip())
        if match:
            values[match.group(1)] = int(match.group(2), 0)
    return values


def sv_number(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d+)?'([hdb])([0-9A-Fa-f]+)", text)
    if match:
        return int(match.group(3), {"h": 16, "d": 10, "b": 2}[match.group(2)])
    return int(text, 0)


def package_constants(path=HOST_PKG):
    text = path.read_text()
    values = {}
    for name, value in re.findall(r"localparam\s+(?:logic\s*\[[^\]]*\]|int unsigned)\s+(\w+)\s*=\s*([0-9][\w']*)\s*;",
                                  text):
        values[name] = sv_number(value)
    for name, value in re.findall(r"^\s*(\w+)\s*=\s*(\d+'[hdb][0-9A-Fa-f_]+|\d+)\s*,?\s*$", text, re.M):
        values[name] = sv_number(value)
    return values


def rst_tables(text):
    """Simple tables of an .rst file as lists of rows, each a list of cell strings."""
    lines = text.splitlines()
    tables = []
    i = 0
    while i < len(lines):
        if re.fullmatch(r"=+( +=+)+", lines[i].strip()) and lines[i] == lines[i].rstrip():
            border = lines[i]
            spans = [(m.start(), m.end()) for m in re.finditer(r"=+", border)]
            rows = []
            j = i + 1
            borders = 1
            while j < len(lines) and borders < 3:
                line = lines[j]
                if line.strip() and set(line.strip()) <= {"=", " "}:
                    borders += 1
                elif line.strip():
                    cells = []
                    for k, (start, end) in enumerate(spans):
                        stop = spans[k + 1][0] if k + 1 < len(spans) else len(line)
                        cells.append(line[start:stop].strip())
                    if cells[0] == "" and rows:
                        rows[-1] = [(a + " " + b).strip() for a, b in zip(rows[-1], cells)]
                    else:
                        rows.append(cells)
                j += 1
            tables.append(rows)
            i = j
        else:
            i += 1
    return tables


def find_table(tables, heading):
    for rows in tables:
        if rows and rows[0][: len(heading)] == heading:
            return rows[1:]
    raise AssertionError(f"no table with columns {heading} in {INTERFACE.name}")


def bits_mask(bits):
    match = re.fullmatch(r"\[(\d+)(?::(\d+))?\]", bits)
    assert match, f"unparsed bit range {bits}"
    high = int(match.group(1))
    low = int(match.group(2) or high)
    return low, ((1 << (high + 1)) - 1) & ~((1 << low) - 1)


@pytest.fixture(scope="module")
def header():
    values = header_defines()
    assert "REG_ID" in values and "CPL_SEQ_MASK" in values, f"{HEADER.name} did not parse"
    return values


@pytest.fixture(scope="module")
def package():
    values = package_constants()
    assert "REG_ID" in values and "ERR_DEADLINE_PASSED" in values, f"{HOST_PKG.name} did not parse"
    return values


@pytest.fixture(scope="module")
def tables():
    return rst_tables(INTERFACE.read_text())


# The checks that do not depend on the build run with the small build's unit group
ONE_BUILD = pytest.mark.parametrize("build", ["small"])


def check_field(header, prefix, name, bits):
    low, mask = bits_mask(bits)
    key = f"{prefix}_{name}"
    assert f"{key}_MASK" in header, f"{key}_MASK missing from {HEADER.name}"
    assert header[f"{key}_MASK"] == mask, f"{key}_MASK is {header[f'{key}_MASK']:#x}, the map says {bits}"
    assert header[f"{key}_SHIFT"] == low, f"{key}_SHIFT is {header[f'{key}_SHIFT']}, the map says {bits}"


@ONE_BUILD
def test_register_offsets(header, package, tables, build):
    rows = find_table(tables, ["Offset", "Name", "Access", "Reset", "Meaning"])
    documented = {}
    for offset, name, _access, reset, _meaning in rows:
        if name.startswith("HARQ_BASE"):
            assert offset == "0x100+4p", f"HARQ_BASE at {offset}"
            assert package["REG_HARQ_BASE"] == 0x100
            continue
        documented[name] = int(offset, 16)
        if reset.startswith("0x") and f"{name}_VALUE" in header:
            assert header[f"{name}_VALUE"] == int(reset, 16), f"{name} reset value"
    in_header = {key[len("REG_"):]: value for key, value in header.items() if key.startswith("REG_")}
    in_package = {key[len("REG_"):]: value for key, value in package.items()
                  if key.startswith("REG_") and key not in ("REG_ADDR_W", "REG_DATA_W", "REG_HARQ_BASE")}
    assert in_header == documented, "header and register map disagree"
    assert in_package == documented, "irb_host_pkg and register map disagree"
    assert header["HARQ_PROCESSES"] == package["HARQ_PROCS"]


@ONE_BUILD
def test_register_fields(header, tables, build):
    rows = find_table(tables, ["Offset", "Name", "Access", "Reset", "Meaning"])
    checked = set()
    for _offset, name, _access, _reset, meaning in rows:
        if name not in MAP_FIELDS:
            continue
        ranges = re.findall(r"\[\d+:\d+\]", meaning)
        assert len(ranges) == len(MAP_FIELDS[name]), f"{name}: the map gives {ranges}"
        for field, bits in zip(MAP_FIELDS[name], ranges):
            _low, mask = bits_mask(bits)
            assert f"{field}_MASK" in header, f"{field}_MASK missing from {HEADER.name}"
            assert header[f"{field}_MASK"] == mask, f"{field}_MASK is {header[f'{field}_MASK']:#x}, {name} says {bits}"
        checked.add(name)
    assert checked == set(MAP_FIELDS), f"not in the register map: {sorted(set(MAP_FIELDS) - checked)}"


@ONE_BUILD
def test_identity_and_version(header, package, build):
    assert header["ID_VALUE"] == package["ID_VALUE"]
    assert header["VERSION_VALUE"] == package["VERSION_VALUE"]
    version = header["VERSION_VALUE"]
    major = (version & header["VERSION_MAJOR_MASK"]) >> header["VERSION_MAJOR_SHIFT"]
    minor = (version & header["VERSION_MINOR_MASK"]) >> header["VERSION_MINOR_SHIFT"]
    assert (major, minor) == (VERSION_MAJOR, VERSION_MINOR), f"VERSION reads {major}.{minor}"
    check_field(header, "VERSION", "MAJOR", "[31:16]")
    check_field(header, "VERSION", "MINOR", "[15:0]")


@pytest.mark.parametrize("build", ["small", "large"])
def test_build_fields(header, tables, build):
    rows = find_table(tables, ["Register", "Bits", "Field", "Small", "Large"])
    values = {"BUILD": 0, "SIZES": 0, "LIMITS": 0}
    for register, bits, field, small, large in rows:
        name = FIELD_NAMES.get((register, field), field.split(",")[0].strip())
        check_field(header, register, name, bits)
        low, mask = bits_mask(bits)
        value = int(small if build == "small" else large)
        assert (value << low) & ~mask == 0, f"{register}.{name} value {value} does not fit {bits}"
        values[register] |= value << low
    for register, value in values.items():
        assert header[f"{register}_VALUE_{build.upper()}"] == value, f"{register} on the {build} build"


@ONE_BUILD
def test_control_fields(header, package, tables, build):
    rows = find_table(tables, ["Register", "Bits", "Field", "Meaning"])
    seen = set()
    for register, bits, field, _meaning in rows:
        check_field(header, register, field, bits)
        seen.add(f"{register}_{field}")
        if register == "ERR":
            low, _mask = bits_mask(bits)
            assert package[f"ERRB_{field}"] == low, f"ERR.{field} is bit {package[f'ERRB_{field}']} in the RTL"
    for key in header:
        for register in ("CTRL", "STATUS", "ERR"):
            if key.startswith(register + "_") and key.endswith("_MASK"):
                assert key[: -len("_MASK")] in seen, f"{key} is not in the register map"
    assert package["ERR_BITS"] == len([s for s in seen if s.startswith("ERR_")])


@ONE_BUILD
def test_descriptor_fields(header, package, tables, build):
    rows = find_table(tables, ["Word", "Bits", "Field", "Used by", "Meaning"])
    for word, bits, field, _used, _meaning in rows:
        if bits == "[31:0]":
            assert header[f"DESC_W_{DESC_WORDS[field]}"] == int(word), f"descriptor word of {field}"
        else:
            check_field(header, "DESC", field, bits)
    assert header["DESC_W_CTRL"] == 0 and header["DESC_W_RATE"] == 1 and header["DESC_W_E"] == 2
    for name in ("DECODE", "ENCODE", "LOAD"):
        assert header[f"JOB_{name}"] == package[f"JOB_{name}"], f"job type {name}"


@ONE_BUILD
def test_record_fields(header, tables, build):
    rows = find_table(tables, ["Word", "Bits", "Field", "Meaning"])
    words = {0: "JOB", 1: "STATUS", 2: "RESULT", 6: "SEQ"}
    for word, bits, field, _meaning in rows:
        if bits == "[31:0]":
            assert header[f"CPL_W_{CPL_WORDS[field]}"] == int(word), f"record word of {field}"
        else:
            check_field(header, "CPL", field, bits)
            assert header[f"CPL_W_{words[int(word)]}"] == int(word), f"record word of {field}"


@ONE_BUILD
def test_error_codes(header, package, tables, build):
    rows = find_table(tables, ["Code", "Name", "Cause and DETAIL"])
    documented = {name: int(code, 16) for code, name, _cause in rows}
    in_header = {key[len("ERROR_"):]: value for key, value in header.items() if key.startswith("ERROR_")}
    in_package = {key[len("ERR_"):]: value for key, value in package.items()
                  if key.startswith("ERR_") and key != "ERR_BITS"}
    assert in_header == documented, "header and error table disagree"
    assert in_package == documented, "irb_host_pkg and error table disagree"


@ONE_BUILD
def test_table_subcodes(header, tables, build):
    rows = find_table(tables, ["Sub-code", "Name", "The load fails when"])
    documented = {name: int(code, 16) for code, name, _rule in rows}
    in_header = {key[len("TABLE_"):]: value for key, value in header.items() if key.startswith("TABLE_")}
    loader = package_constants(CODE_LOAD)
    in_loader = {key[len("TAB_"):]: value for key, value in loader.items() if key.startswith("TAB_") and key != "TAB_OK"}
    assert in_header == documented, "header and table sub-codes disagree"
    assert in_loader == documented, "irb_code_load and table sub-codes disagree"


@ONE_BUILD
def test_error_details(header, package, build):
    for name, header_name in PACKAGE_DETAILS.items():
        assert header[header_name] == package[name], f"{header_name} is {header[header_name]}, irb_host_pkg has {name}"
    for header_name, (path, name) in ENGINE_DETAILS.items():
        value = package_constants(path)[name]
        assert header[header_name] == value, f"{header_name} is {header[header_name]}, {path.name} has {value}"


@ONE_BUILD
def test_read_ids(header, tables, build):
    rows = find_table(tables, ["ARID", "Client", "Reads"])
    documented = sorted(int(arid) for arid, _client, _reads in rows)
    in_header = sorted(value for key, value in header.items() if key.startswith("ARID_"))
    assert in_header == documented, "header and ARID table disagree"
    dma = package_constants(DMA_PKG)
    for port, name in READ_CLIENTS.items():
        assert header[f"ARID_{name}"] == dma[port], f"ARID_{name} is {header[f'ARID_{name}']}, {port} is {dma[port]}"
    assert header["ARID_URGENT"] == dma["RD_ID_URGENT"]
    assert dma["RD_IDS"] == len(documented)

    text = " ".join(INTERFACE.read_text().split())
    match = re.search(r"At most (\d+) reads are outstanding at once, and at most (\d+) of them with an ARID other than (\d+)",
                      text)
    assert match, f"the read limits are not stated in {INTERFACE.name}"
    assert int(match.group(1)) == dma["RD_SLOTS"], "reads outstanding"
    assert int(match.group(3)) == dma["RD_ID_URGENT"], "urgent read ID"
    assert "RD_SLOTS_BULK = RD_SLOTS - 1;" in DMA_PKG.read_text(), "the bulk read slots are no longer all but one"
    assert int(match.group(2)) == dma["RD_SLOTS"] - 1, "reads outstanding other than the urgent ID"


@pytest.mark.parametrize("build", ["small", "large"])
def test_image_limits(header, build):
    config = package_constants(Path(str(CFG_PKG).format(build=build)))
    capacity = 8 + config["N_MAX"] + config["M_MAX"] + config["E_MAX"]
    assert header[f"IMAGE_WORDS_{build.upper()}"] == capacity, f"image capacity on the {build} build"
    assert header["IMAGE_MAGIC"] == package_constants(CODE_LOAD)["MAGIC"], "image magic word"

    text = " ".join(INTERFACE.read_text().split())
    match = re.search(r"which is ([\d,]+) on the small build and ([\d,]+) on the large build", text)
    assert match, f"the loader's capacity is not stated in {INTERFACE.name}"
    stated = int(match.group(1 if build == "small" else 2).replace(",", ""))
    assert stated == capacity, f"{INTERFACE.name} gives {stated} words on the {build} build"
    assert f"word 0 is not {header['IMAGE_MAGIC']:#010x}" in text, f"{INTERFACE.name} gives another magic word"


@pytest.mark.parametrize("build", ["small", "large"])
def test_ring_limits(header, package, build):
    config = package_constants(Path(str(CFG_PKG).format(build=build)))
    assert "irb_cfg_pkg::RING_SIZE_LIMIT" in HOST_PKG.read_text(), "RING_SIZE_MAX no longer comes from the build"
    assert header["RING_SIZE_MIN"] == package["RING_SIZE_MIN"]
    assert header["RING_SIZE_MAX"] == config["RING_SIZE_LIMIT"]
    assert header["RING_INDEX_MASK"] == (1 << config["RING_SIZE_LIMIT"]) - 1
    assert header["RING_SIZE_MASK"] == (1 << package["SIZE_W"]) - 1
    for name, knob in (("LOADS_MAX", "PENDING_LOADS"), ("DB_LOG_DEPTH", "DOORBELL_LOG_DEPTH"),
                       ("STREAM_QUEUE", "STREAM_QUEUE_DEPTH")):
        assert f"{name} = irb_cfg_pkg::{knob};" in HOST_PKG.read_text(), f"{name} no longer comes from the build"
    assert header["LOADS_MAX"] == config["PENDING_LOADS"]
    assert header["DOORBELL_LOG_DEPTH"] == config["DOORBELL_LOG_DEPTH"]
    assert header["STREAM_QUEUE_DEPTH"] == config["STREAM_QUEUE_DEPTH"]
    assert header["RING_BULK_BASE_MASK"] == 0xFFFFFFFF & ~((1 << package["DESC_SHIFT"]) - 1)
    assert header["RING_URG_BASE_MASK"] == 0xFFFFFFFF & ~((1 << package["DESC_SHIFT"]) - 1)
    assert header["RING_CPL_BASE_MASK"] == 0xFFFFFFFF & ~((1 << package["CPL_SHIFT"]) - 1)

    text = " ".join(INTERFACE.read_text().split())
    match = re.search(r"Each ring keeps the numbers of at most (\d+) doorbell writes", text)
    assert match, f"the doorbell log depth is not stated in {INTERFACE.name}"
    assert int(match.group(1)) == config["DOORBELL_LOG_DEPTH"], "doorbell log depth"
