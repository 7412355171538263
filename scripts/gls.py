#!/usr/bin/env python3
# usage: scripts/gls.py <module> <testbench name> [pnr work folder]

import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent


def fail(message):
    sys.exit(f"gls: {message}")


def run(command, log, cwd=None):
    with open(log, "w") as out:
        result = subprocess.run(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        fail(f"{command[0]} failed with code {result.returncode}, see {log}")


def netlist_ports(netlist, module):
    text = netlist.read_text()
    start = text.find(f"module {module}(")
    if start < 0:
        start = text.find(f"module {module} (")
    if start < 0:
        fail(f"no module {module} in {netlist}")
    body = text[start : text.index("endmodule", start)]
    ports = []
    for direction, msb, lsb, names in re.findall(
        r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s*)?([^;]+);", body, re.M
    ):
        width = int(msb) - int(lsb) + 1 if msb else 1
        for name in names.split(","):
            ports.append((direction, name.strip(), width))
    if not ports:
        fail(f"no ports parsed for {module}")
    return ports


def probe_source(module, ports):
    lines = ["module rkb_gls_probe ("]
    lines.append(",\n".join(f"    input logic [{w - 1}:0] {n}" for _, n, w in ports))
    lines.append(");")
    lines.append("  int fd;")
    lines.append('  initial fd = $fopen($sformatf("vectors.%m.txt"), "w");')
    recorded = [n for _, n, _ in ports if n != "clk_i"]
    formats = " ".join("%h" for _ in recorded)
    lines.append(f'  always @(posedge clk_i) $fwrite(fd, "{formats}\\n", {", ".join(recorded)});')
    lines.append("  final $fclose(fd);")
    lines.append("endmodule")
    lines.append("")
    connections = ", ".join(f".{n}({n})" for _, n, _ in ports)
    lines.append(f"bind {module} rkb_gls_probe u_gls_probe ({connections});")
    return "\n".join(lines) + "\n"


REPLAY = """`timescale 1ns / 1ps
module rkb_gls_replay;
  reg clk_i = 1'b0;
{declarations}
  integer fd, status, edges, release_edge, compared, mismatches;
  reg reset_seen, armed;
  reg [8*256-1:0] file_name;

  {module} dut (
{connections}
  );

  initial begin
    edges = 0;
    release_edge = -1;
    compared = 0;
    mismatches = 0;
    reset_seen = 0;
    armed = 0;
    if (!$value$plusargs("vectors=%s", file_name)) $fatal(1, "no +vectors given");
    fd = $fopen(file_name, "r");
    if (fd == 0) $fatal(1, "cannot open %0s", file_name);
    while (!$feof(fd)) begin
      status = $fscanf(fd, "{formats}\\n", {targets});
      if (status != {count}) $fatal(1, "edge %0d: unparsed line", edges);
      #4;
      if (armed) begin
        compared = compared + 1;
{compares}
      end
      if (rst_ni === 1'b0) reset_seen = 1;
      if (reset_seen && rst_ni === 1'b1 && !armed) begin
        armed = 1;
        release_edge = edges;
      end
      clk_i = 1'b1;
      #5 clk_i = 1'b0;
      #1 edges = edges + 1;
      if (edges % 1000 == 0) begin
        $display("edge %0d, %0d mismatches", edges, mismatches);
        $fflush;
      end
    end
{summaries}
    $display("edges %0d, compared %0d, mismatches %0d", edges, compared, mismatches);
    if (compared == 0) $fatal(1, "no edge compared");
    if (mismatches != 0) $fatal(1, "%0d mismatches", mismatches);
    $display("GLS PASSED");
    $finish;
  end
endmodule
"""

# An output is compared from the first edge after reset on which it is fully
# known. The edges before that, where it is still X, are reported.
COMPARE = """        if (!{name}_known && ^{name} !== 1'bx) {name}_known = 1;
        if (!{name}_known) begin
          {name}_x_edges = {name}_x_edges + 1;
        end else if ({name} !== {name}_expected) begin
          mismatches = mismatches + 1;
          if (mismatches <= 10) $display("edge %0d: {name} %h, RTL %h", edges, {name}, {name}_expected);
        end"""

SUMMARY = """    $display("{name}: X on %0d edges after reset release", {name}_x_edges);
    if (!{name}_known) $fatal(1, "{name} never known");"""


