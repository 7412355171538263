#!/usr/bin/env python3
# usage: scripts/gls.py <module> <top-level test>[.<variant>] [--pnr FOLDER] [--netlist FILE] [--edges N]
#        [--instances NAME,NAME,...] [--jobs N] [--fast-flops] [--source REVISION] [--lock FILE]
#        [--record-only], see scripts/gls.py --help

import argparse
import concurrent.futures
import contextlib
import fcntl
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

# Data outputs, compared only on the edges where their flag is high in the RTL run. Every
# other output is control and compared on every edge from reset release.
# Each row is unit, data output, elements, flag terms and the flag's latency in edges, a
# number or an expression of the element k. The output is cut into equal elements, element 0
# at the bottom, and the flag of element k is the AND of its terms, taken that many edges
# before the compared edge. A term is a recorded port, "[k]" for its element k, "@n" for
# bit n counted down from the top of it, and "!" to invert. "^" marks the unit's element of
# a signal of its parent (PARENT_SIGNALS) in place of a port.
# Slot j of each AFE lane reaches frame_o j edges after frame_valid_o. The channel buffer
# has no flag output, so its flags are the inputs that load the output register two edges
# before. A buffer lane reads on read_i (the buffer's tag_i.valid) but has no live or out of
# window bit, so these are taken from the buffer's delay_i. The demodulator lane resets its
# output, which is compared on every edge.
DATA_OUTPUTS = [
    ("rkb_afe_ingress", "frame_o", 128, ["frame_valid_o"], "k % 8"),
    ("rkb_iq_demod", "iq_o", 1, ["iq_valid_o"], 0),
    ("rkb_chan_buffer", "taps_o", 64, ["tag_i@0", "delay_i[k]@0", "!delay_i[k]@1"], 2),
    ("rkb_buffer_lane", "taps_o", 1, ["read_i", "^delay_i@0", "!^delay_i@1"], 2),
    ("rkb_out_dma", "awaddr_o", 1, ["awvalid_o"], 0),
    ("rkb_out_dma", "wdata_o", 1, ["wvalid_o"], 0),
    ("rkb_out_dma", "wlast_o", 1, ["wvalid_o"], 0),
]

# Signals of the parent that a unit's flags need, at most one a unit. Each row is unit,
# parent module, signal and its elements. The probe records element n of the signal below
# the ports, where n is the last index in the unit's instance path, so the unit must be
# instance n of a generate loop over the elements (gen_lane[k].u_lane takes delay_i[k]).
PARENT_SIGNALS = [
    ("rkb_buffer_lane", "rkb_chan_buffer", "delay_i", 64),
]


def fail(message):
    sys.exit(f"gls: {message}")


# a shared lock file held over the Verilator build, so that it waits for other builds on
# the machine
@contextlib.contextmanager
def held(lock):
    if lock is None:
        yield
        return
    with open(lock, "a") as handle:
        print(f"gls: waiting for {lock}")
        fcntl.flock(handle, fcntl.LOCK_EX)
        try:
            yield
        finally:
            fcntl.flock(handle, fcntl.LOCK_UN)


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
    return checked_ports(ports, module)


def checked_ports(ports, module):
    if not ports:
        fail(f"no ports parsed for {module}")
    names = [name for _, name, _ in ports]
    for needed in ("clk_i", "rst_ni"):
        if needed not in names:
            fail(f"{module} has no port {needed}")
    return ports


# The port list of the unit as top, taken from the RTL under source with the frontend and
# defines of synthesis, so that names and flattened widths are those of its netlist. The
# macros are read from their simulation models, as only the unit's own ports are kept.
def rtl_ports(source, module, folder):
    folder.mkdir(parents=True, exist_ok=True)
    rtlil = folder / f"ports.{module}.il"
    rtlil.unlink(missing_ok=True)
    script = (f"read_slang -f rtl/rkb.f {ROOT / 'syn' / 'fakeram7_models.v'} --top {module} -D SYNTHESIS "
              f"--no-proc --ignore-assertions; select {module}/x:*; write_rtlil -selected {rtlil}")
    run(["yosys", "-q", "-p", script], folder / f"ports.{module}.log", cwd=source)
    text = rtlil.read_text() if rtlil.is_file() else ""
    match = re.search(rf"^module \\{re.escape(module)}\n(.*?)^end$", text, re.S | re.M)
    if not match:
        fail(f"no module {module} in {rtlil}")
    numbered = []
    for line in match.group(1).splitlines():
        words = line.split()
        if not words or words[0] == "attribute":
            continue
        found = re.fullmatch(r"wire (?:width (\d+) )?(?:upto )?(?:offset -?\d+ )?(input|output|inout) (\d+) "
                             r"(?:signed )?\\(\S+)", line.strip())
        if not found:
            fail(f"unparsed port line in {rtlil}: {line.strip()}")
        width, direction, number, name = found.groups()
        if direction == "inout":
            fail(f"inout port {name} of {module} cannot be recorded")
        numbered.append((int(number), (direction, name, int(width or 1))))
    return checked_ports([port for _, port in sorted(numbered)], module)


