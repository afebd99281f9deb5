#!/usr/bin/env python3
"""Write the flip-flop table of the upset campaign from the elaborated design.

Yosys with its SystemVerilog front end elaborates ulm_top, flattens it and keeps only the flip-flops
and the memories that the process step made of register arrays. Every flip-flop below the top is
written to an SV include, with a function that flips one bit of it by a hierarchical write, and to a
tab-separated table for reading. The arrays of the macro models are left out, except those named in
KEPT_MACROS.
"""
import argparse
import collections
import json
import os
import re
import subprocess
import sys
import tempfile

UNITS = ["u_cmd_rx", "u_orbit_seq", "u_regfile", "u_port_rx", "u_group_reduce", "u_hist_acc", "u_aux_hist",
         "u_bkg_count", "u_mu", "u_afterglow", "u_formatter", "u_err_mgr"]

# Flip-flop classes
FF = "ff"          # a register of the logic
TMR = "tmr"        # one copy of a triplicated register
FFRAM = "ffram"    # a RAM built from flip-flops behind the RAM wrapper
RAM = "ram"        # the array of a macro model that the campaign strikes
CLASSES = [FF, TMR, FFRAM, RAM]

# Sources whose flip-flops are not listed
MACRO_MODEL = "dv/ram/"
# Macro arrays that are listed all the same: the afterglow class RAM
KEPT_MACROS = [re.compile(r"^u_afterglow\.u_class\..*\.u_core\.mem$")]


def run_yosys(yosys, filelists, top, json_path, log_path):
    reads = " ".join(f"-f {path}" for path in filelists)
    script = (f"read_slang {reads} --top {top}; proc; flatten; memory_collect; "
              "select -set keep t:$*dff* t:$mem_v2; delete c:* @keep %d; "
              f"write_json {json_path}")
    with open(log_path, "w") as log:
        code = subprocess.run([yosys, "-q", "-p", script], stdout=log, stderr=subprocess.STDOUT).returncode
    if code != 0:
        sys.exit(f"yosys failed with exit code {code}, see {log_path}")


def run_slang(slang, filelists, top, json_path, log_path):
    command = [slang, "--top", top, "-q", "--ast-json", json_path]
    for path in filelists:
        command += ["-f", path]
    with open(log_path, "w") as log:
        code = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
    if code != 0:
        sys.exit(f"slang failed with exit code {code}, see {log_path}")


def variable_types(tree, top):
    """Declared type of every variable, by its path with generate and array indices left out."""
    types = collections.defaultdict(set)
    scopes = ("Instance", "GenerateBlock", "GenerateBlockArray", "InstanceArray")

    def walk(node, path):
        if isinstance(node, dict):
            name = node.get("name")
            if node.get("kind") == "Variable" and name:
                types[f"{path}.{name}".lstrip(".")].add(node.get("type", ""))
            if node.get("kind") in scopes and name and name != top:
                path = f"{path}.{name}"
            for value in node.values():
                walk(value, path)
        elif isinstance(node, list):
            for value in node:
                walk(value, path)

    walk(tree, "")
    return types


def unpacked_dims(type_name):
    if "$" not in type_name:
        return []
    unpacked = type_name.split("$", 1)[1]
    return [abs(int(high) - int(low)) + 1 for low, high in re.findall(r"\[(\d+):(\d+)\]", unpacked)]


def source_of(cell):
    return cell.get("attributes", {}).get("src", "").split(":")[0]


def unit_of(path, source):
    first = path.split(".")[0]
    first = re.sub(r"\[\d+\]$", "", first)
    if first in UNITS:
        return first
    # Interface instances of the top belong to the unit that drives them
    match = re.match(r"rtl/([a-z_]+)/", source)
    if match and f"u_{match.group(1)}" in UNITS:
        return f"u_{match.group(1)}"
    sys.exit(f"register {path} ({source}) belongs to no unit")


def class_of(path, source):
    if source.startswith(MACRO_MODEL):
        return RAM
    if source.endswith("ulm_tmr_copy.sv"):
        return TMR
    if source.endswith("ulm_sram_sp.sv") and path.endswith(".g_ff.mem"):
        return FFRAM
    return FF


