#!/usr/bin/env python3
"""Print CHECK lines for the register header from the interface specification.

usage: spec_regs.py SPEC HEADER > values.inc

Each line compares one header macro with the value that the specification's
tables give. The script fails when the header defines a macro that no table
backs, so header and specification cannot drift apart in either direction.
"""
import re
import sys

HEADING = re.compile(r"^(=+|-+|~+|\^+)$")
IDENT = re.compile(r"[A-Z][A-Z0-9_]*")

# macros that only build other macros
INTERNAL_MACROS = {"HK_TDEC_REGS_H", "HK_RING_REG", "HK_STAT_REG"}


def sections(text):
    lines = text.splitlines()
    found = {}
    title = None
    start = 0
    for index in range(1, len(lines)):
        if HEADING.match(lines[index]) and len(lines[index]) == len(lines[index - 1]) and lines[index - 1].strip():
            if title is not None:
                found[title] = "\n".join(lines[start:index - 1])
            title = lines[index - 1].strip()
            start = index + 1
    found[title] = "\n".join(lines[start:])
    return found


def list_table(body):
    rows = []
    in_table = False
    for line in body.splitlines():
        if line.startswith(".. list-table::"):
            if in_table:
                break
            in_table = True
            continue
        if not in_table:
            continue
        stripped = line.strip()
        if stripped.startswith("* - "):
            rows.append([stripped[4:]])
        elif stripped.startswith("- ") or stripped == "-":
            rows[-1].append(stripped[2:])
        elif stripped and not stripped.startswith(":") and rows:
            rows[-1][-1] += " " + stripped
        elif not stripped and rows and not line.startswith(" "):
            continue
        elif line and not line.startswith(" "):
            break
    return [[cell.strip() for cell in row] for row in rows[1:]]


def number(text):
    return int(text, 0)


def field_mask(high, low):
    return ((1 << (high - low + 1)) - 1) << low


def bit_fields(bits):
    """Yield (name or None, high, low) for a Bits cell such as '4:0 NUM_MAP, 8 ARM'."""
    bits = re.sub(r"\([^)]*\)", "", bits)
    for entry in bits.split(","):
        match = re.match(r"\s*(\d+)(?::(\d+))?\s*([A-Z][A-Z0-9_]*)?", entry)
        if match:
            high = int(match.group(1))
            low = int(match.group(2)) if match.group(2) else high
            yield match.group(3), high, low


class Checks:
    def __init__(self):
        self.lines = []
        self.names = set()

    def add(self, name, value):
        self.lines.append(f"CHECK({name}, {value:#x});")
        self.names.add(re.match(r"\w+", name).group(0))


def register_table(checks, rows, address, fields=True):
    for row in rows:
        offset, name = number(row[0]), row[1]
        checks.add(address(name), offset)
        if len(row) < 5 or not fields:
            continue
        fields = list(bit_fields(row[2]))
        for field, high, low in fields:
            if field is None:
                checks.add(f"HK_{name}_MASK", field_mask(high, low))
            else:
                checks.add(f"HK_{name}_{field}_SHIFT", low)
                checks.add(f"HK_{name}_{field}_MASK", field_mask(high, low))
        reset = row[4]
        if re.fullmatch(r"0x[0-9A-Fa-f]+|\d+", reset):
            checks.add(f"HK_{name}_RESET", number(reset))
        else:
            match = re.fullmatch(r"([A-Z_]+) = (\d+)", reset)
            if match:
                low = next(low for field, high, low in fields if field == match.group(1))
                checks.add(f"HK_{name}_RESET", int(match.group(2)) << low)


def ring_registers(checks, body, kind):
    base, stride = re.search(r"at (0x[0-9A-Fa-f]+) \+ (0x[0-9A-Fa-f]+)·r", body).groups()
    base, stride = number(base), number(stride)
    checks.add(f"HK_{kind}_REGS_BASE", base)
    checks.add(f"HK_{kind}_REGS_STRIDE", stride)
    rows = list_table(body)
    for ring in (0, 7):
        ring_rows = [[f"{base + stride * ring + number(row[0]):#x}"] + row[1:] for row in rows]
        register_table(checks, ring_rows, lambda name: f"HK_REG_{name}({ring})", fields=ring == 0)


