#!/usr/bin/env python3
import importlib.util
import pathlib
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]

spec = importlib.util.spec_from_file_location("gls", ROOT / "scripts" / "gls.py")
gls = importlib.util.module_from_spec(spec)
spec.loader.exec_module(gls)


# gls.fail ends the script, which here is a failed check
def attempt(check, *args):
    try:
        return check(*args), None
    except SystemExit as stop:
        return None, str(stop.code)


def failure(check, *args):
    return attempt(check, *args)[1]


def main():
    errors = []

    # every unit of the data output table, read from the RTL as a recording without a netlist does
    units = sorted({row[0] for row in gls.DATA_OUTPUTS} | {row[0] for row in gls.PARENT_SIGNALS})
    with tempfile.TemporaryDirectory() as folder:
        for unit in units:
            ports, message = attempt(gls.rtl_ports, ROOT, unit, pathlib.Path(folder) / unit)
            if message:
                errors.append(message)
                continue
            parent, message = attempt(gls.parent_signal, ROOT, unit, pathlib.Path(folder) / unit)
            if message:
                errors.append(message)
                continue
            message = failure(gls.data_outputs, unit, ports, parent) or failure(gls.second_clock, ports, unit)
            if message:
                errors.append(message)
            print(f"{unit}: {len(ports)} ports, {sum(width for _, _, width in ports)} bits"
                  + (f", {parent[3]} bits of {parent[0]}.{parent[1]}" if parent else ""))

            # the bind names the parent signal exactly when the unit has one
            bind = gls.bind_source(unit, ports, None, parent)
            if (parent is not None) != (".parent_i(" in bind):
                errors.append(f"the bind of {unit} does not match its parent signal")

        # a parent term without a parent signal
        sample_ports = [("input", "clk_i", 1), ("input", "rst_ni", 1), ("input", "read_i", 1),
                        ("output", "data_o", 8)]
        saved = gls.DATA_OUTPUTS
        gls.DATA_OUTPUTS = [("sample", "data_o", 1, ["read_i", "^delay_i@0"], 2)]
        if failure(gls.data_outputs, "sample", sample_ports, None) is None:
            errors.append("a parent term is accepted for a unit without a parent signal")
        if failure(gls.data_outputs, "sample", sample_ports, ("parent", "delay_i", 4, 36)) is not None:
            errors.append("a parent term of the parent signal is refused")
        gls.DATA_OUTPUTS = saved

        # the stored form reads back unchanged
        stored = pathlib.Path(folder) / "ports.txt"
        sample = [("input", "clk_i", 1), ("input", "rst_ni", 1), ("input", "data_i", 16), ("output", "data_o", 8)]
        gls.write_ports(stored, sample, "sample")
        if gls.read_ports(stored, "sample") != sample:
            errors.append("a stored port list does not read back unchanged")
        stored.write_text("input 1 clk_i\ninput 1 rst_ni\ninput data_i\n")
        if failure(gls.read_ports, stored, "sample") is None:
            errors.append("a port line without a width is accepted")

    # a replay must see every kind of difference, and none in another order
    changed = {
        "width": [("input", "clk_i", 1), ("input", "rst_ni", 1), ("input", "data_i", 15), ("output", "data_o", 8)],
        "direction": [("input", "clk_i", 1), ("input", "rst_ni", 1), ("output", "data_i", 16), ("output", "data_o", 8)],
        "name": [("input", "clk_i", 1), ("input", "rst_ni", 1), ("input", "data_i", 16), ("output", "result_o", 8)],
        "missing": sample[:3],
        "extra": sample + [("output", "busy_o", 1)],
    }
    for kind, netlist in changed.items():
        if not gls.port_differences(netlist, sample):
            errors.append(f"a difference in {kind} is not found")
    if gls.port_differences(list(reversed(sample)), sample):
        errors.append("a port list in another order is taken as different")

    for message in errors:
        print(f"ERROR: {message}")
    print(f"{len(units)} units read, {len(errors)} errors")
    if errors:
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
