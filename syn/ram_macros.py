#!/usr/bin/env python3
"""RAM black boxes for block synthesis"""

import argparse
import re
import sys

# Wrapper pins, in the order of the wrapper port lists
PINS = {
    "msf_ram_sp": [
        ("clk_i", "clock", None),
        ("en_i", "input", 1),
        ("we_i", "input", 1),
        ("addr_i", "input", "ADDR_W"),
        ("wdata_i", "input", "WIDTH"),
        ("rdata_o", "output", "WIDTH"),
    ],
    "msf_ram_1r1w": [
        ("clk_i", "clock", None),
        ("re_i", "input", 1),
        ("raddr_i", "input", "ADDR_W"),
        ("rdata_o", "output", "WIDTH"),
        ("we_i", "input", 1),
        ("waddr_i", "input", "ADDR_W"),
        ("wdata_i", "input", "WIDTH"),
    ],
}


def parse_rtlil(path):
    """Return the RAM instances and memories of an elaborated design."""
    rams = []
    mems = []
    cell = None
    params = {}
    addresses = []
    with open(path) as text:
        for line in text:
            words = line.split()
            if not words:
                continue
            if words[0] == "cell":
                cell = (words[1].lstrip("\\"), words[2])
                params = {}
                addresses = []
            elif words[0] == "parameter" and cell is not None:
                value = words[2]
                match = re.fullmatch(r"(\d+)'([01]+)", value)
                if match:
                    params[words[1].lstrip("\\")] = int(match.group(2), 2)
                elif value.isdigit():
                    params[words[1].lstrip("\\")] = int(value)
            elif words[0] == "connect" and cell is not None and words[1] in ("\\RD_ADDR", "\\WR_ADDR"):
                addresses.append(" ".join(words[2:]))
            elif words[0] == "end" and cell is not None:
                if cell[0] in PINS:
                    rams.append((cell[0], cell[1], params["WIDTH"], params["DEPTH"], sorted(params)))
                elif cell[0] == "$mem_v2":
                    fixed = all(re.fullmatch(r"\d+'[01]+", address) for address in addresses)
                    mems.append((cell[1], params["WIDTH"], params["SIZE"], fixed))
                cell = None
    return rams, mems


def macro_name(kind, width, depth):
    return f"{kind}_w{width}_d{depth}"


def addr_width(depth):
    return max(1, (depth - 1).bit_length())


