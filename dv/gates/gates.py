#!/usr/bin/env python3
"""Wrapper and reset testbench around a unit's synthesized netlist."""
import argparse
import re
import subprocess
import sys
from pathlib import Path

PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;", re.M)
CONTROL = re.compile(r"(valid|ready)$")
CONTROL_PORTS = {"cfg", "tpt_flush"}
# Outputs that the specification gates with a reset in the same cycle, and the reset that gates
# them
GATED = {
    "s_axil_awready": "rst_n",
    "s_axil_wready": "rst_n",
    "s_axil_arready": "rst_n",
    "link_tx_valid": "rst_n",
    "m_axi_awvalid": "por_n",
    "m_axi_wvalid": "por_n",
    "m_axi_arvalid": "por_n",
    "m_axi_rready": "por_n",
    "m_axi_bready": "por_n",
}
RESET_CYCLES = 16
AFTER_CYCLES = 8


def ports(netlist, module):
    """Direction, width and name of every port of the netlist module, in order."""
    text = Path(netlist).read_text()
    start = re.search(rf"^module {re.escape(module)}\s*\(", text, re.M)
    if not start:
        sys.exit(f"gates.py: no module {module} in {netlist}")
    end = text.index("endmodule", start.end())
    found = []
    for direction, msb, lsb, name in PORT.findall(text[start.end():end]):
        width = abs(int(msb) - int(lsb)) + 1 if msb else 1
        found.append((direction, width, name.lstrip("\\")))
    return found


def local(name):
    return name.replace(".", "_")


def connect(name):
    return f".\\{name} " if "." in name else f".{name}"


def wrapper(args):
    """The unit's RTL header with the netlist inside, so that it drops into the RTL hierarchy."""
    rtl = Path(args.rtl).read_text()
    header = re.search(rf"^module {args.unit}\b.*?^\);\n", rtl, re.M | re.S)
    if not header:
        sys.exit(f"gates.py: no header of {args.unit} in {args.rtl}")
    lines = [header.group(0), f"  {args.unit}_gates u_gates ("]
    names = [name for _direction, _width, name in ports(args.netlist, f"{args.unit}_gates")]
    lines += [f"      {connect(name)}({name})," for name in names]
    lines[-1] = lines[-1].rstrip(",")
    lines += ["  );", "", "endmodule", ""]
    Path(args.out).write_text("\n".join(lines))


def reset_tb(args):
    """Starts the netlist from unknown state, holds both resets, then checks the outputs."""
    module = f"{args.unit}_gates"
    found = ports(args.netlist, module)
    names = {name for _direction, _width, name in found}
    lines = ["`timescale 1ns/1ps", f"module {args.unit}_reset_tb;", "",
             "  reg clk = 1'b0;", "  always #1.25 clk = !clk;", ""]
    for direction, width, name in found:
        if name == "clk":
            continue
        kind = "reg " if direction == "input" else "wire"
        vector = f"[{width - 1}:0] " if width > 1 else ""
        init = f" = {width}'d0" if direction == "input" else ""
        lines.append(f"  {kind} {vector}{local(name)}{init};")
    lines += ["", f"  {module} u_dut ("]
    lines += [f"      {connect(name)}({local(name)})," for _d, _w, name in found]
    lines[-1] = lines[-1].rstrip(",")
    lines += ["  );", "", "  integer errors = 0;", "  integer unknown_data = 0;", "",
              "  task check_gated;", "    begin"]
    for name, reset in GATED.items():
        if name in names:
            lines += [f"      if ({local(name)} !== '0) begin",
                      f"        $display(\"ERROR: {name} is %b while {reset} is low\", "
                      f"{local(name)});",
                      "        errors = errors + 1;", "      end"]
    lines += ["    end", "  endtask", "", "  task check_known;", "    input integer cycle;",
              "    begin"]
    for direction, width, name in found:
        if direction != "output":
            continue
        short = name.split(".")[-1]
        if CONTROL.search(short) or name in CONTROL_PORTS:
            lines += [f"      if (^{local(name)} === 1'bx) begin",
                      f"        $display(\"ERROR: control output {name} is %b in cycle %0d "
                      f"after reset\", {local(name)}, cycle);",
                      "        errors = errors + 1;", "      end"]
        else:
            lines += [f"      if (cycle == {AFTER_CYCLES} && ^{local(name)} === 1'bx) "
                      f"unknown_data = unknown_data + 1;"]
    lines += ["    end", "  endtask", "",
              "  // Resets low from the start, every flop unknown",
              "  initial begin",
              "    rst_n = 1'b0;",
              "    por_n = 1'b0;",
              f"    repeat ({RESET_CYCLES}) begin",
              "      @(negedge clk);",
              "      check_gated;",
              "    end", "",
              "    rst_n = 1'b1;",
              "    por_n = 1'b1;",
              f"    for (int cycle = 1; cycle <= {AFTER_CYCLES}; cycle++) begin",
              "      @(negedge clk);",
              "      check_known(cycle);",
              "    end", "",
              "    $display(\"%0d data outputs still hold unknown bits\", unknown_data);",
              "    if (errors == 0) $display(\"PASS\");",
              "    else $display(\"FAIL: %0d errors\", errors);",
              "    $finish;",
              "  end", "", "endmodule", ""]
    if not names & GATED.keys():
        print(f"gates.py: {args.unit} has none of the reset-gated outputs")
    Path(args.out).write_text("\n".join(lines))


