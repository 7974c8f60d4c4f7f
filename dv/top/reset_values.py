#!/usr/bin/env python3
"""Write the reset value and access of every register word of sw/regmap.yaml for tb_top,
and optionally the upper bound of every bounded field."""

import argparse

import yaml


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("regmap")
    parser.add_argument("out")
    parser.add_argument("limits", nargs="?")
    args = parser.parse_args()
    with open(args.regmap) as handle:
        regmap = yaml.safe_load(handle)

    width = regmap["data_width"]
    lines = []
    limits = []
    for reg in regmap["registers"]:
        count = reg.get("count", 1)
        stride = reg.get("stride", width // 8)
        value = 0
        for field in reg["fields"]:
            value |= field["reset"] << field["bits"][1]
        writable = int(any(field["access"] != "ro" for field in reg["fields"]))
        frozen = int(bool(reg.get("frozen", False)))
        for index in range(count):
            name = reg["name"] if count == 1 else f"{reg['name']}[{index}]"
            offset = reg["offset"] + index * stride
            lines.append(f"{offset} {value} {writable} {frozen} {name}\n")
            for field in reg["fields"]:
                if "max" in field:
                    msb, lsb = field["bits"]
                    mask = (1 << (msb - lsb + 1)) - 1
                    limits.append(f"{offset} {mask} {lsb} {field['max']} {name}.{field['name']}\n")

    with open(args.out, "w") as handle:
        handle.write("# offset reset writable frozen name\n")
        handle.writelines(lines)

    # Fields with an upper bound, whose larger values a write must not set
    if args.limits:
        with open(args.limits, "w") as handle:
            handle.write("# offset mask lsb max name\n")
            handle.writelines(limits)


if __name__ == "__main__":
    main()
