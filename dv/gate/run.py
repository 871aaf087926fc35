#!/usr/bin/env python3
"""Juterbog-BF gate-level tests: unit netlists against their RTL in Icarus."""

import argparse
import json
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
GATE = ROOT / "dv" / "gate"

# Benches and the units each one compares, with the parameters of the netlist
BENCHES = {
    "regs_seq": ["jbf_regs", "jbf_seq"],
    "out": ["jbf_out"],
    "afe": ["jbf_afe"],
}

# Units of a bench that run as RTL alone, to drive the unit under test faster
RTL_ONLY = {"seq": ["jbf_regs"]}
BENCH_TOPS = {"seq": "regs_seq"}
BENCHES["seq"] = ["jbf_regs", "jbf_seq"]
PARAMETERS = {"jbf_afe": ["Lanes=2", "Channels=16"]}


def run(command, log):
    """Run one tool, keep its output in log and fail on an error."""
    with open(log, "w") as output:
        result = subprocess.run(command, stdout=output, stderr=subprocess.STDOUT, cwd=ROOT)
    if result.returncode != 0:
        tail = log.read_text(errors="replace").splitlines()[-15:]
        print("\n".join(tail))
        raise SystemExit(f"error: {command[0]} failed, see {log}")


def sources(file_list):
    """Return the synthesizable sources of a file list."""
    names = [re.sub(r"//.*", "", line).strip() for line in file_list.read_text().splitlines()]
    return [name for name in names if name and not name.endswith("_checker.sv")]


def register_header(header, output):
    """Turn the software register header into Verilog defines."""
    lines = []
    for line in header.read_text().splitlines():
        match = re.match(r"#define (JBF_\w+)(\(\w+\))?\s+(.+)$", line)
        if not match or match.group(3).endswith("\\"):
            continue
        value = re.sub(r"\(uint32_t\)", "", match.group(3))
        value = re.sub(r"0x([0-9A-Fa-f]+)u", r"32'h\1", value)
        value = re.sub(r"\b(\d+)u\b", r"\1", value)
        if "JBF_FIELD" in value or "JBF_" in value.replace(match.group(1), ""):
            continue
        lines.append(f"`define {match.group(1)}{match.group(2) or ''} {value}")
    output.write_text("\n".join(lines) + "\n")


def rtl_model(unit, work, rtl_files):
    """Elaborate the RTL of one unit to flat Verilog and describe its ports."""
    params = " ".join(f"-G {p}" for p in PARAMETERS.get(unit, []))
    script = (f"read_slang -D SYNTHESIS --top {unit} {params} {' '.join(rtl_files)}; "
              f"hierarchy -check -top {unit}; proc; flatten; opt_clean; bwmuxmap; demuxmap; "
              f"rename {unit} rtl_{unit}; "
              f"write_verilog -noattr {work}/rtl_{unit}.v; write_json {work}/rtl_{unit}.json")
    run(["yosys", "-q", "-p", script], work / f"rtl_{unit}.log")
    design = json.loads((work / f"rtl_{unit}.json").read_text())
    ports = design["modules"][f"rtl_{unit}"]["ports"]
    return [(name, port["direction"], len(port["bits"])) for name, port in ports.items()]


def gate_model(unit, netlist, work, libraries):
    """Flatten the netlist of one unit under its own name."""
    reads = " ".join(f"read_liberty -lib {library};" for library in libraries)
    script = (f"{reads} read_verilog {netlist}; hierarchy -check -top {unit}; flatten; "
              f"rename {unit} gate_{unit}; write_verilog -noattr {work}/gate_{unit}.v")
    run(["yosys", "-q", "-p", script], work / f"gate_{unit}.log")


