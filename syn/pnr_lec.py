#!/usr/bin/env python3
# Equivalence of a laid-out netlist with the RTL

import argparse
import json
import re
import resource
import subprocess
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"
STD_LIB_GROUPS = ("AO", "INVBUF", "OA", "SIMPLE")
PHYSICAL_CELLS = re.compile(r"^(TAPCELL|FILLER|FILLERxp5|DECAP)\w*_ASAP7_75t_\w+$")
FLOP_Q = re.compile(r"^DFFHQx\d+_ASAP7_75t_\w+$")
FLOP_QN = re.compile(r"^DFFHQNx\d+_ASAP7_75t_\w+$")
INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(", re.M)
REG_SUFFIX = re.compile(r"\$_[A-Z0-9_]+_$")
UNNAMED = re.compile(r"^_\d+_$")
CEC_RESULT = re.compile(r"Networks are (equivalent|NOT EQUIVALENT|UNDECIDED)")


class LecError(Exception):
    pass


def log(message):
    print(f"pnr-lec: {message}", flush=True)


def run_tool(command, work, log_name, what, timeout):
    log_path = work / log_name
    with open(log_path, "w") as out:
        try:
            result = subprocess.run(command, cwd=work, stdout=out, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            raise LecError(f"{what} ran out of its {timeout} s limit, see {log_path}") from None
    if result.returncode != 0:
        tail = log_path.read_text(errors="replace").strip().splitlines()[-5:]
        raise LecError(f"{what} failed (exit {result.returncode}), see {log_path}:\n  " + "\n  ".join(tail))


def resource_children():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def unit_files(root, top):
    # Take the common files of the top-level list and the list that holds the top
    common = []
    for line in (root / "rtl" / "rtm.f").read_text().splitlines():
        line = line.strip()
        if not line or line.startswith(("-", "+", "//")) or line.endswith("rtm_top.v"):
            continue
        common.append(line)
    for listing in sorted((root / "rtl").glob("*/files.f")):
        entries = [line.strip() for line in listing.read_text().splitlines() if line.strip()]
        if any(Path(entry).name == f"{top}.v" for entry in entries):
            return [str(root / path) for path in common + entries], listing
    raise LecError(f"no file list under rtl/ holds {top}.v")


def gate_inventory(netlist, macros):
    # Sort the instances of the final netlist by kind
    counts = {}
    for cell_type, _name in INSTANCE.findall(netlist.read_text()):
        if cell_type in ("module", "input", "output", "wire", "inout", "assign"):
            continue
        counts[cell_type] = counts.get(cell_type, 0) + 1
    kinds = {"physical": {}, "flop": {}, "macro": {}, "logic": {}}
    for cell_type, count in counts.items():
        if PHYSICAL_CELLS.match(cell_type):
            kind = "physical"
        elif FLOP_Q.match(cell_type) or FLOP_QN.match(cell_type):
            kind = "flop"
        elif cell_type in macros:
            kind = "macro"
        else:
            kind = "logic"
        kinds[kind][cell_type] = count
    return kinds


def gold_script(args, files, work):
    params = " ".join(f"-G {pair}" for pair in args.params.split())
    blackboxes = " ".join(f"--blackboxed-module {macro}" for macro in args.macros)
    defines = " ".join(f"-D {define}" for define in args.defines.split())
    lines = [f"read_liberty -lib {lib}" for lib in args.macro_libs]
    lines += [
        f"read_slang -D SYNTHESIS {defines} --ignore-assertions --compat=vcs --keep-hierarchy "
        f"--top {args.top} -I{args.root / 'rtl'} {params} {' '.join(files)} {blackboxes}",
        "setattr -unset init",
        f"hierarchy -check -top {args.top}",
        "proc",
        "flatten",
        "delete t:$scopeinfo",
        "opt_expr",
        "opt_clean",
        "opt -nodffe -nosdff",
        "fsm",
        "opt",
        "memory -nomap",
        "opt_clean",
        "memory_map",
        "opt",
        "dffunmap",
        "techmap",
        "opt -nodffe -nosdff",
        "tee -o gold_check.txt check",
        "rename -wire t:$_DFF_P_",
        "write_rtlil gold.il",
        "write_json gold.json",
    ]
    (work / "gold.ys").write_text("\n".join(lines) + "\n")


def gate_script(args, kinds, work):
    lines = [f"read_liberty {lib}" for lib in args.std_libs]
    lines += [f"read_liberty -lib {args.seq_lib}"]
    lines += [f"read_liberty -lib {lib}" for lib in args.macro_libs]
    lines += [f"read_verilog {args.netlist}", f"hierarchy -check -top {args.top}"]
    for cell_type in sorted(kinds["physical"]):
        lines.append(f"delete {args.top}/t:{cell_type}")
    lines += [
        "flatten",
        "delete t:$scopeinfo",
        "opt_clean",
        "tee -o gate_check.txt check",
        "write_rtlil gate.il",
        "write_json gate.json",
    ]
    (work / "gate.ys").write_text("\n".join(lines) + "\n")


def check_problems(path):
    if not path.is_file():
        raise LecError(f"{path.name} is missing")
    found = re.findall(r"Found and reported (\d+) problems", path.read_text())
    if len(found) != 1:
        raise LecError(f"{path.name} has no problem count")
    return int(found[0])


def bit_names(module):
    # Every public name of each bit, aliases included
    names = {}
    for name, net in module["netnames"].items():
        if name.startswith("$") or net.get("hide_name"):
            continue
        bits = net["bits"]
        offset = net.get("offset", 0)
        upto = net.get("upto", 0)
        for index, bit in enumerate(bits):
            if isinstance(bit, str):
                continue
            if len(bits) == 1 and offset == 0 and "[" not in name:
                label = name
            else:
                label = f"{name}[{offset + (len(bits) - 1 - index if upto else index)}]"
            names.setdefault(bit, []).append(label)
    return names


def load_module(path, top):
    design = json.loads(path.read_text())
    if top not in design["modules"]:
        raise LecError(f"{path.name} has no module {top}")
    return design["modules"][top]


def gold_registers(module):
    names = bit_names(module)
    registers = {}
    for cell_name, cell in module["cells"].items():
        if cell["type"] != "$_DFF_P_":
            if "DFF" in cell["type"] or "DLATCH" in cell["type"] or cell["type"].startswith("$_SR"):
                raise LecError(f"gold register {cell_name} is a {cell['type']}, not a plain flop")
            continue
        bit = cell["connections"]["Q"][0]
        registers[cell_name] = set(names.get(bit, []))
    return registers


def gate_registers(module):
    registers = {}
    for cell_name, cell in module["cells"].items():
        if FLOP_Q.match(cell["type"]) or FLOP_QN.match(cell["type"]):
            registers[cell_name] = REG_SUFFIX.sub("", cell_name)
        elif cell["type"].startswith("$_") and ("DFF" in cell["type"] or "DLATCH" in cell["type"]):
            raise LecError(f"gate cell {cell_name} is a {cell['type']} outside the flop list")
    return registers


def foreign_cells(module, allowed):
    # Anything but simple gates, the listed flops and the macros has no model here
    return sorted(f"{name} ({cell['type']})" for name, cell in module["cells"].items()
                  if not (cell["type"].startswith("$_") or cell["type"] in allowed))


def macro_instances(module, macros):
    return {name: cell["type"] for name, cell in module["cells"].items() if cell["type"] in macros}


def match_registers(gold, gate):
    # Pair each gate flop with the gold flop that carries its name
    by_name = {}
    for cell_name, labels in gold.items():
        for label in labels:
            by_name.setdefault(label, set()).add(cell_name)
    pairs = {}
    unmatched_gate = []
    ambiguous = []
    unnamed = []
    for gate_cell, base in sorted(gate.items()):
        candidates = by_name.get(base, set())
        if len(candidates) == 1:
            pairs[gate_cell] = next(iter(candidates))
        elif not candidates and UNNAMED.match(gate_cell):
            unnamed.append(gate_cell)
        elif not candidates:
            unmatched_gate.append(gate_cell)
        else:
            ambiguous.append(f"{gate_cell} ({', '.join(sorted(candidates))})")
    used = {}
    for gate_cell, gold_cell in pairs.items():
        used.setdefault(gold_cell, []).append(gate_cell)
    shared = [f"{gold_cell} ({', '.join(cells)})" for gold_cell, cells in used.items() if len(cells) > 1]
    unmatched_gold = sorted(set(gold) - set(used))
    return pairs, unnamed, unmatched_gold, unmatched_gate, ambiguous, shared


def blif_ports(path):
    inputs, outputs = set(), set()
    for line in path.read_text().replace("\\\n", " ").splitlines():
        if line.startswith(".inputs"):
            inputs.update(line.split()[1:])
        elif line.startswith(".outputs"):
            outputs.update(line.split()[1:])
    return inputs, outputs


def miter_script(args, work):
    lines = [
        "read_verilog -lib lec_reg.v",
        f"read_liberty -lib {args.seq_lib}",
    ]
    lines += [f"read_liberty -lib {lib}" for lib in args.macro_libs]
    lines += [
        "read_rtlil gold_named.il",
        f"rename {args.top} gold",
        "read_rtlil gate_named.il",
        f"rename {args.top} gate",
    ]
    lines += [
        "techmap -map lec_map.v c:lec_reg_*",
        "techmap -map lec_state.v gate",
        "expose -evert t:rtm_lec_reg " + " ".join(f"t:{macro}" for macro in args.macros),
        "design -save cut",
        "hierarchy -top gold",
        "setundef -zero",
        "techmap",
        "opt_clean",
        "write_blif gold.blif",
        "design -load cut",
        "hierarchy -top gate",
        "techmap",
        "opt_clean",
        "write_blif gate.blif",
    ]
    (work / "miter.ys").write_text("\n".join(lines) + "\n")


def rtlil_id(name):
    return name if name.startswith("$") else "\\" + name


def rename_cells(source, target, names):
    # Rename cells in the RTLIL text, much faster than one rename command per cell
    renamed = 0
    with open(source) as text, open(target, "w") as out:
        for line in text:
            if line.startswith("  cell "):
                fields = line.split(" ")
                name = fields[4].rstrip("\n")
                if name in names:
                    line = f"  cell {fields[3]} {names[name]}\n"
                    renamed += 1
            out.write(line)
    if renamed != len(names):
        raise LecError(f"{renamed} of {len(names)} registers renamed in {source.name}")


def name_registers(work, pairs):
    # Give each register pair the same name on both sides
    order = {gold_cell: index for index, gold_cell in enumerate(sorted(set(pairs.values())))}
    rename_cells(work / "gold.il", work / "gold_named.il",
                 {rtlil_id(gold_cell): f"\\lec_reg_{index}" for gold_cell, index in order.items()})
    rename_cells(work / "gate.il", work / "gate_named.il",
                 {rtlil_id(gate_cell): f"\\lec_reg_{order[gold_cell]}" for gate_cell, gold_cell in pairs.items()})
    return {f"lec_reg_{index}": gold_cell for gold_cell, index in order.items()}


def map_files(args, work, gate_types):
    # Register model shared by both sides, with the inverted flop output built in logic
    (work / "lec_reg.v").write_text(
        "(* blackbox *)\nmodule rtm_lec_reg (input C, input D, output Q);\nendmodule\n"
    )
    maps = [
        "module \\$_DFF_P_ (input C, input D, output Q);",
        "  rtm_lec_reg _TECHMAP_REPLACE_ (.C(C), .D(D), .Q(Q));",
        "endmodule",
    ]
    for cell_type in sorted(gate_types):
        if FLOP_QN.match(cell_type):
            maps += [
                f"module {cell_type} (input CLK, input D, output QN);",
                "  wire q;",
                "  rtm_lec_reg _TECHMAP_REPLACE_ (.C(CLK), .D(D), .Q(q));",
                "  assign QN = ~q;",
                "endmodule",
            ]
        else:
            maps += [
                f"module {cell_type} (input CLK, input D, output Q);",
                "  rtm_lec_reg _TECHMAP_REPLACE_ (.C(CLK), .D(D), .Q(Q));",
                "endmodule",
            ]
    (work / "lec_map.v").write_text("\n".join(maps) + "\n")
    states = []
    for cell_type in sorted(gate_types):
        output = "QN" if FLOP_QN.match(cell_type) else "Q"
        states += [
            f"module {cell_type} (input CLK, input D, output {output});",
            "  wire q;",
            "  \\$_DFF_P_ _TECHMAP_REPLACE_ (.C(CLK), .D(D), .Q(q));",
            f"  assign {output} = {'~' if output == 'QN' else ''}q;",
            "endmodule",
        ]
    (work / "lec_state.v").write_text("\n".join(states) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Prove a laid-out netlist equivalent to the RTL")
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--root", required=True, type=Path)
    parser.add_argument("--work", required=True, type=Path)
    parser.add_argument("--params", default="")
    parser.add_argument("--defines", default="RTM_ASAP7_MACROS")
    parser.add_argument("--lib-dir", required=True, type=Path)
    parser.add_argument("--macros", nargs="+", required=True)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--conflicts", type=int, default=1000000)
    parser.add_argument("--sequential", action="store_true")
    args = parser.parse_args()
    args.root = args.root.resolve()
    args.netlist = args.netlist.resolve()
    args.macro_libs = [args.lib_dir / f"{macro}.lib" for macro in args.macros]
    args.std_libs = [next(iter(sorted(args.lib_dir.glob(f"asap7sc7p5t_{group}_RVT_SS_nldm_*.lib*"))), None)
                     for group in STD_LIB_GROUPS]
    args.seq_lib = next(iter(sorted(args.lib_dir.glob("asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib"))), None)
    work = args.work
    work.mkdir(parents=True, exist_ok=True)
    missing = [str(path) for path in [args.netlist, args.seq_lib, *args.std_libs, *args.macro_libs]
               if path is None or not Path(path).is_file()]
    if missing:
        raise LecError("missing input: " + ", ".join(missing))
    files, listing = unit_files(args.root, args.top)
    log(f"{args.top}: gold from {listing.relative_to(args.root)} with {args.params or 'default parameters'}")
    log(f"{args.top}: gate {args.netlist}")
    cpu = {}

    kinds = gate_inventory(args.netlist, set(args.macros))
    for kind in ("logic", "flop", "macro", "physical"):
        log(f"gate {kind} cells: {sum(kinds[kind].values())} of {len(kinds[kind])} types")

    gold_script(args, files, work)
    gate_script(args, kinds, work)
    for side in ("gold", "gate"):
        log(f"reading the {side} design")
        before = resource_children()
        run_tool(["yosys", "-q", "-l", f"{side}.log", "-s", f"{side}.ys"], work, f"{side}.out",
                 f"yosys {side}", args.timeout)
        cpu[side] = resource_children() - before
        problems = check_problems(work / f"{side}_check.txt")
        if problems:
            raise LecError(f"yosys check found {problems} problems in the {side} design, see {side}_check.txt")

    # Match the registers and the macros by name
    top = args.top
    gold_module = load_module(work / "gold.json", top)
    gate_module = load_module(work / "gate.json", top)
    failures = []
    for side, module, allowed in (("gold", gold_module, set(args.macros)),
                                  ("gate", gate_module, set(args.macros) | set(kinds["flop"]))):
        for cell in foreign_cells(module, allowed):
            failures.append(f"{side} cell {cell} has no logic model")
    pairs, unnamed, unmatched_gold, unmatched_gate, ambiguous, shared = match_registers(
        gold_registers(gold_module), gate_registers(gate_module))
    unmatched_gate = sorted(unmatched_gate + unnamed)
    log(f"registers: {len(pairs)} matched by name, {len(unmatched_gold)} gold and {len(unmatched_gate)} gate "
        f"unmatched, {len(unnamed)} of them without a name")
    for label, items in (("unmatched gold register", unmatched_gold), ("unmatched gate register", unmatched_gate),
                         ("gate register with several gold names", ambiguous),
                         ("gold register named by several gate registers", shared)):
        for item in items:
            failures.append(f"{label} {item}")
    gold_macros = macro_instances(gold_module, set(args.macros))
    gate_macros = macro_instances(gate_module, set(args.macros))
    log(f"macros: {len(gold_macros)} in gold, {len(gate_macros)} in gate")
    for name in sorted(set(gold_macros) ^ set(gate_macros)):
        failures.append(f"macro {name} only in {'gold' if name in gold_macros else 'gate'}")
    for name in sorted(set(gold_macros) & set(gate_macros)):
        if gold_macros[name] != gate_macros[name]:
            failures.append(f"macro {name} is a {gold_macros[name]} in gold and a {gate_macros[name]} in gate")
    gold_ports = {name: (port["direction"], len(port["bits"])) for name, port in gold_module["ports"].items()}
    gate_ports = {name: (port["direction"], len(port["bits"])) for name, port in gate_module["ports"].items()}
    for name in sorted(set(gold_ports) | set(gate_ports)):
        if gold_ports.get(name) != gate_ports.get(name):
            failures.append(f"port {name} is {gold_ports.get(name)} in gold and {gate_ports.get(name)} in gate")
    register_failures = [failure for failure in failures if " register " in failure]
    if args.sequential:
        # Leave every register to the sequential proof, only macros are cut
        pairs = {}
        failures = [failure for failure in failures if failure not in register_failures]
    with open(work / "unmatched.txt", "w") as listing:
        listing.write("".join(f"{failure}\n" for failure in failures))
    if failures:
        for failure in failures[:50]:
            log(f"FAIL {failure}")
        raise LecError(f"{len(failures)} points do not match, see unmatched.txt, no proof was run")

    # Cut both sides at the registers and the macros and compare the cones
    flop_types = set(kinds["flop"])
    map_files(args, work, flop_types)
    miter_script(args, work)
    point_names = name_registers(work, pairs)
    with open(work / "registers.txt", "w") as listing:
        for gate_cell, gold_cell in sorted(pairs.items()):
            listing.write(f"{gate_cell} {gold_cell}\n")
    log("cutting both sides at the registers and macros")
    before = resource_children()
    run_tool(["yosys", "-q", "-l", "miter.log", "-s", "miter.ys"], work, "miter.out", "yosys cut", args.timeout)
    cpu["cut"] = resource_children() - before
    gold_io = blif_ports(work / "gold.blif")
    gate_io = blif_ports(work / "gate.blif")
    if gold_io != gate_io:
        raise LecError("the cut designs have different inputs or outputs")
    before = resource_children()
    if args.sequential:
        log(f"comparing {len(gold_io[1])} outputs over {len(gold_io[0])} inputs by sequential induction "
            f"with abc, every register of both sides starting at zero")
        command = f"miter gold.blif gate.blif; strash; zero; dprove -v -T {args.timeout}"
    else:
        log(f"comparing {len(gold_io[1])} outputs over {len(gold_io[0])} inputs with abc")
        command = f"cec -T {args.timeout} -C {args.conflicts} gold.blif gate.blif"
    run_tool(["yosys-abc", "-c", command], work, "cec.log", "abc", args.timeout + 60)
    cpu["proof"] = resource_children() - before
    text = (work / "cec.log").read_text(errors="replace")
    found = CEC_RESULT.findall(text)
    if len(found) != 1:
        raise LecError("abc printed no verdict, see cec.log")
    total = sum(cpu.values())
    times = ", ".join(f"{step} {seconds:.1f} s" for step, seconds in cpu.items())
    if found[0] != "equivalent":
        for line in text.splitlines():
            if "Output" in line or "NOT EQUIVALENT" in line or "UNDECIDED" in line:
                log(re.sub(r"lec_reg_\d+", lambda found: point_names.get(found.group(0), found.group(0)), line.strip()))
        log(f"{top} FAILED, abc: networks are {found[0]} (CPU {total:.1f} s)")
        return 1
    log(f"CPU time: {times}")
    if args.sequential:
        log(f"{top} PASSED by sequential proof from the zero state, {len(gate_macros)} macros, "
            f"{len(register_failures)} registers unmatched by name (CPU {total:.1f} s)")
    else:
        log(f"{top} PASSED, {len(pairs)} registers, {len(gate_macros)} macros and "
            f"{len(gold_io[1]) - 2 * len(pairs)} outputs equivalent (CPU {total:.1f} s)")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except LecError as error:
        log(f"FAILED, {error}")
        sys.exit(1)
