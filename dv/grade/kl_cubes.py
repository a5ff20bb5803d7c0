# Boolean-difference test cubes and GF(2) seed solving

import random

import numpy as np
from kyupy.logic_sim import c_prop_2v_cpu

import kl_faults

# Side-input values that let a fault effect through a gate
NON_CONTROLLING = {"AND2": 1, "NAND2": 1, "OR2": 0, "NOR2": 0}
INVERTING = {"INV1", "NAND2", "NOR2", "XNOR2"}


class LinearSystem:
    """Equations over GF(2) with rows held as Python integers."""

    def __init__(self):
        self.pivots = {}

    def copy(self):
        other = LinearSystem()
        other.pivots = dict(self.pivots)
        return other

    def add(self, row, value):
        """Add row . x = value and return False when it contradicts the system."""
        while row:
            top = row.bit_length() - 1
            if top not in self.pivots:
                self.pivots[top] = (row, value)
                return True
            pivot_row, pivot_value = self.pivots[top]
            row ^= pivot_row
            value ^= pivot_value
        return value == 0

    def solve(self, width, rng):
        """One solution with the free variables drawn from rng."""
        solution = 0
        for bit in range(width):
            if bit not in self.pivots and rng.getrandbits(1):
                solution |= 1 << bit
        for top in sorted(self.pivots):
            row, value = self.pivots[top]
            rest = bin(row & solution & ~(1 << top)).count("1") & 1
            if rest != value:
                solution |= 1 << top
            else:
                solution &= ~(1 << top)
        return solution

    def __len__(self):
        return len(self.pivots)


FUNCTIONS = {
    "__fork__": lambda a: a,
    "BUF1": lambda a: a,
    "INV1": lambda a: 1 - a,
    "AND2": lambda a, b: a & b,
    "NAND2": lambda a, b: 1 - (a & b),
    "OR2": lambda a, b: a | b,
    "NOR2": lambda a, b: 1 - (a | b),
    "XOR2": lambda a, b: a ^ b,
    "XNOR2": lambda a, b: 1 - (a ^ b),
}
MAX_TABLE_SUPPORT = 6


def truth_table(kind, inputs):
    """Truth table of a gate over the union of its input supports, if small."""
    if any(t is None for t in inputs):
        return None
    support = tuple(sorted(set().union(*[t[0] for t in inputs])))
    if len(support) > MAX_TABLE_SUPPORT:
        return None
    position = {var: k for k, var in enumerate(support)}
    table = 0
    for point in range(1 << len(support)):
        values = []
        for vars_in, bits in inputs:
            local = sum(((point >> position[v]) & 1) << k for k, v in enumerate(vars_in))
            values.append((bits >> local) & 1)
        table |= FUNCTIONS[kind](*values) << point
    return support, table


def affine_form(entry):
    """(cell mask, constant) when the table is an XOR of cells, else None.

    Checking the function rather than the gate type also catches an XNOR that
    the synthesis built from NAND and NOR gates.
    """
    if entry is None:
        return None
    support, table = entry
    constant = table & 1
    mask = 0
    for k in range(len(support)):
        if ((table >> (1 << k)) & 1) != constant:
            mask |= 1 << k
    for point in range(1 << len(support)):
        if (table >> point) & 1 != constant ^ (bin(point & mask).count("1") & 1):
            return None
    cells = sum(1 << support[k] for k in range(len(support)) if (mask >> k) & 1)
    return cells, constant


def pick_point(system, cells, members, tries=256):
    """First point of a non-affine group that agrees with the system so far."""
    for point in members[:tries]:
        trial = system.copy()
        if all(trial.add(1 << cell, (int(point) >> k) & 1) for k, cell in enumerate(cells)):
            return int(point)
    return None


