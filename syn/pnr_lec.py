#!/usr/bin/env python3
# Equivalence of a laid-out netlist with the RTL

import argparse
import functools
import json
import re
import resource
import shutil
import subprocess
import sys
from pathlib import Path

STD_LIB_GROUPS = ("AO", "INVBUF", "OA", "SIMPLE")
PHYSICAL_CELLS = re.compile(r"^(TAPCELL|FILLER|FILLERxp5|DECAP)\w*_ASAP7_75t_\w+$")
FLOP_Q = re.compile(r"^DFFHQx\d+_ASAP7_75t_\w+$")
FLOP_QN = re.compile(r"^DFFHQNx\d+_ASAP7_75t_\w+$")
INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(", re.M)
REG_SUFFIX = re.compile(r"\$_[A-Z0-9_]+_$")
SIM_CYCLES = 2000
SIM_WORDS = 8
HELD_WORDS = 48
HELD_ATTEMPTS = 40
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


def cpu_seconds():
    # Count this process and every finished tool it ran
    total = 0.0
    for who in (resource.RUSAGE_SELF, resource.RUSAGE_CHILDREN):
        usage = resource.getrusage(who)
        total += usage.ru_utime + usage.ru_stime
    return total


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
        "wreduce",
        "peepopt",
        "opt_clean",
        "alumacc",
        "share",
        "opt",
        "memory -nomap",
        "opt_clean",
        "memory_map",
        "opt",
        "opt_dff -sat",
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
            # A single bit inside a generate block, such as g_level[1].u_level.flag, keeps its
            # plain name besides the indexed one
            if len(bits) == 1 and offset == 0:
                names.setdefault(bit, []).append(name)
                if "[" not in name:
                    continue
            names.setdefault(bit, []).append(f"{name}[{offset + (len(bits) - 1 - index if upto else index)}]")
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
    # Pair each gate flop with the one gold flop that carries its name
    by_name = {}
    for cell_name, labels in gold.items():
        for label in labels:
            by_name.setdefault(label, set()).add(cell_name)
    pairs = {}
    leftover_gate = []
    for gate_cell, base in sorted(gate.items()):
        candidates = by_name.get(base, set())
        if len(candidates) == 1 and next(iter(candidates)) not in pairs.values():
            pairs[gate_cell] = next(iter(candidates))
        else:
            leftover_gate.append(gate_cell)
    leftover_gold = sorted(set(gold) - set(pairs.values()))
    return pairs, leftover_gold, leftover_gate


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
        "techmap -map lec_map.v c:lec_*",
        "expose -evert t:rtm_lec_reg " + " ".join(f"t:{macro}" for macro in args.macros),
        "design -save cut",
        "hierarchy -top gold",
        "setundef -undriven -zero",
        "techmap",
        "aigmap",
        "opt_clean",
        "write_blif gold.blif",
        "design -load cut",
        "hierarchy -top gate",
        "techmap",
        "aigmap",
        "opt_clean",
        "write_blif gate.blif",
    ]
    (work / "miter.ys").write_text("\n".join(lines) + "\n")


def read_blif(path):
    # Return the inputs, the outputs and the covers of a flat BLIF model
    inputs, outputs, covers = [], [], []
    lines = path.read_text().replace("\\\n", " ").splitlines()
    cover = None
    for line in lines:
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if fields[0] == ".inputs":
            inputs += fields[1:]
        elif fields[0] == ".outputs":
            outputs += fields[1:]
        elif fields[0] == ".names":
            cover = (fields[1:-1], fields[-1], [])
            covers.append(cover)
        elif fields[0] in (".model", ".end"):
            cover = None
        elif fields[0].startswith("."):
            raise LecError(f"{path.name} has an unexpected {fields[0]} line")
        elif cover is not None:
            cover[2].append(fields)
        else:
            raise LecError(f"{path.name} has a cover row outside .names")
    return inputs, outputs, covers


