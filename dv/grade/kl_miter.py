# Faulty netlist writer for miters and patched copies

import kl_faults

OPERATORS = {
    "BUF1": "{0}",
    "INV1": "~{0}",
    "AND2": "{0} & {1}",
    "NAND2": "~({0} & {1})",
    "OR2": "{0} | {1}",
    "NOR2": "~({0} | {1})",
    "XOR2": "{0} ^ {1}",
    "XNOR2": "~({0} ^ {1})",
}


def netlist_module(netlist, name, faults, select):
    """Verilog of the gate netlist with stuck-at faults on chosen lines.

    faults is a list of (line, stuck value). With select, fault k is active
    when fault_i equals k. Without it, every listed fault is always active.
    """
    circuit = netlist.circuit
    width = kl_faults.NUM_FLOPS
    ports = f"input logic [{width - 1}:0] state_i, output logic [{width - 1}:0] next_o"
    parameters = ""
    if select:
        ports = f"input logic [15:0] fault_i, {ports}"
    else:
        # Same parameters as the RTL so that kl_sample_circuit takes the copy unchanged
        parameters = ("#(parameter int unsigned NumChains = 400, "
                      "parameter int unsigned ChainLength = 8, "
                      "parameter int unsigned NumFlops = NumChains * ChainLength) ")
    text = [f"module {name} {parameters}({ports});"]
    injected = {}
    for index, (line, stuck) in enumerate(faults):
        injected.setdefault(line, []).append((index, stuck))
    for row in netlist.ops:
        line = circuit.lines[row[1]]
        node = line.driver
        if node.kind == "input":
            expression = node.name
        elif node.kind == "__fork__":
            expression = f"l{node.ins[0].index}"
        else:
            expression = OPERATORS[node.kind].format(*[f"l{x.index}" for x in node.ins])
        for index, stuck in injected.get(line.index, []):
            if select:
                expression = f"(fault_i == 16'd{index}) ? 1'b{stuck} : ({expression})"
            else:
                expression = f"1'b{stuck}"
        text.append(f"  wire l{line.index} = {expression};")
    for node_index, flop in netlist.output_flop.items():
        text.append(f"  assign next_o[{flop}] = l{circuit.nodes[node_index].ins[0].index};")
    text.append("endmodule")
    return "\n".join(text) + "\n"


def miter_top(netlist, count):
    """Miter of the gate netlist against its faulty copy, observed flops only."""
    width = kl_faults.NUM_FLOPS
    observed = "".join("1" if netlist.observed[f] else "0" for f in reversed(range(width)))
    return f"""module kl_grade_miter (
  input logic [15:0] fault_i,
  input logic [{width - 1}:0] state_i
);
  localparam logic [{width - 1}:0] Observed = {width}'b{observed};
  logic [{width - 1}:0] good;
  logic [{width - 1}:0] faulty;
  kl_sample_logic u_good (.state_i(state_i), .next_o(good));
  kl_sample_logic_faulty u_faulty (.fault_i(fault_i), .state_i(state_i), .next_o(faulty));
  always_comb begin
    assume (fault_i <= 16'd{count});
    assert ((good & Observed) == (faulty & Observed));
  end
endmodule
"""


def sby_file(files):
    """SymbiYosys job that proves the miter for every input."""
    names = "\n".join(files)
    reads = "\n".join(f"read_verilog -sv -formal {f.split('/')[-1]}" for f in files)
    return f"""[options]
mode prove
depth 1

[engines]
abc pdr

[script]
{reads}
prep -top kl_grade_miter

[files]
{names}
"""


def cell_models():
    """Behavioural models of the cells in the Yosys netlist."""
    text = []
    for kind, expression in OPERATORS.items():
        if kind in ("BUF1", "INV1"):
            text.append(f"module {kind} (input A, output Y);\n"
                        f"  assign Y = {expression.format('A')};\nendmodule")
        else:
            text.append(f"module {kind} (input A, input B, output Y);\n"
                        f"  assign Y = {expression.format('A', 'B')};\nendmodule")
    return "\n".join(text) + "\n"
