#!/usr/bin/env python3
"""Check unit netlists against the RTL and write the file list of a mixed tb_top build."""
import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RTL_LIST = ROOT / "rtl" / "pv_top.f"
MODELS_LIST = ROOT / "rtl" / "sim" / "models.f"
KEYWORDS = {"module", "endmodule", "input", "output", "inout", "wire", "reg", "assign", "supply0",
            "supply1"}


def fail(message):
    sys.exit(f"gate-units: {message}")


def netlist_path(syn, unit):
    """Return the netlist that make synth UNIT=<unit> writes"""
    return syn / unit / "results" / "asap7" / unit / "base" / "1_2_yosys.v"


def list_files(path):
    """Return the files of a Verilator file list, relative to the repository"""
    files = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith("#"):
            files.append(line)
    return files


def defined_modules(text):
    return re.findall(r"^\s*module\s+(\w+)", text, re.MULTILINE)


def instance_types(text):
    """Return the module names that a netlist instantiates"""
    types = set(re.findall(r"^\s*(\w+)\s+(?:\\\S+|\w+)\s*\(", text, re.MULTILINE))
    return types - KEYWORDS


def instance_parameters(top_text, unit):
    """Return the parameters that pv_top gives its instance of a unit"""
    match = re.search(rf"^\s*{unit}\s*(#\s*\((.*?)\))?\s*u_\w+\s*\(", top_text,
                      re.MULTILINE | re.DOTALL)
    if not match:
        fail(f"no instance of {unit} in rtl/pv_top.sv")
    return {name: value.strip() for name, value in
            re.findall(r"\.(\w+)\s*\(([^()]*)\)", match.group(2) or "")}


def synthesis_parameters(args, unit):
    """Return the top-level parameters that the flow gives a unit run"""
    command = ["make", "-s", "--no-print-directory", "-C", str(args.syn / unit), "-f",
               f"{args.flow_home}/Makefile", f"DESIGN_CONFIG={ROOT}/syn/config.mk",
               f"WORK_HOME={args.syn / unit}", f"UNIT={unit}", "print-VERILOG_TOP_PARAMS"]
    result = subprocess.run(command, capture_output=True, text=True)
    match = re.search(r"^VERILOG_TOP_PARAMS:(.*)$", result.stdout, re.MULTILINE)
    if result.returncode != 0 or not match:
        fail(f"cannot read the synthesis parameters of {unit}: {result.stderr.strip()}")
    words = match.group(1).split()
    if len(words) % 2:
        fail(f"odd parameter list for {unit}: {' '.join(words)}")
    return dict(zip(words[0::2], words[1::2]))


def same_value(first, second):
    try:
        return int(first, 0) == int(second, 0)
    except ValueError:
        return first == second


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--syn", type=Path, required=True, help="folder of the unit runs")
    parser.add_argument("--flow-home", required=True)
    parser.add_argument("--out", type=Path, required=True, help="file list to write")
    parser.add_argument("--waiver", type=Path, required=True, help="Verilator waiver to write")
    args = parser.parse_args()
    if not args.flow_home:
        fail("FLOW_HOME is not set")

    # Gather the RTL modules and the file of each
    rtl_files = list_files(RTL_LIST)
    owner = {}
    for name in rtl_files:
        for module in defined_modules((ROOT / name).read_text()):
            owner[module] = name
    top_text = (ROOT / "rtl" / "pv_top.sv").read_text()

    dropped = set()
    netlists = []
    waivers = []
    for unit in args.units:
        print(f"gate-units: checking {unit}", flush=True)

        # Check that the unit is one instance of pv_top with a file of its own
        if unit == "pv_top" or unit not in owner:
            fail(f"{unit} is not a unit of pv_top")
        if defined_modules((ROOT / owner[unit]).read_text()) != [unit]:
            fail(f"{owner[unit]} holds more than {unit}, so it cannot be left out")
        netlist = netlist_path(args.syn, unit)
        if not netlist.is_file():
            fail(f"{netlist} is missing, run make synth UNIT={unit} first")
        text = netlist.read_text()

        # Check that the netlist is flat and uses cells and macros only
        modules = defined_modules(text)
        if modules != [unit]:
            fail(f"{netlist} defines {' '.join(modules) or 'no module'}, expected {unit} alone")
        clashes = sorted(instance_types(text) & set(owner))
        if clashes:
            fail(f"{netlist} instantiates RTL modules {' '.join(clashes)}")

        # Reject a netlist older than the RTL it was made from
        sources = set(re.findall(r'src = "(?:\.\./)*(rtl/[\w/]+\.sv)', text))
        sources |= {name for name in rtl_files if name.endswith("_pkg.sv")}
        stale = sorted(name for name in sources
                       if (ROOT / name).stat().st_mtime > netlist.stat().st_mtime)
        if stale:
            fail(f"{netlist} is older than {' '.join(stale)}, run make synth UNIT={unit} again")

        # Match the parameters of the instance against those of the run
        given = instance_parameters(top_text, unit)
        synthesized = synthesis_parameters(args, unit)
        if set(given) != set(synthesized) or not all(
                same_value(given[name], synthesized[name]) for name in given):
            fail(f"pv_top gives {unit} {given or 'no parameters'}, "
                 f"the netlist was made with {synthesized or 'none'}")
        for name, value in given.items():
            print(f"gate-units: {unit} {name} = {value} in both", flush=True)
            waivers.append(f'lint_off -rule PINNOTFOUND -file "*rtl/pv_top.sv" '
                           f'-match "Parameter not found: \'{name}\'"')

        dropped.add(owner[unit])
        netlists.append(str(netlist))
        print(f"gate-units: {unit} from {netlist}, {len(text.splitlines())} lines", flush=True)

    # Write the RTL without the chosen units, then the macro models and the netlists
    files = [name for name in rtl_files if name not in dropped]
    files += list_files(MODELS_LIST) + netlists
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text("\n".join(files) + "\n")

    # Waive the parameter overrides of pv_top by name, because a netlist module has none
    args.waiver.write_text("`verilator_config\n" + "".join(line + "\n" for line in waivers))
    print(f"gate-units: {len(files)} files in {args.out}", flush=True)


if __name__ == "__main__":
    main()
