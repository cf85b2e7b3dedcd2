#!/usr/bin/env python3
"""Gate-level checks of a synthesized top netlist on the ASAP7 cell models.

test: one encode job with decode-back (test_gate.py) against the reference model, on Verilator from a random
  initial state, or in Icarus.
reset: the netlist started from X in Icarus leaves reset with every control output known
  (icu_gate_reset_tb.v).
fwd: the forward transform's unit netlist alone in Icarus idles and runs one segment with its handshakes and
  output beats known (icu_gate_fwd_tb.v).
unit: the top-level test in Icarus on the RTL top with one unit's netlist in place of its RTL, for each unit
  named in --units, so that a stop of the whole netlist can be laid at one unit.
rtl: the same test on the RTL top alone, in Icarus from X.

The Icarus runs of the fwd, unit and test checks start from X, or with --start zero from every flip-flop of the
netlist at 0 (the RAM words, the inputs and the RTL of a unit check still start from X). The reset check always
starts from X. The netlist folder holds the unit netlists linked under the top, as syn/run.sh design writes them,
or for the fwd and unit checks the unit netlists before linking. The RAM macros are simulated by the RTL's own
RAM models (rtl/icu_ram_sp.v and rtl/icu_ram_1r1w.v) behind a shell of each macro's name, written into the build
folder. Each check prints PASS or FAIL, and a check that cannot run fails.
"""

import argparse
import os
import re
import subprocess
import sys
import time
from pathlib import Path

GATE = Path(__file__).resolve().parent
ROOT = GATE.parents[1]
sys.path.insert(0, str(ROOT / "dv" / "tests"))
import icu_sim  # noqa: E402
from cocotb_tools.check_results import get_results  # noqa: E402
from cocotb_tools.runner import get_runner  # noqa: E402

CELL_FILES = ("asap7sc7p5t_AO_RVT_TT_201020.v", "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
              "asap7sc7p5t_OA_RVT_TT_201020.v", "asap7sc7p5t_SEQ_RVT_TT_220101.v",
              "asap7sc7p5t_SIMPLE_RVT_TT_201020.v", "empty.v")
SEQUENTIAL = "asap7sc7p5t_SEQ_RVT_TT_220101.v"

MACRO = re.compile(r"^\s*((fakeram7?|fakeregfile)_(\d+)x(\d+))\s+\S+\s*\(", re.M)

RAM_SHELL = """module {name} (
    input  wire clk,
    input  wire ce_in,
    input  wire we_in,
    input  wire [{address}:0] addr_in,
    input  wire [{data}:0] wd_in,
    output wire [{data}:0] rd_out
);

  icu_ram_sp #(
      .DEPTH({depth}),
      .WIDTH({width})
  ) u_model (
      .clk  (clk),
      .en   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );

endmodule
"""

REGFILE_SHELL = """module {name} (
    input  wire rclk,
    input  wire wclk,
    input  wire ren_in,
    input  wire [{address}:0] raddr_in,
    output wire [{data}:0] rdata_out,
    input  wire wen_in,
    input  wire [{address}:0] waddr_in,
    input  wire [{data}:0] wdata_in,
    input  wire [{data}:0] wmask_in
);

  // the RAM wrapper ties both clocks to clk and every mask bit high, so neither is modelled
  icu_ram_1r1w #(
      .DEPTH({depth}),
      .WIDTH({width})
  ) u_model (
      .clk  (rclk),
      .re   (ren_in),
      .raddr(raddr_in),
      .rdata(rdata_out),
      .we   (wen_in),
      .waddr(waddr_in),
      .wdata(wdata_in)
  );

endmodule
"""


class GateError(Exception):
    pass


def cell_models(start, files, out):
    """The cell model files. For a start from zero, a copy of the library's flip-flop primitive with an initial
    value of 0 comes first and defines the guard under which the library would define its own."""
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        raise GateError("FLOW_HOME is not set")
    path = Path(flow) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = [path / name for name in CELL_FILES]
    for model in models:
        if not model.is_file():
            raise GateError(f"no cell model {model}")
    if start == "x":
        return models

    library = (path / SEQUENTIAL).read_text()
    match = re.search(r"^primitive altos_dff \(.*?^endprimitive\n", library, re.S | re.M)
    primitive = match.group(0) if match else ""
    primitive, initial = re.subn(r"^(\s*)table\b", r"\1initial q = 1'b0;\n\1table", primitive, count=1, flags=re.M)

    # The library's table turns the state X on a data change while the clock is X, which is the case at time 0
    # before the testbench drives the clock, so the copy holds its state then.
    primitive, held = re.subn(r"^(\s*)\?\s+b\s+\*\s+\?\s+:\s+\?\s+:\s+-\s*;\n", r"\g<0>\1?  x   * ? : ? : -;\n",
                              primitive, count=1, flags=re.M)
    if not (initial and held):
        raise GateError(f"the primitive altos_dff in {path / SEQUENTIAL} is not the one this start was written for")

    # every sequential cell of the netlist must hold its state in that primitive
    cells = re.findall(r"^module (\w+)(.*?)^endmodule", library, re.S | re.M)
    others = {name for name, body in cells if not re.search(r"^\s*altos_dff\s*\(", body, re.M)}
    used = {name for netlist in files for name in re.findall(r"^\s*(\w+)\s+\S+\s*\(", netlist.read_text(), re.M)}
    if used & others:
        raise GateError(f"sequential cells without altos_dff in the netlist: {', '.join(sorted(used & others))}")

    out.mkdir(parents=True, exist_ok=True)
    zero = out / "altos_dff_zero.v"
    text = "`define _udp_def_altos_dff_\n" + primitive
    if not zero.exists() or zero.read_text() != text:
        zero.write_text(text)
    return [zero] + models


