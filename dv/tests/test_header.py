"""Checks the C register header against the shared package and the register map of the specification."""

import re
from pathlib import Path

import pytest

BUILDS = ("small",)

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "sw" / "rsl_regs.h"
PACKAGE = ROOT / "rtl" / "pkg" / "rsl_pkg.sv"
SPEC = ROOT / "doc" / "interface.rst"

# (channels, lanes, pair mode) of the two builds
BUILD_SHAPES = {"large": (4, 8, 1), "small": (2, 4, 0)}
MAX_CH, MAX_LANES, MAX_GROUPS = 4, 8, 2
CAL_WINDOW = 0x40


# C header

def _c_expression(text):
    text = re.sub(r"\b(0[xX][0-9A-Fa-f]+|\d+)[uUlL]+\b", r"\1", text)
    return text.replace("/*", "#").split("#")[0].strip()


class _Scope(dict):
    """Names seen by a macro body: its arguments first, then every other macro."""

    def __init__(self, header, arguments):
        super().__init__(arguments)
        self.header = header

    def __missing__(self, name):
        return self.header.value(name)


class Header:
    def __init__(self, path):
        self.objects, self.functions = {}, {}
        for line in path.read_text().replace("\\\n", " ").splitlines():
            match = re.match(r"\s*#define\s+(\w+)(\(([^)]*)\))?\s+(.+)$", line)
            if not match:
                continue
            name, _, args, body = match.groups()
            if args is None:
                self.objects[name] = _c_expression(body)
            else:
                self.functions[name] = ([a.strip() for a in args.split(",")], _c_expression(body))

    def value(self, name, *arguments):
        """Value of an object-like macro, or of a function-like macro applied to arguments."""
        if name in self.objects:
            return eval(self.objects[name], {}, _Scope(self, {}))  # noqa: S307
        if name in self.functions:
            names, body = self.functions[name]
            if not arguments:
                return lambda *values: self.value(name, *values)
            return eval(body, {}, _Scope(self, dict(zip(names, arguments))))  # noqa: S307
        raise KeyError(f"{name} is not defined in the header")

    def has(self, name):
        return name in self.objects or name in self.functions


# Shared package

def _sv_literal(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d+)?'([hdb])([0-9A-Fa-f]+)", text)
    if match:
        return int(match.group(3), {"h": 16, "d": 10, "b": 2}[match.group(2)])
    return int(text, 0)


def package_constants():
    text = PACKAGE.read_text()
    constants = {}
    for match in re.finditer(r"localparam\s+[^=;]*?\b(\w+)\s*=\s*([^;]+);", text):
        name, value = match.groups()
        try:
            constants[name] = _sv_literal(value)
        except ValueError:
            try:
                constants[name] = eval(value.replace("/", "//"), {}, dict(constants))  # noqa: S307
            except (NameError, SyntaxError, TypeError):
                continue
    for body in re.findall(r"typedef\s+enum[^{]*\{([^}]*)\}", text):
        for name, value in re.findall(r"(\w+)\s*=\s*([0-9]+'[hdb][0-9A-Fa-f_]+)", body):
            constants[name] = _sv_literal(value)
    return constants


# Specification

def _simple_tables(text):
    """Yields (header cells, rows) of every reStructuredText simple table."""
    lines = text.splitlines()
    index = 0
    while index < len(lines):
        if re.fullmatch(r"=+( +=+)+", lines[index]):
            border = lines[index]
            starts = [m.start() for m in re.finditer(r"=+", border)]
            end = index + 1
            while end < len(lines) and lines[end] != border:
                end += 1
            head = lines[index + 1:end]
            body_end = end + 1
            while body_end < len(lines) and lines[body_end] != border:
                body_end += 1
            rows = []
            for line in lines[end + 1:body_end]:
                if not line.strip():
                    continue
                cells = [line[s:e].strip() for s, e in zip(starts, starts[1:] + [None])]
                if cells[0] or not rows:
                    rows.append(cells)
                else:
                    rows[-1] = [old + (" " + new if new else "") for old, new in zip(rows[-1], cells)]
            yield [c.strip() for c in _cells(head[0], starts)], rows
            index = body_end + 1
        else:
            index += 1


def _cells(line, starts):
    return [line[s:e] for s, e in zip(starts, starts[1:] + [None])]


def _address_formula(text):
    match = re.search(r"\bat (0x[0-9A-Fa-f]+ \+ [0-9A-Fa-fxgk()+]+)", text)
    if not match:
        return None
    expression = re.sub(r"0x[0-9A-Fa-f]+", lambda m: str(int(m.group(0), 16)), match.group(1))
    return re.sub(r"(\d)(?=[a-z(])", r"\1*", expression)