# the parent signal of the unit as (parent module, signal, elements, element width), its
# width taken from the parent's RTL ports, or None
def parent_signal(source, module, folder):
    rows = [row for row in PARENT_SIGNALS if row[0] == module]
    if not rows:
        return None
    if len(rows) > 1:
        fail(f"{module} has more than one parent signal")
    _, parent, name, elements = rows[0]
    widths = {port: width for _, port, width in rtl_ports(source, parent, folder)}
    if name not in widths:
        fail(f"{name} is not a port of {parent}, the parent of {module}")
    if widths[name] % elements:
        fail(f"{name} of {parent} does not split into {elements} elements")
    return parent, name, elements, widths[name] // elements


# the source files of the unit and every module and package below it, listed in a file
# of this process, because two runs on one revision share the folder
def unit_files(source, module, folder):
    listing = folder / f"files.{module}.{os.getpid()}.txt"
    listing.unlink(missing_ok=True)
    run(["slang", "-q", "-f", "rtl/rkb.f", str(ROOT / "syn" / "fakeram7_models.v"), "--top", module,
         "-D", "SYNTHESIS", "--timescale", "1ns/1ps", "--depfile-trim", "--Mall", str(listing)],
        folder / f"files.{module}.{os.getpid()}.log", cwd=source)
    files = []
    if listing.is_file():
        files = [line for line in listing.read_text().splitlines() if line.startswith("rtl/")]
        listing.unlink()
    if not files:
        fail(f"no source files of {module} listed in {listing}")
    return files


def write_ports(path, ports, origin):
    lines = [f"# {origin}"] + [f"{direction} {width} {name}" for direction, name, width in ports]
    path.write_text("\n".join(lines) + "\n")


def read_ports(path, module):
    ports = []
    for line in path.read_text().splitlines():
        if line.startswith("#"):
            continue
        found = re.fullmatch(r"(input|output) ([1-9]\d*) (\w+)", line)
        if not found:
            fail(f"unparsed line in {path}: {line}")
        direction, width, name = found.groups()
        ports.append((direction, name, int(width)))
    return checked_ports(ports, module)


# every difference in name, direction or width between the netlist and the recording,
# the order of the ports aside, because the replay connects them by name
def port_differences(netlist_list, recorded_list):
    netlist = {name: (direction, width) for direction, name, width in netlist_list}
    recorded = {name: (direction, width) for direction, name, width in recorded_list}
    differences = []
    for name in recorded:
        if name not in netlist:
            differences.append(f"{name} is recorded but not a port of the netlist")
    for name, (direction, width) in netlist.items():
        if name not in recorded:
            differences.append(f"{name} is a port of the netlist but not recorded")
            continue
        recorded_direction, recorded_width = recorded[name]
        if direction != recorded_direction:
            differences.append(f"{name} is an {direction} of the netlist but recorded as an {recorded_direction}")
        if width != recorded_width:
            differences.append(f"{name} has {width} bits in the netlist but {recorded_width} in the recording")
    if len(netlist) != len(netlist_list) or len(recorded) != len(recorded_list):
        differences.append("a port name appears twice")
    return differences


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
def bind_source(module, ports, clock2, parent=None):
    recorded = [name for _, name, _ in ports if name not in ("clk_i", clock2)]
    width = sum(w for _, name, w in ports if name not in ("clk_i", clock2))
    sample = ",\n      ".join(recorded)
    second = clock2 or "1'b0"
    if parent is None:
        return (
            f"bind {module} rkb_gls_probe #(\n  .Width({width}),\n  .SecondClock(1'b{1 if clock2 else 0})\n"
            f") u_gls_probe (\n  .clk_i   (clk_i),\n  .clk2_i  ({second}),\n"
            f"  .sample_i({{>>{{\n      {sample}\n  }}}})\n);\n"
        )
    # an upward name, which finds the nearest enclosing instance of the parent module
    parent_module, name, elements, element_width = parent
    return (
        f"bind {module} rkb_gls_probe #(\n  .Width({width}),\n  .SecondClock(1'b{1 if clock2 else 0}),\n"
        f"  .ParentWidth({elements * element_width}),\n  .ParentElements({elements})\n"
        f") u_gls_probe (\n  .clk_i   (clk_i),\n  .clk2_i  ({second}),\n"
        f"  .sample_i({{>>{{\n      {sample}\n  }}}}),\n  .parent_i({parent_module}.{name})\n);\n"
    )


