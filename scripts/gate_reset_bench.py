#!/usr/bin/env python3
# Reset bench for one unit netlist

import re
import sys
from pathlib import Path

PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+);")
CLOCKS = {"clk": 2444, "clk_core": 2444, "clk_adc": 24440}
RESETS = ("rst_n", "rst_core_n", "rst_adc_n")
CONTROL_WIDTH = 16

# Handshake bits inside the wider struct ports, as port width and bit positions
# The request and response structs of the package begin with their valid, ready or error bits,
# so these sit at the top of each element. The AXI ports follow the channel order of their
# structs.
REG_REQ = 54
STRUCT_BITS = {
    "reg_rsp_o": (34, [33, 32]),
    "acq_rsp_o": (34, [33, 32]),
    "refill_rsp_o": (42, [41, 40]),
    "refill_req_o": (20, [19]),
    "rd_req_o": (14, [13]),
    "s_axil_rsp_o": (41, [40, 39, 36, 35, 0]),
    "m_axi_req_o": (140, [75, 1, 0]),
    "eng_req_o": (4 * REG_REQ, [REG_REQ * (index + 1) - 1 for index in range(4)]),
    "cm_req_o": (4 * REG_REQ, [REG_REQ * (index + 1) - 1 for index in range(4)]),
}
for name in ("tb_req_o", "fe_req_o", "ring_req_o", "loop_req_o", "coef_req_o", "acq_req_o"):
    STRUCT_BITS[name] = (REG_REQ, [REG_REQ - 1])


def fail(message):
    print(f"gate_reset_bench: {message}", file=sys.stderr)
    sys.exit(1)


def read_ports(paths, module):
    """Return the ports of a module as (direction, name, width)."""
    header = re.compile(rf"^module \\?{re.escape(module)} ?\(")
    for path in paths:
        inside = False
        ports = []
        for line in Path(path).read_text().splitlines():
            if header.match(line):
                inside = True
                continue
            if not inside:
                continue
            if line.startswith("endmodule"):
                return ports
            match = PORT.match(line)
            if match:
                direction, high, low, name = match.groups()
                width = int(high) - int(low) + 1 if high is not None else 1
                ports.append((direction, name, width))
    fail(f"module {module} not found")


def main():
    if len(sys.argv) < 4:
        fail("usage: gate_reset_bench.py MODULE BENCH NETLIST...")
    module, bench = sys.argv[1], Path(sys.argv[2])
    ports = read_ports(sys.argv[3:], module)
    inputs = [port for port in ports if port[0] == "input"]
    outputs = [port for port in ports if port[0] == "output"]
    clocks = [name for _, name, _ in inputs if name in CLOCKS]
    resets = [name for _, name, _ in inputs if name in RESETS]
    if not clocks or not resets or not outputs:
        fail(f"{module} lacks a clock, a reset or an output")
    period = min(CLOCKS[name] for name in clocks)

    # Treat the narrow outputs as control
    # Flags, valids, readies, selects and slot numbers are at most 16 bits wide, while a wider
    # port carries data that may stay unknown until it is first written.
    control = [name for _, name, width in outputs if width <= CONTROL_WIDTH]
    for _, name, width in outputs:
        if name in STRUCT_BITS:
            expected, bits = STRUCT_BITS[name]
            if width != expected:
                fail(f"{module}.{name} has {width} bits, not {expected}")
            control += [f"{name}[{bit}]" for bit in bits]
    if not control:
        fail(f"{module} has no control output")

    lines = ["`timescale 1ps / 1ps", "", "module tb_gate_unit;"]
    for _, name, width in inputs:
        initial = "1'b0" if name in clocks or name in resets else "'0"
        lines.append(f"  logic [{width - 1}:0] {name} = {initial};")
    for _, name, width in outputs:
        lines.append(f"  wire [{width - 1}:0] {name};")
    connections = ",\n".join(f"      .{name}({name})" for _, name, _ in ports)
    lines += ["", f"  {module} dut (", connections, "  );", ""]
    for name in clocks:
        lines.append(f"  always #{CLOCKS[name] // 2} {name} = !{name};")
    # Reduce with XOR, which gives X for any unknown bit
    # Icarus reports $isunknown true on some concatenations of known nets.
    lines += [
        "",
        "  int cycle = 0;",
        "  int unknown_cycles = 0;",
        "  int unknown;",
        "",
        "  initial begin",
        f'    $display("gate_reset: {module}, resets held for 40 cycles");',
        f"    repeat (40) #{period};",
    ]
    lines += [f"    {name} = 1'b1;" for name in resets]
    lines += [
        "    repeat (400) begin",
        f"      #{period};",
        "      cycle++;",
        "      if ((^{" + ", ".join(control) + "}) === 1'bx) begin",
        "        unknown_cycles++;",
        "      end",
        "    end",
    ]
    for _, name, width in outputs:
        lines += [
            "    unknown = 0;",
            f"    for (int i = 0; i < {width}; i++) begin",
            f"      if ({name}[i] !== 1'b0 && {name}[i] !== 1'b1) unknown++;",
            "    end",
            "    if (unknown > 0) begin",
            f'      $display("gate_reset: output {name} has %0d of {width} bits unknown at the end",'
            " unknown);",
            "    end",
        ]
    lines += [
        "    if (unknown_cycles == 0) begin",
        f'      $display("gate_reset: {module} PASS, {len(control)} control outputs known for 400 cycles");',
        "    end else begin",
        f'      $display("gate_reset: {module} FAIL, a control output unknown in %0d of 400 cycles",',
        "               unknown_cycles);",
        "    end",
        "    $finish;",
        "  end",
        "",
        "endmodule",
    ]
    bench.write_text("\n".join(lines) + "\n")
    print(f"gate_reset_bench: {module} with {len(inputs)} inputs and {len(outputs)} outputs in {bench}")


if __name__ == "__main__":
    main()