def netlist_files(folder, linked):
    files = sorted(Path(folder).glob("*.v"))
    if not files:
        raise GateError(f"no netlist in {folder}, run syn/run.sh design first")
    if linked and not any(path.name == "icu_top.v" for path in files):
        raise GateError(f"no icu_top.v in {folder}, the checks of the whole top need the linked netlist")
    return files


def unit_netlist(files, unit, out):
    """A copy of the netlist of the one variant of `unit`, its module named icu_<unit>_v0 as linked under the
    top. A unit netlist not yet linked still names its module after the unit."""
    found = [path for path in files if re.fullmatch(rf"icu_{unit}_v\d+", path.stem)]
    if [path.stem for path in found] != [f"icu_{unit}_v0"]:
        raise GateError(f"expected one netlist icu_{unit}_v0, found {[path.stem for path in found]}")
    text = found[0].read_text()
    text, renamed = re.subn(rf"^module icu_{unit}\s*\(", f"module icu_{unit}_v0(", text, flags=re.M)
    if renamed > 1 or not re.search(rf"^module icu_{unit}_v0\s*\(", text, flags=re.M):
        raise GateError(f"{found[0]} holds no single module icu_{unit} or icu_{unit}_v0")
    out.mkdir(parents=True, exist_ok=True)
    copy = out / f"icu_{unit}_v0.v"
    if not copy.exists() or copy.read_text() != text:
        copy.write_text(text)
    return copy


def macro_shells(files, out):
    """One shell per RAM macro the netlist instantiates, in front of the behavioural model of its kind."""
    macros = {}
    for path in files:
        for match in MACRO.finditer(path.read_text()):
            macros[match.group(1)] = (match.group(2), int(match.group(3)), int(match.group(4)))
    out.mkdir(parents=True, exist_ok=True)
    shells = []
    for name, (kind, depth, width) in sorted(macros.items()):
        template = REGFILE_SHELL if kind == "fakeregfile" else RAM_SHELL
        address = max(1, (depth - 1).bit_length())
        text = template.format(name=name, depth=depth, width=width, address=address - 1, data=width - 1)
        shell = out / f"{name}.v"
        if not shell.exists() or shell.read_text() != text:
            shell.write_text(text)
        shells.append(shell)
    return shells


def run_test_verilator(build, sources, cells, out, watchdog):
    # Each unit is verilated on its own as a hierarchical block, because the flat netlist of the small build
    # held 6.3 GB for over 30 minutes without getting through Verilator. Only the top's ports are public.
    blocks = out / "hier_blocks.vlt"
    units = sorted(path.stem for path in sources if re.fullmatch(r"icu_\w+_v\d+", path.stem))
    blocks.write_text("`verilator_config\n" + "".join(f'hier_block -module "{unit}"\n' for unit in units))
    icu_sim.run(f"gate_{build}", "icu_top",
                sources + cells + [GATE / "icu_gate.vlt", blocks],
                "test_gate", GATE, checkers=False, extra_env={"ICU_BUILD": build}, timeout_cycles=watchdog,
                build_args=["--hierarchical", "--no-public-flat-rw", "-Wno-SPECIFYIGN", "-Wno-TIMESCALEMOD"])


def run_test_icarus(build, sources, cells, out, watchdog):
    # the runner hands this process's sys.path to the simulator as PYTHONPATH
    for path in reversed([GATE, *icu_sim.PYTHON_DIRS]):
        if str(path) not in sys.path:
            sys.path.insert(0, str(path))
    runner = get_runner("icarus")
    runner.build(sources=sources + cells, includes=[ROOT / "rtl"],
                 hdl_toplevel="icu_top", build_dir=out / "icarus", timescale=("1ns", "1ps"), always=True)
    results = runner.test(hdl_toplevel="icu_top", hdl_toplevel_lang="verilog", test_module="test_gate",
                          test_dir=out / "test", build_dir=out / "icarus", seed=1,
                          extra_env={"ICU_BUILD": build, "ICU_WATCHDOG_CYCLES": str(watchdog),
                                     "COCOTB_USER_COVERAGE": "0"},
                          results_xml=str(out / "test" / "results.xml"))
    tests, failures = get_results(results)
    if tests == 0 or failures:
        raise GateError(f"{failures} of {tests} cocotb tests failed")


