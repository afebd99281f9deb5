#!/usr/bin/env python3
"""Write the flip list of the netlist flip test from the copy flip-flops that synthesis lists."""
import argparse
import collections
import re
import sys

COLUMNS = ("instance", "module", "bit", "fate", "flip-flop", "output", "polarity", "outputs")


def sv_name(name):
    return name if re.match(r"^[A-Za-z_][A-Za-z0-9_$]*$", name) else f"\\{name} "


def read_table(path):
    registers = collections.OrderedDict()
    with open(path) as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle if not line.startswith("#")]
    for fields in (dict(zip(rows[0], row)) for row in rows[1:]):
        match = re.match(r"^((.*)\[([0-2])\]([^\[]*))\.state$", fields["path"])
        if fields["class"] == "tmr" and not match:
            sys.exit(f"tmr_flips: no copy index in {fields['path']}")
        if fields["class"] == "tmr":
            register = f"{match.group(2)}[*]{match.group(4)}.state"
            registers.setdefault(register, {})[int(match.group(3))] = (match.group(1), int(fields["width"]))
    return registers


def read_list(path):
    instances = collections.OrderedDict()
    with open(path) as handle:
        header = handle.readline().rstrip("\n").split("\t")
        if not set(COLUMNS) <= set(header):
            sys.exit(f"tmr_flips: {path} lacks the columns {sorted(set(COLUMNS) - set(header))}")
        for line in handle:
            values = line.rstrip("\n").split("\t")
            if len(values) != len(header):
                sys.exit(f"tmr_flips: unreadable line in {path}: {line.strip()}")
            fields = dict(zip(header, values))
            instances.setdefault(fields["instance"].replace("/", "."), []).append(fields)
    return instances


def check_sharing(instances):
    problems, owners = [], {}
    for instance, lines in instances.items():
        if all(line["outputs"] == "-" for line in lines):
            problems.append(f"{instance}: no flip-flop")
        for line in (line for line in lines if line["flip-flop"] != "-"):
            cell, owner = line["flip-flop"], (instance, line["bit"])
            if not cell.startswith(line["instance"] + "/"):
                problems.append(f"{instance} bit {line['bit']}: held by {cell}, outside the instance")
            if owners.setdefault(cell, owner) != owner:
                problems.append(f"{instance} bit {line['bit']}: shares {cell} with {' bit '.join(owners[cell])}")
    return problems


def copy_bits(registers, instances, scope):
    """Flip-flops of every bit of every copy, by register and copy."""
    problems, bits_of, listed = [], collections.OrderedDict(), set()
    for number, (register, copies) in enumerate(registers.items()):
        if sorted(copies) != [0, 1, 2] or len({width for _, width in copies.values()}) != 1:
            problems.append(f"{register}: the table does not hold three copies of one width")
            continue
        bits_of[register] = [[], [], []]
        for copy, (instance, width) in sorted(copies.items()):
            listed.add(instance)
            found = {}
            for line in instances.get(instance, []):
                match = re.match(r"^state(?:\[(\d+)\])?$", line["bit"])
                if match:
                    found[int(match.group(1) or 0)] = line
                elif line["flip-flop"] != "-":
                    problems.append(f"{register} copy {copy}: {line['flip-flop']} holds no bit of the copy")
            if instance not in instances:
                problems.append(f"{register} copy {copy}: no kept instance {instance} in synthesis")
            elif sorted(found) != list(range(width)):
                problems.append(f"{register} copy {copy}: bits {sorted(found)} listed, width {width}")
            for bit, line in sorted(found.items()):
                if line["fate"] != "kept" or line["output"] not in line["outputs"].split(","):
                    problems.append(f"{register} copy {copy} bit {bit}: no flip-flop of its own")
                levels = [sv_name(level) for level in line["flip-flop"].split("/")]
                bits_of[register][copy].append({
                    "register": register, "number": number, "copy": copy, "bit": bit, "cell": line["flip-flop"],
                    "target": ".".join([scope] + levels + [line["output"]]),
                    "inversion": int(line["polarity"] == "inverted"), "config": ".u_config." in register})
    for instance, lines in instances.items():
        if lines[0]["module"] == "ulm_tmr_copy" and instance not in listed:
            problems.append(f"{instance}: copy instance not in the register table")
    return bits_of, problems


