#!/usr/bin/env python3
"""List the flip-flops of every copy of every triplicated register in the synthesized netlist.

Each output bit of a copy instance is traced back through buffers and inverters to a storage cell.
The run fails when a copy of the register table is missing, has no flip-flop or feeds a bit through,
or when two copies share a flip-flop or an output net. The SV include it writes forces one of these
flip-flops at a time. With --rtl the include writes the RTL register bits instead, because a forced
variable keeps its forced value after the release.
"""
import argparse
import collections
import os
import re
import sys

TOKEN = re.compile(r"\\\S+|[A-Za-z_][A-Za-z0-9_$]*|\d+'[bBhHdDoO][0-9a-fA-FxXzZ_]+|\d+|\S")
SIMPLE_NAME = re.compile(r"^[A-Za-z_][A-Za-z0-9_$]*$")


class Module:
    def __init__(self, name):
        self.name = name
        self.ports = []
        self.ranges = {}     # declared vector ranges, name -> (msb, lsb)
        self.directions = {}
        self.instances = []  # (type, name, {pin: [bit nets]})


class Failure(Exception):
    pass


# NETLIST READER
def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", " ", text)


def tokens_of(text):
    for match in TOKEN.finditer(text):
        token = match.group(0)
        yield token[1:] if token.startswith("\\") else token


def parse_netlist(path):
    with open(path) as handle:
        text = strip_comments(handle.read())
    modules = {}
    for body in re.split(r"\bendmodule\b", text):
        tokens = list(tokens_of(body))
        if "module" not in tokens:
            continue
        tokens = tokens[tokens.index("module"):]
        module = Module(tokens[1])
        statements = split_statements(tokens[2:])
        header = statements.pop(0)
        module.ports = [t for t in header if t not in "(),"]
        for statement in statements:
            read_statement(module, statement)
        modules[module.name] = module
    return modules


def split_statements(tokens):
    statements, current = [], []
    for token in tokens:
        if token == ";":
            statements.append(current)
            current = []
        else:
            current.append(token)
    if any(current):
        raise Failure(f"unterminated statement: {' '.join(current[:12])}")
    return statements


def read_range(tokens, position):
    if position < len(tokens) and tokens[position] == "[":
        msb, lsb = int(tokens[position + 1]), int(tokens[position + 3])
        if tokens[position + 2] != ":" or tokens[position + 4] != "]":
            raise Failure(f"unreadable range in {' '.join(tokens)}")
        return (msb, lsb), position + 5
    return None, position


def read_statement(module, tokens):
    if not tokens:
        return
    keyword = tokens[0]
    if keyword in ("input", "output", "inout", "wire", "supply0", "supply1"):
        declared, position = read_range(tokens, 1)
        for name in tokens[position:]:
            if name == ",":
                continue
            if declared:
                module.ranges[name] = declared
            if keyword in ("input", "output", "inout"):
                module.directions[name] = keyword
        return
    if keyword == "assign":
        raise Failure(f"module {module.name}: assign statements are not read ({' '.join(tokens[:8])})")
    cell_type, name = tokens[0], tokens[1]
    if tokens[2] != "(" or tokens[-1] != ")":
        raise Failure(f"module {module.name}: unreadable statement {' '.join(tokens[:12])}")
    connections = {}
    position = 3
    while position < len(tokens) - 1:
        if tokens[position] == ",":
            position += 1
            continue
        if tokens[position] != ".":
            raise Failure(f"module {module.name}, instance {name}: only named connections are read")
        pin = tokens[position + 1]
        depth, end = 0, position + 2
        while True:
            if tokens[end] == "(":
                depth += 1
            elif tokens[end] == ")":
                depth -= 1
                if depth == 0:
                    break
            end += 1
        connections[pin] = expression_bits(module, tokens[position + 3:end])
        position = end + 1
    module.instances.append((cell_type, name, connections))