def undriven_nets(path):
    inputs, outputs, covers = read_blif(path)
    driven = set(inputs) | {cover[1] for cover in covers}
    read = {source for cover in covers for source in cover[0]} | set(outputs)
    return sorted(read - driven)


@functools.lru_cache(maxsize=4)
def and_network(path):
    # Turn the covers of an and-inverter BLIF into index arrays, one group per logic level
    inputs, outputs, covers = read_blif(path)
    index = {name: position for position, name in enumerate(["$lec_one"] + inputs)}
    pending = {cover[1]: cover for cover in covers}
    nodes = []
    state = {}
    for net in list(pending):
        stack = [(net, False)]
        while stack:
            current, expanded = stack.pop()
            if current in index or state.get(current) == 2:
                continue
            if current not in pending:
                raise LecError(f"net {current} of {path.name} has no driver")
            if expanded:
                state[current] = 2
                index[current] = len(index)
                nodes.append(pending[current])
                continue
            if state.get(current) == 1:
                raise LecError(f"combinational loop through {current} in {path.name}")
            state[current] = 1
            stack.append((current, True))
            stack.extend((source, False) for source in pending[current][0])
    levels = [0] * len(index)
    rows = []
    for sources, target, cover_rows in nodes:
        if len(sources) > 2 or len(cover_rows) > 1:
            raise LecError(f"cover of {target} in {path.name} is not a single and gate")
        if not cover_rows:
            pattern, invert = "", True
        else:
            pattern, invert = ("".join(cover_rows[0][:-1]), cover_rows[0][-1] == "0")
        operands = [(index[source], literal == "0") for source, literal in zip(sources, pattern)
                    if literal != "-"]
        while len(operands) < 2:
            operands.append((0, False))
        level = 1 + max(levels[operand] for operand, _inverted in operands)
        levels[index[target]] = level
        rows.append((level, index[target], operands[0][0], operands[0][1], operands[1][0], operands[1][1], invert))
    import numpy
    groups = []
    for level in sorted({row[0] for row in rows}):
        chosen = numpy.array([row[1:] for row in rows if row[0] == level], dtype=numpy.int64)
        ones = numpy.uint64(0xFFFFFFFFFFFFFFFF)
        groups.append((chosen[:, 0], chosen[:, 1], numpy.where(chosen[:, 2] != 0, ones, numpy.uint64(0))[:, None],
                       chosen[:, 3], numpy.where(chosen[:, 4] != 0, ones, numpy.uint64(0))[:, None],
                       numpy.where(chosen[:, 5] != 0, ones, numpy.uint64(0))[:, None]))
    return inputs, index, groups


def mix(keys, salt, words):
    # Hash the input keys with a salt into one random word per run group
    import numpy
    with numpy.errstate(over="ignore"):
        mixed = keys[:, None] ^ (numpy.uint64(salt * 0x9E3779B97F4A7C15 % 2**64)
                                 + numpy.arange(words, dtype=numpy.uint64)[None, :] * numpy.uint64(0xBF58476D1CE4E5B9))
        mixed = (mixed ^ (mixed >> numpy.uint64(31))) * numpy.uint64(0x94D049BB133111EB)
        mixed = (mixed ^ (mixed >> numpy.uint64(29))) * numpy.uint64(0xBF58476D1CE4E5B9)
        return mixed ^ (mixed >> numpy.uint64(32))


