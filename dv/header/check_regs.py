#!/usr/bin/env python3

import argparse
import re
import sys

# index ranges of the specification: hosts, decoders, channels, hot-list entries
RANGES = {"h": 4, "d": 4, "c": 2, "i": 4}
ACCESS = {"RO", "RW", "WO", "W1C", "RO, read pops", "forwarded"}
REGISTER_HEADS = (["Address", "Name", "Access", "Fields (reset value)"],
                  ["Offset", "Name", "Access", "Fields (reset value)"])
REGISTER_TABLES = ("Global and reconfiguration registers", "Per-host registers",
                   "Sanitize registers", "Scrub registers", "Error log registers",
                   "Telemetry registers")
REGIONS = {"background unit": "BG", "telemetry": "TEL"}
WORDS = {4: "four", 8: "eight"}

# where the specification states each header constant; {n} is the value with
# thousands separators and {word} the value spelled out
CONSTANTS = {
    "HOSTS": "connects {word} hosts",
    "DECS": "Each host has {word} decoders",
    "MAP_CMDS": "queues up to {word} map commands",
    "BLOCKS": "The pool holds {n} blocks of 128 MB",
    "CHAN_GRAN_MAX": "a value above {n}, or any write after the first successful commit",
    "PERR_LOG_DEPTH": "{word} entries deep",
    "ERRLOG_DEPTH": "Each holds up to {n} entries in arrival order",
    "HOT_ENTRIES": "Each channel keeps a list of {word} pages",
    "SAN_LINES": "each of the {n} lines of the pool block",
    "CAP_SUM_MAX": "requesters on a channel exceed {n} is refused",
    "PARK_SUM_MAX": "quotas on a lane exceed {n} is refused",
    "BG_RESET_BOUND_CYCLES": "a sanitize ends within {n} cycles of its start",
    "REQ_BG": "background requester (requester {n})",
    "TBL_SEL_FORWARD": "SEL, {n} for the forward map of HOST",
    "TBL_SEL_REVERSE": "and {n} for the reverse table",
}

# code tables: title (or header row of an untitled table), column of the code, column
# whose text the header names, exact match
CODE_TABLES = {
    "WAYS": ("Decoder codes", 0, 1, True),
    "GRAN": ("Decoder codes", 0, 2, True),
    "STATE": ("Block states", 0, 1, True),
    "OP": ("Map commands", 0, 1, True),
    "LAST_ERR": ("``RCFG_STATUS.LAST_ERR`` codes", 0, 1, False),
    "KIND": ("Error kinds", 0, 1, True),
    "PERR": (("Case", "Outcome", "Log kind"), 2, 0, False),
}

BITS = re.compile(r"^\[(\d+)(?::(\d+))?\]\s*(.*)$")
NAME = re.compile(r"^([A-Z][A-Z0-9_]+)(?=$|[ ,;:(])")
RESET = re.compile(r"\((0x[0-9A-Fa-f_]+|\d+)(?:,[^)]*)?\)")
EACH = re.compile(r"\((0x[0-9A-Fa-f_]+|\d+) each\)")
SAME = re.compile(r"^same fields as ``([A-Z0-9_]+)``\s*(?:\((0x[0-9A-Fa-f_]+|\d+)(?: each)?\))?")
REG_NAME = re.compile(r"^``([A-Z][A-Z0-9_]*)((?:\[[a-z]\])*)``$")
EXPR = re.compile(r"^[0-9A-Fa-fx+*\s hdci]+$")
ADDR_RANGE = re.compile(r"^(0x[0-9A-Fa-f]+) to (0x[0-9A-Fa-f]+)$")


class Spec:
    def __init__(self):
        self.errors = []
        self.addrs = {}
        self.fields = {}
        self.resets = {}
        self.regions = {}
        self.entries = {}
        self.codes = {}
        self.infobits = {}
        self.text = ""

    def error(self, message):
        self.errors.append(message)


def indent(line):
    return len(line) - len(line.lstrip(" "))