def wrapper(unit, ports, gate=True):
    """Write a module that drives both models and compares their outputs.

    An output bit is wrong when the RTL drives it to 0 or 1 and the netlist
    does not. A bit the RTL leaves unknown is not compared, because synthesis
    may tie it off. Any unknown bit on a netlist output is reported apart.
    """
    inputs = [(name, width) for name, direction, width in ports if direction == "input"]
    outputs = [(name, width) for name, direction, width in ports if direction == "output"]
    lines = [f"module cmp_{unit} ("]
    lines += [f"    input  [{width - 1}:0] {name}," for name, width in inputs]
    lines += [f"    output [{width - 1}:0] {name}{',' if index < len(outputs) - 1 else ''}"
              for index, (name, width) in enumerate(outputs)]
    lines.append(");")
    for name, width in outputs:
        lines.append(f"  wire [{width - 1}:0] gate_{name};")
    connections = [f".{name}({name})" for name, _ in inputs]
    lines.append(f"  rtl_{unit} u_rtl ({', '.join(connections + [f'.{n}({n})' for n, _ in outputs])});")
    if gate:
        lines.append(f"  gate_{unit} u_gate "
                     f"({', '.join(connections + [f'.{n}(gate_{n})' for n, _ in outputs])});")
    else:
        lines += [f"  assign gate_{name} = {name};" for name, _ in outputs]
    lines += ["  function automatic wrong;", "    input integer width;",
              "    input [16383:0] rtl;", "    input [16383:0] net;", "    integer index;",
              "    begin", "      wrong = 1'b0;",
              "      for (index = 0; index < width; index = index + 1) begin",
              "        if ((rtl[index] === 1'b0 || rtl[index] === 1'b1) && rtl[index] !== net[index]) begin",
              "          wrong = 1'b1;", "        end", "      end", "    end", "  endfunction"]
    lines += ["  task compare;", "    output mismatch;", "    output unknown;", "    input show;",
              "    begin", "      mismatch = 1'b0;", "      unknown = 1'b0;"]
    if gate:
        for name, width in outputs:
            lines += [f"      if (wrong({width}, {name}, gate_{name}) || (^gate_{name}) === 1'bx) begin",
                      f"        mismatch = mismatch | wrong({width}, {name}, gate_{name});",
                      f"        unknown = unknown | ((^gate_{name}) === 1'bx);",
                      f"        if (show) $display(\"  {unit}.{name}: rtl %h gate %h\", "
                      f"{name}, gate_{name});",
                      "      end"]
    lines += ["    end", "  endtask", "endmodule", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, required=True, help="work folder")
    parser.add_argument("--flow", type=Path, required=True, help="OpenROAD flow folder")
    parser.add_argument("--bench", action="append", help="bench to run (default: all)")
    parser.add_argument("netlists", nargs="+", help="unit=netlist for every unit")
    arguments = parser.parse_args()

    netlists = dict(item.split("=", 1) for item in arguments.netlists)
    benches = arguments.bench or ["seq", "out", "afe", "regs_seq"]
    work = arguments.build.resolve()
    work.mkdir(parents=True, exist_ok=True)
    platform = arguments.flow / "platforms" / "asap7"
    models = sorted((platform / "verilog" / "stdcell").glob("*RVT*.v"))
    models.append(platform / "verilog" / "stdcell" / "empty.v")
    libraries = sorted((platform / "lib" / "NLDM").glob("asap7sc7p5t_*_RVT_TT_nldm_[0-9]*.lib*"))
    libraries.append(platform / "lib" / "NLDM" / "fakeram7_256x32.lib")
    rtl_files = [str(ROOT / name) for name in sources(ROOT / "rtl" / "jbf.f")]
    register_header(ROOT / "sw" / "jbf_regs.h", work / "jbf_regs.svh")

    failures = []
    for bench in benches:
        start = time.time()
        print(f"== gate {bench}: prepare {', '.join(BENCHES[bench])}", flush=True)
        files = []
        widths = []
        for unit in BENCHES[bench]:
            gate = unit not in RTL_ONLY.get(bench, [])
            ports = rtl_model(unit, work, rtl_files)
            if gate:
                if unit not in netlists or not Path(netlists[unit]).exists():
                    raise SystemExit(f"error: no netlist of {unit}")
                gate_model(unit, netlists[unit], work, libraries)
                files.append(work / f"gate_{unit}.v")
            (work / f"cmp_{unit}_{bench}.v").write_text(wrapper(unit, ports, gate))
            widths += [f"`define W_{name} {width}" for name, _, width in ports]
            files += [work / f"rtl_{unit}.v", work / f"cmp_{unit}_{bench}.v"]
        (work / f"widths_{bench}.svh").write_text("\n".join(sorted(set(widths))) + "\n")

        # Compile with the cell models and run
        print(f"== gate {bench}: compile", flush=True)
        binary = work / f"tb_{bench}.vvp"
        run(["iverilog", "-g2012", "-o", str(binary), "-I", str(work),
             "-D", f"WIDTHS=\"widths_{bench}.svh\"", "-D", f"BENCH=\"{bench}\"",
             "-s", f"tb_gate_{BENCH_TOPS.get(bench, bench)}",
             str(ROOT / "rtl" / "jbf_pkg.sv"),
             str(GATE / f"tb_gate_{BENCH_TOPS.get(bench, bench)}.sv"),
             str(GATE / "fakeram7_256x32.v")]
            + [str(model) for model in models] + [str(path) for path in files],
            work / f"compile_{bench}.log")
        print(f"== gate {bench}: simulate", flush=True)
        log = work / f"sim_{bench}.log"
        with open(log, "w") as output:
            subprocess.run(["vvp", "-n", str(binary)], stdout=output, stderr=subprocess.STDOUT,
                           cwd=work)
        text = log.read_text(errors="replace")
        verdicts = re.findall(r"^(PASS|FAIL) .*$", text, re.M)
        last = [line for line in text.splitlines() if line.startswith(("PASS", "FAIL"))]
        if verdicts != ["PASS"]:
            failures.append(bench)
            print("\n".join(text.splitlines()[-20:]))
        print(f"{last[-1] if last else f'FAIL {bench}: no verdict'} ({time.time() - start:.0f} s)",
              flush=True)

    print(f"{len(benches) - len(failures)} passed, {len(failures)} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