def _array_formula(name, offset):
    """Address rule of the table for arrays without their own: words indexed by 8c+k or c."""
    if name.endswith("[c][k]"):
        return f"{offset} + 4*(8*c+k)"
    if name.endswith("[c]"):
        return f"{offset} + 4*c"
    return None


def _groups(text):
    """Top-level parenthesized groups of a text."""
    groups, depth, start = [], 0, 0
    for position, char in enumerate(text):
        if char == "(":
            if depth == 0:
                start = position + 1
            depth += 1
        elif char == ")" and depth:
            depth -= 1
            if depth == 0:
                groups.append(text[start:position])
    return groups


def _reset_of(group):
    """Reset value stated in parentheses, as an int, a list of bytes or a build rule; None if none."""
    tokens = [t.strip() for t in group.split(",")]
    if tokens[0] == "8L":
        return "8L"
    if tokens[0] == "all built channels":
        return "all channels"
    if not re.fullmatch(r"\d+", tokens[0]):
        return None
    if all(re.fullmatch(r"\d+", t) for t in tokens) and len(tokens) > 1:
        return [int(t) for t in tokens]
    return int(tokens[0])


class Field:
    def __init__(self, name, lsb, width, reset):
        self.name, self.lsb, self.width, self.reset = name, lsb, width, reset


class SpecRegister:
    def __init__(self, name, kind, fields_text, offset, formula):
        self.name, self.kind, self.text = name, kind, fields_text
        self.offset, self.formula = offset, formula
        self.fields = []
        parts = re.split(r"\[(\d+)(?::(\d+))?\]", fields_text)
        for index in range(1, len(parts), 3):
            msb = int(parts[index])
            lsb = int(parts[index + 1]) if parts[index + 1] is not None else msb
            segment = parts[index + 2]
            words = segment.split()
            name = words[0].rstrip(",") if words else ""
            groups = _groups(segment)
            reset = _reset_of(groups[0]) if groups else None
            self.fields.append(Field(name, lsb, msb - lsb + 1, reset))

    def address(self, **indices):
        if self.formula:
            return eval(self.formula, {}, indices)  # noqa: S307
        return self.offset


def spec_registers():
    text = SPEC.read_text()
    tables = [rows for head, rows in _simple_tables(text) if head[:3] == ["offset", "name", "type"]]
    assert len(tables) == 2, "register map and calibration table not found"
    registers = {}
    cal_formula = None
    for cells in tables[0]:
        offset, name, kind, fields = cells
        if kind == "...":
            cal_formula = _address_formula(fields)
            continue
        base = name.split("[")[0]
        formula = _address_formula(fields) or _array_formula(name, int(offset, 16))
        registers[base] = SpecRegister(base, kind, fields, int(offset, 16), formula)
    assert cal_formula, "calibration group base not found"
    for cells in tables[1]:
        offset, name, kind, fields = cells
        formula = f"({cal_formula}) + {int(offset, 16)}"
        registers[name] = SpecRegister(name, kind, fields, None, formula)
    return registers


def spec_interrupts():
    text = " ".join(SPEC.read_text().split())
    segments = {
        "IRQ": r"IRQ_STATUS bits: (.*?)\. CH_IRQ_STATUS",
        "CH_IRQ": r"CH_IRQ_STATUS bits of channel c at 8c\+i: (.*?)\. CAL_IRQ_STATUS",
        "CAL_IRQ": r"CAL_IRQ_STATUS bits of group g at 8g\+i: (.*?)\. ",
    }
    bits = {}
    for prefix, pattern in segments.items():
        match = re.search(pattern, text)
        assert match, f"{prefix} bit list not found in the specification"
        for number, name in re.findall(r"(\d+) ([A-Z_]+)", match.group(1)):
            bits[f"{prefix}_{name}"] = int(number)
    return bits


def _indices(register):
    formula = register.formula or ""
    if "k" in formula:
        return [{"c": c, "k": k} for c in range(MAX_CH) for k in range(MAX_LANES)]
    if "c" in formula.replace("0x", ""):
        return [{"c": c} for c in range(MAX_CH)]
    if "g" in formula:
        return [{"g": g} for g in range(MAX_GROUPS)]
    return [{}]


@pytest.fixture(scope="module")
def header():
    return Header(HEADER)


@pytest.fixture(scope="module")
def spec():
    return spec_registers()


