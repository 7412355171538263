#!/usr/bin/env python3
# usage: scripts/gls.py <module> <top-level test>[.<variant>] [--pnr FOLDER] [--netlist FILE]
#        [--instances NAME,NAME,...] [--jobs N] [--fast-flops] [--source REVISION]

import argparse
import concurrent.futures
import functools
import hashlib
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PROBE = ROOT / "dv" / "gls" / "rkb_gls_probe.sv"
FLOP_MODELS = ROOT / "dv" / "gls" / "rkb_gls_asap7_seq.v"
SEQUENTIAL = re.compile(r"^(ASYNC_DFF|DFF|SDF|DHL|DLL)")


def fail(message):
    sys.exit(f"gls: {message}")


def run(command, log, cwd=None):
    with open(log, "w") as out:
        result = subprocess.run(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        fail(f"{Path(command[0]).name} failed with code {result.returncode}, see {log}")


@functools.lru_cache(maxsize=None)
def read_netlist(netlist):
    return netlist.read_text()


@functools.lru_cache(maxsize=None)
def netlist_modules(netlist):
    return frozenset(re.findall(r"^module\s+(\w+)\s*\(", read_netlist(netlist), re.M))


@functools.lru_cache(maxsize=None)
def module_text(netlist, module):
    text = read_netlist(netlist)
    match = re.search(rf"^module\s+{re.escape(module)}\s*\(", text, re.M)
    if not match:
        fail(f"no module {module} in {netlist}")
    return text[match.start() : text.index("endmodule", match.start())]


def netlist_ports(body, module):
    ports = []
    for direction, msb, lsb, names in re.findall(
        r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s*)?([^;]+);", body, re.M
    ):
        width = int(msb) - int(lsb) + 1 if msb else 1
        for name in names.split(","):
            ports.append((direction, name.strip(), width))
    if not ports:
        fail(f"no ports parsed for {module}")
    names = [name for _, name, _ in ports]
    for needed in ("clk_i", "rst_ni"):
        if needed not in names:
            fail(f"{module} has no port {needed}")
    return ports


# a second clock input, such as afe_clk_i, or None
def second_clock(ports, module):
    clocks = [name for direction, name, width in ports
              if direction == "input" and name != "clk_i" and name.endswith("clk_i")]
    if len(clocks) > 1:
        fail(f"{module} has more than two clocks: clk_i, {', '.join(clocks)}")
    if clocks and next(w for _, n, w in ports if n == clocks[0]) != 1:
        fail(f"clock {clocks[0]} of {module} is not one bit")
    return clocks[0] if clocks else None


def cell_outputs(cell_files):
    outputs = {}
    for cell_file in cell_files:
        for name, body in re.findall(r"^module\s+(\w+)\s*\((.*?)^endmodule", cell_file.read_text(), re.S | re.M):
            match = re.search(r"^\s*output\s+(\w+)\s*;", body, re.M)
            if match:
                outputs[name] = match.group(1)
    return outputs