def expression_bits(module, tokens):
    """Bit nets of a connection, most significant first."""
    if not tokens:
        return []
    if tokens[0] == "{":
        bits, part = [], []
        for token in tokens[1:-1]:
            if token == ",":
                bits += expression_bits(module, part)
                part = []
            else:
                part.append(token)
        return bits + expression_bits(module, part)
    if re.match(r"^\d+'", tokens[0]):
        base, digits = tokens[0].split("'")
        width = int(base)
        value = digits[1:].replace("_", "")
        radix = {"b": 2, "h": 16, "d": 10, "o": 8}[digits[0].lower()]
        number = int(value, radix)
        return [f"{(number >> i) & 1}'const" for i in reversed(range(width))]
    name = tokens[0]
    if len(tokens) == 1:
        if name in module.ranges:
            msb, lsb = module.ranges[name]
            step = -1 if msb >= lsb else 1
            return [f"{name}[{i}]" for i in range(msb, lsb + step, step)]
        return [name]
    if tokens[1] == "[" and tokens[-1] == "]":
        if len(tokens) == 4:
            return [f"{name}[{tokens[2]}]"]
        if len(tokens) == 6 and tokens[3] == ":":
            msb, lsb = int(tokens[2]), int(tokens[4])
            step = -1 if msb >= lsb else 1
            return [f"{name}[{i}]" for i in range(msb, lsb + step, step)]
    raise Failure(f"module {module.name}: unreadable connection {' '.join(tokens)}")


def port_bits(module, port):
    """Bit nets of a port, least significant first, as (index, net)."""
    if port in module.ranges:
        msb, lsb = module.ranges[port]
        return [(i, f"{port}[{i}]") for i in range(min(msb, lsb), max(msb, lsb) + 1)]
    match = re.match(r"^(.*)\[(\d+)\]$", port)
    if match:
        return [(int(match.group(2)), port)]
    return [(0, port)]


# CELL MODELS
def read_cell_models(paths, clock_pin, gate_pin):
    """Pin directions of every cell, and the set of storage cells."""
    pins, storage = {}, set()
    for path in paths:
        with open(path) as handle:
            text = strip_comments(handle.read())
        for body in re.split(r"\bendmodule\b", text):
            match = re.search(r"\bmodule\s+(\S+)\s*\(", body)
            if not match:
                continue
            name = match.group(1)
            directions = {}
            for keyword, names in re.findall(r"\b(input|output|inout)\b([^;]*);", body):
                names = re.sub(r"\[[^\]]*\]", " ", names)
                for pin in re.findall(r"[A-Za-z_][A-Za-z0-9_$]*", names):
                    directions[pin] = keyword
            pins[name] = directions
            if directions.get(clock_pin) == "input" and gate_pin not in directions:
                storage.add(name)
    return pins, storage


# HIERARCHY
def copy_instances(modules, top, copy_module):
    """Every instance of the copy module below the top: (instance names, parent module, name, module)."""
    def is_copy(name):
        return name == copy_module or name.startswith(copy_module + "__") or name.startswith(copy_module + "$")

    found = []

    def walk(module, parts):
        for cell_type, name, _ in module.instances:
            if cell_type not in modules:
                continue
            if is_copy(cell_type):
                found.append((parts + [name], module, name, modules[cell_type]))
            else:
                walk(modules[cell_type], parts + [name])

    if top not in modules:
        raise Failure(f"top module {top} is not in the netlist")
    walk(modules[top], [])
    return found


def outer_net(modules, top, parts, net):
    """The net as seen from the highest level it reaches through output ports: (instance names, net)."""
    while parts:
        module = modules[top]
        for name in parts[:-1]:
            module = modules[next(t for t, n, _ in module.instances if n == name)]
        connection = next(c for t, n, c in module.instances if n == parts[-1])
        inner = modules[next(t for t, n, _ in module.instances if n == parts[-1])]
        outer = None
        for port in inner.ports:
            if inner.directions.get(port) != "output":
                continue
            for (_, bit), wire in zip(sorted(port_bits(inner, port), reverse=True), connection.get(port, [])):
                if bit == net:
                    outer = wire
        if outer is None:
            break
        parts, net = parts[:-1], outer
    return (".".join(parts), net)