def read_tables(lines, spec):
    tables = []
    number = 0
    while number < len(lines):
        line = lines[number]
        if not line.strip().startswith(".. list-table::"):
            number += 1
            continue
        title = line.strip()[len(".. list-table::"):].strip()
        base = indent(line)
        start = number + 1
        number += 1
        header_rows = 0
        while number < len(lines) and (not lines[number].strip()
                                       or lines[number].strip().startswith(":")):
            option = lines[number].strip()
            if option.startswith(":header-rows:"):
                header_rows = int(option.split(":")[2])
            number += 1
        rows = []
        row_indent = indent(lines[number]) if number < len(lines) else 0
        if number >= len(lines) or not lines[number].lstrip().startswith("* - ") \
                or row_indent <= base:
            spec.error(f"line {start}: table '{title}' has no rows")
            continue
        while number < len(lines):
            line = lines[number]
            if not line.strip():
                number += 1
                if number < len(lines) and lines[number].strip() \
                        and indent(lines[number]) < row_indent:
                    break
                continue
            level = indent(line)
            body = line.strip()
            if level < row_indent:
                break
            if level == row_indent and (body.startswith("* - ") or body == "* -"):
                rows.append([body[3:].strip()])
            elif level == row_indent + 2 and (body.startswith("- ") or body == "-") and rows:
                rows[-1].append(body[1:].strip())
            elif level >= row_indent + 4 and rows:
                rows[-1][-1] = (rows[-1][-1] + " " + body).strip()
            else:
                spec.error(f"line {number + 1}: unparsed line in table '{title}'")
            number += 1
        head = rows[:header_rows]
        width = len(head[0]) if head else len(rows[0])
        for row in rows:
            if len(row) != width:
                spec.error(f"table '{title}': row {row[0]!r} has {len(row)} cells, not {width}")
        tables.append((title, head[0] if head else [], rows[header_rows:]))
    return tables


def evaluate(text, values, spec, where):
    if not EXPR.match(text):
        spec.error(f"{where}: unparsed expression {text!r}")
        return None
    names = set(re.findall(r"\b[a-z]\b", text))
    if not names <= set(values):
        spec.error(f"{where}: expression {text!r} uses an index the name does not give")
        return None
    try:
        return eval(text, {"__builtins__": {}}, dict(values))
    except (SyntaxError, NameError, TypeError):
        spec.error(f"{where}: unparsed expression {text!r}")
        return None


def index_sets(names):
    sets = [{}]
    for name in names:
        sets = [dict(s, **{name: v}) for s in sets for v in range(RANGES[name])]
    return sets


def parse_fields(reg, cell, spec):
    same = SAME.match(cell)
    if same:
        source = same.group(1)
        if source not in spec.fields:
            spec.error(f"{reg}: fields of {source} are given before {source}")
            return
        spec.fields[reg] = dict(spec.fields[source])
        if same.group(2) is not None:
            for name in spec.fields[reg]:
                spec.resets[(reg, name)] = int(same.group(2).replace("_", ""), 0)
        return
    each = EACH.search(cell)
    segments = re.split(r",\s+(?=\[\d)", cell)
    fields = {}
    used = 0
    for segment in segments:
        match = BITS.match(segment)
        if not match:
            spec.error(f"{reg}: unparsed field {segment!r}")
            continue
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) is not None else high
        if low > high or high > 31:
            spec.error(f"{reg}: bad bit range in {segment!r}")
            continue
        rest = match.group(3)
        named = NAME.match(rest)
        name = named.group(1) if named else "VALUE"
        if name in fields:
            spec.error(f"{reg}: field {name} given twice")
        mask = ((1 << (high - low + 1)) - 1) << low
        if used & mask:
            spec.error(f"{reg}: field {name} overlaps another field")
        used |= mask
        fields[name] = (low, high - low + 1)
        reset = RESET.search(rest)
        if each:
            spec.resets[(reg, name)] = int(each.group(1).replace("_", ""), 0)
        elif reset:
            spec.resets[(reg, name)] = int(reset.group(1).replace("_", ""), 0)
    if not fields:
        spec.error(f"{reg}: no field parsed from {cell!r}")
    spec.fields[reg] = fields


def register_table(title, rows, spec):
    table_vars = []
    base = 0
    at = re.search(r"host ``h`` at (0x[0-9A-Fa-f]+) \+ (0x[0-9A-Fa-f]+) \* h$", title)
    if at:
        table_vars = ["h"]
        base_text = f"{at.group(1)} + {at.group(2)} * h"
    for row in rows:
        address, name_cell, access, fields = row
        where = f"{title}: {address} {name_cell}"
        if access not in ACCESS:
            spec.error(f"{where}: unknown access {access!r}")
            continue
        if access == "forwarded":
            span = ADDR_RANGE.match(address)
            region = REGIONS.get(name_cell)
            if not span or not region:
                spec.error(f"{where}: unparsed forwarded region")
                continue
            first, last = (int(value, 16) for value in span.groups())
            spec.regions[region] = (first, last + 4 - first)
            continue
        named = REG_NAME.match(name_cell)
        if not named:
            spec.error(f"{where}: unparsed register name")
            continue
        reg = named.group(1)
        row_vars = re.findall(r"\[([a-z])\]", named.group(2))
        names = table_vars + row_vars
        if any(var not in RANGES for var in names):
            spec.error(f"{where}: unknown index")
            continue
        expression = f"{base_text} + {address}" if at else address
        for values in index_sets(names):
            value = evaluate(expression, values, spec, where)
            if value is None:
                break
            key = reg + "".join(f"[{values[var]}]" for var in names)
            if key in spec.addrs:
                spec.error(f"{where}: {key} given twice")
            spec.addrs[key] = value + base
        parse_fields(reg, fields, spec)