def mixed_sources(build, unit, files, out):
    """RTL sources of the top with the one instance of `unit` pointing at its netlist `icu_<unit>_v0`, or the RTL
    alone when `unit` is None."""
    folder = out / f"unit_{unit or 'rtl'}"
    folder.mkdir(parents=True, exist_ok=True)
    rtl = [path for path in icu_sim.file_list(build) if path.name != "icu_top.v"]
    top = (icu_sim.RTL / "icu_top.v").read_text()
    if unit is None:
        (folder / "icu_top.v").write_text(top)
        return rtl + [folder / "icu_top.v"], folder

    netlist = unit_netlist(files, unit, folder)

    instance = re.compile(rf"\bicu_{unit}\s*(?:#\((?:[^()]|\([^()]*\))*\))?\s*(\w+)\s*\(", re.S)
    top, count = instance.subn(lambda match: f"icu_{unit}_v0 {match.group(1)} (", top)
    if count != 1:
        raise GateError(f"{count} instances of icu_{unit} in rtl/icu_top.v, expected one")
    (folder / "icu_top.v").write_text(top)
    return rtl + [folder / "icu_top.v", netlist] + macro_shells([netlist], folder / "macros"), folder


def run_unit_icarus(build, unit, files, start, out, watchdog):
    sources, folder = mixed_sources(build, unit, files, out)
    cells = cell_models(start, [folder / f"icu_{unit}_v0.v"], folder) if unit else []
    for path in reversed([GATE, *icu_sim.PYTHON_DIRS]):
        if str(path) not in sys.path:
            sys.path.insert(0, str(path))
    runner = get_runner("icarus")
    runner.build(sources=sources + cells, includes=[ROOT / "rtl"],
                 hdl_toplevel="icu_top", build_dir=folder / "icarus", parameters=icu_sim.BUILD_PARAMS[build],
                 timescale=("1ns", "1ps"), always=True)
    results = runner.test(hdl_toplevel="icu_top", hdl_toplevel_lang="verilog", test_module="test_gate",
                          test_dir=folder / "test", build_dir=folder / "icarus", seed=1,
                          extra_env={"ICU_BUILD": build, "ICU_WATCHDOG_CYCLES": str(watchdog),
                                     "COCOTB_USER_COVERAGE": "0"},
                          results_xml=str(folder / "test" / "results.xml"))
    tests, failures = get_results(results)
    if tests == 0 or failures:
        where = f"with the netlist of icu_{unit}" if unit else "on the RTL"
        raise GateError(f"{failures} of {tests} cocotb tests failed {where}")


def run_bench(check, bench, sources, cells, out, limit, parameters=None):
    """Compile and run one of the Icarus benches, which prints one line '<check> check: PASS|FAIL (...)'."""
    out.mkdir(parents=True, exist_ok=True)
    image = out / f"{check}.vvp"
    log = out / f"{check}.log"
    prefix = f"{check} check: "
    overrides = [f"-P{bench}.{name}={value}" for name, value in (parameters or {}).items()]
    with open(log, "w") as handle:
        command = ["iverilog", "-g2005", "-I", str(ROOT / "rtl"), "-s", bench, *overrides, "-o", str(image),
                   str(GATE / f"{bench}.v"), *map(str, sources + cells)]
        if subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT).returncode != 0:
            raise GateError(f"iverilog stopped, see {log}")
    try:
        result = subprocess.run(["vvp", "-n", str(image)], capture_output=True, text=True, timeout=limit)
    except subprocess.TimeoutExpired:
        raise GateError(f"vvp did not finish in {limit} s") from None
    (out / f"{check}_run.log").write_text(result.stdout + result.stderr)
    verdicts = [line for line in result.stdout.splitlines() if line.startswith(prefix)]
    for line in result.stdout.splitlines():
        if not line.startswith((prefix, "VCD", "warning: ce_in")) and "$finish called" not in line:
            print(f"  {line}")
    if result.returncode != 0 or len(verdicts) != 1:
        raise GateError(f"vvp exit code {result.returncode} with {len(verdicts)} verdict lines")
    if not verdicts[0].startswith(prefix + "PASS"):
        raise GateError(verdicts[0].removeprefix(prefix))
    return verdicts[0].removeprefix(prefix + "PASS ").strip("()")