def register_signatures(path, cycles, words, seed, combinational=False, classes=None, held=None, biased=False):
    # Simulate the cut design as a sequential one, every register starting at zero, or
    # evaluate the data inputs of the registers once for random register values, the
    # same value for the registers of one class and the held value for a held register
    import hashlib
    import numpy
    inputs, index, groups = and_network(path)
    if combinational:
        registers = sorted(name[:-2] for name in inputs if name.endswith(".Q") and name.startswith("lec_"))
        values = numpy.zeros((len(index), words), dtype=numpy.uint64)
        values[0, :] = numpy.uint64(0xFFFFFFFFFFFFFFFF)
        for name in inputs:
            key = name
            if classes and name.endswith(".Q") and name[:-2] in classes:
                key = f"class {classes[name[:-2]]}"
            if held and name.endswith(".Q") and name[:-2] in held:
                values[index[name]] = numpy.uint64(0xFFFFFFFFFFFFFFFF if held[name[:-2]] else 0)
                continue
            digest = int.from_bytes(hashlib.sha256(f"{seed}:{key}".encode()).digest()[:8], "little")
            draws = numpy.random.default_rng(digest).integers(0, 2**64, (8, words), dtype=numpy.uint64)
            values[index[name]] = draws[0]
            if biased:
                # Make a third of the words mostly zeros and a third mostly ones, so that
                # a long carry or a wide compare can also meet its rare case
                values[index[name], 1::3] = functools.reduce(numpy.bitwise_and, draws)[1::3]
                values[index[name], 2::3] = functools.reduce(numpy.bitwise_or, draws)[2::3]
        for targets, first, first_invert, second, second_invert, invert in groups:
            values[targets] = ((values[first] ^ first_invert) & (values[second] ^ second_invert)) ^ invert
        return {name: tuple(values[index[f"{name}.D"]].tolist()) for name in registers}
    registers = sorted(name[:-2] for name in inputs if name.endswith(".Q") and name.startswith("lec_"))
    state_rows = numpy.array([index[f"{name}.Q"] for name in registers], dtype=numpy.int64)
    next_rows = numpy.array([index[f"{name}.D"] for name in registers], dtype=numpy.int64)
    free = [name for name in inputs if not (name.endswith(".Q") and name[:-2] in set(registers))]
    free_rows = numpy.array([index[name] for name in free], dtype=numpy.int64)
    keys = numpy.array([int.from_bytes(hashlib.sha256(f"{seed}:{name}".encode()).digest()[:8], "little")
                        for name in free], dtype=numpy.uint64)
    reset = [position for position, name in enumerate(free) if name == "rst_n"]
    values = numpy.zeros((len(index), words), dtype=numpy.uint64)
    values[0, :] = numpy.uint64(0xFFFFFFFFFFFFFFFF)
    state = numpy.zeros((len(registers), words), dtype=numpy.uint64)
    digest = numpy.zeros((len(registers), words), dtype=numpy.uint64)
    settled = numpy.zeros((len(registers), words), dtype=numpy.uint64)
    varying = numpy.zeros(len(registers), dtype=bool)
    with numpy.errstate(over="ignore"):
        rare_runs = mix(keys, -1, words) & mix(keys, -2, words)
        frequent_runs = mix(keys, -3, words) & ~rare_runs
        for cycle in range(cycles):
            # Draw the same value for an input of the same name on both sides, each run
            # with its own bias per input, so that rare events such as a line end occur too
            draws = [mix(keys, cycle * 17 + salt, words) for salt in range(8)]
            rare = functools.reduce(numpy.bitwise_and, draws)
            frequent = functools.reduce(numpy.bitwise_or, draws)
            mixed = (rare & rare_runs) | (frequent & frequent_runs) | (draws[0] & ~(rare_runs | frequent_runs))
            for position in reset:
                mixed[position, :] = numpy.uint64(0) if cycle < 2 else numpy.uint64(0xFFFFFFFFFFFFFFFF)
            values[free_rows] = mixed
            values[state_rows] = state
            for targets, first, first_invert, second, second_invert, invert in groups:
                values[targets] = ((values[first] ^ first_invert) & (values[second] ^ second_invert)) ^ invert

            # Fold the register values into a running digest and note which ones change
            digest = digest * numpy.uint64(0x100000001B3) + state
            if cycle == 2:
                settled = state.copy()
            elif cycle > 2:
                varying |= (state != settled).any(axis=1)
            state = values[next_rows].copy()
    return {name: (tuple(digest[position].tolist()), bool(varying[position]), tuple(settled[position].tolist()))
            for position, name in enumerate(registers)}


