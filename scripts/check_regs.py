#!/usr/bin/env python3
"""Register header check against the shared RTL definitions."""

import argparse
import os
import random
import re
import shutil
import subprocess
import sys
import tempfile

# Names of rtm_defs.vh that software sees under the same name
EXACT_PREFIXES = ("RTM_REG_", "RTM_RST_", "RTM_OUT_", "RTM_PASS_", "RTM_CH_RD", "RTM_CH_WR",
                  "RTM_COPY_")
EXACT_NAMES = (
    "RTM_ID_VALUE", "RTM_DQ_DEPTH", "RTM_CQ_DEPTH", "RTM_MAX_LEVELS", "RTM_MIN_LEVEL_DIM",
    "RTM_BEAT_BYTES", "RTM_MAX_BURST", "RTM_KERNEL_SUM", "RTM_IRQ_W", "RTM_FLOW_FRAC",
    "RTM_DU_FRAC", "RTM_LUMA_FRAC", "RTM_GRAD_FRAC", "RTM_NUM_CTX", "RTM_PAGE_STRIDE",
    "RTM_CMPL_W", "RTM_AXI_ID_W", "RTM_AXI_ID_CTX_BIT", "RTM_SCHED_EQUAL", "RTM_SCHED_CTX0_HIGH",
    "RTM_SCHED_CTX1_HIGH",
)

# Names of rtm_defs.vh that give a bit or field position
FIELD_PREFIXES = (
    "RTM_CMD_", "RTM_STATUS_", "RTM_STICKY_", "RTM_IRQ_", "RTM_ERR_", "RTM_FLAG_", "RTM_MODE_",
    "RTM_ATTR_", "RTM_CQS_", "RTM_FLOW_U_", "RTM_FLOW_V_", "RTM_G_", "RTM_SCHED_MODE_",
    "RTM_GSTATUS_", "RTM_GCMD_",
)

# Header field prefix to the register or memory word that holds it
FIELD_GROUPS = (
    ("RTM_BUILD_STAGES", "BUILD_STAGES"),
    ("RTM_BUILD_CHAIN_W", "BUILD_STAGES"),
    ("RTM_BUILD_CHAINS", "BUILD_STAGES"),
    ("RTM_BUILD_LINE_W", "BUILD_LINES"),
    ("RTM_BUILD_MAX_WIDTH", "BUILD_LINES"),
    ("RTM_BUILD_SPAD", "BUILD_OPTIONS"),
    ("RTM_BUILD_POST", "BUILD_OPTIONS"),
    ("RTM_BUILD_TRI", "BUILD_OPTIONS"),
    ("RTM_CMD_", "CMD"),
    ("RTM_STATUS_", "STATUS"),
    ("RTM_SCHED_", "SCHED"),
    ("RTM_GSTATUS_", "GSTATUS"),
    ("RTM_GCMD_", "GCMD"),
    ("RTM_STICKY_", "STICKY"),
    ("RTM_IRQ_", "IRQ_RAW"),
    ("RTM_ERR_", "ERR_STATUS"),
    ("RTM_FLAG_", "DESC_FLAGS"),
    ("RTM_SIZE_", "SIZE"),
    ("RTM_MODE_", "MODE"),
    ("RTM_CAPS_", "CAPS"),
    ("RTM_THRESH_", "THRESH"),
    ("RTM_BUDGET_", "BUDGET"),
    ("RTM_ALPHA2_", "ALPHA2"),
    ("RTM_KERNEL_", "PYR_KERNEL"),
    ("RTM_PREFILTER_", "PREFILTER"),
    ("RTM_DERIV_", "DERIV"),
    ("RTM_CONF_MAP_", "CONF_MAP"),
    ("RTM_ATTR_", "AXI_ATTR"),
    ("RTM_CQS_", "CQ_STATUS"),
    ("RTM_CQ_PASSES_", "CQ_PASSES"),
    ("RTM_FLOW_", "flow word"),
    ("RTM_G_", "gradient record"),
)