def background_qos(spec):
    # the background requester's copies of the host QoS registers
    match = re.search(r"The background requester has the QoS registers ``(\w+)`` to ``(\w+)`` "
                      r"at (0x[0-9A-Fa-f]+) to (0x[0-9A-Fa-f]+)\.", spec.text)
    if not match:
        spec.error("no sentence gives the background requester's QoS registers")
        return
    first, last = match.group(1), match.group(2)
    order = [key[:-3] for key in spec.addrs if key.startswith("QOS_") and key.endswith("[0]")]
    if first not in order or last not in order:
        spec.error(f"background QoS registers {first} to {last} are not host registers")
        return
    names = order[order.index(first):order.index(last) + 1]
    host_base = spec.addrs[f"{first}[0]"] - 0x000
    start = int(match.group(3), 16)
    stride = spec.addrs[f"{first}[1]"] - host_base
    for name in names:
        spec.addrs[f"{name}[4]"] = spec.addrs[f"{name}[0]"] + 4 * stride
    if spec.addrs[f"{first}[4]"] != start or spec.addrs[f"{last}[4]"] != int(match.group(4), 16):
        spec.error(f"background QoS registers do not lie at {match.group(3)} to {match.group(4)}")
    resets = re.search(r"Their reset values differ from the hosts' in two fields, cap (\d+) on both "
                       r"channels and park quota (\d+) on both lanes", spec.text)
    if not resets:
        spec.error("no sentence gives the background requester's reset cap and park quota")
        return
    spec.bg_resets = {"QOS_CAP": int(resets.group(1)), "QOS_PARK": int(resets.group(2))}


def entry_table(rows, spec):
    for entry, bits, field in rows:
        named = re.match(r"^``([A-Z][A-Z0-9_]*)``", field)
        if entry not in ("forward", "reverse") or not named:
            spec.error(f"Table entries: unparsed row {entry} {bits} {field}")
            continue
        simple = re.match(r"^\[(\d+)(?::(\d+))?\]$", bits)
        indexed = re.match(r"^\[(.+) \+: (\d+)\]$", bits)
        if simple:
            high = int(simple.group(1))
            low = int(simple.group(2)) if simple.group(2) else high
            spec.entries[(entry, named.group(1))] = (low, high - low + 1)
        elif indexed:
            for values in index_sets(sorted(set(re.findall(r"\b[a-z]\b", indexed.group(1))))):
                low = evaluate(indexed.group(1), values, spec, f"Table entries {bits}")
                if low is None:
                    break
                key = named.group(1) + "".join(f"[{v}]" for v in values.values())
                spec.entries[(entry, key)] = (low, int(indexed.group(2)))
        else:
            spec.error(f"Table entries: unparsed bits {bits}")


def code_tables(tables, spec):
    by_title = {}
    for title, head, rows in tables:
        by_title.setdefault(title if title else tuple(head), (head, rows))
    for kind, (title, code_column, text_column, exact) in CODE_TABLES.items():
        if title not in by_title:
            spec.error(f"no table '{title}'")
            continue
        head, rows = by_title[title]
        spec.codes[kind] = {}
        for row in rows:
            if not re.match(r"^\d+$", row[code_column]):
                spec.error(f"{title}: unparsed code {row[code_column]!r}")
                continue
            text = row[text_column].replace("``", "")
            spec.codes[kind][int(row[code_column])] = (text, exact)
        if kind == "KIND":
            for row in rows:
                if row[1] == "``MEM_PROTO``":
                    for segment in re.split(r",\s+(?=\[\d)", row[3]):
                        match = BITS.match(segment)
                        if not match or match.group(2) is not None:
                            spec.error(f"MEM_PROTO INFO: unparsed bit {segment!r}")
                            continue
                        spec.infobits[int(match.group(1))] = match.group(3).replace("``", "")
            if not spec.infobits:
                spec.error("Error kinds: no INFO bits of MEM_PROTO")


