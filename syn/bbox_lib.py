#!/usr/bin/env python3
# =============================================================================
# bbox_lib.py : interface timing models of the black boxes of one unit
# =============================================================================

"""Write one liberty library per corner for the black boxes of a unit run.

Every input of a black box gets one setup time and every output one clock
to output delay, the worst of its kind:

* a block synthesized by make synth takes them from its own timing, as the
  internal part of its worst input and output paths,
* a module given with --macro takes those of a platform macro,
* any other module (another unit of vz_top) gets the port budget of the
  constraint file, which is what the unit's own run assumed.
"""

import argparse
import re
from pathlib import Path

# ==============================================================================
# Inputs
# ==============================================================================


def read_ports(stub):
    """Module name -> list of (direction, name, width) from a Yosys stub."""
    modules = {}
    current = None
    for line in Path(stub).read_text().splitlines():
        match = re.match(r"\s*module\s+(\S+?)\s*\(", line)
        if match:
            current = modules.setdefault(match.group(1).lstrip("\\"), [])
            continue
        match = re.match(r"\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+);", line)
        if match and current is not None:
            high = int(match.group(2)) if match.group(2) else 0
            low = int(match.group(3)) if match.group(3) else 0
            width = abs(high - low) + 1 if match.group(2) else 0
            current.append((match.group(1), match.group(4).lstrip("\\"), width))
    return modules


def read_period(sdc):
    """Clock period and setup uncertainty of the constraint file, in ps."""
    text = Path(sdc).read_text()
    period = float(re.search(r"set\s+clk_period\s+(\S+)", text).group(1))
    uncertainty = float(re.search(r"set_clock_uncertainty\s+-setup\s+(\S+)", text).group(1))
    budget = float(re.search(r"set\s+in_max\s+\[expr\s+\{\$clk_period\s*\*\s*(\S+)\}\]",
                             text).group(1))
    return period, uncertainty, period * budget


def read_figures(path):
    """Corner -> figure -> value from the sta.tcl figure file of a block."""
    figures = {}
    for line in Path(path).read_text().splitlines():
        corner, key, *value = line.split(maxsplit=2)
        figures.setdefault(corner, {})[key] = value[0] if value else ""
    return figures


def macro_timing(lib):
    """Setup and clock to output of a platform macro liberty, in ps."""
    text = Path(lib).read_text()
    scale = 1000.0 if re.search(r'time_unit\s*:\s*"1ns"', text) else 1.0
    setup = re.search(r"setup_rising.*?values\s*\(\s*\\?\s*\"([\d.]+)", text, re.S)
    delay = re.search(r"cell_rise.*?values\s*\(\s*\\?\s*\"([\d.]+)", text, re.S)
    return float(setup.group(1)) * scale, float(delay.group(1)) * scale


# ==============================================================================
# Library
# ==============================================================================


def timing_group(kind, value):
    if kind == "setup":
        return [
            "      timing () {",
            '        related_pin : "clk_i";',
            "        timing_type : setup_rising;",
            f'        rise_constraint (scalar) {{ values ("{value:.1f}"); }}',
            f'        fall_constraint (scalar) {{ values ("{value:.1f}"); }}',
            "      }",
        ]
    return [
        "      timing () {",
        '        related_pin : "clk_i";',
        "        timing_type : rising_edge;",
        f'        cell_rise (scalar) {{ values ("{value:.1f}"); }}',
        f'        cell_fall (scalar) {{ values ("{value:.1f}"); }}',
        '        rise_transition (scalar) { values ("20.0"); }',
        '        fall_transition (scalar) { values ("20.0"); }',
        "      }",
    ]