def drivers_of(module, cell_pins):
    drivers = {}
    for cell_type, name, connections in module.instances:
        if cell_type not in cell_pins:
            raise Failure(f"module {module.name}: cell {cell_type} of {name} has no model")
        for pin, bits in connections.items():
            if cell_pins[cell_type].get(pin) == "output":
                for net in bits:
                    if net in drivers:
                        raise Failure(f"module {module.name}: net {net} has two drivers")
                    drivers[net] = (cell_type, name, pin)
    return drivers


def trace_bit(module, net, drivers, cell_pins, storage):
    """Storage cell behind an output bit: (instance, output pin, net, inversions) or a reason."""
    inversions = 0
    seen = set()
    while True:
        if net in seen:
            return f"loop at {net}"
        seen.add(net)
        if net.endswith("'const"):
            return "tied to a constant"
        if net not in drivers:
            base = re.sub(r"\[\d+\]$", "", net)
            if module.directions.get(base) == "input" or module.directions.get(net) == "input":
                return f"fed through from input {net}"
            return f"net {net} has no driver"
        cell_type, name, pin = drivers[net]
        if cell_type in storage:
            return (name, pin, net, inversions)
        connections = dict(next(c for t, n, c in module.instances if n == name))
        inputs = [p for p in connections if cell_pins[cell_type].get(p) == "input"]
        if len(inputs) != 1 or len(connections[inputs[0]]) != 1:
            return f"driven by logic ({cell_type} {name})"
        if cell_type.startswith("INV"):
            inversions += 1
        elif not cell_type.startswith("BUF"):
            return f"driven by single-input cell {cell_type} {name}"
        net = connections[inputs[0]][0]


# REGISTER TABLE
def read_table(path):
    """Triplicated registers of the upset table: register -> {copy: (path, width)}."""
    registers = collections.OrderedDict()
    with open(path) as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle if not line.startswith("#")]
    header = rows.pop(0)
    for row in rows:
        fields = dict(zip(header, row))
        if fields["class"] != "tmr":
            continue
        path = fields["path"]
        match = re.match(r"^(.*)\[([0-2])\]([^\[]*)$", path)
        if not match:
            raise Failure(f"no copy index in {path}")
        register = f"{match.group(1)}[*]{match.group(3)}"
        copy = int(match.group(2))
        registers.setdefault(register, {})
        if copy in registers[register]:
            raise Failure(f"copy {copy} of {register} listed twice")
        registers[register][copy] = (path, int(fields["width"]))
    for register, copies in registers.items():
        if sorted(copies) != [0, 1, 2]:
            raise Failure(f"{register} has copies {sorted(copies)} in the table")
        widths = {width for _, width in copies.values()}
        if len(widths) != 1:
            raise Failure(f"{register} has copies of widths {sorted(widths)}")
    return registers


# SV NAMES
def sv_name(name):
    return name if SIMPLE_NAME.match(name) else f"\\{name} "


def sv_net(module, net):
    match = re.match(r"^(.*)\[(\d+)\]$", net)
    if match and match.group(1) in module.ranges:
        return f"{sv_name(match.group(1))}[{match.group(2)}]"
    return sv_name(net)


def sv_path(scope, parts):
    return ".".join([scope] + parts)


# FLIP ORDER
def flip_order(bits_of, per_register):
    """Bits of every copy, one register after the other, with the copies rotated.

    With a count per register (at most three times its width), flip j of a register takes the middle
    bit of the j-th of that many equal slices of its width, so the flips spread over the bits as well
    as the copies.
    """
    queues = []
    for position, (register, bits) in enumerate(bits_of.items()):
        by_copy = [[b for b in bits if b["copy"] == c] for c in range(3)]
        order = []
        if per_register:
            width = len(by_copy[0])
            count = min(per_register, 3 * width)
            for j in range(count):
                copy = (position + j) % 3
                bit = ((2 * j + 1) * width) // (2 * count)
                if by_copy[copy][bit] not in order:
                    order.append(by_copy[copy][bit])
        else:
            step = 0
            while any(by_copy):
                copy = (position + step) % 3
                if by_copy[copy]:
                    order.append(by_copy[copy].pop(0))
                step += 1
        queues.append(order)
    flips = []
    while any(queues):
        for queue in queues:
            if queue:
                flips.append(queue.pop(0))
    return flips