def split_memories(registers, types):
    """Yosys folds the inner dimension of a two-dimensional array into the word; address it again."""
    for reg in registers:
        reg["inner"] = 0
        if not reg.get("memory"):
            continue
        declared = types.get(re.sub(r"\[\d+\]", "", reg["path"]), set())
        if not declared:
            # Slang writes the body of an instance once when another instance of the module has the same
            # parameters, so the variable is found under that one
            name = reg["path"].rsplit(".", 1)[-1]
            declared = {kind for path, kinds in types.items() if path.endswith(f".{name}") for kind in kinds
                        if [reg["words"]] == unpacked_dims(kind)[:1]}
        if len(declared) != 1:
            sys.exit(f"memory {reg['path']}: declared type not found or not unique ({declared})")
        dims = unpacked_dims(next(iter(declared)))
        if len(dims) == 2 and dims[0] == reg["words"] and reg["width"] % dims[1] == 0:
            reg["inner"] = dims[1]
        elif len(dims) != 1 or dims[0] != reg["words"]:
            sys.exit(f"memory {reg['path']}: dimensions {dims} do not match {reg['words']} words")


def kept_macro(name, cell):
    """Whether a cell of a macro model belongs to an array in KEPT_MACROS."""
    if cell["type"] == "$mem_v2":
        path = cell["parameters"]["MEMID"].lstrip("\\")
    else:
        path = re.sub(r"\[\d+\]$", "", name[len("$driver$"):])
    return any(pattern.match(path) for pattern in KEPT_MACROS)


def collect(design, top):
    module = design["modules"].get(top)
    if module is None:
        sys.exit(f"module {top} not in the yosys output")
    registers = []
    skipped = collections.Counter()
    elements = collections.defaultdict(dict)
    for name, cell in module["cells"].items():
        kind = cell["type"]
        source = source_of(cell)
        if source.startswith(MACRO_MODEL) and not kept_macro(name, cell):
            skipped["macro model bits"] += int(cell["parameters"].get("WIDTH", "1"), 2) * \
                int(cell["parameters"].get("SIZE", "1"), 2)
            continue
        if kind == "$mem_v2":
            if int(cell["parameters"]["WR_PORTS"], 2) == 0:
                skipped["constant tables"] += 1
                continue
            path = cell["parameters"]["MEMID"].lstrip("\\")
            width = int(cell["parameters"]["WIDTH"], 2)
            words = int(cell["parameters"]["SIZE"], 2)
            offset = int(cell["parameters"]["OFFSET"], 2)
            if offset != 0:
                sys.exit(f"memory {path} starts at index {offset}, which the table cannot address")
            registers.append(dict(path=path, width=width, words=words, source=source, memory=True))
            continue
        if kind not in ("$dff", "$adff", "$sdff", "$dffe", "$adffe", "$sdffe", "$sdffce", "$aldff", "$dffsr"):
            sys.exit(f"unexpected cell {name} of type {kind}")
        if not name.startswith("$driver$"):
            sys.exit(f"flip-flop cell {name} has no driver name")
        path = name[len("$driver$"):]
        width = int(cell["parameters"]["WIDTH"], 2)
        # Elements of one register array come one by one; gather them back into one register
        match = re.match(r"^(.*[^\]])\[(\d+)\]$", path)
        if match:
            elements[match.group(1)][int(match.group(2))] = (width, source)
            continue
        registers.append(dict(path=path, width=width, words=0, source=source))
    for path, items in elements.items():
        widths = {width for width, _ in items.values()}
        indices = sorted(items)
        if len(widths) == 1 and indices == list(range(len(indices))):
            width = widths.pop()
            registers.append(dict(path=path, width=width, words=len(indices), source=items[0][1]))
        else:
            for index in indices:
                width, source = items[index]
                registers.append(dict(path=f"{path}[{index}]", width=width, words=0, source=source))
    # A register declared in an unnamed block has no hierarchical name to write it through
    unnamed = [reg for reg in registers if any(part.startswith("$") for part in reg["path"].split("."))]
    for reg in unnamed:
        skipped[f"bits of {reg['path']} (unnamed block)"] += reg["width"] * max(1, reg["words"])
    registers = [reg for reg in registers if reg not in unnamed]
    for reg in registers:
        reg["unit"] = unit_of(reg["path"], reg["source"])
        reg["class"] = class_of(reg["path"], reg["source"])
        reg["bits"] = reg["width"] * max(1, reg["words"])
    registers.sort(key=lambda reg: (UNITS.index(reg["unit"]), reg["path"]))
    return registers, skipped


