#!/usr/bin/env python3
"""Generate the C header and the register tables from sw/regmap.yaml."""

import argparse
import re
import sys

import yaml

ACCESS = ("rw", "ro", "w1c", "w1p")
HEADER_OUT = "sw/hfs_regs.h"
RST_OUT = "doc/interface/registers.rst"
SOURCE = "sw/regmap.yaml"


def fail(message):
    sys.exit("gen_regs: " + message)


def load(path):
    with open(path) as handle:
        regmap = yaml.safe_load(handle)
    width = regmap["data_width"]
    spans = []
    for reg in regmap["registers"]:
        reg.setdefault("count", 1)
        reg.setdefault("stride", width // 8)
        reg.setdefault("frozen", False)
        reg.setdefault("pop", False)
        if reg["offset"] % 4 or reg["stride"] % 4:
            fail(f"{reg['name']} is not word aligned")
        used = 0
        for field in reg["fields"]:
            msb, lsb = field["bits"]
            if not 0 <= lsb <= msb < width:
                fail(f"{reg['name']}.{field['name']} has bad bits")
            if field["access"] not in ACCESS:
                fail(f"{reg['name']}.{field['name']} has bad access")
            mask = ((1 << (msb - lsb + 1)) - 1) << lsb
            if used & mask:
                fail(f"{reg['name']}.{field['name']} overlaps")
            used |= mask
            field["mask"] = mask
            if field["reset"] >> (msb - lsb + 1):
                fail(f"{reg['name']}.{field['name']} reset too wide")
            if "max" in field and not field["reset"] <= field["max"] < (1 << (msb - lsb + 1)) - 1:
                fail(f"{reg['name']}.{field['name']} has a bad max")
        for index in range(reg["count"]):
            spans.append((reg["offset"] + index * reg["stride"], reg["name"]))
    spans.sort()
    for (first, name), (second, other) in zip(spans, spans[1:]):
        if first == second:
            fail(f"{name} overlaps {other} at 0x{first:04X}")
    return regmap


def reg_reset(reg):
    return sum(field["reset"] << field["bits"][1] for field in reg["fields"])


def reg_access(reg):
    kinds = sorted({field["access"] for field in reg["fields"]})
    return "/".join(kinds)


# Package parser, enough for the packed structs of hfs_pkg
def parse_pkg(path):
    text = open(path).read()
    text = re.sub(r"//.*", "", text)
    params = {}
    for name, expr in re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*([^;]+);", text):
        params[name] = evaluate(expr, params)
    structs = {}
    for body, name in re.findall(r"typedef\s+struct\s+packed\s*{(.*?)}\s*(\w+)\s*;", text, re.S):
        members = []
        for decl in body.split(";"):
            decl = decl.strip()
            if not decl:
                continue
            match = re.match(r"((?:int unsigned)|\w+)\s*(?:signed\s*)?((?:\[[^\]]+\]\s*)*)(\w+)$", decl)
            if not match:
                fail(f"cannot parse member '{decl}' of {name}")
            kind, dims, member = match.groups()
            ranges = [evaluate_range(r, params) for r in re.findall(r"\[([^\]]+)\]", dims)]
            members.append((member, kind, ranges))
        structs[name] = members
    enums = dict((name, evaluate_range(rng, params))
                 for rng, name in re.findall(r"typedef\s+enum\s+logic\s*\[([^\]]+)\]\s*{[^}]*}\s*(\w+)\s*;", text))
    return structs, enums


def evaluate(expr, params):
    expr = expr.replace("/", "//")
    return int(eval(expr, {"__builtins__": {}}, dict(params)))


def evaluate_range(text, params):
    msb, lsb = text.split(":")
    return evaluate(msb, params) - evaluate(lsb, params) + 1


def leaves(structs, enums, name, prefix):
    for member, kind, ranges in structs[name]:
        path = prefix + member
        if kind in structs:
            yield from leaves(structs, enums, kind, path + ".")
            continue
        if kind == "logic":
            width = ranges[-1] if ranges else 1
            count = ranges[0] if len(ranges) == 2 else 1
        elif kind in enums:
            width, count = enums[kind], 1
        else:
            fail(f"unknown member type {kind} of {path}")
        yield path, width, count


def layout(structs, enums, name, base=0, prefix=""):
    """Bit offset and width of every leaf, the first member being the most significant."""
    members = list(structs[name])
    widths = []
    for member, kind, ranges in members:
        if kind in structs:
            widths.append(sum(w * c for _, w, c in leaves(structs, enums, kind, "")))
        elif kind in enums:
            widths.append(enums[kind])
        else:
            width = ranges[-1] if ranges else 1
            widths.append(width * (ranges[0] if len(ranges) == 2 else 1))
    offset = base + sum(widths)
    for (member, kind, ranges), width in zip(members, widths):
        offset -= width
        path = prefix + member
        if kind in structs:
            yield from layout(structs, enums, kind, offset, path + ".")
        elif kind == "logic" and len(ranges) == 2:
            for element in range(ranges[0]):
                yield f"{path}[{element}]", offset + element * ranges[1], ranges[1]
        else:
            yield path, offset, width


def write_cfg_table(regmap, pkg, path):
    structs, enums = parse_pkg(pkg)
    places = {leaf: (offset, width) for leaf, offset, width in layout(structs, enums, "hfs_regset_t")}
    with open(path, "w") as out:
        out.write("# addr lsb width offset\n")
        for reg in regmap["registers"]:
            for field in reg["fields"]:
                if "cfg" not in field:
                    continue
                for index, addr in instances(reg):
                    key = field["cfg"]
                    if "cfg_index" in field:
                        scale, offset = field["cfg_index"]
                        key = f"{key}[{scale * index + offset}]"
                    if key not in places:
                        continue
                    offset, width = places[key]
                    out.write(f"{addr:04x} {field['bits'][1]} {width} {offset}\n")


def check_pkg(regmap, pkg):
    structs, enums = parse_pkg(pkg)
    expected = {}
    for path, width, count in leaves(structs, enums, "hfs_regset_t", ""):
        for element in range(count):
            key = f"{path}[{element}]" if count > 1 else path
            expected[key] = width
    mapped = {}
    for reg in regmap["registers"]:
        for field in reg["fields"]:
            if "cfg" not in field:
                continue
            width = field["bits"][0] - field["bits"][1] + 1
            for index in range(reg["count"]):
                key = field["cfg"]
                if "cfg_index" in field:
                    scale, offset = field["cfg_index"]
                    element = scale * index + offset
                    key = f"{key}[{element}]"
                    if key not in expected and element >= 0:
                        # Element beyond the array: the bits are not implemented
                        field.setdefault("absent", set()).add(index)
                        continue
                if key in mapped:
                    fail(f"{key} is mapped twice")
                mapped[key] = width
    errors = []
    for key, width in expected.items():
        if key not in mapped:
            errors.append(f"{key} ({width} bits) has no register")
        elif mapped[key] != width:
            errors.append(f"{key} is {width} bits but its field is {mapped[key]}")
    for key in mapped:
        if key not in expected:
            errors.append(f"{key} is not a member of hfs_regset_t")
    if errors:
        fail("register map does not match the package:\n  " + "\n  ".join(errors))


def instances(reg):
    for index in range(reg["count"]):
        yield index, reg["offset"] + index * reg["stride"]


def write_table(regmap, path):
    with open(path, "w") as out:
        out.write("# addr reset rw w1c w1p ro frozen pop name\n")
        for reg in regmap["registers"]:
            for index, addr in instances(reg):
                masks = dict.fromkeys(ACCESS, 0)
                reset = 0
                for field in reg["fields"]:
                    if index in field.get("absent", ()):
                        continue
                    masks[field["access"]] |= field["mask"]
                    reset |= field["reset"] << field["bits"][1]
                name = reg["name"] + (f"_{index}" if reg["count"] > 1 else "")
                out.write(f"{addr:04x} {reset:08x} {masks['rw']:08x} {masks['w1c']:08x} "
                          f"{masks['w1p']:08x} {masks['ro']:08x} {int(reg['frozen'])} "
                          f"{int(reg['pop'])} {name}\n")


def write_limits(regmap, path):
    with open(path, "w") as out:
        out.write("# addr mask lsb max name\n")
        for reg in regmap["registers"]:
            for index, addr in instances(reg):
                for field in reg["fields"]:
                    if "max" not in field or index in field.get("absent", ()):
                        continue
                    name = reg["name"] + (f"_{index}" if reg["count"] > 1 else "")
                    out.write(f"{addr:04x} {field['mask']:08x} {field['bits'][1]} {field['max']} "
                              f"{name}.{field['name']}\n")


def write_header(regmap, path):
    prefix = regmap["prefix"]
    lines = [f"/* Generated by sw/gen_regs.py from {SOURCE}; do not edit. */",
             "#ifndef HFS_REGS_H", "#define HFS_REGS_H", ""]
    for reg in regmap["registers"]:
        base = f"{prefix}_{reg['name']}"
        lines.append(f"/* {reg['doc']} */")
        lines.append(f"#define {base}_OFFSET 0x{reg['offset']:04X}u")
        if reg["count"] > 1:
            lines.append(f"#define {base}_COUNT {reg['count']}u")
            lines.append(f"#define {base}_STRIDE {reg['stride']}u")
            lines.append(f"#define {base}_ADDR(i) ({base}_OFFSET + (i) * {base}_STRIDE)")
        lines.append(f"#define {base}_RESET 0x{reg_reset(reg):08X}u")
        for field in reg["fields"]:
            name = f"{base}_{field['name']}"
            if field.get("doc"):
                lines.append(f"/* {field['name']}: {field['doc']} */")
            lines.append(f"#define {name}_SHIFT {field['bits'][1]}u")
            lines.append(f"#define {name}_MASK 0x{field['mask']:08X}u")
            if "max" in field:
                lines.append(f"#define {name}_MAX {field['max']}u")
        lines.append("")
    lines.append("#endif")
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")


def rst_table(header, rows):
    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    rule = " ".join("=" * width for width in widths)
    def line(row):
        return " ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip()
    return [rule, line(header), rule] + [line(row) for row in rows] + [rule, ""]


def write_rst(regmap, path):
    lines = [f".. Generated by sw/gen_regs.py from {SOURCE}; do not edit.", "",
             "Registers", "=========", "",
             ".. include:: register_behaviour.rst", "",
             "Register map", "------------", "",
             "Offsets are byte addresses on APB. An array register repeats at its",
             "stride, and entry i of NAME is written NAME[i].", ""]
    rows = []
    for reg in regmap["registers"]:
        name = reg["name"] + (f"[{reg['count']}]" if reg["count"] > 1 else "")
        stride = f"{reg['stride']}" if reg["count"] > 1 else ""
        rows.append([f"0x{reg['offset']:04X}", name, stride, reg_access(reg),
                     "yes" if reg["frozen"] else "", f"0x{reg_reset(reg):08X}"])
    lines += rst_table(["offset", "register", "stride", "access", "frozen", "reset"], rows)
    lines += ["Fields", "------", ""]
    for reg in regmap["registers"]:
        title = reg["name"]
        lines += [title, "~" * len(title), "", reg["doc"], ""]
        rows = []
        for field in sorted(reg["fields"], key=lambda f: f["bits"][1]):
            msb, lsb = field["bits"]
            bits = f"{msb}" if msb == lsb else f"{msb}:{lsb}"
            text = field.get("doc", "")
            if "cfg" in field:
                target = field["cfg"]
                if "cfg_index" in field:
                    scale, offset = field["cfg_index"]
                    target += f"[{scale}i+{offset}]" if offset else f"[{scale}i]"
                text = (f"``cfg.{target}``. " + text).strip()
            if "max" in field:
                text = (text + f" At most {field['max']}, a larger value answers PSLVERR.").strip()
            reset = field["reset"]
            rows.append([bits, field["name"], field["access"], f"0x{reset:X}" if reset > 9 else str(reset), text])
        lines += rst_table(["bits", "field", "access", "reset", "description"], rows)
    with open(path, "w") as out:
        out.write("\n".join(lines).rstrip() + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--map", default=SOURCE)
    parser.add_argument("--pkg", default="rtl/hfs_pkg.sv", help="package to check the map against")
    parser.add_argument("--table", help="write the plain register table for the testbench")
    parser.add_argument("--cfg-table", help="write where each field lands in hfs_regset_t")
    parser.add_argument("--limits", help="write the bounded fields for the testbench")
    parser.add_argument("--check", action="store_true", help="check only, write nothing else")
    args = parser.parse_args()
    regmap = load(args.map)
    check_pkg(regmap, args.pkg)
    if args.table:
        write_table(regmap, args.table)
    if args.cfg_table:
        write_cfg_table(regmap, args.pkg, args.cfg_table)
    if args.limits:
        write_limits(regmap, args.limits)
    if not (args.check or args.table or args.cfg_table or args.limits):
        write_header(regmap, HEADER_OUT)
        write_rst(regmap, RST_OUT)


if __name__ == "__main__":
    main()