def solve_tables(tables, objectives, system, max_support=14):
    """Add the objectives on small-support lines to the system as equations.

    The points that meet every objective of a group are enumerated. When they
    form an affine subspace, its equations are exact. Otherwise one point is
    taken, which is sufficient but costs a care bit per cell.
    """
    groups = []
    for line, value in sorted(objectives, key=lambda item: len(tables[item[0]][0])):
        support = set(tables[line][0])
        items = [(line, value)]
        for group in list(groups):
            if group[0] & support and len(group[0] | support) <= max_support:
                groups.remove(group)
                support |= group[0]
                items += group[1]
        groups.append((support, items))
    groups.sort(key=lambda g: len(g[0]), reverse=True)
    for support, items in groups:
        cells = sorted(support)
        position = {cell: k for k, cell in enumerate(cells)}
        points = np.arange(1 << len(cells))
        good = np.ones(len(points), dtype=bool)
        for line, value in items:
            vars_in, bits = tables[line]
            local = np.zeros(len(points), dtype=np.int64)
            for k, var in enumerate(vars_in):
                local |= ((points >> position[var]) & 1) << k
            table = np.array([(bits >> t) & 1 for t in range(1 << len(vars_in))], dtype=np.uint8)
            good &= table[local] == value
        members = points[good]
        if len(members) == 0:
            return False
        base = int(members[0])
        basis = LinearSystem()
        for point in members:
            basis.add(int(point) ^ base, 0)
        if (1 << len(basis)) != len(members):
            base = pick_point(system, cells, members)
            if base is None:
                return False
            basis = LinearSystem()
        # Equations are the vectors orthogonal to the span of the points
        for vector in range(1, 1 << len(cells)):
            if any(bin(vector & row).count("1") & 1 for row, _ in basis.pivots.values()):
                continue
            row = sum(1 << cells[k] for k in range(len(cells)) if (vector >> k) & 1)
            if not system.add(row, bin(vector & base).count("1") & 1):
                return False
    return True


class CubeFinder:
    """Path activation and justification with linear conditions kept as equations.

    A test for a line h stuck at v needs h = not v and a sensitized path from h
    to an observed flop, which makes the fault derivative dF/dh equal 1. Lines
    that are XOR functions of cells give equations directly, so a comparator's
    a_i XOR b_i = 0 conditions never branch.
    """

    def __init__(self, netlist, budget=4000):
        self.netlist = netlist
        self.circuit = netlist.circuit
        self.budget = budget
        lines = self.circuit.lines
        self.linear = [None] * len(lines)
        self.depth = [0] * len(lines)
        self.tables = tables = [None] * len(lines)
        for row in netlist.ops:
            line = lines[row[1]]
            node = line.driver
            ins = [x.index for x in node.ins if x is not None]
            if node.kind == "input":
                flop = int(node.name.split("[")[1].rstrip("]"))
                tables[line.index] = ((flop,), 0b10)
            else:
                self.depth[line.index] = 1 + max(self.depth[x] for x in ins)
                tables[line.index] = truth_table(node.kind, [tables[x] for x in ins])
            self.linear[line.index] = affine_form(tables[line.index])

        # Distance to the nearest observed flop
        self.distance = [1 << 30] * len(lines)
        for row in netlist.ops[::-1]:
            line = lines[row[1]]
            reader = line.reader
            if reader.index in netlist.output_flop:
                if netlist.observed[netlist.output_flop[reader.index]]:
                    self.distance[line.index] = 0
                continue
            outs = [o.index for o in reader.outs if o is not None]
            if outs:
                self.distance[line.index] = 1 + min(self.distance[o] for o in outs)

    def paths(self, line_index, limit):
        """Up to limit sensitizable paths to observed flops, shortest first."""
        found = []

        def walk(line, path):
            if len(found) >= limit:
                return
            reader = line.reader
            if reader.index in self.netlist.output_flop:
                if self.distance[line.index] == 0:
                    found.append(list(path))
                return
            outs = [o for o in reader.outs if o is not None]
            for out in sorted(outs, key=lambda o: self.distance[o.index]):
                if self.distance[out.index] >= 1 << 30:
                    continue
                path.append((reader, line.index))
                walk(out, path)
                path.pop()

        walk(self.circuit.lines[line_index], [])
        return found

    def justify(self, objectives, system, assigned, counter, tabled=()):
        """Depth-first justification, returns the completed system or None.

        Objectives on lines of small support are held back and solved together,
        because synthesis may split one a_i XOR b_i condition over two gates
        that are not linear on their own.
        """
        objectives = list(objectives)
        tabled = list(tabled)
        deferred = []
        choices = None
        while objectives:
            counter[0] += 1
            if counter[0] > self.budget:
                return None
            line_index, value = objectives.pop()
            form = self.linear[line_index]
            if form is not None:
                if not system.add(form[0], value ^ form[1]):
                    return None
                continue
            if self.tables[line_index] is not None:
                tabled.append((line_index, value))
                continue
            if line_index in assigned:
                if assigned[line_index] != value:
                    return None
                continue
            assigned[line_index] = value
            node = self.circuit.lines[line_index].driver
            ins = [x.index for x in node.ins]
            kind = node.kind
            if kind in ("__fork__", "BUF1", "INV1"):
                objectives.append((ins[0], value ^ (kind == "INV1")))
                continue
            if kind in NON_CONTROLLING:
                inner = value ^ (kind in INVERTING)
                side = NON_CONTROLLING[kind]
                if inner == side:
                    objectives += [(ins[0], side), (ins[1], side)]
                    continue
                options = [[(x, 1 - side)] for x in sorted(ins, key=lambda x: self.depth[x])]
            else:
                inner = value ^ (kind == "XNOR2")
                options = [[(ins[0], 0), (ins[1], inner)], [(ins[0], 1), (ins[1], 1 - inner)]]
            if choices is None:
                choices = options
            else:
                deferred.append((line_index, value))
                del assigned[line_index]

        # Solve the held-back objectives before any choice
        if tabled:
            if not solve_tables(self.tables, tabled, system):
                return None
        if choices is None:
            return system
        for choice in choices:
            result = self.justify(deferred + choice, system.copy(), dict(assigned), counter)
            if result is not None:
                return result
        return None

    def cubes(self, line_index, stuck, paths=16):
        """Yield candidate cubes as linear systems over the cells."""
        for path in self.paths(line_index, paths):
            objectives = [(line_index, 1 - stuck)]
            for node, on_path in path:
                if node.kind in NON_CONTROLLING:
                    for x in node.ins:
                        if x.index != on_path:
                            objectives.append((x.index, NON_CONTROLLING[node.kind]))
            counter = [0]
            system = self.justify(objectives[::-1], LinearSystem(), {}, counter)
            if system is not None:
                yield system