def flip_order(bits_of, per_register):
    """Flip j of a register takes copy (register + j) mod 3 and the middle bit of the j-th of as many
    equal slices of its width. With 0 every bit of every copy is flipped."""
    queues = []
    for position, by_copy in enumerate(bits_of.values()):
        width, order = len(by_copy[0]), []
        count = min(per_register, 3 * width) if per_register else 3 * width
        for j in range(count):
            bit = ((2 * j + 1) * width) // (2 * count) if per_register else j // 3
            if by_copy[(position + j) % 3][bit] not in order:
                order.append(by_copy[(position + j) % 3][bit])
        queues.append(order)
    flips = []
    while any(queues):
        flips += [queue.pop(0) for queue in queues if queue]
    return flips


def case_block(header, items, default, footer):
    return [header, "    case (index)"] + items + [f"      default: {default};", "    endcase", footer, ""]


def write_include(path, flips, bits_of, source):
    def copies(flip):
        members = (bits_of[flip["register"]][copy][flip["bit"]] for copy in (2, 1, 0))
        return "{" + ", ".join(f"{member['target']} ^ 1'b{member['inversion']}" for member in members) + "}"

    def function(header, value, default):
        items = [f"      {index}: return {value(flip)};" for index, flip in enumerate(flips) if value(flip) is not None]
        return case_block(f"  function automatic {header}(int unsigned index);", items, f"return {default}",
                          "  endfunction")

    forces = []
    for index, flip in enumerate(flips):
        forces += [f"      {index}: begin", f"        was = {flip['target']};",
                   f"        if (was === 1'b1) force {flip['target']} = 1'b0;",
                   f"        else force {flip['target']} = 1'b1;", "      end"]
    lines = [f"// Generated by dv/netlist/tmr_flips.py from {source}. Do not edit.", "",
             f"  localparam int TMR_FLIPS = {len(flips)};",
             f"  localparam int TMR_REGISTERS = {len({flip['register'] for flip in flips})};", "",
             "  // Force the output of one flip-flop to the complement of its value"]
    lines += case_block("  task tmr_flip_force(input int unsigned index, output logic was);", forces,
                        "was = 1'bx", "  endtask")
    lines += case_block("  task tmr_flip_release(input int unsigned index);",
                        [f"      {index}: release {flip['target']};" for index, flip in enumerate(flips)], "",
                        "  endtask")
    lines += ["  // Flipped bit in copies 2, 1 and 0, as the copies hold it"]
    lines += function("logic [2:0] tmr_flip_copies", copies, "3'bxxx")
    lines += function("string tmr_flip_name", lambda flip: f"\"{flip['register']} copy {flip['copy']} bit "
                      f"{flip['bit']} ({flip['cell']})\"", "\"none\"")
    lines += ["  // Register of each flip, numbered in the order of the upset table"]
    lines += function("int unsigned tmr_flip_register", lambda flip: flip["number"], "0")
    lines += function("int unsigned tmr_flip_copy", lambda flip: flip["copy"] or None, "0")
    lines += function("bit tmr_flip_is_config", lambda flip: 1 if flip["config"] else None, "0")
    with open(path, "w") as handle:
        handle.write("\n".join(lines[:-1]) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", required=True, help="register table of the upset campaign")
    parser.add_argument("--copies", required=True, help="copy flip-flops listed by synthesis")
    parser.add_argument("--scope", default="tb_top.dut", help="hierarchical name of the top in the testbench")
    parser.add_argument("--flips-per-register", type=int, default=0)
    parser.add_argument("--out", required=True, help="SystemVerilog include of the flips")
    args = parser.parse_args()

    registers = read_table(args.table)
    instances = read_list(args.copies)
    bits_of, problems = copy_bits(registers, instances, args.scope)
    problems = check_sharing(instances) + problems
    others = sum(lines[0]["module"] != "ulm_tmr_copy" for lines in instances.values())
    flops = sum(len(bits) for by_copy in bits_of.values() for bits in by_copy)
    print(f"register table: {len(registers)} triplicated registers, {3 * len(registers)} copies")
    print(f"synthesis: {len(instances) - others} triplicated copy instances with {flops} flip-flops, "
          f"{others} other kept copy instances")
    for problem in problems:
        print(f"problem: {problem}")
    if problems or not registers:
        print(f"TMR_FLIPS: FAIL ({len(problems)} problems)")
        return 1
    flips = flip_order(bits_of, args.flips_per_register)
    write_include(args.out, flips, bits_of, f"{args.table} and the copy flip-flops of synthesis")
    print(f"flips written: {len(flips)}, over {len(bits_of)} registers")
    print("TMR_FLIPS: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