def rewrite_blif(source, target, renames, buffers, only=None):
    # Rename nets, merge inputs that now share a name and add buffered outputs, keeping
    # only the outputs in only when it is given
    text = source.read_text().replace("\\\n", " ")
    out = []
    for line in text.splitlines():
        fields = line.split()
        if fields and fields[0] in (".inputs", ".outputs", ".names"):
            names = [renames.get(name, name) for name in fields[1:]]
            if fields[0] == ".inputs":
                names = [name for name in dict.fromkeys(names) if not name.startswith("$lec_const")]
            if fields[0] == ".outputs":
                names += [output for output, _source in buffers]
                if only is not None:
                    names = [name for name in names if name in only]
            line = " ".join([fields[0]] + names)
        if fields and fields[0] == ".end":
            out += [".names $lec_const0", ".names $lec_const1", "1"]
            for output, buffered in buffers:
                out.append(f".names {buffered} {output}")
                out.append("1 1")
        out.append(line)
    target.write_text("\n".join(out) + "\n")


def held_value(trace, mask):
    # The one value a register showed after reset in every run, or None
    _digest, varying, settled = trace
    if not varying and len(set(settled)) == 1 and settled[0] in (0, mask):
        return 1 if settled[0] else 0
    return None


def trace_classes(traces):
    # Group the registers that change and follow the same values
    groups = {}
    for name, trace in traces.items():
        if trace[1]:
            groups.setdefault(trace, []).append(name)
    return {name: number for number, members in enumerate(groups.values()) if len(members) > 1
            for name in members}


def settle_held(paths, held, words):
    # Drop every held value that a data input leaves for random values of the other registers,
    # until the rest hold each other
    mask = 0xFFFFFFFFFFFFFFFF
    held = dict(held)
    for round_number in range(1000):
        data = {}
        for path in paths:
            signatures = register_signatures(path, 1, words, 100 + round_number, combinational=True, held=held,
                                             biased=True)
            for name, signature in signatures.items():
                data.setdefault(name, []).append(signature)
        broken = [name for name, value in held.items()
                  if any(set(signature) != {mask if value else 0} for signature in data.get(name, []))]
        if not broken:
            return held
        for name in broken:
            del held[name]
    raise LecError("the held registers did not settle")


