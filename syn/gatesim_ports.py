#!/usr/bin/env python3
"""Port declarations, the pyl2_top instance and the output X check for the gate-level
testbench, read from the synthesized netlist's port list (widths differ per build)."""

import re
import sys

CONTROL = re.compile(r"(valid|ready|irq|pslverr)")


def main():
    netlist, out = sys.argv[1], sys.argv[2]
    ports = []
    in_top = False
    with open(netlist) as source:
        for line in source:
            if line.startswith("module pyl2_top"):
                in_top = True
            elif in_top and line.startswith("endmodule"):
                break
            elif in_top:
                match = re.match(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+);", line)
                if match:
                    width = int(match.group(2)) - int(match.group(3)) + 1 if match.group(2) else 1
                    ports.append((match.group(1), width, match.group(4)))
    if not ports:
        sys.exit(f"no pyl2_top ports in {netlist}")

    lines = []
    for direction, width, name in ports:
        kind = "reg" if direction == "input" else "wire"
        lines.append(f"{kind} [{width - 1}:0] {name};")
    lines.append("pyl2_top u_dut (")
    lines.append(",\n".join(f"    .{name}({name})" for _, _, name in ports))
    lines.append(");")
    # Unknown control output bits count as errors, unknown payload bits are listed
    lines.append("task check_outputs(input integer cycle, input integer verbose);")
    lines.append("  begin")
    for direction, width, name in ports:
        if direction != "output":
            continue
        if CONTROL.search(name):
            lines.append(f"    if (^{name} === 1'bx) begin x_errors = x_errors + 1; "
                         f"if (x_errors <= 20) $display(\"cycle %0d: control output {name} = %b\", "
                         f"cycle, {name}); end")
        else:
            lines.append(f"    if (verbose && ^{name} === 1'bx) "
                         f"$display(\"payload output {name} has unknown bits\");")
    lines.append("  end")
    lines.append("endtask")
    with open(out, "w") as header:
        header.write("// Generated from the netlist's port list by gatesim_ports.py\n")
        header.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