def write_liberty(path, macros, access_ps, setup_ps, hold_ps):
    out = []
    out.append("library (msf_ram_macros) {")
    out.append("  delay_model : table_lookup;")
    out.append('  time_unit : "1ps";')
    out.append('  voltage_unit : "1V";')
    out.append('  current_unit : "1mA";')
    out.append('  leakage_power_unit : "1pW";')
    out.append('  pulling_resistance_unit : "1kohm";')
    out.append("  capacitive_load_unit (1,ff);")
    out.append("  nom_process : 1;")
    out.append("  nom_temperature : 100;")
    out.append("  nom_voltage : 0.63;")
    out.append("  slew_lower_threshold_pct_rise : 10;")
    out.append("  slew_upper_threshold_pct_rise : 90;")
    out.append("  slew_lower_threshold_pct_fall : 10;")
    out.append("  slew_upper_threshold_pct_fall : 90;")
    out.append("  input_threshold_pct_rise : 50;")
    out.append("  input_threshold_pct_fall : 50;")
    out.append("  output_threshold_pct_rise : 50;")
    out.append("  output_threshold_pct_fall : 50;")
    out.append("  default_max_transition : 320;")
    widths = sorted({w for _, w, d in macros} | {addr_width(d) for _, w, d in macros})
    for width in widths:
        out.append(f"  type (bus{width}) {{")
        out.append("    base_type : array;")
        out.append("    data_type : bit;")
        out.append(f"    bit_width : {width};")
        out.append(f"    bit_from : {width - 1};")
        out.append("    bit_to : 0;")
        out.append("    downto : true;")
        out.append("  }")
    for kind, width, depth in macros:
        sizes = {"WIDTH": width, "ADDR_W": addr_width(depth)}
        out.append(f"  cell ({macro_name(kind, width, depth)}) {{")
        out.append("    area : 0;")
        out.append("    dont_use : true;")
        for pin, direction, size in PINS[kind]:
            bits = sizes.get(size, size)
            if direction == "clock":
                out.append(f"    pin ({pin}) {{")
                out.append("      direction : input;")
                out.append("      clock : true;")
                out.append("      capacitance : 5;")
                out.append("    }")
                continue
            if bits == 1:
                out.append(f"    pin ({pin}) {{")
            else:
                out.append(f"    bus ({pin}) {{")
                out.append(f"      bus_type : bus{bits};")
            out.append(f"      direction : {direction};")
            if direction == "input":
                out.append("      capacitance : 1;")
                for check, value in (("setup_rising", setup_ps), ("hold_rising", hold_ps)):
                    out.append("      timing () {")
                    out.append('        related_pin : "clk_i";')
                    out.append(f"        timing_type : {check};")
                    out.append(f'        rise_constraint (scalar) {{ values ("{value}"); }}')
                    out.append(f'        fall_constraint (scalar) {{ values ("{value}"); }}')
                    out.append("      }")
            else:
                out.append("      max_capacitance : 500;")
                out.append("      timing () {")
                out.append('        related_pin : "clk_i";')
                out.append("        timing_type : rising_edge;")
                out.append(f'        cell_rise (scalar) {{ values ("{access_ps}"); }}')
                out.append(f'        cell_fall (scalar) {{ values ("{access_ps}"); }}')
                out.append('        rise_transition (scalar) { values ("20"); }')
                out.append('        fall_transition (scalar) { values ("20"); }')
                out.append("      }")
            out.append("    }")
        out.append("  }")
    out.append("}")
    with open(path, "w") as lib:
        lib.write("\n".join(out) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("rtlil")
    parser.add_argument("liberty")
    parser.add_argument("script")
    parser.add_argument("--access-ps", type=float, required=True)
    parser.add_argument("--setup-ps", type=float, required=True)
    parser.add_argument("--hold-ps", type=float, required=True)
    parser.add_argument("--max-flop-bits", type=int, required=True)
    args = parser.parse_args()

    rams, mems = parse_rtlil(args.rtlil)

    # Refuse memories outside the wrappers that would become flop arrays
    # An array read and written only at fixed addresses is a set of
    # registers, such as a delay line, and is left to become flops.
    large = [m for m in mems if m[1] * m[2] > args.max_flop_bits and not m[3]]
    for name, width, size, _ in large:
        print(f"ram: memory {name} of {size} x {width} bits is not behind a RAM wrapper")
    if large:
        sys.exit(1)

    macros = sorted({(kind, width, depth) for kind, _, width, depth, _ in rams})
    names = sorted({name for ram in rams for name in ram[4]})
    write_liberty(args.liberty, macros, args.access_ps, args.setup_ps, args.hold_ps)

    # Give each wrapper size its own cell type
    with open(args.script, "w") as script:
        for kind, width, depth in macros:
            name = macro_name(kind, width, depth)
            script.write(f"chtype -set {name} t:{kind} r:WIDTH={width} %i r:DEPTH={depth} %i\n")
            unset = " ".join(f"-unset {param}" for param in names)
            script.write(f"setparam {unset} t:{name}\n")
        script.write("select -assert-none t:msf_ram_sp t:msf_ram_1r1w\n")

    for kind, width, depth in macros:
        count = sum(1 for r in rams if (r[0], r[2], r[3]) == (kind, width, depth))
        print(f"ram: {count} x {macro_name(kind, width, depth)} ({width * depth} bits each)")
    for name, width, size, fixed in mems:
        kind = "registers at fixed addresses" if fixed else "memory"
        print(f"ram: {kind} {name} of {size} x {width} bits becomes flops")


if __name__ == "__main__":
    main()