# Job configuration fields and the descriptor queue field that stores them
DESC_FIELDS = (
    ("RTM_SIZE_WIDTH", "RTM_DESC_WIDTH_LSB", 1),
    ("RTM_SIZE_HEIGHT", "RTM_DESC_HEIGHT_LSB", 1),
    ("RTM_MODE_LEVELS", "RTM_DESC_LEVELS_LSB", 1),
    ("RTM_MODE_TRI", "RTM_DESC_TRI_BIT", 1),
    ("RTM_CAPS_L1", "RTM_DESC_CAPS_LSB", 4),
    ("RTM_THRESH_VALUE", "RTM_DESC_THRESH_LSB", 1),
    ("RTM_BUDGET_CYCLES", "RTM_DESC_BUDGET_LSB", 1),
    ("RTM_ALPHA2_VALUE", "RTM_DESC_ALPHA2_LSB", 1),
    ("RTM_KERNEL_K0", "RTM_DESC_K0_LSB", 1),
    ("RTM_KERNEL_K1", "RTM_DESC_K1_LSB", 1),
    ("RTM_KERNEL_K2", "RTM_DESC_K2_LSB", 1),
    ("RTM_PREFILTER_P0", "RTM_DESC_P0_LSB", 1),
    ("RTM_PREFILTER_P1", "RTM_DESC_P1_LSB", 1),
    ("RTM_DERIV_D1", "RTM_DESC_D1_LSB", 1),
    ("RTM_CONF_MAP_GAIN", "RTM_DESC_GAIN_LSB", 1),
)

# Completion record words in register order
CMPL_WORDS = ("TAG", "STATUS", "PASSES", "CYCLES", "RD_BYTES", "WR_BYTES", "CLAMPED", "PREEMPTS",
              "PREEMPT_CYCLES")

# Beat counts for the copy length helper
COPY_BEATS = (0, 1, 2, 3, 1020, 4050, 13170, 15210, 16383)


class Checker:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, name, ok, detail=""):
        if ok:
            self.passed += 1
            print(f"PASS {name}")
        else:
            self.failed += 1
            print(f"FAIL {name}{': ' + detail if detail else ''}")
        return ok


def parse_literal(text):
    """Value and width (None when unsized) of a Verilog number or concatenation."""
    text = text.strip()
    if text.startswith("{") and text.endswith("}"):
        parts = [parse_literal(part) for part in text[1:-1].split(",")]
        value = 0
        width = 0
        segments = []
        for part_value, part_width, _ in reversed(parts):
            if part_width is None:
                raise ValueError(f"unsized part in {text}")
            segments.append((width, part_width, part_value))
            value |= part_value << width
            width += part_width
        return value, width, segments
    match = re.fullmatch(r"(\d+)'([hdb])([0-9a-fA-F_]+)", text)
    if match:
        base = {"h": 16, "d": 10, "b": 2}[match.group(2)]
        return int(match.group(3).replace("_", ""), base), int(match.group(1)), None
    if re.fullmatch(r"\d+", text):
        return int(text), None, None
    raise ValueError(f"cannot parse value {text}")


def parse_macros(path):
    """Values of the `define lines of an included header."""
    macros = {}
    with open(path, encoding="ascii") as handle:
        for line in handle:
            match = re.fullmatch(r"`define\s+(\w+)\s+(\d+)", line.split("//", 1)[0].strip())
            if match:
                macros[match.group(1)] = match.group(2)
    return macros


def evaluate(expression, defs):
    """Value of a constant expression of names, numbers, + - * == and &&."""
    words = []
    for token in re.findall(r"\w+|&&|==|\S", expression):
        if token in defs:
            words.append(str(defs[token]["value"]))
        elif re.fullmatch(r"\d+", token):
            words.append(token)
        elif token == "&&":
            words.append(" and ")
        elif token in ("==", "+", "-", "*", "(", ")"):
            words.append(token)
        else:
            raise ValueError(f"cannot evaluate {token} in {expression}")
    return int(eval("".join(words), {"__builtins__": {}}))  # pylint: disable=eval-used