def cube_cells(system):
    """Cells named by the equations of a cube."""
    cells = 0
    for row, _ in system.pivots.values():
        cells |= row
    return bin(cells).count("1")


def exhaustive(netlist, line_index, stuck, max_support=18):
    """Fault derivative over the whole support by simulation.

    Returns (True, cube) for a test, (False, None) when no input combination
    detects the fault, and (None, None) when the support is too large.
    """
    circuit = netlist.circuit
    _, _, flops = netlist.cone(line_index)
    if len(flops) == 0:
        return False, None
    observed = set(flops.tolist())
    out_lines = [circuit.nodes[node].ins[0].index
                 for node, flop in netlist.output_flop.items() if flop in observed]

    # Fan-in of the observed outputs
    lines, stack, support = set(), list(out_lines), set()
    while stack:
        index = stack.pop()
        if index in lines:
            continue
        lines.add(index)
        node = circuit.lines[index].driver
        if node.kind == "input":
            support.add(int(node.name.split("[")[1].rstrip("]")))
            continue
        stack += [x.index for x in node.ins if x is not None]
    if len(support) > max_support:
        return None, None
    support = sorted(support)

    # Compact storage for the fan-in only
    rows = np.sort(netlist.op_of_line[list(lines)])
    ops = np.ascontiguousarray(netlist.ops[rows])
    locs = np.full(len(netlist.c_locs), 0, dtype=np.int32)
    used = sorted(set(ops[:, 1:6].ravel().tolist()) | {netlist.sim.zero_idx})
    for slot, index in enumerate(used, start=1):
        locs[index] = slot
    count = 1 << len(support)
    width = max(1, count // 8)
    values = np.zeros((len(used) + 1, 1, width), dtype=np.uint8)
    pattern = np.arange(count)
    for bit, flop in enumerate(support):
        packed = np.packbits(((pattern >> bit) & 1).astype(np.uint8), bitorder="little")
        source = netlist.ops[netlist.op_of_line[netlist.input_line[flop]], 2]
        values[locs[source], 0, : len(packed)] = packed
    mask = np.full(width, 255, dtype=np.uint8)
    if count < 8:
        mask[0] = (1 << count) - 1
    c_prop_2v_cpu(ops, locs, values, -1, mask, 2)
    good = values.copy()
    c_prop_2v_cpu(ops, locs, values, int(line_index), mask, int(stuck))
    out_slots = [locs[x] for x in out_lines]
    diff = np.bitwise_or.reduce(values[out_slots, 0, :] ^ good[out_slots, 0, :], axis=0) & mask
    hits = np.flatnonzero(np.unpackbits(diff, bitorder="little")[:count])
    if len(hits) == 0:
        return False, None
    system = LinearSystem()
    choice = int(hits[0])
    for bit, flop in enumerate(support):
        system.add(1 << flop, (choice >> bit) & 1)
    return True, system


def cell_map(unit_cells):
    """Row of seed bits for every cell, from the patterns of the 64 unit seeds."""
    rows = []
    for flop in range(kl_faults.NUM_FLOPS):
        row = 0
        for bit in np.flatnonzero(unit_cells[flop]):
            row |= 1 << int(bit)
        rows.append(row)
    return rows


def to_seed_space(system, rows):
    """Rewrite cell equations as equations over the 64 seed bits."""
    equations = []
    for cells, value in system.pivots.values():
        row = 0
        while cells:
            low = cells & -cells
            row ^= rows[low.bit_length() - 1]
            cells ^= low
        equations.append((row, value))
    return equations


def seed_cells(seed, rows):
    return np.array([bin(r & seed).count("1") & 1 for r in rows], dtype=np.uint8)


def new_rng(seed):
    return random.Random(seed)


def xor_table(entries, max_support=12):
    """Truth table of the XOR of several tables, if the support stays small."""
    if any(t is None for t in entries):
        return None
    support = tuple(sorted(set().union(*[t[0] for t in entries])))
    if len(support) > max_support:
        return None
    position = {var: k for k, var in enumerate(support)}
    points = np.arange(1 << len(support))
    result = np.zeros(len(points), dtype=np.int64)
    for vars_in, bits in entries:
        local = np.zeros(len(points), dtype=np.int64)
        for k, var in enumerate(vars_in):
            local |= ((points >> position[var]) & 1) << k
        table = np.array([(bits >> t) & 1 for t in range(1 << len(vars_in))], dtype=np.int64)
        result ^= table[local]
    return support, int(sum(int(v) << k for k, v in enumerate(result)))


def transition_cubes(finder, line_index, initial, paths=16):
    """Yield launch-on-capture cubes over the loaded cells.

    The launch cube is a stuck-at cube over the captured cells. Each of its
    equations is rewritten over the loaded cells through the truth table of
    the capturing cone, and solved together with the initial value of the
    line in the load. A captured cell outside a small cone ends the attempt.
    """
    netlist = finder.netlist
    circuit = finder.circuit
    capture = {flop: circuit.nodes[node].ins[0].index
               for node, flop in netlist.output_flop.items()}
    load = finder.justify([(line_index, initial)], LinearSystem(), {}, [0])
    if load is None:
        return
    for launch in finder.cubes(line_index, initial, paths):
        system = load.copy()
        tables, objectives, failed = {}, [], False
        for key, (cells, value) in enumerate(launch.pivots.values()):
            entries = []
            while cells:
                low = cells & -cells
                entries.append(finder.tables[capture[low.bit_length() - 1]])
                cells ^= low
            table = xor_table(entries)
            if table is None:
                failed = True
                break
            form = affine_form(table)
            if form is not None:
                if not system.add(form[0], value ^ form[1]):
                    failed = True
                    break
                continue
            tables[key] = table
            objectives.append((key, value))
        if failed:
            continue
        if objectives and not solve_tables(tables, objectives, system):
            continue
        yield system