def flip_branch(index, reg):
    ref = f"dut.{reg['path']}"
    width = reg["width"]
    if reg["words"]:
        ref = f"{ref}[word]"
    if reg["inner"]:
        element = width // reg["inner"]
        ref = f"{ref}[bit_index / {element}]"
        if element == 1:
            # An inner array of single bits has no bit to select inside its element
            return [f"      {index}: begin",
                    f"        logic held = {ref};",
                    f"        {ref} = ~{ref};",
                    "        return $isunknown(held) ? 2 : 1;",
                    "      end"]
        return [f"      {index}: begin",
                f"        logic [{element - 1}:0] held = {ref};",
                f"        {ref}[bit_index % {element}] = ~{ref}[bit_index % {element}];",
                f"        if ($isunknown(held[bit_index % {element}])) return 2;",
                f"        return {ref} === (held ^ ({element}'(1) << (bit_index % {element}))) ? 1 : 0;",
                "      end"]
    if width == 1:
        return [f"      {index}: begin",
                f"        logic held = {ref};",
                f"        {ref} = ~{ref};",
                "        return $isunknown(held) ? 2 : 1;",
                "      end"]
    return [f"      {index}: begin",
            f"        logic [{width - 1}:0] held = {ref};",
            f"        {ref}[bit_index] = ~{ref}[bit_index];",
            "        if ($isunknown(held[bit_index])) return 2;",
            f"        return {ref} === (held ^ ({width}'(1) << bit_index)) ? 1 : 0;",
            "      end"]


def unit_macro(unit):
    return f"ULM_UPSET_{unit[2:].upper()}"


def write_include(path, registers, command):
    lines = [f"// Generated by dv/upset/gen_upset_regs.py from the elaborated design ({command}). Do not edit.",
             "",
             "// Every hierarchical write slows the simulator down, so a build may take the writes of one unit",
             "// only: define ULM_UPSET_ONE_UNIT and the unit's own macro, for example ULM_UPSET_MU."]
    for unit in UNITS:
        macro = unit_macro(unit)
        lines += ["`ifndef ULM_UPSET_ONE_UNIT",
                  f"`define {macro}_KEPT",
                  f"`elsif {macro}",
                  f"`define {macro}_KEPT",
                  "`endif"]
    lines += ["",
             "  // REGISTER TABLE",
             f"  localparam int UPSET_REGS = {len(registers)};",
             f"  localparam int UPSET_UNITS = {len(UNITS)};",
             f"  localparam int UPSET_CLASSES = {len(CLASSES)};",
             "",
             "  function automatic string upset_unit_name(int unsigned unit);",
             "    case (unit)"]
    for number, unit in enumerate(UNITS):
        lines.append(f"      {number}: return \"{unit}\";")
    lines += ["      default: return \"?\";",
              "    endcase",
              "  endfunction",
              "",
              "  function automatic string upset_class_name(int unsigned kind);",
              "    case (kind)"]
    for number, kind in enumerate(CLASSES):
        lines.append(f"      {number}: return \"{kind}\";")
    lines += ["      default: return \"?\";",
              "    endcase",
              "  endfunction",
              "",
              "  function automatic bit upset_unit_compiled(int unsigned unit);",
              "    case (unit)"]
    for number, unit in enumerate(UNITS):
        macro = unit_macro(unit)
        lines += [f"`ifdef {macro}_KEPT", f"      {number}: return 1'b1;", "`endif"]
    lines += ["      default: return 1'b0;",
              "    endcase",
              "  endfunction",
              "",
              "  // {unit, class, words, width} of each register",
              "  function automatic void upset_reg_shape(int unsigned index, output int unsigned unit,",
              "                                          output int unsigned kind, output int unsigned words,",
              "                                          output int unsigned width);",
              "    case (index)"]
    for index, reg in enumerate(registers):
        lines.append(f"      {index}: begin unit = {UNITS.index(reg['unit'])}; kind = {CLASSES.index(reg['class'])}; "
                     f"words = {reg['words']}; width = {reg['width']}; end")
    lines += ["      default: begin unit = 0; kind = 0; words = 0; width = 0; end",
              "    endcase",
              "  endfunction",
              "",
              "  function automatic string upset_reg_path(int unsigned index);",
              "    case (index)"]
    for index, reg in enumerate(registers):
        lines.append(f"      {index}: return \"{reg['path']}\";")
    lines += ["      default: return \"?\";",
              "    endcase",
              "  endfunction",
              "",
              "  // Flip one bit: 1 when exactly that bit changed, 2 when it held an unknown value, 0 otherwise",
              "  function automatic int upset_flip(int unsigned index, int unsigned word, int unsigned bit_index);",
              "    case (index)"]
    kept = None
    for index, reg in enumerate(registers):
        if reg["unit"] != kept:
            if kept is not None:
                lines.append("`endif")
            lines.append(f"`ifdef {unit_macro(reg['unit'])}_KEPT")
            kept = reg["unit"]
        lines += flip_branch(index, reg)
    lines.append("`endif")
    lines += ["      default: return 0;",
              "    endcase",
              "  endfunction",
              ""]
    with open(path, "w") as out:
        out.write("\n".join(lines))