# OUTPUT
def write_include(path, flips, groups, source, deposit):
    lines = [f"// Generated by dv/netlist/tmr_flops.py from {source}. Do not edit.", ""]
    lines.append(f"  localparam int TMR_FLIPS = {len(flips)};")
    lines.append(f"  localparam int TMR_REGISTERS = {len({f['register'] for f in flips})};")
    lines.append("")
    if deposit:
        # A forced variable keeps its forced value after the release until its next write, so the RTL
        # registers are written instead, as an upset would leave them.
        lines.append("  // Write the complement of one register bit")
    else:
        lines.append("  // Force the output of one flip-flop to the complement of its value")
    lines.append("  task tmr_flip_force(input int unsigned index, output logic was);")
    lines.append("    case (index)")
    for index, flip in enumerate(flips):
        target = flip["target"]
        lines.append(f"      {index}: begin")
        lines.append(f"        was = {target};")
        if deposit:
            lines.append(f"        {target} = ~was;")
        else:
            lines.append(f"        if (was === 1'b1) force {target} = 1'b0;")
            lines.append(f"        else force {target} = 1'b1;")
        lines.append("      end")
    lines.append("      default: was = 1'bx;")
    lines.append("    endcase")
    lines.append("  endtask")
    lines.append("")
    lines.append("  task tmr_flip_release(input int unsigned index);")
    lines.append("    case (index)")
    if not deposit:
        for index, flip in enumerate(flips):
            lines.append(f"      {index}: release {flip['target']};")
    lines.append("      default: ;")
    lines.append("    endcase")
    lines.append("  endtask")
    lines.append("")
    lines.append("  // Flip-flop outputs of the flipped bit in copies 0, 1 and 2, with the inversions to the copy's output")
    lines.append("  function automatic logic [2:0] tmr_flip_copies(int unsigned index);")
    lines.append("    case (index)")
    for index, flip in enumerate(flips):
        group = groups[(flip["register"], flip["bit"])]
        terms = []
        for copy in (2, 1, 0):
            member = group[copy]
            terms.append(f"{member['target']} ^ 1'b{member['inversions'] % 2}")
        lines.append(f"      {index}: return {{{', '.join(terms)}}};")
    lines.append("      default: return 3'bxxx;")
    lines.append("    endcase")
    lines.append("  endfunction")
    lines.append("")
    lines.append("  function automatic string tmr_flip_name(int unsigned index);")
    lines.append("    case (index)")
    for index, flip in enumerate(flips):
        lines.append(f"      {index}: return \"{flip['register']} copy {flip['copy']} bit {flip['bit']} ({flip['cell']})\";")
    lines.append("      default: return \"none\";")
    lines.append("    endcase")
    lines.append("  endfunction")
    lines.append("")
    lines.append("  // Register of each flip, numbered in the order of the upset table")
    lines.append("  function automatic int unsigned tmr_flip_register(int unsigned index);")
    lines.append("    case (index)")
    for index, flip in enumerate(flips):
        lines.append(f"      {index}: return {flip['number']};")
    lines.append("      default: return 0;")
    lines.append("    endcase")
    lines.append("  endfunction")
    lines.append("")
    lines.append("  function automatic int unsigned tmr_flip_copy(int unsigned index);")
    lines.append("    case (index)")
    for index, flip in enumerate(flips):
        if flip["copy"] != 0:
            lines.append(f"      {index}: return {flip['copy']};")
    lines.append("      default: return 0;")
    lines.append("    endcase")
    lines.append("  endfunction")
    lines.append("")
    lines.append("  function automatic bit tmr_flip_is_config(int unsigned index);")
    lines.append("    case (index)")
    for index, flip in enumerate(flips):
        if flip["config"]:
            lines.append(f"      {index}: return 1;")
    lines.append("      default: return 0;")
    lines.append("    endcase")
    lines.append("  endfunction")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def write_table(path, records):
    with open(path, "w") as handle:
        handle.write("register\tcopy\tbit\tcell\toutput\tinversions\n")
        for record in records:
            handle.write(f"{record['register']}\t{record['copy']}\t{record['bit']}\t{record['cell']}\t"
                         f"{record['net']}\t{record['inversions']}\n")


