# Sample logic netlist and fault simulation

import re

import numpy as np
from kyupy import verilog
from kyupy.logic_sim import LogicSim2V, c_prop_2v_cpu
from kyupy.techlib import TechLib

NUM_CHAINS = 400
CHAIN_LENGTH = 8
NUM_FLOPS = NUM_CHAINS * CHAIN_LENGTH
STUCK_TYPES = ("sa0", "sa1")
TRANSITION_TYPES = ("str", "stf")

# Cells written by the Yosys script, in kyupy primitives
GATE_LIB = TechLib(r"""
INV1  input(A)   output(Y) Y=INV1(A)    ;
BUF1  input(A)   output(Y) Y=BUF1(A)    ;
AND2  input(A,B) output(Y) Y=AND2(A,B)  ;
NAND2 input(A,B) output(Y) Y=NAND2(A,B) ;
OR2   input(A,B) output(Y) Y=OR2(A,B)   ;
NOR2  input(A,B) output(Y) Y=NOR2(A,B)  ;
XOR2  input(A,B) output(Y) Y=XOR2(A,B)  ;
XNOR2 input(A,B) output(Y) Y=XNOR2(A,B) ;
""")


def flop_index(chain, position):
    return chain * CHAIN_LENGTH + position


def read_patterns(path):
    """Cell values (NUM_FLOPS x patterns, uint8) from a model export.

    The bit shifted in at load edge j ends at position j, because the first bit
    in travels furthest toward the scan output.
    """
    rows = []
    with open(path) as stream:
        for line in stream:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split()
            if len(fields) != CHAIN_LENGTH or any(len(f) != NUM_CHAINS // 4 for f in fields):
                raise ValueError(f"{path}: unexpected line: {line[:60]}")
            rows.append("".join(fields))
    text = np.frombuffer("".join(rows).encode(), dtype=np.uint8)
    nibbles = np.where(text >= ord("a"), text - ord("a") + 10, text - ord("0")).astype(np.uint8)
    bits = np.unpackbits(nibbles[:, None], axis=1)[:, 4:]
    bits = bits.reshape(len(rows), CHAIN_LENGTH, NUM_CHAINS)[:, :, ::-1]
    cells = np.transpose(bits, (0, 2, 1)).reshape(len(rows), NUM_FLOPS)
    return np.ascontiguousarray(cells.T)


class Netlist:
    """The synthesized sample logic with its fault sites and simulator."""

    def __init__(self, path, sims, masked_chains=()):
        self.circuit = verilog.load(path, tlib=GATE_LIB, branchforks=True)
        self.sim = LogicSim2V(self.circuit, sims=sims)
        self.ops = self.sim.ops
        self.c_locs = self.sim.c_locs
        self.op_of_line = np.full(len(self.circuit.lines), -1, dtype=np.int64)
        for row, line in enumerate(self.ops[:, 1]):
            self.op_of_line[line] = row

        # Map ports to flops
        self.ppi_loc = np.zeros(NUM_FLOPS, dtype=np.int64)
        self.ppo_loc = np.zeros(NUM_FLOPS, dtype=np.int64)
        self.input_line = np.zeros(NUM_FLOPS, dtype=np.int64)
        self.output_flop = {}
        for s_index, node in enumerate(self.circuit.s_nodes):
            flop = int(re.search(r"\[(\d+)\]", node.name).group(1))
            if node.name.startswith("state_i"):
                self.ppi_loc[flop] = self.c_locs[self.sim.ppi_offset + s_index]
                self.input_line[flop] = node.outs[0].index
            else:
                self.ppo_loc[flop] = self.c_locs[self.sim.ppo_offset + s_index]
                self.output_flop[node.index] = flop
        masked = {flop_index(c, p) for c in masked_chains for p in range(CHAIN_LENGTH)}
        self.observed = np.array([f not in masked for f in range(NUM_FLOPS)])

        # Stems and fanout branches carry faults. A flop whose output drives no
        # gate has no site here, because only the scan path reads it.
        self.sites = []
        for line in self.circuit.lines:
            driver = line.driver
            if driver.kind == "__fork__" and sum(o is not None for o in driver.outs) < 2:
                continue
            reader = line.reader
            if reader.kind == "__fork__" and not any(o is not None for o in reader.outs):
                continue
            self.sites.append(line.index)
        self._cones = {}

    def describe(self, line_index):
        line = self.circuit.lines[line_index]
        net = line.driver.name if line.driver.kind in ("__fork__", "input") else line.reader.name
        if line.driver.kind == "__fork__":
            reader = line.reader
            while reader.kind == "__fork__":
                reader = reader.outs[0].reader
            return f"{net} -> {reader.name}"
        return net

    def cone(self, line_index):
        """Op rows of the forward cone in schedule order and the observed flops."""
        if line_index in self._cones:
            return self._cones[line_index]
        lines = {line_index}
        flops = set()
        stack = [self.circuit.lines[line_index]]
        while stack:
            reader = stack.pop().reader
            if reader.index in self.output_flop:
                flops.add(self.output_flop[reader.index])
                continue
            for out in reader.outs:
                if out is not None and out.index not in lines:
                    lines.add(out.index)
                    stack.append(out)
        rows = np.sort(self.op_of_line[list(lines)])
        rows = rows[rows >= 0]
        flops = np.array(sorted(f for f in flops if self.observed[f]), dtype=np.int64)
        result = (np.ascontiguousarray(self.ops[rows]), self.c_locs[self.ops[rows, 1]], flops)
        if len(self._cones) < 200000:
            self._cones[line_index] = result
        return result

    def load(self, cells):
        """Apply cell values (NUM_FLOPS x sims) and simulate the good machine."""
        packed = np.packbits(cells, axis=1, bitorder="little")
        self.sim.c[:] = 0
        self.sim.c[self.ppi_loc, 0, : packed.shape[1]] = packed
        self.sim.c_prop()
        return self.sim.c.copy()

    def next_state(self, good):
        """Cell values captured from a good simulation, as a packed array."""
        return good[self.ppo_loc, 0, :].copy()

    def detects(self, good, line_index, model, mask=None):
        """Simulate one fault in its cone and return the packed detection mask."""
        c = self.sim.c
        ops, locs, flops = self.cone(line_index)
        if len(flops) == 0:
            return None
        if mask is None:
            mask = np.full(c.shape[-1], 255, dtype=np.uint8)
        c_prop_2v_cpu(ops, self.c_locs, c, int(line_index), mask, int(model))
        out = self.ppo_loc[flops]
        diff = np.bitwise_or.reduce(c[out, 0, :] ^ good[out, 0, :], axis=0)
        c[locs] = good[locs]
        return diff

    def fault_sim(self, cells, faults, transition=False):
        """Return the faults of the list that the patterns detect.

        A transition fault is simulated under launch-on-capture: the loaded
        vector sets the initial value and its capture is the launch vector.
        """
        good = self.load(cells)
        if transition:
            initial = good
            launch = self.next_state(initial)
            self.sim.c[:] = 0
            self.sim.c[self.ppi_loc, 0, :] = launch
            self.sim.c_prop()
            good = self.sim.c.copy()
        detected = []
        for line_index, kind in faults:
            model = 0 if kind in ("sa0", "str") else 1
            mask = None
            if transition:
                value = initial[self.c_locs[line_index], 0, :]
                mask = ~value if kind == "str" else value.copy()
            diff = self.detects(good, line_index, model, mask)
            if diff is not None and diff.any():
                detected.append((line_index, kind))
        return detected