def fwd_sources(files, out):
    """The forward transform's unit netlist with the RAM shells and models, without the rest of the top."""
    netlist = unit_netlist(files, "fwd_dwt", out / "fwd")
    return [netlist] + macro_shells([netlist], out / "fwd" / "macros") + [icu_sim.RTL / "icu_ram_sp.v",
                                                                        icu_sim.RTL / "icu_ram_1r1w.v"]


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--build", default="small", choices=tuple(icu_sim.BUILD_PARAMS))
    parser.add_argument("--netlist", help="folder of the linked netlist (default: the build folder's), or for the "
                        "fwd and unit checks also the unit netlists of syn/run.sh design before linking")
    parser.add_argument("--checks", default="fwd,reset,test", help="comma-separated checks to run")
    parser.add_argument("--simulator", default="verilator", choices=("verilator", "icarus"),
                        help="simulator of the top-level test")
    parser.add_argument("--watchdog", type=int, default=400_000, help="cycle limit of the top-level test")
    parser.add_argument("--units", default="", help="comma-separated units of the unit check, such as dec_front")
    parser.add_argument("--start", default="x", choices=("x", "zero"),
                        help="state of every flip-flop of the netlist at time 0 in the Icarus runs of the fwd, unit "
                        "and test checks; the reset check always starts from X, and Verilator from a random state")
    parser.add_argument("--reset-limit", type=int, default=7200,
                        help="seconds allowed for the simulation of the reset and forward transform checks")
    args = parser.parse_args()

    folder = Path(args.netlist or icu_sim.BUILD_ROOT / "syn" / "netlists" / args.build / "linked")
    out = icu_sim.BUILD_ROOT / "gate" / args.build
    checks = args.checks.split(",")
    unknown = set(checks) - {"fwd", "test", "reset", "unit", "rtl"}
    if unknown:
        parser.error(f"unknown check {', '.join(sorted(unknown))}")
    units = [unit.removeprefix("icu_") for unit in args.units.split(",") if unit]
    if "unit" in checks and not units:
        parser.error("the unit check needs --units")

    try:
        files = []
        if set(checks) - {"rtl"}:
            cell_models("x", [], out)
            files = netlist_files(folder, linked=bool({"reset", "test"} & set(checks)))
        sources = files + [icu_sim.RTL / "icu_ram_sp.v", icu_sim.RTL / "icu_ram_1r1w.v"]
        if {"reset", "test"} & set(checks):
            sources += macro_shells(files, out / "macros")
    except GateError as error:
        print(f"gate: FAIL ({error})")
        return 1
    if files:
        print(f"gate {args.build}: netlist {folder} ({len(files)} files)")

    status = 0
    started = "from X" if args.start == "x" else "from every flip-flop 0"
    runs = [(check, None) for check in checks if check != "unit"]
    runs += [("unit", unit) for unit in units if "unit" in checks]
    for check, unit in runs:
        start = time.monotonic()
        if unit:
            check = f"unit {unit}"
        try:
            if unit:
                run_unit_icarus(args.build, unit, files, args.start, out, args.watchdog)
                detail = (f"encode job with decode-back on the RTL top with the netlist of icu_{unit}, in Icarus "
                          f"{started}")
            elif check == "rtl":
                run_unit_icarus(args.build, None, files, "x", out, args.watchdog)
                detail = "encode job with decode-back on the RTL top, in Icarus from X"
            elif check == "test":
                if args.simulator == "icarus":
                    run_test_icarus(args.build, sources, cell_models(args.start, files, out), out, args.watchdog)
                    detail = f"encode job with decode-back in Icarus {started}"
                else:
                    run_test_verilator(args.build, sources, cell_models("x", [], out), out, args.watchdog)
                    detail = "encode job with decode-back on Verilator from a random state"
            elif check == "fwd":
                params = icu_sim.BUILD_PARAMS[args.build]
                fwd = fwd_sources(files, out)
                detail = run_bench("fwd", "icu_gate_fwd_tb", fwd, cell_models(args.start, fwd[:1], out / "fwd"), out,
                                   args.reset_limit, {"SAMPLES_PER_CLOCK": params["SAMPLES_PER_CLOCK"],
                                                      "SAMPLE_BITS": params["SAMPLE_BITS"]}) + f" in Icarus {started}"
            else:
                detail = run_bench("reset", "icu_gate_reset_tb", sources, cell_models("x", [], out), out,
                                   args.reset_limit) + " in Icarus from X"
        except (GateError, AssertionError, SystemExit) as error:
            print(f"gate {args.build} {check}: FAIL ({error}, {time.monotonic() - start:.0f} s)")
            status = 1
            continue
        print(f"gate {args.build} {check}: PASS ({detail}, {time.monotonic() - start:.0f} s)")
    return status


if __name__ == "__main__":
    sys.exit(main())
