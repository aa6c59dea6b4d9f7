#!/usr/bin/env python3
import argparse
import glob
import os
import re
import shlex
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
GATE = os.path.join(ROOT, "dv", "gate")
NETLIST = "{0}/results/asap7/{0}/base/1_2_yosys.v"
RESULT = re.compile(r"^(\S+): (\d+) passed, (\d+) failed\s*$", re.M)
UNKNOWN = re.compile(r"^gate_reset: cycle \d+: (o_\w+) is \S+, not known", re.M)
STIMULUS = re.compile(r"^gate_ops: (\d+) dispatches on both lanes in one cycle, (\d+) store cycles under "
                      r"backpressure, (\d+) flushes, (\d+) traps$", re.M)
SEQ_CELL = re.compile(r"^\s*((?:DFF|SDF|ICG|DHL|DLL)\w*_ASAP7_75t_R)\s", re.M)
COMB_LIBS = ["AO", "OA", "SIMPLE", "INVBUF"]
MODEL_SOURCES = ["vdf_num.c", "vdf_codec.c", "vdf_ops.c", "vdf_elem.c"]
VECTOR_FIELDS = 17
SEND_PAIR, SEND_STALL, SEND_FLUSH = 1, 2, 4
STALL_MIN = 5


def fail(message):
    print(f"gate: {message}", flush=True)
    sys.exit(1)


def synth_units():
    with open(os.path.join(ROOT, "Makefile")) as handle:
        match = re.search(r"^SYNTH_UNITS := (.+)$", handle.read(), re.M)
    if not match:
        fail("no SYNTH_UNITS line in the Makefile")
    return match.group(1).split()


def find_netlists(designs, synth_dirs, rtl_units):
    found, missing = {}, []
    for design in designs:
        if design in rtl_units:
            continue
        for synth in synth_dirs:
            path = os.path.join(synth, NETLIST.format(design))
            if os.path.isfile(path):
                found[design] = path
                break
        else:
            missing.append(design)
    if missing:
        fail(f"no netlist for {' '.join(missing)} under {' '.join(synth_dirs)}")
    return found


def cell_library(flow_home):
    folder = os.path.join(flow_home, "platforms", "asap7", "verilog", "stdcell")
    comb = []
    for group in COMB_LIBS:
        matches = glob.glob(os.path.join(folder, f"asap7sc7p5t_{group}_RVT_TT_*.v"))
        if len(matches) != 1:
            fail(f"expected one {group} RVT model in {folder}, found {len(matches)}")
        comb.append(matches[0])
    seq = glob.glob(os.path.join(folder, "asap7sc7p5t_SEQ_RVT_TT_*.v"))
    if len(seq) != 1:
        fail(f"expected one SEQ RVT model in {folder}, found {len(seq)}")
    return comb, seq[0]


# the black-box instances carry the units' local parameters, which the unit netlists do not declare
def prepare_top(source, target, units):
    with open(source) as handle:
        text = handle.read()
    text, renamed = re.subn(r"^module vdf_top\(", "module vdf_top_gate(", text, flags=re.M)
    if renamed != 1:
        fail(f"no module vdf_top in {source}")
    pattern = re.compile(r"^(\s*)(" + "|".join(units) + r") #\(.*?\n\s*\) (\w+) \(", re.M | re.S)
    text = pattern.sub(r"\1\2 \3 (", text)
    for unit in units:
        if not re.search(rf"^\s*{unit} \w+ \(", text, re.M):
            fail(f"the top netlist does not instantiate {unit}")
    if re.search(r"^\s*\w+ #\(", text, re.M):
        fail(f"a parameterized instance is left in {source}")
    os.makedirs(os.path.dirname(target), exist_ok=True)
    with open(target, "w") as handle:
        handle.write(text)


