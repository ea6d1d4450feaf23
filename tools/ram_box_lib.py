#!/usr/bin/env python3
# ============================================================================
# ram_box_lib.py : Liberty pin models for RAM black boxes
# ============================================================================
"""Write a Liberty library with one cell for each black box that
``gatesyn ref --boxes-by-parameters`` lists in its ``.boxes`` file."""

import argparse
import re
import sys

HEADER = """library ({name}) {{
  delay_model : table_lookup;
  time_unit : "1ps";
  voltage_unit : "1V";
  current_unit : "1mA";
  leakage_power_unit : "1pW";
  pulling_resistance_unit : "1kohm";
  capacitive_load_unit (1, ff);
  nom_process : 1;
  nom_temperature : 100;
  nom_voltage : 0.63;
  slew_lower_threshold_pct_rise : 10;
  slew_upper_threshold_pct_rise : 90;
  slew_lower_threshold_pct_fall : 10;
  slew_upper_threshold_pct_fall : 90;
  input_threshold_pct_rise : 50;
  input_threshold_pct_fall : 50;
  output_threshold_pct_rise : 50;
  output_threshold_pct_fall : 50;
  lu_table_template (box_load) {{
    variable_1 : total_output_net_capacitance;
    index_1 ("5, 500");
  }}
"""

CLOCK_PIN = """    pin ({pin}) {{{bus_type}
      direction : input;
      clock : true;
      capacitance : {clock_cap};
    }}
"""

INPUT_PIN = """    {group} ({pin}) {{{bus_type}
      direction : input;
      capacitance : {input_cap};
      timing () {{
        related_pin : "{clock}";
        timing_type : setup_rising;
        rise_constraint (scalar) {{ values ("{setup}"); }}
        fall_constraint (scalar) {{ values ("{setup}"); }}
      }}
      timing () {{
        related_pin : "{clock}";
        timing_type : hold_rising;
        rise_constraint (scalar) {{ values ("{hold}"); }}
        fall_constraint (scalar) {{ values ("{hold}"); }}
      }}
    }}
"""

OUTPUT_PIN = """    {group} ({pin}) {{{bus_type}
      direction : output;
      max_capacitance : 500;
      timing () {{
        related_pin : "{clock}";
        timing_type : rising_edge;
        cell_rise (box_load) {{ values ("{access}, {access}"); }}
        cell_fall (box_load) {{ values ("{access}, {access}"); }}
        rise_transition (box_load) {{ values ("9, 227"); }}
        fall_transition (box_load) {{ values ("9, 227"); }}
      }}
    }}
"""


def parse_boxes(text):
    """Return (name, depth, width, ports) for every box of the file."""
    params = {}
    for name, values in re.findall(r"^// (\S+): \S+ #\((.*)\)$", text, re.M):
        found = dict(re.findall(r"\.(\w+)\(32'sh([0-9a-fA-F]+)\)", values))
        params[name] = {key: int(value, 16) for key, value in found.items()}
    boxes = []
    for name, body in re.findall(r"module (\S+)\(.*?\);(.*?)endmodule", text, re.S):
        ports = []
        for direction, msb, lsb, port in re.findall(
                r"(input|output)\s*(?:\[(\d+):(\d+)\])?\s*(\w+);", body):
            width = abs(int(msb) - int(lsb)) + 1 if msb else 0
            ports.append((direction, port, width))
        if name not in params or "DEPTH" not in params[name]:
            sys.exit(f"ram_box_lib: no parameters listed for {name}")
        boxes.append((name, params[name]["DEPTH"], params[name]["WIDTH"], ports))
    return boxes


BUS_TYPE = """  type (bus_{bits}) {{
    base_type : array;
    data_type : bit;
    bit_width : {bits};
    bit_from : {msb};
    bit_to : 0;
    downto : true;
  }}
"""


def write_bus_types(out, boxes):
    widths = sorted({bits for box in boxes for _, _, bits in box[3] if bits})
    for bits in widths:
        out.write(BUS_TYPE.format(bits=bits, msb=bits - 1))


def write_cell(out, box, args):
    name, depth, width, ports = box
    out.write(f"  cell ({name}) {{\n")
    out.write(f"    area : {depth * width * args.area_per_bit:.3f};\n")
    for direction, port, bits in ports:
        if port == args.clock:
            text = CLOCK_PIN
        elif direction == "input":
            text = INPUT_PIN
        else:
            text = OUTPUT_PIN
        group = "bus" if bits else "pin"
        bus_type = f"\n      bus_type : bus_{bits};" if bits else ""
        out.write(text.format(pin=port, group=group, bus_type=bus_type, clock=args.clock,
                              clock_cap=args.clock_cap, input_cap=args.input_cap,
                              setup=args.setup, hold=args.hold, access=args.access))
    out.write("  }\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("boxes")
    parser.add_argument("-o", "--output", required=True)
    parser.add_argument("--clock", default="i_clk")
    parser.add_argument("--access", type=float, required=True, help="clock to read data, ps")
    parser.add_argument("--setup", type=float, required=True, help="input setup, ps")
    parser.add_argument("--hold", type=float, required=True, help="input hold, ps")
    parser.add_argument("--area-per-bit", type=float, required=True, help="um2")
    parser.add_argument("--input-cap", type=float, default=5.0, help="fF")
    parser.add_argument("--clock-cap", type=float, default=25.0, help="fF")
    args = parser.parse_args()

    with open(args.boxes, encoding="utf-8") as handle:
        boxes = parse_boxes(handle.read())
    with open(args.output, "w", encoding="utf-8") as out:
        out.write(HEADER.format(name="fdb_ram_boxes"))
        write_bus_types(out, boxes)
        for box in boxes:
            write_cell(out, box, args)
        out.write("}\n")


if __name__ == "__main__":
    main()