def read_spec(path):
    spec = Spec()
    spec.bg_resets = {}
    try:
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().split("\n")
    except OSError as error:
        spec.error(f"{path}: cannot read ({error.strerror})")
        return spec
    spec.text = re.sub(r"\s+", " ", "\n".join(lines))
    tables = read_tables(lines, spec)
    found = set()
    for title, head, rows in tables:
        if head in REGISTER_HEADS:
            found.update(name for name in REGISTER_TABLES if title.startswith(name))
            register_table(title, rows, spec)
        elif title == "Table entries":
            entry_table(rows, spec)
    for name in REGISTER_TABLES:
        if name not in found:
            spec.error(f"no register table '{name}'")
    if not spec.entries:
        spec.error("no table 'Table entries'")
    background_qos(spec)
    code_tables(tables, spec)
    return spec


def read_dump(path, errors):
    dump = {"addr": {}, "field": {}, "reset": {}, "region": {}, "entry": {}, "code": {},
            "infobit": {}, "const": {}, "bgreset": {}}
    try:
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        errors.append(f"{path}: cannot read ({error.strerror})")
        return dump
    for number, line in enumerate(lines, 1):
        words = line.split()
        try:
            if words[0] == "addr" and len(words) == 3:
                dump["addr"][words[1]] = int(words[2], 16)
            elif words[0] in ("field", "entry") and len(words) == 5:
                dump[words[0]][(words[1], words[2])] = (int(words[3]), int(words[4]))
            elif words[0] == "reset" and len(words) == 4:
                dump["reset"][(words[1], words[2])] = int(words[3], 16)
            elif words[0] == "region" and len(words) == 4:
                dump["region"][words[1]] = (int(words[2], 16), int(words[3], 16))
            elif words[0] == "code" and len(words) >= 4:
                key = (words[1], int(words[2]))
                if key in dump["code"]:
                    errors.append(f"header: code {words[2]} of {words[1]} given twice")
                dump["code"][key] = " ".join(words[3:])
            elif words[0] == "infobit" and len(words) >= 4:
                if int(words[2]) in dump["infobit"]:
                    errors.append(f"header: MEM_PROTO INFO bit {words[2]} given twice")
                dump["infobit"][int(words[2])] = " ".join(words[3:])
            elif words[0] in ("const", "bgreset") and len(words) == 3:
                dump[words[0]][words[1]] = int(words[2])
            else:
                raise ValueError
        except (ValueError, IndexError):
            errors.append(f"{path}:{number}: unparsed line {line!r}")
    if not dump["addr"]:
        errors.append(f"{path}: no registers")
    return dump