def run(command, log, timeout, cwd=ROOT):
    start = time.time()
    with open(log, "w") as handle:
        handle.write(" ".join(shlex.quote(part) for part in command) + "\n")
        handle.flush()
        process = subprocess.Popen(command, cwd=cwd, stdin=subprocess.DEVNULL, stdout=handle,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            handle.write(f"\ntime-out after {timeout} s\n")
            code = -1
    with open(log) as handle:
        return handle.read(), code, time.time() - start


def result_of(output, name):
    counts = [(int(p), int(f)) for test, p, f in RESULT.findall(output) if test == name]
    if len(counts) != 1:
        return None
    return counts[0]


# expected results come from the reference model, through a small C driver
def gate_vectors(args, out):
    os.makedirs(out, exist_ok=True)
    driver = os.path.join(out, "gate_vectors")
    sources = [os.path.join(ROOT, "dv", "model", name) for name in MODEL_SOURCES]
    command = ["gcc", "-std=c11", "-O2", "-Wall", "-Wextra", "-Werror", "-I" + os.path.join(ROOT, "dv", "model"),
               "-I" + os.path.join(ROOT, "include"), "-o", driver, os.path.join(GATE, "gate_vectors.c")] + sources + ["-lm"]
    output, code, _ = run(command, os.path.join(out, "vectors-build.log"), args.timeout)
    if code != 0:
        print(output[-3000:])
        fail("the vector driver did not build")
    output, code, _ = run([driver], os.path.join(out, "vectors.log"), args.timeout)
    lines = output.splitlines()[1:]
    if code != 0 or not lines or any(len(line.split()) != VECTOR_FIELDS for line in lines):
        print(output[-3000:])
        fail("the vector driver failed or printed an unparsed line")
    path = os.path.join(out, "gate_vectors.txt")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return path, lines


# pairs, held stores, flushes and traps that the vectors call for, as tb_gate_reset sends them
def stimulus_due(lines):
    pairs = stalls = flushes = traps = 0
    for line in lines:
        fields = line.split()
        mode, store, trap = int(fields[0], 16), int(fields[13], 16), int(fields[15], 16)
        flush = (mode & SEND_FLUSH) != 0
        pairs += 1 if flush or (mode & SEND_PAIR and store) else 0
        stalls += 1 if flush or mode & SEND_STALL else 0
        flushes += 1 if flush else 0
        traps += 1 if trap else 0
    return pairs, stalls, flushes, traps


def gate_reset(args, out, label, design):
    vectors, lines = gate_vectors(args, out)
    due = stimulus_due(lines)
    image = os.path.join(out, "tb_gate_reset.vvp")
    command = ["iverilog", "-g2012", "-s", "tb_gate_reset", "-o", image,
               os.path.join(ROOT, "rtl", "vdf_pkg.sv"), os.path.join(GATE, "tb_gate_reset.sv")] + design
    output, code, seconds = run(command, os.path.join(out, "build.log"), args.timeout)
    print(f"{label}_reset: Icarus build {seconds:.0f} s", flush=True)
    if code != 0:
        print(output[-3000:])
        return False

    # one reset cycle, then every strobe must stay known and every result match the model
    output, code, seconds = run(["vvp", "-n", image, f"+vectors={vectors}"], os.path.join(out, "run.log"),
                                args.timeout)
    ok = code == 0
    for name in ("gate_reset", "gate_ops"):
        counts = result_of(output, name)
        passed = counts is not None and counts[0] > 0 and counts[1] == 0
        if name == "gate_ops":
            passed = passed and f"gate_ops: {len(lines)} operations" in output

            # every pair, flush and trap of the vectors must have been sent, and every held store held
            stimulus = STIMULUS.search(output)
            sent = tuple(int(value) for value in stimulus.groups()) if stimulus else (0, 0, 0, 0)
            enough = (sent[0] == due[0] and sent[1] >= STALL_MIN * due[1] and sent[2] == due[2]
                      and sent[3] == due[3])
            passed = passed and enough
            print(f"{label}_stimulus: {'pass' if enough else 'FAIL'}, {sent[0]} of {due[0]} paired dispatches, "
                  f"{sent[1]} store cycles under backpressure for {due[1]} holds, {sent[2]} of {due[2]} flushes, "
                  f"{sent[3]} of {due[3]} traps", flush=True)
        named = sorted(set(UNKNOWN.findall(output))) if name == "gate_reset" else []
        print(f"{label}{name[len('gate'):]}: {'pass' if passed else 'FAIL'} in {seconds:.0f} s, "
              f"{counts[0] if counts else 0} passed, {counts[1] if counts else 'no'} failed"
              + (f", unknown {' '.join(named)}" if named else ""), flush=True)
        ok = ok and passed
    if not ok:
        print("\n".join(output.splitlines()[:20] + ["..."] + output.splitlines()[-8:]))

    # without reset, the same checks must name unknown outputs and fail
    output, code, seconds = run(["vvp", "-n", image, "+no_reset", "+no_traffic"],
                                os.path.join(out, "run_no_reset.log"), args.timeout)
    named = sorted(set(UNKNOWN.findall(output)))
    caught = code != 0 and bool(named)
    print(f"{label}_reset_no_reset: {'caught' if caught else 'NOT CAUGHT'} in {seconds:.0f} s, "
          f"unknown {' '.join(named) if named else 'none'}", flush=True)
    return ok and caught


# Icarus cannot read the unpacked array parameters and the assertions of the RTL, so the block test runs
# on the design as the Yosys front end of synthesis reads it, with only the processes lowered.
def rtl_reset(args):
    out = os.path.join(args.build, "rtl")
    os.makedirs(out, exist_ok=True)
    design = os.path.join(out, "vdf_top_rtl.v")
    script = (f"read_slang -f rtl/vdf_top.f --top vdf_top; hierarchy -check -top vdf_top; proc; bwmuxmap; "
              f"opt_clean; rename vdf_top vdf_top_gate; write_verilog -noattr {design}")
    output, code, seconds = run(["yosys", "-q", "-p", script], os.path.join(out, "yosys.log"), args.timeout)
    print(f"gate_rtl: Yosys front end {seconds:.0f} s", flush=True)
    if code != 0:
        print(output[-3000:])
        return False
    return gate_reset(args, out, "gate_rtl", [design])


UNIT_CONTROL = re.compile(
    r"^o_(\w+_)?(valid|ready|req|grant|room|empty|busy|commit|status|trap_enables|cb_tail)$")
PORT = re.compile(r"^\s*(input|output)\s*(?:\[(\d+):0\]\s*)?(\w+);", re.M)


def unit_ports(unit, path):
    with open(path) as handle:
        text = handle.read()
    start = re.search(rf"^module {unit}\(", text, re.M)
    if not start:
        fail(f"no module {unit} in {path}")
    body = text[start.end():text.index("endmodule", start.end())]
    return [(direction, int(msb) + 1 if msb else 1, name) for direction, msb, name in PORT.findall(body)]


# a unit alone: idle inputs, one reset cycle unless told, then every control output known for forty cycles
def unit_bench(unit, ports):
    inputs = [(width, name) for direction, width, name in ports if direction == "input"]
    outputs = [(width, name) for direction, width, name in ports if direction == "output"]
    checked = [name for _, name in outputs if UNIT_CONTROL.match(name)]
    if not {"i_clk", "i_rst_n"} <= {name for _, name in inputs} or not checked:
        fail(f"{unit} has no clock, reset or control output to check")
    lines = ["`timescale 1ns / 1ps", "", "module tb_unit_reset;"]
    for width, name in inputs:
        lines.append(f"  reg [{width - 1}:0] {name};")
    for width, name in outputs:
        lines.append(f"  wire [{width - 1}:0] {name};")
    lines += ["  integer reset_cycles;", "  integer cycle = 0;", "  integer passed = 0;",
              "  integer failed = 0;", "", f"  {unit} dut ("]
    lines.append(",\n".join(f"    .{name}({name})" for _, name in inputs + outputs))
    lines += ["  );", "", "  initial i_clk = 1'b0;", "  always #5 i_clk = !i_clk;", "",
              "  always @(negedge i_clk) begin", "    if (i_rst_n === 1'b1) begin"]
    for name in checked:
        lines += [f"      if ($isunknown({name})) begin",
                  f'        $display("gate_{unit}: cycle %0d: {name} is %b, not known", cycle, {name});',
                  "        failed = failed + 1;", "      end else passed = passed + 1;"]
    lines += ["    end", "    cycle = cycle + 1;", "  end", "", "  initial begin"]
    lines += [f"    {name} = 0;" for _, name in inputs if name not in ("i_clk", "i_rst_n")]
    lines += ['    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;',
              '    i_rst_n = $test$plusargs("no_reset");', "    repeat (reset_cycles) @(posedge i_clk);",
              "    #1 i_rst_n = 1'b1;",
              "    repeat (40) @(negedge i_clk);", "    #1;",
              f'    $display("gate_{unit}: %0d passed, %0d failed", passed, failed);',
              '    if (failed > 0) $fatal(1, "unknown control outputs");', "    $finish;", "  end", "", "endmodule", ""]
    return "\n".join(lines), checked


def gate_units(args, netlists, seq_lib, comb):
    everything = True
    for unit in args.units:
        out = os.path.join(args.build, "units", unit)
        os.makedirs(out, exist_ok=True)
        text, checked = unit_bench(unit, unit_ports(unit, netlists[unit]))
        bench = os.path.join(out, "tb_unit_reset.v")
        with open(bench, "w") as handle:
            handle.write(text)
        image = os.path.join(out, "tb_unit_reset.vvp")
        command = ["iverilog", "-g2012", "-s", "tb_unit_reset", "-o", image, bench, netlists[unit]] + comb + [seq_lib]
        output, code, seconds = run(command, os.path.join(out, "build.log"), args.timeout)
        if code != 0:
            print(f"gate_{unit}: Icarus build FAILED")
            print(output[-3000:])
            everything = False
            continue
        output, code, seconds = run(["vvp", "-n", image], os.path.join(out, "run.log"), args.timeout)
        counts = result_of(output, f"gate_{unit}")
        ok = code == 0 and counts is not None and counts[0] > 0 and counts[1] == 0
        named = sorted(set(re.findall(r"cycle \d+: (o_\w+) is", output)))
        print(f"gate_{unit}: {'pass' if ok else 'FAIL'} in {seconds:.0f} s, {len(checked)} outputs "
              f"({' '.join(checked)}), {counts[0] if counts else 0} passed, {counts[1] if counts else 'no'} failed"
              + (f", unknown {' '.join(named)}" if named else ""), flush=True)
        output, code, _ = run(["vvp", "-n", image, "+no_reset"], os.path.join(out, "run_no_reset.log"),
                              args.timeout)
        caught = code != 0 and RESULT.search(output) is not None
        print(f"gate_{unit}_no_reset: {'caught' if caught else 'NOT CAUGHT'}", flush=True)
        everything = everything and ok and caught
    return everything


def smoke_command(test, binary):
    with open(os.path.join(ROOT, "dv", "tests.txt")) as handle:
        for line in handle:
            fields = [field.strip() for field in line.split("|", 2)]
            if len(fields) == 3 and fields[0] == test:
                return shlex.split(fields[2].replace("$BUILD/top/vdf_tb", binary))
    fail(f"no test {test} in dv/tests.txt")


def gate_top(args, netlists, top_netlist, comb):
    out = os.path.join(args.build, "top")
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(ROOT, "dv", "top", "vdf_tb.f")) as handle:
        tb_files = [os.path.join(ROOT, line.strip()) for line in handle if line.strip()]
    guards = set()
    for path in comb:
        with open(path) as handle:
            guards.update(re.findall(r"^`ifdef (_udp_def_\w+)", handle.read(), re.M))
    model_c = sorted(glob.glob(os.path.join(ROOT, "dv", "model", "*.c")))
    units = [netlists[design] for design in netlists if design != "vdf_top"]
    jobs = str(len(os.sched_getaffinity(0)) or 1)

    # units kept in RTL bring their own files, all but the top and the synthesized units
    rtl = []
    if args.rtl:
        with open(os.path.join(ROOT, "rtl", "vdf_top.f")) as handle:
            listed = [line.strip() for line in handle if line.strip()]
        skip = {f"rtl/{design}.sv" for design in netlists}
        rtl = [os.path.join(ROOT, path) for path in listed if path not in skip and not path.endswith("_pkg.sv")]
        packages = [os.path.join(ROOT, path) for path in listed if path.endswith("_pkg.sv")]
    else:
        packages = [os.path.join(ROOT, "rtl", "vdf_pkg.sv")]

    # the library primitives are skipped through their include guards, since Verilator has no UDPs
    command = (["verilator", "--binary", "--assert", "--timing", "-j", jobs, "-Wno-fatal", "--x-initial", "unique",
                "--x-assign", "unique", "--timescale", "1ns/1ps", "-Wno-SPECIFYIGN", "+define+VDF_GATE"] +
               shlex.split(os.environ.get("VFLAGS", "")) + [f"+define+{guard}" for guard in sorted(guards)] +
               ["-I" + os.path.join(ROOT, "dv", "model"), "-I" + os.path.join(ROOT, "dv", "top")] + packages + comb +
               [os.path.join(GATE, "asap7_seq_verilator.v")] + units + rtl +
               [top_netlist, os.path.join(GATE, "vdf_top_shell.sv")] + tb_files +
               [os.path.join(ROOT, "dv", "top", "vdf_tb_dpi.cpp")] + model_c +
               ["--top-module", "vdf_tb_top", "-Mdir", out, "-o", "vdf_tb"])
    output, code, seconds = run(command, os.path.join(args.build, "top-build.log"), args.build_timeout)
    print(f"gate_top: Verilator build {'done' if code == 0 else 'FAILED'} in {seconds:.0f} s", flush=True)
    if code != 0:
        print("\n".join(output.splitlines()[-40:]))
        return False

    everything = True
    for test in args.tests:
        command = smoke_command(test, os.path.join(out, "vdf_tb"))
        output, code, seconds = run(command, os.path.join(out, f"{test}.log"), args.timeout)
        counts = result_of(output, test)
        ok = code == 0 and counts is not None and counts[0] > 0 and counts[1] == 0
        print(f"gate_{test}: {'pass' if ok else 'FAIL'} in {seconds:.0f} s, "
              f"{counts[0] if counts else 0} passed, {counts[1] if counts else 'no'} failed", flush=True)
        if not ok:
            print("\n".join(output.splitlines()[-40:]))
        everything = everything and ok
    return everything