@pytest.fixture(scope="module")
def package():
    return package_constants()


def header_fields(header, spec):
    """Header fields per register, owned by the longest register name that prefixes them."""
    fields = {}
    names = sorted(spec, key=len, reverse=True)
    for macro in header.objects:
        if not macro.endswith("_SHIFT"):
            continue
        stem = macro[len("RSL_"):-len("_SHIFT")]
        owner = next((n for n in names if stem.startswith(n + "_")), None)
        if owner is None:
            continue
        field = stem[len(owner) + 1:]
        shift = header.value(macro)
        mask = header.value(f"RSL_{owner}_{field}_MASK")
        fields.setdefault(owner, {})[field] = (shift, mask)
    return fields


def test_every_register_address(header, spec):
    for register in spec.values():
        macro = f"RSL_{register.name}"
        assert header.has(macro), f"{macro} missing from the header"
        for indices in _indices(register):
            expected = register.address(**indices)
            got = header.value(macro, *indices.values())
            assert got == expected, f"{macro}{tuple(indices.values())}: 0x{got:03X}, spec 0x{expected:03X}"


def test_field_positions(header, spec):
    fields = header_fields(header, spec)
    for register in spec.values():
        ours = fields.get(register.name, {})
        spec_positions = set()
        for field in register.fields:
            mask = ((1 << field.width) - 1) << field.lsb
            spec_positions.add((field.lsb, mask))
            match = [name for name, position in ours.items() if position == (field.lsb, mask)]
            assert match, f"{register.name}[{field.lsb}+:{field.width}] ({field.name}) missing from the header"
            if re.fullmatch(r"[A-Z][A-Z0-9_]*", field.name):
                assert field.name in match, f"{register.name}: field {field.name} named {match} in the header"
        if register.fields:
            extra = {name for name, position in ours.items() if position not in spec_positions}
            assert not extra, f"{register.name}: header fields {extra} are not in the specification"


def test_reset_values(header, spec):
    for build, (channels, lanes, pair_en) in BUILD_SHAPES.items():
        arguments = {"num_ch": channels, "num_lanes": lanes, "pair_en": pair_en}
        for register in spec.values():
            macro = f"RSL_{register.name}_RESET"
            stated = [f for f in register.fields if f.reset is not None]
            bytes_reset = [_reset_of(g) for g in _groups(register.text)]
            bytes_reset = next((r for r in bytes_reset if isinstance(r, list)), None)
            whole_zero = "reset 0" in register.text
            if not (stated or bytes_reset or whole_zero):
                continue
            assert header.has(macro), f"{macro} missing from the header"
            if macro in header.functions:
                names, _ = header.functions[macro]
                value = header.value(macro, *(arguments[a] for a in names))
            else:
                value = header.value(macro)
            if whole_zero:
                assert value == 0, f"{build}: {macro}"
            if bytes_reset:
                got = [(value >> (8 * n)) & 0xFF for n in range(len(bytes_reset))]
                assert got == bytes_reset, f"{build}: {macro} gears {got}, spec {bytes_reset}"
            for field in stated:
                expected = field.reset
                if expected == "8L":
                    expected = 8 * lanes
                elif expected == "all channels":
                    expected = (1 << channels) - 1
                got = (value >> field.lsb) & ((1 << field.width) - 1)
                assert got == expected, f"{build}: {register.name}.{field.name} resets to {got}, spec {expected}"


def test_identification(header, spec, package):
    stated = int(spec["ID"].text.split()[0], 16)
    assert header.value("RSL_ID_VALUE") == stated
    assert header.value("RSL_ID_RESET") == stated
    assert package["RSL_ID"] == stated
    for channels, lanes, pair_en in BUILD_SHAPES.values():
        build = header.value("RSL_BUILD_RESET", channels, lanes, pair_en)
        assert build == channels | (lanes << 4) | (pair_en << 8)


def test_interrupt_bits(header, package):
    bits = spec_interrupts()
    assert len(bits) == 9 + 6 + 6
    for name, bit in bits.items():
        assert header.value(f"RSL_{name}") == bit, f"RSL_{name}"
        assert package[name] == bit, f"package {name}"
    assert package["IRQ_GLOBAL_W"] == 9
    assert package["CH_IRQ_W"] == 6
    assert package["CAL_IRQ_W"] == 6
    assert header.value("RSL_CH_IRQ_BIT", 3, 5) == 8 * 3 + 5
    assert header.value("RSL_CAL_IRQ_BIT", 1, 4) == 8 * 1 + 4
    assert header.value("RSL_CAL_IRQ_BIT", 1, 5) == 8 * 1 + 5