def parse_defs(path, checker):
    defs = {}
    macros = {}
    statement = ""
    first = 0
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            code = line.split("//", 1)[0].strip()
            include = re.fullmatch(r'`include\s+"([\w.]+)"', code)
            if include:
                macros.update(parse_macros(os.path.join(os.path.dirname(path), include.group(1))))
                continue

            # Join a localparam that runs over several lines
            if not statement:
                if not code.startswith("localparam"):
                    continue
                first = number
            statement = (statement + " " + code).strip()
            if not statement.endswith(";"):
                continue
            code, statement = statement, ""

            # Put in the bus widths of the included header
            unknown = [name for name in re.findall(r"`(\w+)", code) if name not in macros]
            if unknown:
                checker.check(f"parse {os.path.basename(path)} line {first}", False,
                              "unknown macro " + ", ".join(unknown))
                continue
            code = re.sub(r"`(\w+)", lambda m: macros[m.group(1)], code)
            match = re.fullmatch(
                r"localparam\s+(?:integer\s+|\[\s*(\d+)\s*:\s*0\s*\]\s+)?(\w+)\s*=\s*(.+);", code)
            if not match:
                checker.check(f"parse {os.path.basename(path)} line {first}", False, code)
                continue
            try:
                value, width, segments = parse_literal(match.group(3))
            except ValueError:
                try:
                    value, width, segments = evaluate(match.group(3), defs), None, None
                except (ValueError, SyntaxError) as error:
                    checker.check(f"parse {os.path.basename(path)} line {first}", False,
                                  str(error))
                    continue
            if match.group(1) is not None:
                width = int(match.group(1)) + 1
            defs[match.group(2)] = {"value": value, "width": width, "segments": segments}
    if statement:
        checker.check(f"parse {os.path.basename(path)} line {first}", False, "unterminated")
    return defs


def parse_port_widths(path):
    widths = {}
    with open(path, encoding="ascii") as handle:
        for line in handle:
            match = re.match(
                r"\s*(?:input|output)\s+wire\s+(?:\[\s*(\d+)\s*:\s*0\s*\]\s+)?(\w+)", line)
            if match:
                widths[match.group(2)] = int(match.group(1)) + 1 if match.group(1) else 1
    return widths


def header_names(path):
    names = []
    with open(path, encoding="ascii") as handle:
        text = handle.read()
    for match in re.finditer(r"^#define[ \t]+(RTM_\w+)[ \t]+\S", text, re.MULTILINE):
        names.append(match.group(1))
    enums = set()
    for body in re.findall(r"enum\s+\w+\s*\{([^}]*)\}", text):
        for match in re.finditer(r"(RTM_\w+)\s*=", body):
            names.append(match.group(1))
            enums.add(match.group(1))
    return names, enums