# NETLIST MODE
def from_netlist(args, registers):
    cell_pins, storage = read_cell_models(args.cell_models, args.clock_pin, args.gate_pin)
    if not storage:
        raise Failure("no storage cell found in the cell models")
    modules = parse_netlist(args.netlist)
    copies = copy_instances(modules, args.top, args.copy_module)
    by_path = {".".join(parts): (parts, parent, name, module) for parts, parent, name, module in copies}
    problems = []
    records = []
    listed = set()
    cell_owner = {}
    for number, (register, members) in enumerate(registers.items()):
        parent_nets = {}
        for copy in range(3):
            table_path, width = members[copy]
            instance_path = re.sub(r"\.state$", "", table_path)
            listed.add(instance_path)
            if instance_path not in by_path:
                problems.append(f"{register} copy {copy}: no instance {instance_path} in the netlist")
                continue
            parts, parent, name, module = by_path[instance_path]
            drivers = drivers_of(module, cell_pins)
            cells = [n for t, n, _ in module.instances if t in storage]
            if not cells:
                problems.append(f"{register} copy {copy}: no flip-flop")
            for cell in cells:
                full = f"{instance_path}.{cell}"
                if full in cell_owner:
                    problems.append(f"{register} copy {copy}: flip-flop {full} also in {cell_owner[full]}")
                cell_owner[full] = f"{register} copy {copy}"
            output_bits = []
            for port in module.ports:
                if port == args.output_port or re.match(rf"^{re.escape(args.output_port)}\[\d+\]$", port):
                    if module.directions.get(port) != "output":
                        raise Failure(f"{instance_path}: port {port} is not an output")
                    output_bits += port_bits(module, port)
            if sorted(i for i, _ in output_bits) != list(range(width)):
                problems.append(f"{register} copy {copy}: output has bits {len(output_bits)}, table width {width}")
            connection = next(c for t, n, c in parent.instances if n == name)
            parent_q = []
            for port in module.ports:
                if port == args.output_port or port.startswith(args.output_port + "["):
                    parent_q += connection.get(port, [])
            parent_nets[copy] = {outer_net(modules, args.top, parts[:-1], net) for net in parent_q}
            used = set()
            for index, net in output_bits:
                traced = trace_bit(module, net, drivers, cell_pins, storage)
                if isinstance(traced, str):
                    problems.append(f"{register} copy {copy} bit {index}: {traced}")
                    continue
                cell, pin, cell_net, inversions = traced
                used.add(cell)
                scope_parts = [sv_name(p) for p in parts]
                records.append({
                    "register": register, "number": number, "copy": copy, "bit": index,
                    "cell": f"{instance_path}.{cell}", "net": cell_net, "inversions": inversions,
                    "target": sv_path(args.scope, scope_parts + [sv_net(module, cell_net)]),
                    "config": ".u_config." in register,
                })
            unused = sorted(set(cells) - used)
            if unused:
                problems.append(f"{register} copy {copy}: flip-flops {', '.join(unused[:4])} drive no output bit")
        for a, b in ((0, 1), (0, 2), (1, 2)):
            if a in parent_nets and b in parent_nets and parent_nets[a] & parent_nets[b]:
                problems.append(f"{register}: copies {a} and {b} drive the same net outside")
        # The same bit must come from different flip-flops in each copy
        cells_of_bit = collections.defaultdict(set)
        for record in records:
            if record["register"] == register:
                cells_of_bit[record["bit"]].add((record["copy"], record["cell"]))
        for bit, members_of_bit in cells_of_bit.items():
            if len({cell for _, cell in members_of_bit}) != len(members_of_bit):
                problems.append(f"{register} bit {bit}: copies share a flip-flop")
    extra = sorted(path for path in by_path if path not in listed)
    for path in extra:
        problems.append(f"copy instance {path} is not in the register table")
    return records, problems, len(copies), len(cell_owner)