def compare(spec, dump, errors):
    for key in sorted(set(spec.addrs) | set(dump["addr"])):
        if key not in dump["addr"]:
            errors.append(f"{key}: in the specification at 0x{spec.addrs[key]:04X}, "
                          "not in the header")
        elif key not in spec.addrs:
            errors.append(f"{key}: in the header at 0x{dump['addr'][key]:04X}, "
                          "not in the specification")
        elif spec.addrs[key] != dump["addr"][key]:
            errors.append(f"{key}: specification 0x{spec.addrs[key]:04X}, "
                          f"header 0x{dump['addr'][key]:04X}")

    for (reg, name), (low, width) in sorted(dump["field"].items()):
        if reg == "MEM_PROTO":
            continue
        given = spec.fields.get(reg, {}).get(name)
        if given is None:
            errors.append(f"{reg}.{name}: in the header, not in the specification")
        elif given != (low, width):
            errors.append(f"{reg}.{name}: specification bit {given[0]} width {given[1]}, "
                          f"header bit {low} width {width}")
    for reg, fields in sorted(spec.fields.items()):
        for name, (low, width) in fields.items():
            if (reg, name) not in dump["field"] and (name != "VALUE" or width < 32):
                errors.append(f"{reg}.{name}: in the specification, no shift and mask "
                              "in the header")

    for key, value in sorted(dump["reset"].items()):
        given = spec.resets.get(key)
        if given is None:
            errors.append(f"{key[0]}.{key[1]}: header reset 0x{value:X}, "
                          "no reset value in the specification")
        elif given != value:
            errors.append(f"{key[0]}.{key[1]}: specification reset 0x{given:X}, "
                          f"header 0x{value:X}")
    for key, value in sorted(spec.resets.items()):
        if value != 0 and key not in dump["reset"]:
            errors.append(f"{key[0]}.{key[1]}: specification reset 0x{value:X}, "
                          "no reset constant in the header")
    for reg in sorted(set(spec.bg_resets) | set(dump["bgreset"])):
        if spec.bg_resets.get(reg) != dump["bgreset"].get(reg):
            errors.append(f"{reg} of the background requester: specification reset "
                          f"{spec.bg_resets.get(reg)}, header {dump['bgreset'].get(reg)}")

    for region in sorted(set(spec.regions) | set(dump["region"])):
        if spec.regions.get(region) != dump["region"].get(region):
            errors.append(f"region {region}: specification {spec.regions.get(region)}, "
                          f"header {dump['region'].get(region)}")

    for key in sorted(set(spec.entries) | set(dump["entry"])):
        if spec.entries.get(key) != dump["entry"].get(key):
            errors.append(f"{key[0]} entry {key[1]}: specification {spec.entries.get(key)}, "
                          f"header {dump['entry'].get(key)}")

    for (kind, value), text in sorted(dump["code"].items()):
        row = spec.codes.get(kind, {}).get(value)
        if row is None:
            errors.append(f"{kind} code {value} ({text}): not in the specification")
            continue
        cell, exact = row
        if (exact and cell != text) or (not exact and text.lower() not in cell.lower()):
            errors.append(f"{kind} code {value}: header means {text!r}, "
                          f"specification says {cell!r}")
    for kind, rows in sorted(spec.codes.items()):
        for value in sorted(rows):
            if (kind, value) not in dump["code"]:
                errors.append(f"{kind} code {value} ({rows[value][0]}): not in the header")

    for bit in sorted(set(spec.infobits) | set(dump["infobit"])):
        text = dump["infobit"].get(bit)
        cell = spec.infobits.get(bit)
        if text is None or cell is None or text.lower() not in cell.lower():
            errors.append(f"MEM_PROTO INFO bit {bit}: specification {cell!r}, header {text!r}")

    for name, value in sorted(dump["const"].items()):
        template = CONSTANTS.get(name)
        if template is None:
            errors.append(f"constant {name}: no place in the specification is known")
            continue
        phrase = template.format(n=f"{value:,}", word=WORDS.get(value, str(value)))
        if phrase not in spec.text:
            errors.append(f"constant {name} = {value}: the specification has no '{phrase}'")
    for name in sorted(set(CONSTANTS) - set(dump["const"])):
        errors.append(f"constant {name}: not in the header")


def unchecked_macros(header, source, errors):
    # every macro of the header is printed by the dump, or used by a macro that is
    try:
        with open(header, encoding="utf-8") as handle:
            defines = re.findall(r"^#define (PD_\w+)(.*)$", handle.read(), re.M)
        with open(source, encoding="utf-8") as handle:
            used = set(re.findall(r"\bPD_\w+", handle.read()))
    except OSError as error:
        errors.append(f"{error.filename}: cannot read ({error.strerror})")
        return
    bodies = dict(defines)
    grown = True
    while grown:
        grown = False
        for name in list(used):
            for token in re.findall(r"\bPD_\w+", bodies.get(name, "")):
                if token not in used:
                    used.add(token)
                    grown = True
    for name, body in defines:
        if name not in used and body.strip():
            errors.append(f"{name}: not printed by the dump, so not compared")


def main():
    parser = argparse.ArgumentParser(
        description="compare the register header with the register tables of the specification")
    parser.add_argument("spec", help="the interface specification (reStructuredText)")
    parser.add_argument("dump", help="the header values, as printed by pd_regs_dump")
    parser.add_argument("--header", required=True, help="the register header")
    parser.add_argument("--source", required=True, help="the source of pd_regs_dump")
    args = parser.parse_args()

    spec = read_spec(args.spec)
    errors = list(spec.errors)
    dump = read_dump(args.dump, errors)
    unchecked_macros(args.header, args.source, errors)
    if not spec.errors:
        compare(spec, dump, errors)
    for message in errors:
        print(f"pd_regs.h: {message}")
    fields = sum(len(fields) for fields in spec.fields.values())
    codes = sum(len(rows) for rows in spec.codes.values())
    print(f"pd_regs.h: {len(spec.addrs)} addresses, {fields} fields, {len(spec.resets)} reset "
          f"values, {len(spec.entries)} table entry fields, {codes} codes checked, "
          f"{len(errors)} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