def write_library(path, corner, modules, timing_of):
    widths = sorted({w for ports in modules.values() for _, _, w in ports if w > 0})
    lines = [
        f"library (vz_blackboxes_{corner}) {{",
        "  delay_model : table_lookup;",
        '  time_unit : "1ps";',
        '  voltage_unit : "1V";',
        '  current_unit : "1mA";',
        '  pulling_resistance_unit : "1kohm";',
        '  leakage_power_unit : "1nW";',
        "  capacitive_load_unit (1, ff);",
        "  nom_process : 1;",
        "  nom_voltage : 0.7;",
        "  nom_temperature : 25;",
    ]
    for width in widths:
        lines += [
            f"  type (bus{width}) {{",
            "    base_type : array;",
            "    data_type : bit;",
            f"    bit_width : {width};",
            f"    bit_from : {width - 1};",
            "    bit_to : 0;",
            "    downto : true;",
            "  }",
        ]
    for name, ports in sorted(modules.items()):
        setup, delay = timing_of(name)
        clocked = any(port == "clk_i" for _, port, _ in ports)
        lines += [f"  cell ({name}) {{", "    area : 0;"]
        for direction, port, width in ports:
            head = f"bus ({port})" if width else f"pin ({port})"
            lines.append(f"    {head} {{")
            if width:
                lines.append(f"      bus_type : bus{width};")
            lines.append(f"      direction : {direction};")
            if direction == "input":
                lines.append("      capacitance : 1;")
            if port == "clk_i":
                lines.append("      clock : true;")
            elif clocked and direction == "input" and port != "rst_ni":
                lines += timing_group("setup", setup)
            elif clocked and direction == "output":
                lines += timing_group("delay", delay)
            lines.append("    }")
        lines.append("  }")
    lines.append("}")
    Path(path).write_text("\n".join(lines) + "\n")


def write_lef(path, modules):
    """Abstract views with pins on M4 down both sides, for the netlist database."""
    pitch = 0.096
    lines = ["VERSION 5.7 ;", 'BUSBITCHARS "[]" ;', 'DIVIDERCHAR "/" ;']
    for name, ports in sorted(modules.items()):
        pins = []
        for direction, port, width in ports:
            for bit in range(width) if width else [None]:
                pins.append((direction, port if bit is None else f"{port}[{bit}]"))
        per_side = (len(pins) + 1) // 2
        height = max(10.0, round(per_side * pitch + 1.0, 3))
        width = 10.0
        lines += [f"MACRO {name}", "  CLASS BLOCK ;", f"  FOREIGN {name} 0 0 ;",
                  f"  SIZE {width:.3f} BY {height:.3f} ;"]
        for index, (direction, pin) in enumerate(pins):
            x = 0.0 if index < per_side else width - 0.024
            y = 0.5 + (index % per_side) * pitch
            lines += [f"  PIN {pin}", f"    DIRECTION {direction.upper()} ;",
                      "    USE SIGNAL ;", "    PORT", "      LAYER M4 ;",
                      f"        RECT {x:.3f} {y:.3f} {x + 0.024:.3f} {y + 0.024:.3f} ;",
                      "    END", f"  END {pin}"]
        lines += [f"END {name}", ""]
    lines.append("END LIBRARY")
    Path(path).write_text("\n".join(lines) + "\n")


# ==============================================================================
# Main
# ==============================================================================


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--stub", required=True, help="black box port list from Yosys")
    parser.add_argument("--sdc", required=True, help="constraint file")
    parser.add_argument("--block", action="append", default=[],
                        help="module=figure file of a block run")
    parser.add_argument("--macro", action="append", default=[],
                        help="module=liberty of the macro it is timed as")
    parser.add_argument("--corners", nargs="+", default=["WC", "BC"])
    parser.add_argument("--out", required=True, help="output folder")
    args = parser.parse_args()

    modules = read_ports(args.stub)
    period, uncertainty, budget = read_period(args.sdc)
    blocks = dict(b.split("=") for b in args.block)
    macros = {m: macro_timing(f) for m, f in (b.split("=") for b in args.macro)}

    Path(args.out).mkdir(parents=True, exist_ok=True)
    for corner in args.corners:

        def timing_of(name, corner=corner):
            base = name.split("__")[0]
            if base in blocks:
                figures = read_figures(blocks[base])[corner]
                setup = period - uncertainty - budget - float(figures["input_slack"])
                delay = period - uncertainty - budget - float(figures["output_slack"])
                return setup, delay
            if base in macros:
                return macros[base]
            return budget, budget

        write_library(Path(args.out) / f"blackboxes_{corner}.lib", corner, modules, timing_of)
    write_lef(Path(args.out) / "blackboxes.lef", modules)


if __name__ == "__main__":
    main()