def replay_source(module, ports):
    recorded = [(d, n, w) for d, n, w in ports if n != "clk_i"]
    outputs = [n for d, n, _ in recorded if d == "output"]
    declarations = []
    for direction, name, width in recorded:
        if direction == "input":
            declarations.append(f"  reg [{width - 1}:0] {name};")
        else:
            declarations.append(f"  wire [{width - 1}:0] {name};")
            declarations.append(f"  reg [{width - 1}:0] {name}_expected;")
            declarations.append(f"  reg {name}_known = 0;")
            declarations.append(f"  integer {name}_x_edges = 0;")
    return REPLAY.format(
        declarations="\n".join(declarations),
        module=module,
        connections=",\n".join(f"      .{n}({n})" for _, n, _ in ports),
        formats=" ".join("%h" for _ in recorded),
        targets=", ".join(n if d == "input" else f"{n}_expected" for d, n, _ in recorded),
        count=len(recorded),
        compares="\n".join(COMPARE.format(name=n) for n in outputs),
        summaries="\n".join(SUMMARY.format(name=n) for n in outputs),
    )


def main():
    if len(sys.argv) not in (3, 4):
        fail("usage: scripts/gls.py <module> <testbench name> [pnr work folder]")
    module, test = sys.argv[1], sys.argv[2]
    flow_home = os.environ.get("FLOW_HOME") or fail("FLOW_HOME is not set")
    platform = Path(flow_home) / "platforms" / "asap7" / "verilog"

    pnr = Path(sys.argv[3]).resolve() if len(sys.argv) == 4 else ROOT / "build" / "pnr" / module
    netlist = pnr / "results" / "asap7" / module / "base" / "6_final.v"
    if not netlist.is_file():
        fail(f"no routed netlist {netlist}")
    summary = (pnr / "summary.txt").read_text() if (pnr / "summary.txt").is_file() else ""
    match = re.search(r"^revision (\S+)$", summary, re.M)
    if not match:
        fail(f"no revision of a routed {module} in {pnr / 'summary.txt'}")
    revision = match.group(1)

    work = ROOT / "build" / "gls" / module
    source = work / f"source-{revision}"
    if not (source / "rtl").is_dir():
        source.mkdir(parents=True, exist_ok=True)
        archive = subprocess.run(
            ["git", "-C", str(ROOT), "archive", revision, "rtl", "dv"], capture_output=True, check=True
        )
        subprocess.run(["tar", "-x", "-C", str(source)], input=archive.stdout, check=True)

    testbenches = sorted(source.glob(f"dv/**/tb_{test}.sv"))
    if len(testbenches) != 1:
        fail(f"{len(testbenches)} files named tb_{test}.sv")
    testbench = testbenches[0].relative_to(source)
    arguments = []
    args_file = testbenches[0].with_suffix(".args")
    if args_file.is_file():
        arguments = " ".join(
            line for line in args_file.read_text().splitlines() if not line.lstrip().startswith("#")
        ).split()

    ports = netlist_ports(netlist, module)
    (work / "probe.sv").write_text(probe_source(module, ports))
    (work / "replay.v").write_text(replay_source(module, ports))

    # RTL run with the probe
    build = work / "verilator"
    run(
        ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
         "--x-assign", "unique", "--x-initial", "unique", "-O2",
         "--output-split", "4000", "--output-split-cfuncs", "4000", "-CFLAGS", "-O1",
         "-j", os.environ.get("BUILD_JOBS", "2"),
         "-f", "rtl/rkb.f", "-f", "dv/dv.f", str(testbench), str(work / "probe.sv"),
         "--top-module", f"tb_{test}", f"+incdir+{testbench.parent}", "+incdir+dv/common",
         "-Mdir", str(build)],
        work / "verilator.log", cwd=source,
    )
    rtl_log = work / "rtl.log"
    run([str(build / f"Vtb_{test}"), "+verilator+rand+reset+2", "+verilator+seed+1", *arguments],
        rtl_log, cwd=work)
    if "TEST PASSED" not in rtl_log.read_text():
        fail(f"RTL run did not pass, see {rtl_log}")

    # gate-level replay from X
    cells = sorted((platform / "stdcell").glob("*RVT*.v")) + [platform / "stdcell" / "empty.v"]
    run(["iverilog", "-g2012", "-o", str(work / "replay.vvp"), str(work / "replay.v"),
         str(netlist), *map(str, cells), str(ROOT / "syn" / "fakeram7_models.v")],
        work / "iverilog.log")
    # every instance of the unit in the test is replayed
    traces = sorted(work.glob("vectors.*.txt"))
    if not traces:
        fail("the RTL run recorded no vectors")
    for trace in traces:
        instance = trace.name[len("vectors."):-len(".u_gls_probe.txt")]
        gate_log = work / f"gate.{instance}.log"
        run(["vvp", "-n", str(work / "replay.vvp"), f"+vectors={trace.name}"], gate_log, cwd=work)
        text = gate_log.read_text()
        if "GLS PASSED" not in text:
            fail(f"gate-level run of {instance} did not pass, see {gate_log}")
        summary_lines = [line for line in text.splitlines() if " edges after reset" in line or line.startswith("edges ")]
        print(f"gls {module} at {revision}, {instance}: " + "; ".join(summary_lines))


if __name__ == "__main__":
    main()