# the recorded fields from the top of a vector word down, the second clock's rise bits
# aside, each as (direction, name, width), with the parent element last under the name
# parent_<signal>
def recorded_fields(ports, clock2, parent=None):
    fields = [(d, n, w) for d, n, w in ports if n not in ("clk_i", clock2)]
    if parent is not None:
        fields.append(("parent", f"parent_{parent[1]}", parent[3]))
    return fields


REPLAY = """`timescale 1ns / 1ps
module rkb_gls_replay;
  reg clk_i = 1'b0;
  reg [1:0] rise = 2'b01;
  reg [{width}-1:0] sample;
{declarations}
  integer fd, status, edges, repeats, release_edge, compared, x_flops, x_flops_release, element, step, limit;
  integer control_mismatches, control_x_edges, data_mismatches, data_x_edges;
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

  task compare;
    begin
      compared = compared + 1;
{compares}
    end
  endtask

  initial begin
    edges = 0;
    release_edge = -1;
    x_flops_release = 0;
    compared = 0;
    control_mismatches = 0;
    control_x_edges = 0;
    data_mismatches = 0;
    data_x_edges = 0;
    reset_seen = 0;
    armed = 0;
{flag_inits}
    if (!$value$plusargs("edges=%d", limit)) limit = 0;
    if (!$value$plusargs("vectors=%s", file_name)) $fatal(1, "no +vectors given");
    fd = $fopen(file_name, "r");
    if (fd == 0) $fatal(1, "cannot open %0s", file_name);
    status = $fscanf(fd, "%d %h\\n", repeats, sample);
    while (status == 2 && (limit == 0 || edges < limit)) begin
      {unpack} = sample;
      while (repeats > 0 && (limit == 0 || edges < limit)) begin
        repeats = repeats - 1;
        #4;
        if (rise[0]) begin
{flag_updates}
          if (armed) compare;
          if (rst_ni === 1'b0) reset_seen = 1;
          if (reset_seen && rst_ni === 1'b1 && !armed) begin
            armed = 1;
            release_edge = edges;
            report_flops(0);
            x_flops_release = x_flops;
            compare;
          end
        end
        clk_i = rise[0];
{clock2_rise}
        #5 clk_i = 1'b0;
{clock2_fall}
        #1 if (rise[0]) begin
          edges = edges + 1;
          if (edges % 10000 == 0) begin
            $display("edge %0d, %0d control and %0d data mismatches", edges, control_mismatches, data_mismatches);
            $fflush;
          end
        end
      end
      if (limit == 0 || edges < limit) status = $fscanf(fd, "%d %h\\n", repeats, sample);
    end
    if ((limit == 0 || edges < limit) && !$feof(fd)) $fatal(1, "edge %0d: unparsed line", edges);
{summaries}
    if ($value$plusargs("xflops=%s", file_name)) x_file = $fopen(file_name, "w");
    report_flops(1);
    if (x_file != 0) $fclose(x_file);
    $display("release edge %0d, edges %0d, compared %0d, control mismatches %0d with %0d X edges, data mismatches %0d with %0d X edges, X flops %0d at release and %0d at the end of {flop_count}",
             release_edge, edges, compared, control_mismatches, control_x_edges, data_mismatches, data_x_edges,
             x_flops_release, x_flops);
    if (compared == 0) $fatal(1, "no edge compared");
    if (control_mismatches + data_mismatches != 0) $fatal(1, "%0d mismatches", control_mismatches + data_mismatches);
    $display("GLS PASSED");
    $finish;
  end
endmodule
"""