# flops and latches of the netlist, each with its output pin, also inside the instances of
# blocks that the netlist defines (the parts of a composed design)
def netlist_flops(netlist, body, outputs):
    modules = netlist_modules(netlist)
    flops = []
    for cell, name in re.findall(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\(", body, re.M):
        if SEQUENTIAL.match(cell) and cell in outputs:
            flops.append((name, outputs[cell]))
        elif cell in modules:
            for inner, pin in netlist_flops(netlist, module_text(netlist, cell), outputs):
                flops.append((f"{name} .{inner}", pin))
    return flops


# a streaming concatenation, because a port that is an unpacked array in the RTL cannot be
# concatenated, and it puts element 0 first, as the netlist's flattened port does
def bind_source(module, ports, clock2):
    recorded = [name for _, name, _ in ports if name not in ("clk_i", clock2)]
    width = sum(w for _, name, w in ports if name not in ("clk_i", clock2))
    sample = ",\n      ".join(recorded)
    second = clock2 or "1'b0"
    return (
        f"bind {module} rkb_gls_probe #(\n  .Width({width}),\n  .SecondClock(1'b{1 if clock2 else 0})\n"
        f") u_gls_probe (\n  .clk_i   (clk_i),\n  .clk2_i  ({second}),\n"
        f"  .sample_i({{>>{{\n      {sample}\n  }}}})\n);\n"
    )


REPLAY = """`timescale 1ns / 1ps
module rkb_gls_replay;
  reg clk_i = 1'b0;
  reg [1:0] rise = 2'b01;
  reg [{width}-1:0] sample;
{declarations}
  integer fd, status, edges, repeats, release_edge, compared, mismatches, x_flops, x_flops_release;
  integer x_file = 0;
  reg reset_seen, armed;
  reg [8*512-1:0] file_name;

  {module} dut (
{connections}
  );

  task report_flops(input show);
    begin
      x_flops = 0;
{flop_checks}
    end
  endtask

  initial begin
    edges = 0;
    release_edge = -1;
    x_flops_release = 0;
    compared = 0;
    mismatches = 0;
    reset_seen = 0;
    armed = 0;
    if (!$value$plusargs("vectors=%s", file_name)) $fatal(1, "no +vectors given");
    fd = $fopen(file_name, "r");
    if (fd == 0) $fatal(1, "cannot open %0s", file_name);
    status = $fscanf(fd, "%d %h\\n", repeats, sample);
    while (status == 2) begin
      {unpack} = sample;
      repeat (repeats) begin
        #4;
        if (rise[0]) begin
          if (armed) begin
            compared = compared + 1;
{compares}
          end
          if (rst_ni === 1'b0) reset_seen = 1;
          if (reset_seen && rst_ni === 1'b1 && !armed) begin
            armed = 1;
            release_edge = edges;
            report_flops(0);
            x_flops_release = x_flops;
            compared = compared + 1;
{compares}
          end
        end
        clk_i = rise[0];
{clock2_rise}
        #5 clk_i = 1'b0;
{clock2_fall}
        #1 if (rise[0]) begin
          edges = edges + 1;
          if (edges % 10000 == 0) begin
            $display("edge %0d, %0d mismatches", edges, mismatches);
            $fflush;
          end
        end
      end
      status = $fscanf(fd, "%d %h\\n", repeats, sample);
    end
    if (!$feof(fd)) $fatal(1, "edge %0d: unparsed line", edges);
{summaries}
    if ($value$plusargs("xflops=%s", file_name)) x_file = $fopen(file_name, "w");
    report_flops(1);
    if (x_file != 0) $fclose(x_file);
    $display("release edge %0d, edges %0d, compared %0d, mismatches %0d, X flops %0d at release and %0d at the end of {flop_count}",
             release_edge, edges, compared, mismatches, x_flops_release, x_flops);
    if (compared == 0) $fatal(1, "no edge compared");
    if (mismatches != 0) $fatal(1, "%0d mismatches", mismatches);
    $display("GLS PASSED");
    $finish;
  end
endmodule
"""

# an X bit is a mismatch, because the RTL value is always 0 or 1
# besides the first mismatches, every edge on which an output starts or stops to differ,
# so that a replay stopped early shows where it stood
COMPARE = """            if (^{name} === 1'bx) {name}_x_edges = {name}_x_edges + 1;
            if ({name} !== {name}_expected) begin
              mismatches = mismatches + 1;
              {name}_mismatch_edges = {name}_mismatch_edges + 1;
              if (mismatches <= 20) $display("edge %0d: {name} %h, RTL %h", edges, {name}, {name}_expected);
              if (!{name}_differs && {name}_changes < 100) begin
                $display("edge %0d: {name} differs from here", edges);
                {name}_changes = {name}_changes + 1;
              end
              {name}_differs = 1'b1;
            end else if ({name}_differs) begin
              if ({name}_changes < 100) begin
                $display("edge %0d: {name} equal from here", edges);
                {name}_changes = {name}_changes + 1;
              end
              {name}_differs = 1'b0;
            end"""

SUMMARY = """    $display("{name}: X on %0d edges, different on %0d edges after reset release",
             {name}_x_edges, {name}_mismatch_edges);"""

FLOP_CHECK = """      if (dut.{name} .{pin} === 1'bx) begin
        x_flops = x_flops + 1;
        if (show && x_flops <= 200) $display("X flop: %0s", "{label}");
        if (show && x_file != 0) $fdisplay(x_file, "%0s", "{label}");
      end"""


def replay_source(module, ports, flops, clock2):
    recorded = [(d, n, w) for d, n, w in ports if n not in ("clk_i", clock2)]
    outputs = [n for d, n, _ in recorded if d == "output"]
    declarations = []
    for direction, name, width in recorded:
        if direction == "input":
            declarations.append(f"  reg [{width - 1}:0] {name};")
        else:
            declarations.append(f"  wire [{width - 1}:0] {name};")
            declarations.append(f"  reg [{width - 1}:0] {name}_expected;")
            declarations.append(f"  integer {name}_x_edges = 0;")
            declarations.append(f"  integer {name}_mismatch_edges = 0;")
            declarations.append(f"  integer {name}_changes = 0;")
            declarations.append(f"  reg {name}_differs = 1'b0;")
    unpack = ", ".join(n if d == "input" else f"{n}_expected" for d, n, _ in recorded)
    if clock2:
        declarations.append(f"  reg {clock2} = 1'b0;")
        unpack = "rise, " + unpack
    checks = []
    for name, pin in flops:
        label = name.lstrip("\\").replace("\\", "\\\\").replace('"', '\\"')
        checks.append(FLOP_CHECK.format(name=name, pin=pin, label=label))
    return REPLAY.format(
        width=sum(w for _, _, w in recorded) + (2 if clock2 else 0),
        clock2_rise=f"        {clock2} = rise[1];" if clock2 else "",
        clock2_fall=f"        {clock2} = 1'b0;" if clock2 else "",
        declarations="\n".join(declarations),
        module=module,
        connections=",\n".join(f"      .{n}({n})" for _, n, _ in ports),
        unpack="{" + unpack + "}",
        compares="\n".join(COMPARE.format(name=n) for n in outputs),
        summaries="\n".join(SUMMARY.format(name=n) for n in outputs),
        flop_checks="\n".join(checks) or "      x_flops = 0;",
        flop_count=len(flops),
    )


# the platform's cells, or with fast_flops the flops that have a behavioural model taken
# out of the sequential file
def replay_cells(cell_folder, folder, fast_flops):
    cells = sorted(cell_folder.glob("*RVT*.v")) + [cell_folder / "empty.v"]
    if not fast_flops:
        return cells
    modelled = set(re.findall(r"^module\s+(\w+_ASAP7_75t_R)\b", FLOP_MODELS.read_text(), re.M))
    chosen = [FLOP_MODELS]
    for cell_file in cells:
        if "_SEQ_" not in cell_file.name:
            chosen.append(cell_file)
            continue
        text = cell_file.read_text()
        kept = re.sub(r"^module\s+(\w+)\b.*?^endmodule\n?",
                      lambda m: "" if m.group(1) in modelled else m.group(0), text, flags=re.S | re.M)
        filtered = folder / cell_file.name
        filtered.write_text(kept)
        chosen.append(filtered)
    return chosen


def netlist_revision(netlist, pnr):
    if pnr is not None:
        summary = pnr / "summary.txt"
    else:
        # the work folder of make synth or make pnr holds results/asap7/<module>/base/<netlist>
        candidates = [folder / "summary.txt" for folder in netlist.parents[:5]]
        summary = next((c for c in candidates if c.is_file()), candidates[0])
    if not summary.is_file():
        fail(f"no {summary} with the netlist's revision")
    match = re.search(r"^revision (\S+)$", summary.read_text(), re.M)
    if not match:
        fail(f"{summary} has no revision of a clean commit")
    return match.group(1), summary


def export(revision, folder):
    if (folder / "complete").is_file():
        return
    folder.mkdir(parents=True, exist_ok=True)
    archive = subprocess.run(["git", "-C", str(ROOT), "archive", revision, "rtl", "dv"], capture_output=True)
    if archive.returncode != 0:
        fail(f"cannot export revision {revision}: {archive.stderr.decode().strip()}")
    subprocess.run(["tar", "-x", "-C", str(folder)], input=archive.stdout, check=True)
    (folder / "complete").touch()


def find_one(source, pattern):
    found = sorted(source.glob(f"dv/**/{pattern}"))
    if len(found) != 1:
        fail(f"{len(found)} files named {pattern} at the netlist's revision")
    return found[0]


def plusargs(source, test, base):
    args_file = None
    if test != base:
        args_file = find_one(source, f"tb_{test}.args")
    else:
        found = sorted(source.glob(f"dv/**/tb_{test}.args"))
        args_file = found[0] if len(found) == 1 else None
    if args_file is None:
        return []
    lines = [line for line in args_file.read_text().splitlines() if not line.lstrip().startswith("#")]
    return " ".join(lines).split()


def build_testbench(source, base, bind, build):
    stamp = build / "complete"
    key = hashlib.sha256((bind + PROBE.read_text()).encode()).hexdigest()
    if stamp.is_file() and stamp.read_text() == key and (build / f"Vtb_{base}").is_file():
        print(f"gls: reusing the build of tb_{base} in {build}")
        return
    build.mkdir(parents=True, exist_ok=True)
    stamp.unlink(missing_ok=True)
    (build / "probe.sv").write_text(PROBE.read_text())
    (build / "bind.sv").write_text(bind)
    testbench = find_one(source, f"tb_{base}.sv").relative_to(source)
    print(f"gls: building tb_{base} with the probe, log in {build / 'build.log'}")
    run(
        ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal",
         "--x-assign", "unique", "--x-initial", "unique", "-O2",
         "--output-split", "4000", "--output-split-cfuncs", "4000", "--output-groups", "8",
         "-f", "rtl/rkb.f", "-f", "dv/dv.f", str(testbench),
         str(build / "probe.sv"), str(build / "bind.sv"),
         "--top-module", f"tb_{base}", f"+incdir+{testbench.parent}", "+incdir+dv/common",
         "-Mdir", str(build)],
        build / "verilate.log", cwd=source,
    )
    # a port of another width would be padded or cut without an error
    widths = [line for line in (build / "verilate.log").read_text().splitlines()
              if "WIDTH" in line and ("bind.sv" in line or "probe.sv" in line)]
    if widths:
        fail(f"the probe does not match the netlist ports: {widths[0]}")
    run(["make", "--no-print-directory", "-j", os.environ.get("BUILD_JOBS", "2"), "-C", str(build),
         "-f", f"Vtb_{base}.mk", "OPT_FAST=-O1", "OPT_GLOBAL=-O1", "OPT_SLOW=-O0"],
        build / "build.log")
    stamp.write_text(key)


# inputs that keep one value from reset release to the end of the recording, each with the
# number of its bits that change, to show how much of a unit the test drives
def quiet_inputs(trace, ports, clock2):
    recorded = [(d, n, w) for d, n, w in ports if n not in ("clk_i", clock2)]
    fields = {}
    low = sum(w for _, _, w in recorded)
    for direction, name, width in recorded:
        low -= width
        fields[name] = (direction, low, width)
    reset = 1 << fields["rst_ni"][1]
    first, changed, reset_seen = None, 0, False
    with open(trace) as vectors:
        for line in vectors:
            word = int(line.split()[1], 16)
            reset_seen = reset_seen or not word & reset
            if first is None and reset_seen and word & reset:
                first = word
            elif first is not None:
                changed |= word ^ first
    if first is None:
        fail(f"{trace.name} has no reset release")
    quiet, partial = [], []
    for name, (direction, low, width) in fields.items():
        if direction != "input" or name == "rst_ni":
            continue
        bits = bin((changed >> low) & ((1 << width) - 1)).count("1")
        if bits == 0:
            quiet.append(name)
        elif bits < width:
            partial.append(f"{name} {bits} of {width}")
    return quiet, partial


def replay(replay_binary, trace, work):
    instance = trace.name[len("vectors."):].split(".u_gls_probe")[0]
    log = work / f"gate.{instance}.log"
    x_list = work / f"xflops.{instance}.txt"
    x_list.unlink(missing_ok=True)
    with open(log, "w") as out:
        result = subprocess.run(["vvp", "-n", str(replay_binary), f"+vectors={trace}", f"+xflops={x_list.name}"],
                                cwd=work, stdout=out, stderr=subprocess.STDOUT)
    # every flop at X at the end, counted by register
    if x_list.is_file():
        registers = {}
        for name in x_list.read_text().split("\n"):
            if name:
                register = re.sub(r"(\[\d+\])*(\$\S*)?$", "", name)
                registers[register] = registers.get(register, 0) + 1
        with open(log, "a") as out:
            for register, count in sorted(registers.items(), key=lambda item: -item[1]):
                out.write(f"X flops at the end in {register}: {count}\n")
    text = log.read_text()
    passed = result.returncode == 0 and "GLS PASSED" in text
    x_outputs = [line for line in text.splitlines() if line.endswith(" edges after reset release")
                 and not line.endswith("X on 0 edges, different on 0 edges after reset release")
                 or line.startswith("X flops at the end in ")]
    figures = next((line for line in text.splitlines() if line.startswith("release edge")),
                   "no summary line")
    return instance, passed, figures, x_outputs, log


def main():
    parser = argparse.ArgumentParser(prog="scripts/gls.py")
    parser.add_argument("module")
    parser.add_argument("test")
    parser.add_argument("--pnr", type=Path)
    parser.add_argument("--netlist", type=Path)
    parser.add_argument("--instances", default="")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--fast-flops", action="store_true")
    parser.add_argument("--source")
    options = parser.parse_args()
    module, test = options.module, options.test
    base = test.split(".")[0]
    if not base.startswith("top_"):
        fail(f"{test} is not a top-level test")
    flow_home = os.environ.get("FLOW_HOME") or fail("FLOW_HOME is not set")
    cell_folder = Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
    cells = sorted(cell_folder.glob("*RVT*.v")) + [cell_folder / "empty.v"]

    # netlist and its revision
    if options.netlist is not None:
        if options.pnr is not None:
            fail("give either a layout folder or a netlist, not both")
        netlist = options.netlist.resolve()
        kind = "routed" if netlist.name == "6_final.v" else "synthesized"
        revision, summary = netlist_revision(netlist, None)
    else:
        pnr = (options.pnr or ROOT / "build" / "pnr" / module).resolve()
        netlist = pnr / "results" / "asap7" / module / "base" / "6_final.v"
        kind = "routed"
        revision, summary = netlist_revision(netlist, pnr)
    if not netlist.is_file():
        fail(f"no netlist {netlist}")
    print(f"gls: {kind} netlist of {module} at {revision}: {netlist}")

    body = module_text(netlist, module)
    ports = netlist_ports(body, module)
    clock2 = second_clock(ports, module)
    flops = netlist_flops(netlist, body, cell_outputs(cells))

    # A later revision may record the ports, where the unit's RTL has not changed since the
    # netlist's. The replay compares the netlist with that RTL, so a change shows as a mismatch.
    source_revision = revision
    if options.source:
        found = subprocess.run(["git", "-C", str(ROOT), "rev-parse", "--short", f"{options.source}^{{commit}}"],
                               capture_output=True, text=True)
        if found.returncode != 0:
            fail(f"unknown revision {options.source}")
        source_revision = found.stdout.strip()
        changed = subprocess.run(["git", "-C", str(ROOT), "diff", "--stat", revision, source_revision, "--", "rtl"],
                                 capture_output=True, text=True, check=True).stdout
        print(f"gls: ports recorded at {source_revision}, RTL changed since {revision}:\n{changed or '  none'}")

    # RTL run of the top-level test with the probe in every instance of the unit
    work = ROOT / "build" / "gls"
    source = work / f"source-{source_revision}"
    export(source_revision, source)
    build_testbench(source, base, bind_source(module, ports, clock2), work / module / f"tb_{base}-{source_revision}")

    run_folder = work / module / f"{test}-{revision}-{source_revision}"
    run_folder.mkdir(parents=True, exist_ok=True)
    rtl_log = run_folder / "rtl.log"
    build = work / module / f"tb_{base}-{source_revision}"
    binary = build / f"Vtb_{base}"
    command = [str(binary), "+verilator+rand+reset+2", "+verilator+seed+1", *plusargs(source, test, base),
               f"+gls_dir={run_folder}", *([f"+gls_instances={options.instances}"] if options.instances else [])]
    stamp = run_folder / "complete"
    key = (build / "complete").read_text() + " ".join(command)
    if stamp.is_file() and stamp.read_text() == key:
        print(f"gls: reusing the vectors of {test} in {run_folder}")
    else:
        stamp.unlink(missing_ok=True)
        for old in run_folder.glob("vectors.*.txt"):
            old.unlink()
        print(f"gls: running {test} on the RTL, log in {rtl_log}")
        run(command, rtl_log, cwd=source)
        if "TEST PASSED" not in rtl_log.read_text():
            fail(f"RTL run of {test} did not pass, see {rtl_log}")
        stamp.write_text(key)
    traces = sorted(run_folder.glob("vectors.*.txt"))
    if not traces:
        fail(f"{test} recorded no instance of {module}")
    for trace in traces:
        quiet, partial = quiet_inputs(trace, ports, clock2)
        instance = trace.name[len("vectors."):].split(".u_gls_probe")[0]
        print(f"gls: {instance} inputs constant after reset release: {', '.join(quiet) or 'none'}")
        print(f"gls: {instance} inputs with constant bits: {', '.join(partial) or 'none'}")

    # gate-level replay from X
    replay_folder = run_folder / (kind + ("-fast-flops" if options.fast_flops else ""))
    replay_folder.mkdir(exist_ok=True)
    (replay_folder / "netlist.txt").write_text(f"{netlist}\nrevision {revision}\nports recorded at {source_revision}\n")
    (replay_folder / "replay.v").write_text(replay_source(module, ports, flops, clock2))
    models = replay_cells(cell_folder, replay_folder, options.fast_flops)
    run(["iverilog", "-g2012", "-o", str(replay_folder / "replay.vvp"), str(replay_folder / "replay.v"),
         str(netlist), *map(str, models), str(ROOT / "syn" / "fakeram7_models.v")],
        replay_folder / "iverilog.log")
    jobs = options.jobs
    print(f"gls: replaying {len(traces)} instances, {jobs} at a time")
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        results = pool.map(lambda trace: replay(replay_folder / "replay.vvp", trace, replay_folder), traces)
        for instance, passed, figures, x_outputs, log in results:
            print(f"gls {module} {kind} {revision} (RTL {source_revision}) {test} {instance}: {'passed' if passed else 'FAILED'}, {figures}")
            for line in x_outputs:
                print(f"  {line}")
            if not passed:
                failed += 1
                print(f"  see {log}")
    if failed:
        fail(f"{failed} of {len(traces)} instances failed on the {kind} netlist")
    print(f"gls: {len(traces)} instances of {module} passed {test} on the {kind} netlist at {revision}")


if __name__ == "__main__":
    main()