def files(args):
    """The files of a Verilator list and the lists it names, less the unit's own RTL and checker."""
    dropped = {Path(name) for name in args.drop}
    found = []

    def expand(listing):
        words = Path(listing).read_text().split()
        for index, word in enumerate(words):
            if word == "-f" or (index > 0 and words[index - 1] == "-f"):
                if word != "-f":
                    expand(word)
            elif Path(word) not in dropped:
                found.append(word)

    for listing in args.lists:
        expand(listing)
    Path(args.out).write_text("\n".join(found) + "\n")


def compile_model(args):
    """Builds the Verilated testbench one class file at a time at -O0.

    Verilator groups the class files into one file per build job, and with a netlist inside, one
    such group took close to 6 GB in the compiler. Compiled one by one they stay under 0.5 GB.
    """
    mdir = Path(args.out)
    prefix = "Vqh_tb_top"
    overrides = []
    for speed, variable in (("", "VM_CLASSES_FAST"), ("_Slow", "VM_CLASSES_SLOW")):
        groups = sorted(mdir.glob(f"{prefix}_vm_classes{speed}_[0-9]*.cpp"))
        members = [include for group in groups
                   for include in re.findall(r'^#include "(.+)\.cpp"', group.read_text(), re.M)]
        if members:
            overrides.append(f"{variable}={' '.join(members)}")
    speed_flags = ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0",
                   "VM_USER_CFLAGS=-O0 -DVL_TIME_CONTEXT"]
    command = ["make", "-f", f"{prefix}.mk", f"-j{args.jobs}"] + speed_flags + overrides
    return subprocess.run(command, cwd=mdir, check=False).returncode


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kind", choices=["wrapper", "reset_tb", "files", "compile"])
    parser.add_argument("--unit", help="module name, for example qh_host")
    parser.add_argument("--netlist", help="netlist with the module renamed _gates")
    parser.add_argument("--rtl", help="RTL source of the unit, for the wrapper")
    parser.add_argument("--drop", nargs="*", default=[], help="files left out of the list")
    parser.add_argument("--out", required=True, help="output file, or the Verilator folder")
    parser.add_argument("--jobs", default="2", help="compile jobs")
    parser.add_argument("lists", nargs="*", help="Verilator file lists")
    args = parser.parse_intermixed_args()
    kinds = {"wrapper": wrapper, "reset_tb": reset_tb, "files": files, "compile": compile_model}
    return kinds[args.kind](args) or 0


if __name__ == "__main__":
    sys.exit(main())