def main():
    parser = argparse.ArgumentParser()
    build = os.environ.get("BUILD", os.path.join(ROOT, "build"))
    parser.add_argument("--build", default=os.path.join(build, "gate"))
    parser.add_argument("--synth", action="append", default=[],
                        help="synthesis folder holding <design>/results, searched in order")
    parser.add_argument("--only", choices=["top", "rtl"],
                        help="top: top_smoke and --tests in Verilator instead of Icarus, "
                             "rtl: the Icarus block test on the RTL, without a netlist")
    parser.add_argument("--tests", nargs="+", default=["top_smoke"])
    parser.add_argument("--units", nargs="+", default=[], help="check these unit netlists alone instead of the block")
    parser.add_argument("--rtl", nargs="+", default=[], help="units taken from the RTL, for the top test only")
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--build-timeout", type=int, default=14400)
    args = parser.parse_args()

    args.build = os.path.abspath(args.build)
    if args.only == "rtl":
        if args.rtl or args.units:
            fail("--only rtl runs the whole RTL, so it takes no --rtl or --units")
        ok = rtl_reset(args)
        print(f"gate: {'pass' if ok else 'FAIL'} on the RTL, so this is not a gate-level result", flush=True)
        return 0 if ok else 1

    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        fail("FLOW_HOME is not set")
    if not args.synth:
        args.synth = [os.path.join(build, "synth")]

    units = synth_units()
    comb, seq = cell_library(flow_home)
    if args.units:
        if set(args.units) - set(units):
            fail(f"not a unit: {' '.join(sorted(set(args.units) - set(units)))}")
        netlists = find_netlists(args.units, [os.path.abspath(path) for path in args.synth], [])
        ok = gate_units(args, netlists, seq, comb)
        print(f"gate: {'pass' if ok else 'FAIL'}", flush=True)
        return 0 if ok else 1

    if set(args.rtl) - set(units):
        fail(f"not a unit: {' '.join(sorted(set(args.rtl) - set(units)))}")
    if args.rtl and args.only != "top":
        fail("Icarus cannot read the RTL, so --rtl needs --only top")
    netlists = find_netlists(["vdf_top"] + units, [os.path.abspath(path) for path in args.synth], args.rtl)
    for design in args.rtl:
        print(f"gate: {design} from the RTL, so this is not a gate-level result", flush=True)
    for design, path in netlists.items():
        print(f"gate: {design} from {path}", flush=True)
    top_netlist = os.path.join(args.build, "netlist", "vdf_top_gate.v")
    prepare_top(netlists["vdf_top"], top_netlist, units)

    # every flop used must have a Verilator model
    with open(os.path.join(GATE, "asap7_seq_verilator.v")) as handle:
        modelled = set(re.findall(r"^module (\w+)", handle.read(), re.M))
    used = set()
    for path in netlists.values():
        with open(path) as handle:
            used.update(SEQ_CELL.findall(handle.read()))
    if used - modelled:
        fail(f"no Verilator model for {' '.join(sorted(used - modelled))}")

    results = []
    if args.only != "top":
        units = [netlists[design] for design in netlists if design != "vdf_top"]
        design = [top_netlist] + units + comb + [seq]
        results.append(gate_reset(args, os.path.join(args.build, "reset"), "gate", design))
    else:
        results.append(gate_top(args, netlists, top_netlist, comb))
    print(f"gate: {'pass' if all(results) else 'FAIL'}", flush=True)
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