# an X bit is a mismatch, because the RTL value is always 0 or 1
# besides the first mismatches, every edge on which an output starts or stops to differ,
# so that a replay stopped early shows where it stood
DIFFERS = """            if ({bad}) begin
              {kind}_mismatches = {kind}_mismatches + 1;
              {name}_mismatch_edges = {name}_mismatch_edges + 1;
              if (control_mismatches + data_mismatches <= 20)
                $display("edge %0d: {name} %h, RTL %h", edges, {name}, {name}_expected);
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

CONTROL_COMPARE = """            {name}_compared = {name}_compared + 1;
            if (^{name} === 1'bx) begin
              {name}_x_edges = {name}_x_edges + 1;
              control_x_edges = control_x_edges + 1;
            end
""" + DIFFERS.format(bad="{name} !== {name}_expected", kind="control", name="{name}")

# only the flagged elements are compared
DATA_COMPARE = """            if ({name}_flag != 0) begin
              {name}_compared = {name}_compared + 1;
              {name}_x = 1'b0;
              {name}_bad = 1'b0;
              for (element = 0; element < {elements}; element = element + 1) begin
                if ({name}_flag[element]) begin
                  if (^{name}[element*{element_width}+:{element_width}] === 1'bx) {name}_x = 1'b1;
                  if ({name}[element*{element_width}+:{element_width}]
                      !== {name}_expected[element*{element_width}+:{element_width}]) {name}_bad = 1'b1;
                end
              end
              if ({name}_x) begin
                {name}_x_edges = {name}_x_edges + 1;
                data_x_edges = data_x_edges + 1;
              end
""" + "\n".join("  " + line for line in DIFFERS.format(
    bad="{name}_bad", kind="data", name="{name}").splitlines()) + """
            end"""

# the flags of every core edge, kept for the latency of each element
FLAG_UPDATE = """          for (step = {latency}; step > 0; step = step - 1) {name}_history[step] = {name}_history[step - 1];
          for (element = 0; element < {elements}; element = element + 1)
            {name}_flag_now[element] = {terms};
          {name}_history[0] = {name}_flag_now;
          for (element = 0; element < {elements}; element = element + 1)
            {name}_flag[element] = {name}_history[{delay}][element];"""

FLAG_INIT = """    for (step = 0; step <= {latency}; step = step + 1) {name}_history[step] = 0;"""

SUMMARY = """    $display("output {name}: {kind}, compared on %0d edges, X on %0d edges, different on %0d edges",
             {name}_compared, {name}_x_edges, {name}_mismatch_edges);"""

FLOP_CHECK = """      if (dut.{name} .{pin} === 1'bx) begin
        x_flops = x_flops + 1;
        if (show && x_flops <= 200) $display("X flop: %0s", "{label}");
        if (show && x_file != 0) $fdisplay(x_file, "%0s", "{label}");
      end"""


# the data outputs of a unit, each with its elements, its flag expression for element k and
# the flag's latency, checked against the port list
def data_outputs(module, ports, parent=None):
    widths = {name: width for _, name, width in ports}
    directions = {name: direction for direction, name, _ in ports}
    found = {}
    for unit, name, elements, terms, latency in DATA_OUTPUTS:
        if unit != module:
            continue
        if directions.get(name) != "output":
            fail(f"data output {name} of the table is not an output of {module}")
        if widths[name] % elements:
            fail(f"{name} of {module} does not split into {elements} elements")
        expressions = []
        for term in terms:
            match = re.fullmatch(r"(!?)(\^?)(\w+)(\[k\])?(?:@(\d+))?", term)
            if match and match.group(2):
                if parent is None or match.group(3) != parent[1]:
                    fail(f"flag term {term} of {name} names no parent signal of {module}")
                if match.group(4):
                    fail(f"flag term {term} of {name} takes an element of the parent's element")
                invert, _, port, element, bit = match.groups()
                signal, width = f"parent_{port}", parent[3]
            else:
                if not match or match.group(3) not in widths or match.group(3) in ("clk_i", "rst_ni"):
                    fail(f"flag term {term} of {name} names no recorded port of {module}")
                invert, _, port, element, bit = match.groups()
                signal = f"{port}_expected" if directions[port] == "output" else port
                width = widths[port]
            if element:
                if width % elements:
                    fail(f"flag port {port} of {module} does not split into {elements} elements")
                width //= elements
            bit = int(bit or 0)
            if bit >= width or (match.group(5) is None and width != 1):
                fail(f"flag term {term} of {name} is not one bit of {port}")
            index = f"element*{width}+{width - 1 - bit}" if element else f"{width - 1 - bit}"
            expressions.append(f"{invert and '~'}{signal}[{index}]")
        if isinstance(latency, int):
            latencies = [latency] * elements
        else:
            if not re.fullmatch(r"[k0-9 %+*/()-]+", latency):
                fail(f"latency {latency} of {name} is not an expression of k")
            latencies = [eval(latency, {}, {"k": k}) for k in range(elements)]
        if min(latencies) < 0:
            fail(f"latency {latency} of {name} is negative")
        found[name] = (elements, widths[name] // elements, " & ".join(expressions),
                       str(latency).replace("k", "element"), max(latencies),
                       f"{' & '.join(terms)}" + (f" {latency} edges earlier" if latency else ""))
    return found


def replay_source(module, ports, flops, clock2, parent=None):
    recorded = recorded_fields(ports, clock2, parent)
    outputs = [n for d, n, _ in recorded if d == "output"]
    data = data_outputs(module, ports, parent)
    declarations = []
    for direction, name, width in recorded:
        if direction in ("input", "parent"):
            declarations.append(f"  reg [{width - 1}:0] {name};")
            continue
        declarations.append(f"  wire [{width - 1}:0] {name};")
        declarations.append(f"  reg [{width - 1}:0] {name}_expected;")
        declarations.append(f"  integer {name}_compared = 0;")
        declarations.append(f"  integer {name}_x_edges = 0;")
        declarations.append(f"  integer {name}_mismatch_edges = 0;")
        declarations.append(f"  integer {name}_changes = 0;")
        declarations.append(f"  reg {name}_differs = 1'b0;")
        if name in data:
            elements, _, _, _, latency, _ = data[name]
            declarations.append(f"  reg [{elements - 1}:0] {name}_flag_now;")
            declarations.append(f"  reg [{elements - 1}:0] {name}_flag;")
            declarations.append(f"  reg [{elements - 1}:0] {name}_history[0:{latency}];")
            declarations.append(f"  reg {name}_x, {name}_bad;")
    unpack = ", ".join(f"{n}_expected" if d == "output" else n for d, n, _ in recorded)
    if clock2:
        declarations.append(f"  reg {clock2} = 1'b0;")
        unpack = "rise, " + unpack
    checks = []
    for name, pin in flops:
        label = name.lstrip("\\").replace("\\", "\\\\").replace('"', '\\"')
        checks.append(FLOP_CHECK.format(name=name, pin=pin, label=label))
    compares, updates, inits, summaries = [], [], [], []
    for name in outputs:
        if name in data:
            elements, element_width, terms, delay, latency, text = data[name]
            compares.append(DATA_COMPARE.format(name=name, elements=elements, element_width=element_width))
            updates.append(FLAG_UPDATE.format(name=name, elements=elements, terms=terms, delay=delay,
                                              latency=latency))
            inits.append(FLAG_INIT.format(name=name, latency=latency))
            # a percent sign of the flag text would start a format of the display
            summaries.append(SUMMARY.format(name=name, kind=f"data with flag {text}".replace("%", "%%")))
        else:
            compares.append(CONTROL_COMPARE.format(name=name))
            summaries.append(SUMMARY.format(name=name, kind="control"))
    return REPLAY.format(
        width=sum(w for _, _, w in recorded) + (2 if clock2 else 0),
        clock2_rise=f"        {clock2} = rise[1];" if clock2 else "",
        clock2_fall=f"        {clock2} = 1'b0;" if clock2 else "",
        declarations="\n".join(declarations),
        module=module,
        connections=",\n".join(f"      .{n}({n})" for _, n, _ in ports),
        unpack="{" + unpack + "}",
        compares="\n".join(compares),
        flag_updates="\n".join(updates),
        flag_inits="\n".join(inits),
        summaries="\n".join(summaries),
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


def build_testbench(source, base, bind, build, key, lock):
    stamp = build / "complete"
    if stamp.is_file() and stamp.read_text() == key and (build / f"Vtb_{base}").is_file():
        print(f"gls: reusing the build of tb_{base} in {build}")
        return
    build.mkdir(parents=True, exist_ok=True)
    stamp.unlink(missing_ok=True)
    (build / "probe.sv").write_text(PROBE.read_text())
    (build / "bind.sv").write_text(bind)
    testbench = find_one(source, f"tb_{base}.sv").relative_to(source)
    with held(lock):
        verilate(source, base, testbench, build)
    stamp.write_text(key)


def verilate(source, base, testbench, build):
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
        fail(f"the probe does not match the recorded port list: {widths[0]}")
    run(["make", "--no-print-directory", "-j", os.environ.get("BUILD_JOBS", "2"), "-C", str(build),
         "-f", f"Vtb_{base}.mk", "OPT_FAST=-O1", "OPT_GLOBAL=-O1", "OPT_SLOW=-O0"],
        build / "build.log")


# inputs that keep one value from reset release to the end of the recording, each with the
# number of its bits that change, to show how much of a unit the test drives
def quiet_inputs(trace, ports, clock2, parent=None):
    recorded = recorded_fields(ports, clock2, parent)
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


# clock edges of a recording, counted on clk_i
def recorded_edges(trace, ports, clock2, parent=None):
    core = 1 << sum(w for _, _, w in recorded_fields(ports, clock2, parent)) if clock2 else None
    edges = 0
    with open(trace) as vectors:
        for line in vectors:
            repeats, word = line.split()
            if core is None or int(word, 16) & core:
                edges += int(repeats)
    return edges


def replay(replay_binary, trace, work, edges, limit):
    instance = trace.name[len("vectors."):].split(".u_gls_probe")[0]
    suffix = f".first-{limit}" if limit else ""
    log = work / f"gate.{instance}{suffix}.log"
    x_list = work / f"xflops.{instance}{suffix}.txt"
    x_list.unlink(missing_ok=True)
    if limit and limit < edges:
        cut = f"recording cut to its first {limit} of {edges} clock edges"
    else:
        cut = f"whole recording, {edges} clock edges"
    with open(log, "w") as out:
        out.write(f"{cut}\n")
        out.flush()
        result = subprocess.run(["vvp", "-n", str(replay_binary), f"+vectors={trace}", f"+xflops={x_list.name}",
                                 *([f"+edges={limit}"] if limit else [])],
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
    notes = [line for line in text.splitlines()
             if line.startswith("output ") and (": data with" in line or not line.endswith(
                 "X on 0 edges, different on 0 edges"))
             or line.startswith("X flops at the end in ")]
    figures = next((line for line in text.splitlines() if line.startswith("release edge")),
                   "no summary line")
    return instance, passed, f"{cut}, {figures}", notes, log


def commit(revision):
    found = subprocess.run(["git", "-C", str(ROOT), "rev-parse", "--short", f"{revision}^{{commit}}"],
                           capture_output=True, text=True)
    if found.returncode != 0:
        fail(f"unknown revision {revision}")
    return found.stdout.strip()


DESCRIPTION = """\
Runs a top-level test on the RTL in Verilator with a probe bound into every instance of the
unit, records the unit's ports on every clock edge, and replays the recording on the unit's
netlist in Icarus, starting from X.

The recording is kept in build/gls/<module>/<test>-<recording revision>, together with the
port list it was made with (ports.txt), and a later replay of the same test at the same
recording revision reuses it. The ports are taken from the netlist when one is given, and
otherwise, with --record-only, from the RTL of the recording revision (yosys read_slang
with the unit as top and SYNTHESIS defined, as in synthesis). A replay fails when the
netlist's port list differs from the stored one in a name, a direction or a width.
A unit with a row in PARENT_SIGNALS also has its element of the parent's signal
recorded, for the flags of its data outputs.

The recording revision is that of --source, or else the netlist's revision, or else HEAD.
When it is not the netlist's revision, the source files of the unit (the unit and every
module and package below it, at either revision) must be the same at both, or the replay
fails. A recording made before synthesis can therefore be replayed on the netlist of a
later revision whose unit RTL is unchanged, with --source naming the recording revision.
The replay and its logs go in <routed|synthesized>-<netlist revision>[-fast-flops] below
the recording.
"""


def main():
    parser = argparse.ArgumentParser(prog="scripts/gls.py", description=DESCRIPTION,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("module", help="the unit, for example rkb_summation")
    parser.add_argument("test", help="a top-level test, with its variant if any (top_errors.pattern)")
    parser.add_argument("--pnr", type=Path, metavar="FOLDER",
                        help="layout work folder whose 6_final.v is replayed, build/pnr/<module> by default")
    parser.add_argument("--netlist", type=Path, metavar="FILE",
                        help="another netlist, for example 1_2_yosys.v of make synth, with a summary.txt "
                             "holding its revision in one of the five folders above it")
    parser.add_argument("--instances", default="", metavar="NAME,NAME,...",
                        help="record only the instances whose path holds one of the names")
    parser.add_argument("--jobs", type=int, default=2, help="replays run at a time (default 2)")
    parser.add_argument("--fast-flops", action="store_true",
                        help="replay with the behavioural flops of dv/gls/rkb_gls_asap7_seq.v")
    parser.add_argument("--source", metavar="REVISION",
                        help="recording revision, when it is not the netlist's, see above")
    parser.add_argument("--lock", type=Path, metavar="FILE",
                        help="shared lock file held over the Verilator build of the testbench")
    parser.add_argument("--edges", type=int, default=0, metavar="N",
                        help="replay only the first N core clock edges of each recording")
    parser.add_argument("--record-only", action="store_true",
                        help="stop after the recording. Without --netlist or --pnr no netlist is read "
                             "and the ports come from the RTL")
    options = parser.parse_args()
    if options.edges < 0:
        fail("--edges must be a positive number of clock edges")
    module, test = options.module, options.test
    base = test.split(".")[0]
    if not base.startswith("top_"):
        fail(f"{test} is not a top-level test")
    if options.netlist is not None and options.pnr is not None:
        fail("give either a layout folder or a netlist, not both")
    work = ROOT / "build" / "gls"

    # netlist, its revision and its ports
    netlist = None
    if options.netlist is not None:
        netlist = options.netlist.resolve()
        kind = "routed" if netlist.name == "6_final.v" else "synthesized"
        revision, summary = netlist_revision(netlist, None)
    elif options.pnr is not None or not options.record_only:
        pnr = (options.pnr or ROOT / "build" / "pnr" / module).resolve()
        netlist = pnr / "results" / "asap7" / module / "base" / "6_final.v"
        kind = "routed"
        revision, summary = netlist_revision(netlist, pnr)
    if netlist is not None:
        if not netlist.is_file():
            fail(f"no netlist {netlist}")
        revision = commit(revision)
        print(f"gls: {kind} netlist of {module} at {revision}: {netlist}")
        body = module_text(netlist, module)
        ports_of_netlist = netlist_ports(body, module)

    # recording revision, whose unit RTL must be that of the netlist
    if options.source:
        source_revision = commit(options.source)
    elif netlist is not None:
        source_revision = revision
    else:
        source_revision = commit("HEAD")
    source = work / f"source-{source_revision}"
    export(source_revision, source)
    if netlist is not None and source_revision != revision:
        netlist_source = work / f"source-{revision}"
        export(revision, netlist_source)
        files = sorted(set(unit_files(source, module, source))
                       | set(unit_files(netlist_source, module, netlist_source)))
        changed = subprocess.run(["git", "-C", str(ROOT), "diff", "--name-only", revision, source_revision,
                                  "--", *files], capture_output=True, text=True)
        if changed.returncode != 0:
            fail(f"cannot compare the RTL of {module} at {revision} and {source_revision}")
        if changed.stdout.strip():
            fail(f"the RTL of {module} differs between the netlist's revision {revision} and the recording "
                 f"revision {source_revision} in {', '.join(changed.stdout.split())}")
        print(f"gls: recording at {source_revision}, the {len(files)} source files of {module} equal to {revision}")

    # the recording's port list, stored with it
    run_folder = work / module / f"{test}-{source_revision}"
    run_folder.mkdir(parents=True, exist_ok=True)
    stamp = run_folder / "complete"
    stored = run_folder / "ports.txt"
    if stamp.is_file() and stored.is_file():
        ports = read_ports(stored, module)
        if netlist is not None:
            differences = port_differences(ports_of_netlist, ports)
            if differences:
                fail(f"the ports of the netlist {netlist} differ from those of the recording in {stored}:\n  "
                     + "\n  ".join(differences))
            print(f"gls: the {len(ports)} ports of the netlist equal those of the recording")
        origin = None
    elif netlist is not None:
        ports = ports_of_netlist
        origin = f"ports of {module} in the {kind} netlist at {revision}"
    else:
        ports = rtl_ports(source, module, run_folder)
        origin = f"ports of {module} in the RTL at {source_revision}"
        print(f"gls: {len(ports)} ports of {module} read from the RTL at {source_revision}")
    clock2 = second_clock(ports, module)
    parent = parent_signal(source, module, run_folder)
    if parent is not None:
        print(f"gls: element of {parent[0]}.{parent[1]} recorded with the ports, {parent[3]} bits")

    # RTL run of the top-level test with the probe in every instance of the unit
    bind = bind_source(module, ports, clock2, parent)
    build_key = hashlib.sha256((bind + PROBE.read_text()).encode()).hexdigest()
    build = work / module / f"tb_{base}-{source_revision}"
    rtl_log = run_folder / "rtl.log"
    binary = build / f"Vtb_{base}"
    command = [str(binary), "+verilator+rand+reset+2", "+verilator+seed+1", *plusargs(source, test, base),
               f"+gls_dir={run_folder}", *([f"+gls_instances={options.instances}"] if options.instances else [])]
    key = build_key + " ".join(command)
    if stamp.is_file() and stamp.read_text() == key:
        print(f"gls: reusing the vectors of {test} in {run_folder}")
    else:
        if origin is None:
            origin = f"ports of {module} as recorded before, {stored.read_text().splitlines()[0].lstrip('# ')}"
        build_testbench(source, base, bind, build, build_key, options.lock)
        stamp.unlink(missing_ok=True)
        for old in run_folder.glob("vectors.*.txt"):
            old.unlink()
        write_ports(stored, ports, origin)
        print(f"gls: running {test} on the RTL, log in {rtl_log}")
        run(command, rtl_log, cwd=source)
        if "TEST PASSED" not in rtl_log.read_text():
            fail(f"RTL run of {test} did not pass, see {rtl_log}")
        stamp.write_text(key)
    traces = sorted(run_folder.glob("vectors.*.txt"))
    if not traces:
        fail(f"{test} recorded no instance of {module}")
    for trace in traces:
        quiet, partial = quiet_inputs(trace, ports, clock2, parent)
        instance = trace.name[len("vectors."):].split(".u_gls_probe")[0]
        print(f"gls: {instance} inputs constant after reset release: {', '.join(quiet) or 'none'}")
        print(f"gls: {instance} inputs with constant bits: {', '.join(partial) or 'none'}")
    if options.record_only:
        print(f"gls: {len(traces)} instances of {module} recorded in {run_folder}")
        return

    # gate-level replay from X
    flow_home = os.environ.get("FLOW_HOME") or fail("FLOW_HOME is not set")
    cell_folder = Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
    cells = sorted(cell_folder.glob("*RVT*.v")) + [cell_folder / "empty.v"]
    flops = netlist_flops(netlist, body, cell_outputs(cells))
    replay_folder = run_folder / f"{kind}-{revision}{'-fast-flops' if options.fast_flops else ''}"
    replay_folder.mkdir(exist_ok=True)
    (replay_folder / "netlist.txt").write_text(f"{netlist}\nrevision {revision}\nports recorded at {source_revision}\n")
    (replay_folder / "replay.v").write_text(replay_source(module, ports, flops, clock2, parent))
    models = replay_cells(cell_folder, replay_folder, options.fast_flops)
    run(["iverilog", "-g2012", "-o", str(replay_folder / "replay.vvp"), str(replay_folder / "replay.v"),
         str(netlist), *map(str, models), str(ROOT / "syn" / "fakeram7_models.v")],
        replay_folder / "iverilog.log")
    jobs = options.jobs
    print(f"gls: replaying {len(traces)} instances, {jobs} at a time")
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        results = pool.map(lambda trace: replay(replay_folder / "replay.vvp", trace, replay_folder,
                                                recorded_edges(trace, ports, clock2, parent), options.edges), traces)
        for instance, passed, figures, x_outputs, log in results:
            print(f"gls {module} {kind} {revision} (RTL {source_revision}) {test} {instance}: {'passed' if passed else 'FAILED'}, {figures}")
            for line in x_outputs:
                print(f"  {line}")
            if not passed:
                failed += 1
                print(f"  see {log}")
    part = f" in their first {options.edges} clock edges" if options.edges else ""
    if failed:
        fail(f"{failed} of {len(traces)} instances failed on the {kind} netlist{part}")
    print(f"gls: {len(traces)} instances of {module} passed {test} on the {kind} netlist at {revision}{part}")


if __name__ == "__main__":
    main()