def test_package_addresses(header, spec, package):
    for name, value in package.items():
        if not name.startswith("REG_"):
            continue
        stem = name[len("REG_"):]
        if stem.endswith("_BASE"):
            stem = stem[: -len("_BASE")]
            register = spec.get(stem)
            if stem == "CAL":
                assert value == header.value("RSL_CAL_BASE", 0) == spec["CAL_CTRL"].address(g=0)
                continue
            assert register is not None, f"{name} has no register in the specification"
            zeros = {key: 0 for key in _indices(register)[0]}
            assert value == register.address(**zeros), name
            assert value == header.value(f"RSL_{stem}", *zeros.values()), name
        else:
            assert stem in spec, f"{name} has no register in the specification"
            assert value == spec[stem].address(), name
            assert value == header.value(f"RSL_{stem}"), name
    cal_offsets = {n: v for n, v in package.items() if n.startswith("CAL_") and not n.startswith("CAL_IRQ")}
    for name, value in cal_offsets.items():
        if name not in spec:
            continue
        assert value == spec[name].address(g=0) - spec["CAL_CTRL"].address(g=0), name
        assert value == header.value(f"RSL_{name}", 0) - header.value("RSL_CAL_BASE", 0), name
    for name in ("CMD_COMMIT", "CMD_ALIGN_START", "CMD_ALIGN_STOP", "CMD_RELOCK", "CMD_SYSREF_ARM"):
        assert package[name] == header.value(f"RSL_{name}_SHIFT"), name
        assert header.value(f"RSL_{name}_MASK") == 1 << package[name], name


def test_package_widths(header, package):
    def width(mask):
        return bin(mask).count("1")

    assert width(header.value("RSL_COEF_OFFSET_MASK")) == package["OFFSET_W"]
    assert width(header.value("RSL_COEF_GAIN_MASK")) == package["GAIN_W"]
    assert width(header.value("RSL_TRIM_CODE_MASK")) == package["TRIM_W"]
    assert width(header.value("RSL_FRAME_LEN_F_M1_MASK")) == package["FRAME_W"]
    assert width(header.value("RSL_MFRAME_LEN_P_M1_MASK")) == package["MFRAME_W"]
    assert width(header.value("RSL_RELEASE_R_MASK")) == package["RELEASE_W"]
    assert width(header.value("RSL_RELEASE_OCC_MIN_MASK")) == package["OCC_W"]
    assert header.value("RSL_GAIN_UNITY") == package["GAIN_UNITY"]
    assert header.value("RSL_COEF_RESET") >> 16 == package["GAIN_UNITY"]
    assert header.value("RSL_TRIM_RESET") == package["TRIM_CENTER"]
    assert header.value("RSL_ALIGN_CTRL_CH_ENABLE_MASK") >> 16 == (1 << package["MAX_CH"]) - 1
    assert header.value("RSL_ALIGN_CTRL_PAIR_MODE_MASK") >> 20 == (1 << package["MAX_GROUPS"]) - 1


def test_tap_fields(header, spec, package):
    fields = header_fields(header, spec)
    tap_mask = (1 << package["TAP_W"]) - 1
    for name in ("TAP", "TAP_ACTIVE"):
        assert name in spec, f"{name} missing from the register map of the specification"
        masks = [mask for _, mask in fields.get(name, {}).values()]
        assert masks == [tap_mask], f"{name}: header field masks {[hex(m) for m in masks]}, expected one of 0x{tap_mask:X}"


def test_state_codes(header, package):
    for state in ("IDLE", "SEARCH", "DIVRESET", "SETTLE", "START", "RELEASE", "LOCKED", "ERROR"):
        assert header.value(f"RSL_ALIGN_STATE_{state}") == package[f"ALIGN_{state}"], state
    for cause in ("NONE", "CONFIG", "SEARCH_TIMEOUT", "ACK_TIMEOUT", "START_LATE", "HEAD_WORD",
                  "OCCUPANCY", "LOCK_LOST"):
        assert header.value(f"RSL_ALIGN_CAUSE_{cause}") == package[f"CAUSE_{cause}"], cause
    for state in ("IDLE", "ACQUIRE", "TRACK", "HOLD"):
        assert header.value(f"RSL_CAL_STATE_{state}") == package[f"CAL_{state}"], state


if __name__ == "__main__":
    raise SystemExit(pytest.main([__file__, "-q"]))