def write_table(path, registers, skipped, command):
    with open(path, "w") as out:
        out.write(f"# Generated by dv/upset/gen_upset_regs.py from the elaborated design ({command}). Do not edit.\n")
        for what, count in sorted(skipped.items()):
            out.write(f"# not listed: {count} {what}\n")
        out.write("index\tunit\tclass\twords\twidth\tbits\tpath\n")
        for index, reg in enumerate(registers):
            out.write(f"{index}\t{reg['unit']}\t{reg['class']}\t{reg['words']}\t{reg['width']}\t{reg['bits']}\t"
                      f"{reg['path']}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-f", dest="filelists", action="append", required=True)
    parser.add_argument("--top", default="ulm_top")
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("--slang", default="slang")
    parser.add_argument("--build", required=True, help="folder for the netlist and log")
    parser.add_argument("--include", required=True)
    parser.add_argument("--table", required=True)
    args = parser.parse_args()

    os.makedirs(args.build, exist_ok=True)
    json_path = os.path.join(args.build, "upset_ff.json")
    run_yosys(args.yosys, args.filelists, args.top, json_path, os.path.join(args.build, "upset_yosys.log"))
    with open(json_path) as handle:
        design = json.load(handle)
    registers, skipped = collect(design, args.top)
    ast_path = os.path.join(args.build, "upset_ast.json")
    run_slang(args.slang, args.filelists, args.top, ast_path, os.path.join(args.build, "upset_slang.log"))
    with open(ast_path) as handle:
        split_memories(registers, variable_types(json.load(handle), args.top))
    if not registers:
        sys.exit("no flip-flop found")
    command = " ".join(f"-f {path}" for path in args.filelists)
    write_include(args.include, registers, command)
    write_table(args.table, registers, skipped, command)

    totals = collections.defaultdict(lambda: [0, 0])
    for reg in registers:
        totals[(reg["unit"], reg["class"])][0] += 1
        totals[(reg["unit"], reg["class"])][1] += reg["bits"]
    for (unit, kind), (count, bits) in sorted(totals.items()):
        print(f"{unit:16s} {kind:6s} {count:5d} registers {bits:7d} bits")
    print(f"{len(registers)} registers, {sum(reg['bits'] for reg in registers)} bits")
    for what, count in sorted(skipped.items()):
        print(f"not listed: {count} {what}")


if __name__ == "__main__":
    main()