def layout_table(checks, rows, prefix):
    for word_text, bits, field, meaning in rows:
        words = [int(word) for word in re.findall(r"\d+", word_text)]
        name = IDENT.match(field).group(0)
        if "to" in word_text:
            checks.add(f"{prefix}_{name}_WORD", words[0])
            checks.add(f"{prefix}_{name}_WORDS", words[1] - words[0] + 1)
            continue
        if len(words) == 2:
            high = int(bits.split(":")[0])
            checks.add(f"{prefix}_{name}_LO_WORD", words[0])
            checks.add(f"{prefix}_{name}_HI_WORD", words[1])
            checks.add(f"{prefix}_{name}_HI_MASK", field_mask(high - 32, 0))
            continue
        index = re.search(r"\[(\d+):(\d+)\]", field)
        if index:
            name += "_LO" if int(index.group(2)) == 0 else "_HI"
        (_, high, low), = bit_fields(bits)
        checks.add(f"{prefix}_{name}_WORD", words[0])
        checks.add(f"{prefix}_{name}_SHIFT", low)
        checks.add(f"{prefix}_{name}_MASK", field_mask(high, low))
        if name in ("CRC", "MOD"):
            for value, label in re.findall(r"(\d+) (\w+)", meaning):
                checks.add(f"{prefix}_{name}_{label.upper()}", int(value))


def main(spec_path, header_path):
    with open(spec_path, encoding="utf-8") as handle:
        spec = sections(handle.read())
    checks = Checks()

    register_table(checks, list_table(spec["Global registers"]), lambda name: f"HK_REG_{name}")
    ring_registers(checks, spec["Ring registers"], "RING")
    ring_registers(checks, spec["Statistics registers"], "STAT")
    rings = re.search(r"Ring r \((\d+) to (\d+)\)", spec["Ring registers"]).groups()
    checks.add("HK_NUM_RINGS", int(rings[1]) - int(rings[0]) + 1)

    inject = " ".join(re.search(r"MEM = (.*?) and DOUBLE", spec["ECC"], re.S).group(1).split())
    for value, label in re.findall(r"(\d+) \(([a-z A-Z]+)\)", inject):
        checks.add(f"HK_ECC_INJECT_MEM_{label.upper().replace(' ', '_')}", int(value))

    descriptors = spec["Descriptors"]
    size, words = re.search(r"(\d+) bytes, read as (\d+) little-endian", descriptors).groups()
    checks.add("HK_DESC_BYTES", int(size))
    checks.add("HK_DESC_WORDS", int(words))
    decode = spec["Decode descriptor"]
    layout_table(checks, list_table(decode), "HK_DESC")
    checks.add("HK_DESC_TYPE_DECODE", int(re.search(r"(\d+) decode", decode).group(1)))
    checks.add("HK_DESC_TYPE_ENCODE", int(re.search(r"TYPE = (\d+)", spec["Encode descriptor"]).group(1)))
    checks.add("HK_DESC_LABEL_BITS", int(re.search(r"bits (\d+)p\+", decode).group(1)))
    per_word, entry_bits = re.search(r"⌊c/(\d+)⌋ bits (\d+)\(c mod", decode).groups()
    checks.add("HK_DESC_PERM_PER_WORD", int(per_word))
    checks.add("HK_DESC_PERM_BITS", int(entry_bits))

    for code, name, _ in list_table(spec["Validation"]):
        checks.add(f"HK_INV_{name}", int(code))

    record = int(re.search(r"writes (\d+)-byte completion records", spec["Completion queue"]).group(1))
    checks.add("HK_CPL_BYTES", record)
    layout_table(checks, list_table(spec["Completion record"]), "HK_CPL")
    for code, name, _ in list_table(spec["Status codes"]):
        checks.add(f"HK_ST_{name}", int(code))

    with open(header_path, encoding="utf-8") as handle:
        defined = set(re.findall(r"^#define (\w+)", handle.read(), re.M))
    unbacked = sorted(defined - checks.names - INTERNAL_MACROS)
    for name in unbacked:
        print(f"error: {name} is not in the specification", file=sys.stderr)

    print("\n".join(checks.lines))
    return 1 if unbacked else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2]))