# RTL MODE
def from_rtl(args, registers):
    records = []
    for number, (register, members) in enumerate(registers.items()):
        for copy in range(3):
            table_path, width = members[copy]
            for bit in range(width):
                target = f"{args.scope}.{table_path}" + (f"[{bit}]" if width > 1 else "")
                records.append({
                    "register": register, "number": number, "copy": copy, "bit": bit,
                    "cell": f"{table_path}[{bit}]", "net": "state", "inversions": 0,
                    "target": target, "config": ".u_config." in register,
                })
    return records, [], 3 * len(registers), len(records)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", required=True, help="register table of the upset campaign")
    parser.add_argument("--netlist", help="synthesized netlist")
    parser.add_argument("--cell-models", nargs="*", default=[], help="Verilog models of the cells")
    parser.add_argument("--rtl", action="store_true", help="write the flips for the RTL registers")
    parser.add_argument("--top", default="ulm_top")
    parser.add_argument("--scope", default="tb_top.dut", help="hierarchical name of the top in the testbench")
    parser.add_argument("--copy-module", default="ulm_tmr_copy")
    parser.add_argument("--output-port", default="q")
    parser.add_argument("--clock-pin", default="CLK")
    parser.add_argument("--gate-pin", default="GCLK", help="output pin that marks a clock gate")
    parser.add_argument("--flips-per-register", type=int, default=0,
                        help="flips of each register, spread over its copies and bits (0: every bit of every copy)")
    parser.add_argument("--out-table", required=True)
    parser.add_argument("--out-include", required=True)
    args = parser.parse_args()

    try:
        registers = read_table(args.table)
        if args.rtl:
            records, problems, instances, cells = from_rtl(args, registers)
            source = f"{args.table} (RTL registers)"
        else:
            if not args.netlist or not args.cell_models:
                raise Failure("--netlist and --cell-models are needed without --rtl")
            records, problems, instances, cells = from_netlist(args, registers)
            source = f"{args.table} and the synthesized netlist"
    except (Failure, OSError, ValueError, IndexError, StopIteration) as error:
        print(f"tmr_flops: {error}", file=sys.stderr)
        print("TMR_FLOPS: FAIL")
        return 1

    copies = 3 * len(registers)
    table_bits = sum(width for members in registers.values() for _, width in members.values())
    per_register = collections.Counter(r["register"] for r in records)
    print(f"register table: {len(registers)} triplicated registers, {copies} copies, {table_bits} copy bits")
    print(f"{'netlist' if not args.rtl else 'RTL'}: {instances} copy instances, {cells} flip-flops in them, "
          f"{len(records)} copy bits traced to a flip-flop")
    for register, members in registers.items():
        width = members[0][1]
        print(f"  {register}: width {width}, flip-flops traced {per_register[register]} of {3 * width}")

    groups = collections.defaultdict(dict)
    for record in records:
        groups[(record["register"], record["bit"])][record["copy"]] = record
    complete = [r for r in records if len(groups[(r["register"], r["bit"])]) == 3]
    bits_of = collections.OrderedDict()
    for record in complete:
        bits_of.setdefault(record["register"], []).append(record)
    flips = flip_order(bits_of, args.flips_per_register)

    os.makedirs(os.path.dirname(os.path.abspath(args.out_table)), exist_ok=True)
    os.makedirs(os.path.dirname(os.path.abspath(args.out_include)), exist_ok=True)
    write_table(args.out_table, records)
    write_include(args.out_include, flips, groups, source, args.rtl)
    print(f"flips written: {len(flips)}, over {len(bits_of)} registers")

    for problem in problems:
        print(f"problem: {problem}")
    if len(bits_of) != len(registers):
        problems.append(f"{len(registers) - len(bits_of)} registers have no bit traced in all three copies")
    if problems:
        print(f"TMR_FLOPS: FAIL ({len(problems)} problems)")
        return 1
    print("TMR_FLOPS: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