def resolve_leftovers(leftover_gold, leftover_gate, pair_names, gold_traces, gate_traces, mask,
                      gold_data, gate_data, held, point_names):
    # Pair the remaining registers by their simulated values, which the proof then checks
    def nearest(name, candidates):
        # Prefer a bit of the same register next to the left-over one, as a sign copy is
        found = re.match(r"(?:gate )?(.*)\[(\d+)\]", REG_SUFFIX.sub("", point_names[name]))

        def distance(candidate):
            other = re.match(r"(?:gate )?(.*)\[(\d+)\]", REG_SUFFIX.sub("", point_names[candidate]))
            if found and other and found.group(1) == other.group(1):
                return abs(int(found.group(2)) - int(other.group(2)))
            return 1 << 30
        return sorted(candidates, key=distance)

    def constant(trace):
        return held_value(trace, mask) is not None

    def holds(name, renames, buffers):
        value = f"$lec_const{held[name]}"
        renames[f"{name}.Q"] = value
        buffers += [(f"{name}.D", value), (f"{name}.C", "clk")]
        report.append(f"{name} holds {held[name]} by simulation")

    def copy_of(name, trace, data, other_traces):
        # A copy of a register computes the same data input on its own side with the held
        # registers at their values, or failing that follows the same values
        copies = [other for other in pair_names if data.get(other) == data[name]] if len(set(data[name])) > 1 else []
        if not copies and name not in held:
            copies = [other for other in pair_names if other_traces.get(other) == trace]
        return nearest(name, copies)

    renames_gate, renames_gold = {}, {}
    buffers_gate, buffers_gold = [], []
    report, unresolved = [], []
    free_gold = list(leftover_gold)
    for gate_name in leftover_gate:
        trace = gate_traces[gate_name]
        same = [name for name in free_gold if gold_traces[name] == trace]
        twins = [name for name in leftover_gate if gate_traces[name] == trace]
        if same and (not constant(trace) or (len(same) == 1 and len(twins) == 1)):
            gold_name = same[0]
            free_gold.remove(gold_name)
            for pin in ("Q", "D", "C"):
                renames_gate[f"{gate_name}.{pin}"] = f"{gold_name}.{pin}"
            report.append(f"{gate_name} paired with {gold_name} by simulation")
            continue
        copies = copy_of(gate_name, trace, gate_data, gold_traces)
        if copies:
            renames_gate[f"{gate_name}.Q"] = f"{copies[0]}.Q"
            buffers_gold += [(f"{gate_name}.D", f"{copies[0]}.D"), (f"{gate_name}.C", f"{copies[0]}.C")]
            report.append(f"{gate_name} is a copy of {copies[0]} by simulation")
            continue
        if gate_name in held:
            holds(gate_name, renames_gate, buffers_gold)
            continue
        unresolved.append(gate_name)
    for gold_name in free_gold:
        trace = gold_traces[gold_name]
        copies = copy_of(gold_name, trace, gold_data, gate_traces)
        if copies:
            renames_gold[f"{gold_name}.Q"] = f"{copies[0]}.Q"
            buffers_gate += [(f"{gold_name}.D", f"{copies[0]}.D"), (f"{gold_name}.C", f"{copies[0]}.C")]
            report.append(f"{gold_name} is a copy of {copies[0]} by simulation")
            continue
        if gold_name in held:
            holds(gold_name, renames_gold, buffers_gate)
            continue
        unresolved.append(gold_name)
    # A paired register that holds one value is compared with that value on the gate side too
    for name in pair_names:
        if name in held:
            value = f"$lec_const{held[name]}"
            renames_gold[f"{name}.Q"] = renames_gate[f"{name}.Q"] = value
            buffers_gold.append((f"{name}.H", value))
            buffers_gate.append((f"{name}.H", f"{name}.D"))
            report.append(f"{name} holds {held[name]} by simulation")
    return (renames_gold, buffers_gold), (renames_gate, buffers_gate), report, unresolved


def leftover_points(point_names, side):
    return [point for point in point_names if point.startswith(f"lec_{side}_")]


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


def name_registers(work, pairs, leftover_gold, leftover_gate):
    # Give each register pair the same name on both sides and every other register its own
    order = {gold_cell: index for index, gold_cell in enumerate(sorted(set(pairs.values())))}
    gold_names = {gold_cell: f"lec_reg_{index}" for gold_cell, index in order.items()}
    gold_names.update({cell: f"lec_gold_{index}" for index, cell in enumerate(leftover_gold)})
    gate_names = {gate_cell: gold_names[gold_cell] for gate_cell, gold_cell in pairs.items()}
    gate_names.update({cell: f"lec_gate_{index}" for index, cell in enumerate(leftover_gate)})
    rename_cells(work / "gold.il", work / "gold_named.il",
                 {rtlil_id(cell): "\\" + name for cell, name in gold_names.items()})
    rename_cells(work / "gate.il", work / "gate_named.il",
                 {rtlil_id(cell): "\\" + name for cell, name in gate_names.items()})
    described = {name: cell for cell, name in gold_names.items()}
    described.update({name: f"gate {cell}" for cell, name in gate_names.items() if name.startswith("lec_gate_")})
    return described