def python_layout(width0, height0, levels):
    """Buffer sizes written out from the memory layout formulas."""

    def size(dim, level):
        for _ in range(level):
            dim = (dim + 1) // 2
        return dim

    def stride(width, bytes_per_pixel):
        return -(-bytes_per_pixel * width // 32) * 32

    result = {}
    offset = 0
    for level in range(1, levels + 1):
        result[f"pyramid_level_offset {level}"] = offset
        offset += stride(size(width0, level), 2) * size(height0, level)
    result["pyramid_bytes"] = offset
    offset = 0
    for level in range(1, levels + 1):
        width = size(width0, level)
        height = size(height0, level)
        result[f"work_grad_offset {level}"] = offset
        result[f"work_du_offset {level}"] = offset + height * stride(width, 8)
        result[f"work_du2_offset {level}"] = offset + height * (stride(width, 8) + stride(width, 4))
        offset += height * (stride(width, 8) + 2 * stride(width, 4))
    result["work_bytes"] = offset
    for level in (3, 4):
        width = size(width0, level)
        height = size(height0, level)
        result[f"image_block_beats {level}"] = height * (stride(width, 8) + stride(width, 4)) // 32
        result[f"image_flow_beats {level}"] = height * stride(width, 4) // 32
        result[f"image_du_beats {level}"] = height * stride(width, 4) // 32
    return result


def layout_cases():
    cases = [(1920, 1080, 4), (1920, 1080, 1), (480, 270, 4), (1919, 1079, 4), (33, 29, 2),
             (64, 64, 3), (4095, 4095, 4)]
    generator = random.Random(20261)
    for _ in range(200):
        cases.append((generator.randint(8, 4095), generator.randint(8, 4095),
                      generator.randint(1, 4)))
    return cases


def c_program(header, names, cases):
    lines = [f'#include "{header}"', "#include <stdio.h>", "", "int main(void)", "{"]
    for name in names:
        lines.append(f'  printf("value {name} %llu\\n", (unsigned long long)({name}));')
    for name in names:
        if name.startswith("RTM_REG_"):
            lines.append(f'  printf("value page1 {name} %u\\n", RTM_CTX_REG(1, {name}));')
    lines.append('  printf("value id RTM_CH_WR1 %u\\n", RTM_AXI_ID(1, RTM_CH_WR1));')
    for beats in COPY_BEATS:
        lines.append(f'  printf("value copy {beats} %u\\n", rtm_copy_cycles({beats}u));')
    for case, (width0, height0, levels) in enumerate(cases):
        args = f"{width0}u, {height0}u"
        for level in range(1, levels + 1):
            for helper in ("pyramid_level_offset", "work_grad_offset", "work_du_offset",
                           "work_du2_offset"):
                lines.append(f'  printf("layout {case} {helper} {level} %u\\n", '
                             f"rtm_{helper}({args}, {level}));")
        lines.append(f'  printf("layout {case} pyramid_bytes %u\\n", '
                     f"rtm_pyramid_bytes({args}, {levels}));")
        lines.append(f'  printf("layout {case} work_bytes %u\\n", '
                     f"rtm_work_bytes({args}, {levels}));")
        for level in (3, 4):
            for helper in ("image_block_beats", "image_flow_beats", "image_du_beats"):
                lines.append(f'  printf("layout {case} {helper} {level} %u\\n", '
                             f"rtm_{helper}({args}, {level}));")
    lines += ["  return 0;", "}", ""]
    return "\n".join(lines)


def run_header(header, names, cases, compiler, checker):
    """Compile a probe against the header and read back every value."""
    if shutil.which(compiler) is None:
        checker.check("C compiler available", False, f"{compiler} not found")
        return None, None
    with tempfile.TemporaryDirectory() as work:
        source = os.path.join(work, "probe.c")
        binary = os.path.join(work, "probe")
        with open(source, "w", encoding="ascii") as handle:
            handle.write(c_program(os.path.abspath(header), names, cases))
        build = subprocess.run(
            [compiler, "-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic", "-O1", "-o",
             binary, source], capture_output=True, text=True, check=False)
        if not checker.check("header compiles with -std=c99 -Wall -Wextra -pedantic",
                             build.returncode == 0, build.stderr.strip()[:2000]):
            return None, None
        run = subprocess.run([binary], capture_output=True, text=True, check=False)
        if not checker.check("probe runs", run.returncode == 0, run.stderr.strip()):
            return None, None
    values = {}
    layouts = {}
    for line in run.stdout.splitlines():
        words = line.split()
        if words[0] == "value":
            values[" ".join(words[1:-1])] = int(words[-1])
        else:
            layouts.setdefault(int(words[1]), {})[" ".join(words[2:-1])] = int(words[-1])
    return values, layouts


def field_base(name):
    for suffix in ("_LSB", "_BIT"):
        if name.endswith(suffix):
            return name[:-len(suffix)], suffix == "_LSB"
    return name, False


def mask_width(mask, shift):
    if mask == 0 or (mask >> shift) << shift != mask:
        return None
    run = mask >> shift
    if run & (run + 1):
        return None
    return run.bit_length()


def group_of(name):
    for prefix, group in FIELD_GROUPS:
        if name.startswith(prefix):
            return group
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--defs", default="rtl/rtm_defs.vh")
    parser.add_argument("--top", default="rtl/rtm_top.v")
    parser.add_argument("--header", default="include/rtm_regs.h")
    parser.add_argument("--cc", default=os.environ.get("CC", "cc"))
    args = parser.parse_args()
    checker = Checker()

    # Read the three sources
    for path in (args.defs, args.top, args.header):
        if not checker.check(f"read {path}", os.path.isfile(path), "file missing"):
            print(f"{checker.passed} passed, {checker.failed} failed")
            return 1
    print(f"reading {args.defs}")
    defs = parse_defs(args.defs, checker)
    ports = parse_port_widths(args.top)
    required = ["RTM_CAP_W", "RTM_LEVEL_W", "RTM_MAX_LEVELS", "RTM_CH_W", "RTM_FLOW_W",
                "RTM_GRAD_W", "RTM_RECIP_W", "RTM_DQ_DEPTH", "RTM_CQ_DEPTH", "RTM_IRQ_W",
                "RTM_DESC_W", "RTM_APB_ADDR_W", "RTM_ERR_NONE", "RTM_OUT_DONE", "RTM_COEF_FRAC"]
    required += [f"RTM_CMPL_{word}_LSB" for word in CMPL_WORDS]
    required += ["RTM_CMPL_W", "RTM_NUM_CTX", "RTM_PAGE_STRIDE", "RTM_SCHED_EQUAL",
                 "RTM_COPY_OVERHEAD", "RTM_AXI_ID_CTX_BIT"]
    missing = [name for name in required if name not in defs]
    checker.check("RTL constants present", not missing, ", ".join(missing))
    checker.check("packed buses end with their last field",
                  defs.get("RTM_WIDTHS_OK", {}).get("value") == 1)
    if checker.failed:
        print(f"{checker.passed} passed, {checker.failed} failed")
        return 1
    names, enums = header_names(args.header)
    cases = layout_cases()
    print(f"compiling {args.header} with {len(names)} names and {len(cases)} layout cases")
    values, layouts = run_header(args.header, names, cases, args.cc, checker)
    if values is None:
        print(f"{checker.passed} passed, {checker.failed} failed")
        return 1

    def defv(name):
        return defs[name]["value"] if name in defs else None

    # Compare names shared with the RTL
    print("comparing offsets, codes and constants")
    for name in sorted(defs):
        is_code = name.startswith("RTM_ERR_") and not name.endswith(("_LSB", "_BIT"))
        if name.startswith(EXACT_PREFIXES) or name in EXACT_NAMES or is_code:
            checker.check(f"{name} = {defs[name]['value']:#x}",
                          values.get(name) == defs[name]["value"],
                          f"header has {values.get(name)}")
    for name in sorted(names):
        if name.startswith("RTM_REG_") or name in enums:
            checker.check(f"{name} defined in RTL", name in defs, "not in rtm_defs.vh")

    # Compare field positions with the RTL
    print("comparing field positions")
    for name in sorted(defs):
        if not name.startswith(FIELD_PREFIXES) or name in EXACT_NAMES:
            continue
        if name.startswith("RTM_ERR_") and not name.endswith(("_LSB", "_BIT")):
            continue
        base, multi = field_base(name)
        shift = values.get(base + "_SHIFT")
        mask = values.get(base + "_MASK")
        checker.check(f"{base} at bit {defv(name)}", shift == defv(name),
                      f"header shift {shift}")
        if not multi and mask is not None:
            checker.check(f"{base} is one bit", mask == 1 << defv(name), f"mask {mask:#x}")

    # Check that fields of registers the RTL defines come from the RTL
    for name in sorted(names):
        base = name[:-len("_SHIFT")] if name.endswith("_SHIFT") else None
        if base and base.startswith(FIELD_PREFIXES):
            known = any(candidate in defs for candidate in (base, base + "_LSB", base + "_BIT"))
            checker.check(f"{base} defined in RTL", known, "field not in rtm_defs.vh")

    # Check every header field is contiguous and placed in a known register
    print("checking masks and overlaps")
    fields = {}
    for name in names:
        if not name.endswith("_SHIFT"):
            continue
        base = name[:-len("_SHIFT")]
        shift = values[name]
        mask = values.get(base + "_MASK")
        group = group_of(base)
        width = mask_width(mask, shift) if mask is not None else None
        ok = checker.check(f"{base} mask matches shift", width is not None,
                           f"mask {mask} shift {shift}")
        checker.check(f"{base} belongs to a register", group is not None, "unknown prefix")
        if ok and group is not None:
            fields.setdefault(group, {})[base] = (shift, width, mask)
    for group, members in sorted(fields.items()):
        used = 0
        overlap = []
        for base, (_, _, mask) in sorted(members.items()):
            if used & mask:
                overlap.append(base)
            used |= mask
        limit = 64 if group == "gradient record" else 32
        checker.check(f"{group} fields disjoint", not overlap, ", ".join(overlap))
        checker.check(f"{group} fields inside {limit} bits", used < (1 << limit))

    def width_of(base):
        for members in fields.values():
            if base in members:
                return members[base][1]
        return None

    def shift_of(base):
        return values.get(base + "_SHIFT")

    # Compare widths with the descriptor queue entry
    print("comparing field widths")
    desc = sorted((defs[n]["value"], n) for n in defs if n.startswith("RTM_DESC_")
                  and n != "RTM_DESC_W")
    desc_width = {}
    for index, (lsb, name) in enumerate(desc):
        end = desc[index + 1][0] if index + 1 < len(desc) else defv("RTM_DESC_W")
        desc_width[name] = end - lsb
    for base, desc_name, count in DESC_FIELDS:
        expected = desc_width.get(desc_name)
        if expected is not None:
            expected //= count
        checker.check(f"{base} width {expected} as in the descriptor queue",
                      expected is not None and width_of(base) == expected,
                      f"header width {width_of(base)}")
    attr_end = max(shift_of(b) + width_of(b) for b in fields.get("AXI_ATTR", {}))
    checker.check("AXI_ATTR fields inside the stored attribute bits",
                  attr_end <= desc_width.get("RTM_DESC_ATTR_LSB", 0))
    flag_end = max(shift_of(b) + width_of(b) for b in fields.get("DESC_FLAGS", {}))
    checker.check("DESC_FLAGS bits inside the stored flag bits",
                  flag_end <= desc_width.get("RTM_DESC_FLAGS_LSB", 0))

    # Compare widths with RTL constants and port widths
    code_width = defs["RTM_ERR_NONE"]["width"]
    outcome_width = defs["RTM_OUT_DONE"]["width"]
    depth_bits = max(defv("RTM_DQ_DEPTH"), defv("RTM_CQ_DEPTH")).bit_length()
    expected_widths = (
        ("RTM_ERR_CODE", code_width),
        ("RTM_CQS_ERR_CODE", code_width),
        ("RTM_CQS_OUTCOME", outcome_width),
        ("RTM_ERR_CHANNEL", defv("RTM_CH_W")),
        ("RTM_ERR_RESP", ports.get("m_axi_rresp")),
        ("RTM_CQS_DL_LEVEL", defv("RTM_LEVEL_W")),
        ("RTM_CQS_EARLY", defv("RTM_MAX_LEVELS")),
        ("RTM_CQS_DL_PASS", defv("RTM_CAP_W")),
        ("RTM_STATUS_DQ_COUNT", depth_bits),
        ("RTM_STATUS_CQ_COUNT", depth_bits),
        ("RTM_FLOW_U", defv("RTM_FLOW_W")),
        ("RTM_FLOW_V", defv("RTM_FLOW_W")),
        ("RTM_G_IX", defv("RTM_GRAD_W")),
        ("RTM_G_IY", defv("RTM_GRAD_W")),
        ("RTM_G_IT", defv("RTM_GRAD_W")),
        ("RTM_G_R", defv("RTM_RECIP_W")),
        ("RTM_ATTR_ARCACHE", ports.get("m_axi_arcache")),
        ("RTM_ATTR_ARPROT", ports.get("m_axi_arprot")),
        ("RTM_ATTR_AWCACHE", ports.get("m_axi_awcache")),
        ("RTM_ATTR_AWPROT", ports.get("m_axi_awprot")),
        ("RTM_SCHED_MODE", defs["RTM_SCHED_EQUAL"]["width"]),
        ("RTM_GSTATUS_MODE", defs["RTM_SCHED_EQUAL"]["width"]),
        ("RTM_GSTATUS_PREEMPTED", defv("RTM_NUM_CTX")),
        ("RTM_GSTATUS_SAVED", defv("RTM_NUM_CTX")),
    )
    for base, expected in expected_widths:
        checker.check(f"{base} width {expected}", expected is not None and
                      width_of(base) == expected, f"header width {width_of(base)}")
    for level in range(1, defv("RTM_MAX_LEVELS") + 1):
        for prefix in ("RTM_CAPS_L", "RTM_CQ_PASSES_L"):
            base = f"{prefix}{level}"
            checker.check(f"{base} at bit {(level - 1) * defv('RTM_CAP_W')}",
                          shift_of(base) == (level - 1) * defv("RTM_CAP_W") and
                          width_of(base) == defv("RTM_CAP_W"),
                          f"shift {shift_of(base)} width {width_of(base)}")
    irq_bits = sorted(shift_of(b) for b in fields.get("IRQ_RAW", {}))
    checker.check(f"interrupt bits 0 to {defv('RTM_IRQ_W') - 1}",
                  irq_bits == list(range(defv("RTM_IRQ_W"))), str(irq_bits))

    # Compare the completion registers with the completion record
    for word in CMPL_WORDS:
        lsb = defv(f"RTM_CMPL_{word}_LSB")
        offset = values.get(f"RTM_REG_CQ_{word}", -1) - values.get("RTM_REG_CQ_TAG", 0)
        checker.check(f"CQ_{word} holds record bits from {lsb}",
                      lsb is not None and offset * 8 == lsb, f"register offset {offset}")
    record_end = values.get(f"RTM_REG_CQ_{CMPL_WORDS[-1]}", 0) + 4 - values.get("RTM_REG_CQ_TAG", 0)
    checker.check(f"CQ registers cover the {defv('RTM_CMPL_W')}-bit record",
                  record_end * 8 == defv("RTM_CMPL_W"), f"{record_end} bytes")

    # Compare derived constants
    checker.check("RTM_PREFILTER_SUM is one in Q2.14",
                  values.get("RTM_PREFILTER_SUM") == 1 << defv("RTM_COEF_FRAC"),
                  f"header has {values.get('RTM_PREFILTER_SUM')}")

    # Check offsets
    offsets = [values[n] for n in names if n.startswith("RTM_REG_")]
    checker.check("register offsets distinct", len(offsets) == len(set(offsets)))
    checker.check("register offsets word aligned", all(o % 4 == 0 for o in offsets))
    checker.check("register offsets inside the APB window",
                  all(o < 1 << defv("RTM_APB_ADDR_W") for o in offsets))

    # Check the context pages
    stride = defv("RTM_PAGE_STRIDE")
    checker.check("register offsets inside page 0", all(o < stride for o in offsets))
    checker.check("pages inside the APB window",
                  defv("RTM_NUM_CTX") * stride <= 1 << defv("RTM_APB_ADDR_W"))
    wrong = [n for n in names if n.startswith("RTM_REG_")
             and values.get(f"page1 {n}") != stride + values[n]]
    checker.check("RTM_CTX_REG gives page 1 at the page stride", not wrong, ", ".join(wrong))
    expected_id = (1 << defv("RTM_AXI_ID_CTX_BIT")) | defv("RTM_CH_WR1")
    checker.check(f"RTM_AXI_ID(1, RTM_CH_WR1) = {expected_id}",
                  values.get("id RTM_CH_WR1") == expected_id, str(values.get("id RTM_CH_WR1")))
    checker.check("RTM_AXI_ID_CTX_BIT is the top ID bit",
                  defv("RTM_AXI_ID_CTX_BIT") == defv("RTM_AXI_ID_W") - 1 == defv("RTM_CH_W"))

    # Compare the copy length helper with its formula
    wrong = []
    for beats in COPY_BEATS:
        expected = beats + beats // 2 + defv("RTM_COPY_OVERHEAD") if beats else 0
        if values.get(f"copy {beats}") != expected:
            wrong.append(f"{beats} beats: {values.get(f'copy {beats}')} not {expected}")
    checker.check("rtm_copy_cycles on its formula", not wrong, ", ".join(wrong))

    # Check reset values against the register fields
    print("checking reset values")
    for name in sorted(n for n in defs if n.startswith("RTM_RST_")):
        register = name[len("RTM_RST_"):]
        members = fields.get(register, {})
        field_mask = 0
        for _, _, mask in members.values():
            field_mask |= mask
        value = defs[name]["value"]
        checker.check(f"{name} sets only field bits", value & ~field_mask == 0,
                      f"value {value:#x} fields {field_mask:#x}")
        for lsb, width, part in defs[name]["segments"] or []:
            if part == 0:
                continue
            match = [b for b, (s, w, _) in members.items() if s == lsb and w == width]
            checker.check(f"{name} part at bit {lsb} is a field of {register}", bool(match),
                          f"{width} bits")

    # Compare the size helpers with the layout formulas
    print("comparing buffer size helpers")
    mismatches = []
    for index, (width0, height0, levels) in enumerate(cases):
        expected = python_layout(width0, height0, levels)
        if layouts.get(index) != expected:
            mismatches.append(f"{width0}x{height0}x{levels}")
    checker.check(f"size helpers on {len(cases)} frame sizes", not mismatches,
                  ", ".join(mismatches[:5]))
    # Print the worked example of the interface chapter
    example = python_layout(1920, 1080, 4)
    for level in range(1, 5):
        print(f"1920 x 1080 level {level}: pyramid offset "
              f"{example[f'pyramid_level_offset {level}']}, work G "
              f"{example[f'work_grad_offset {level}']}, du {example[f'work_du_offset {level}']}, "
              f"du2 {example[f'work_du2_offset {level}']}")
    print(f"1920 x 1080, 4 levels: pyramid {example['pyramid_bytes']} bytes, "
          f"work buffer {example['work_bytes']} bytes")
    spad = 0
    for level in (4, 3):
        grad_bytes = example[f"work_du_offset {level}"] - example[f"work_grad_offset {level}"]
        du_bytes = example[f"work_du2_offset {level}"] - example[f"work_du_offset {level}"]
        print(f"1920 x 1080 scratchpad: level {level} G at {spad}, du at {spad + grad_bytes}")
        spad += grad_bytes + du_bytes
    print(f"1920 x 1080 scratchpad: {spad} bytes")
    overhead = defv("RTM_COPY_OVERHEAD")
    images = (("A(4)", example["image_block_beats 4"]),
              ("B(4)", example["image_flow_beats 4"]),
              ("A(3) + B(4)", example["image_block_beats 3"] + example["image_flow_beats 4"]),
              ("B(3)", example["image_flow_beats 3"]))
    for name, beats in images:
        print(f"1920 x 1080 image {name}: {beats} beats, {beats * 32} bytes, nominal copy "
              f"{beats + beats // 2 + overhead} cycles")

    # Print the copies of repeated preemptions by the saved-plane rule: the
    # first SPILL at a level, a later one, and the RESTORE after each
    def copy_text(beats):
        cycles = beats + beats // 2 + overhead if beats else 0
        return f"{beats * 32} bytes, {cycles} cycles"

    block3 = example["image_block_beats 3"]
    flow4 = example["image_flow_beats 4"]
    copies = (("first preemption at level 4", example["image_block_beats 4"], example["image_block_beats 4"]),
              ("second preemption at level 4", example["image_du_beats 4"], example["image_block_beats 4"]),
              ("preemption before the first pass at level 3", flow4, flow4),
              ("first preemption at level 3", block3 + flow4, block3 + flow4),
              ("first preemption at level 3 with B(4) saved before it", block3, block3 + flow4),
              ("second preemption at level 3", example["image_du_beats 3"], block3 + flow4),
              ("first preemption at level 2", example["image_flow_beats 3"], example["image_flow_beats 3"]),
              ("second preemption at level 2", 0, example["image_flow_beats 3"]))
    for name, spill, restore in copies:
        print(f"1920 x 1080 {name}: SPILL {copy_text(spill)}, "
              f"RESTORE {copy_text(restore)}")

    print(f"{checker.passed} passed, {checker.failed} failed")
    return 0 if checker.failed == 0 else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception as error:  # pylint: disable=broad-except
        print(f"FAIL check aborted: {error!r}")
        print("0 passed, 1 failed")
        sys.exit(1)