def map_files(args, work, gate_types):
    # Map the flops of both sides to one register model, with an inverted output built in logic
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
    args = parser.parse_args()
    args.root = args.root.resolve()
    args.netlist = args.netlist.resolve()
    args.macro_libs = [args.lib_dir / f"{macro}.lib" for macro in args.macros]
    args.std_libs = [next(iter(sorted(args.lib_dir.glob(f"asap7sc7p5t_{group}_RVT_SS_nldm_*.lib*"))), None)
                     for group in STD_LIB_GROUPS]
    args.seq_lib = next(iter(sorted(args.lib_dir.glob("asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib"))), None)
    try:
        return check(args)
    except LecError as error:
        log(f"{args.top} FAILED, {error}")
        return 1


def check(args):
    work = args.work
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    missing = [str(path) for path in [args.netlist, args.seq_lib, *args.std_libs, *args.macro_libs]
               if path is None or not Path(path).is_file()]
    if missing:
        raise LecError("missing input: " + ", ".join(missing))
    files, listing = unit_files(args.root, args.top)
    log(f"{args.top}: gold from {listing.relative_to(args.root)} with {args.params or 'default parameters'}")
    log(f"{args.top}: gate {args.netlist}")
    cpu = {}
    start = cpu_seconds()

    # Count the gate cells by kind
    kinds = gate_inventory(args.netlist, set(args.macros))
    for kind in ("logic", "flop", "macro", "physical"):
        log(f"gate {kind} cells: {sum(kinds[kind].values())} of {len(kinds[kind])} types")

    # Read both sides into flat netlists
    gold_script(args, files, work)
    gate_script(args, kinds, work)
    for side in ("gold", "gate"):
        log(f"reading the {side} design")
        before = cpu_seconds()
        run_tool(["yosys", "-q", "-l", f"{side}.log", "-s", f"{side}.ys"], work, f"{side}.out",
                 f"yosys {side}", args.timeout)
        cpu[side] = cpu_seconds() - before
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
    pairs, leftover_gold, leftover_gate = match_registers(gold_registers(gold_module), gate_registers(gate_module))
    unnamed = [cell for cell in leftover_gate if UNNAMED.match(cell)]
    log(f"registers: {len(pairs)} paired by name, {len(leftover_gold)} gold and {len(leftover_gate)} gate "
        f"left over ({len(unnamed)} gate registers without a name)")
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
    point_names = name_registers(work, pairs, leftover_gold, leftover_gate)
    log("cutting both sides at the registers and macros")
    before = cpu_seconds()
    run_tool(["yosys", "-q", "-l", "miter.log", "-s", "miter.ys"], work, "miter.out", "yosys cut", args.timeout)
    cpu["cut"] = cpu_seconds() - before
    # Refuse a net without a driver on either side
    for side in ("gold", "gate"):
        floating = undriven_nets(work / f"{side}.blif")
        if floating:
            raise LecError(f"{len(floating)} nets of the cut {side} design have no driver, "
                           f"for example {floating[0]}")
    # Pair the left-over registers by simulation and edit the cut netlists to match
    by_name = [f"{gate_cell} {gold_cell} by name" for gate_cell, gold_cell in sorted(pairs.items())]
    for side in ("gold", "gate"):
        (work / f"{side}.blif").rename(work / f"{side}_cut.blif")
    cut = [work / "gold_cut.blif", work / "gate_cut.blif"]
    pair_names = [point for point in point_names if point.startswith("lec_reg_")]
    describe = functools.partial(re.sub, r"lec_[a-z]+_\d+",
                                 lambda found: point_names.get(found.group(0), found.group(0)))
    mask = 0xFFFFFFFFFFFFFFFF
    candidates, pair_values, refuted_names = {}, {}, set()
    if leftover_gold or leftover_gate:
        log(f"simulating both sides for {SIM_CYCLES} cycles to pair the {len(leftover_gold)} gold and "
            f"{len(leftover_gate)} gate registers left over")
        before = cpu_seconds()
        gold_traces = register_signatures(cut[0], SIM_CYCLES, SIM_WORDS, 1)
        gate_traces = register_signatures(cut[1], SIM_CYCLES, SIM_WORDS, 1)
        cpu["simulation"] = cpu_seconds() - before
        # Take every left-over register that held one value after reset in every run as a
        # candidate for that value. A paired register that held the same value on both sides
        # becomes a candidate only when it feeds a point that the proof finds different.
        for name in leftover_points(point_names, "gold"):
            candidates[name] = held_value(gold_traces[name], mask)
        for name in leftover_points(point_names, "gate"):
            candidates[name] = held_value(gate_traces[name], mask)
        candidates = {name: value for name, value in candidates.items() if value is not None}
        for name in pair_names:
            value = held_value(gold_traces[name], mask)
            if value is not None and value == held_value(gate_traces[name], mask):
                pair_values[name] = value
    dropped = []
    cpu["proof"] = 0.0
    for attempt in range(1, HELD_ATTEMPTS + 1):
        guesses = {}
        pairing = list(by_name)
        if leftover_gold or leftover_gate:
            before = cpu_seconds()
            held = settle_held(cut, candidates, HELD_WORDS)
            gold_data = register_signatures(cut[0], 1, SIM_WORDS, 2, combinational=True,
                                            classes=trace_classes(gold_traces), held=held)
            gate_data = register_signatures(cut[1], 1, SIM_WORDS, 2, combinational=True,
                                            classes=trace_classes(gate_traces), held=held)
            cpu["simulation"] += cpu_seconds() - before
            gold_edit, gate_edit, report, unresolved = resolve_leftovers(
                leftover_points(point_names, "gold"), leftover_points(point_names, "gate"), pair_names,
                gold_traces, gate_traces, mask, gold_data, gate_data, held, point_names)
            guesses = {line.split()[0]: line for line in report}
            guesses.update({line.split()[-3]: line for line in report if " paired with " in line})
            pairing += [describe(line) for line in report]
            held_pairs = sum(1 for name in pair_names if name in held)
            log(f"attempt {attempt}: {len(held)} of {len(candidates)} held values kept ({held_pairs} of paired "
                f"registers), {len(report) - held_pairs} left-over registers paired by simulation, "
                f"{len(unresolved)} unmatched")
            for name in unresolved:
                log(f"FAIL unmatched register {point_names[name]}")
            with open(work / "unmatched.txt", "w") as listing:
                listing.write("".join(f"unmatched register {point_names[name]}\n" for name in unresolved))
                listing.write("".join(f"{line}\n" for line in dropped))
            if unresolved:
                raise LecError(f"{len(unresolved)} registers have no partner, see unmatched.txt, no proof was run")
        else:
            held, gold_edit, gate_edit = {}, ({}, []), ({}, [])
        for side, (renames, buffers) in (("gold", gold_edit), ("gate", gate_edit)):
            rewrite_blif(work / f"{side}_cut.blif", work / f"{side}.blif", renames, buffers)
        with open(work / "registers.txt", "w") as listing:
            listing.write("".join(f"{line}\n" for line in pairing))
        gold_io = blif_ports(work / "gold.blif")
        gate_io = blif_ports(work / "gate.blif")
        if gold_io != gate_io:
            raise LecError("the cut designs have different inputs or outputs")

        # Prove every output equal
        log(f"comparing {len(gold_io[1])} outputs over {len(gold_io[0])} inputs with abc")
        verdict, failing, text = run_cec(args, work, "gold.blif", "gate.blif", "cec.log", cpu)
        if verdict == "equivalent":
            break
        for line in text.splitlines():
            if "Output" in line or "NOT EQUIVALENT" in line or "UNDECIDED" in line:
                log(describe(line.strip()))

        # Drop a held value that the proof refutes and try again. A difference elsewhere counts
        # only once the held values alone are proved to hold each other.
        def refuted_points(points):
            return [point for point, pin in points if point in held and (pin == "H" or not point.startswith("lec_reg_"))]
        refuted = refuted_points(failing)
        if not refuted and held and verdict == "NOT EQUIVALENT":
            kept = {f"{name}.{pin}" for name in held for pin in ("D", "H")}
            for side, (renames, buffers) in (("gold", gold_edit), ("gate", gate_edit)):
                rewrite_blif(work / f"{side}_cut.blif", work / f"{side}_held.blif", renames, buffers, kept)
            log("proving the held values alone")
            held_verdict, held_failing, _text = run_cec(args, work, "gold_held.blif", "gate_held.blif",
                                                        "cec_held.log", cpu)
            if held_verdict != "equivalent":
                refuted = refuted_points(held_failing)
                if not refuted:
                    raise LecError(f"abc left the held values {held_verdict}, see cec_held.log")
        if refuted:
            for point in refuted:
                line = f"{describe(guesses[point])} refuted by abc in attempt {attempt}"
                log(line)
                dropped.append(line)
                candidates.pop(point)
                refuted_names.add(point)
            continue

        # Add the paired registers that held one value and feed a failing point
        cone = set()
        for side in ("gold", "gate"):
            cone |= input_cone(work / f"{side}.blif", re.findall(r"Output (\S+): Value", text))
        added = sorted(name for name in pair_values if f"{name}.Q" in cone
                       and name not in candidates and name not in refuted_names)
        if added and verdict == "NOT EQUIVALENT":
            log(f"adding {len(added)} paired registers that held one value and feed the failing point")
            candidates.update({name: pair_values[name] for name in added})
            continue
        for point, _pin in failing:
            if point in guesses and not point.startswith("lec_reg_"):
                log(f"the simulation guess '{describe(guesses[point])}' is wrong or not inductive: "
                    f"with every other pair equal, its data input differs on the two sides")
            elif guesses:
                log(f"the failing point is not a guess of simulation, but any of the {len(guesses)} "
                    f"guesses in registers.txt that feeds it can cause the difference too")
        with open(work / "registers.txt", "a") as listing:
            listing.write(f"abc: networks are {verdict}\n")
        log(f"{top} FAILED, abc: networks are {verdict} (CPU {cpu_seconds() - start:.1f} s)")
        return 1
    else:
        raise LecError(f"the held values did not settle in {HELD_ATTEMPTS} proofs, see unmatched.txt")
    total = cpu_seconds() - start
    times = ", ".join(f"{step} {seconds:.1f} s" for step, seconds in cpu.items())
    with open(work / "registers.txt", "a") as listing:
        listing.write("".join(f"{line}\n" for line in dropped))
    log(f"CPU time: {times}")
    held_count = len(held)
    log(f"{top} PASSED, {len(pairing) - sum(1 for name in pair_names if name in held)} registers "
        f"({len(pairs)} paired by name, {held_count} held values proved), {len(gate_macros)} macros, "
        f"{len(gold_io[1])} compared outputs (CPU {total:.1f} s)")
    return 0


def input_cone(path, outputs):
    # Inputs that the named outputs of a BLIF model depend on
    inputs, _outputs, covers = read_blif(path)
    drivers = {cover[1]: cover[0] for cover in covers}
    seen, stack = set(), list(outputs)
    while stack:
        net = stack.pop()
        if net in seen:
            continue
        seen.add(net)
        stack.extend(drivers.get(net, []))
    return seen & set(inputs)


def run_cec(args, work, gold, gate, log_name, cpu):
    # Run abc cec and return its verdict, the failing points and its log
    before = cpu_seconds()
    command = f"cec -T {args.timeout} -C {args.conflicts} {gold} {gate}"
    run_tool(["yosys-abc", "-c", command], work, log_name, "abc", args.timeout + 60)
    cpu["proof"] += cpu_seconds() - before
    text = (work / log_name).read_text(errors="replace")
    found = CEC_RESULT.findall(text)
    if len(found) != 1:
        raise LecError(f"abc printed no verdict, see {log_name}")
    failing = re.findall(r"Output (lec_[a-z]+_\d+)\.([DCH])\b", text)
    return found[0], failing, text

if __name__ == "__main__":
    sys.exit(main())
