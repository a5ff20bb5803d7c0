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
    when fault_i equals k, and site_o[k] carries the fault-free value of its
    line. Without it, every listed fault is always active.
    """
    circuit = netlist.circuit
    width = kl_faults.NUM_FLOPS
    ports = f"input logic [{width - 1}:0] state_i, output logic [{width - 1}:0] next_o"
    parameters = ""
    if select:
        ports = (f"input logic [15:0] fault_i, {ports}, "
                 f"output logic [{max(len(faults), 1) - 1}:0] site_o")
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
        faults_here = injected.get(line.index, [])
        if faults_here and select:
            text.append(f"  wire g{line.index} = {expression};")
            expression = f"g{line.index}"
            for index, stuck in faults_here:
                text.append(f"  assign site_o[{index}] = g{line.index};")
                expression = f"(fault_i == 16'd{index}) ? 1'b{stuck} : ({expression})"
        elif faults_here:
            expression = f"1'b{faults_here[-1][1]}"
        text.append(f"  wire l{line.index} = {expression};")
    for node_index, flop in netlist.output_flop.items():
        text.append(f"  assign next_o[{flop}] = l{circuit.nodes[node_index].ins[0].index};")
    if select and not faults:
        text.append("  assign site_o = 1'b0;")
    text.append("endmodule")
    return "\n".join(text) + "\n"


def miter_top(netlist, count, index, transition, initial=0):
    """Miter of the gate netlist against its copy with fault index active.

    A stuck-at miter compares one capture. A launch-on-capture miter feeds
    the capture of the load into both copies and compares only when the
    fault line held its initial value in the load.
    """
    width = kl_faults.NUM_FLOPS
    observed = "".join("1" if netlist.observed[f] else "0" for f in reversed(range(width)))
    sites = max(count, 1)
    text = [
        "module kl_grade_miter (",
        f"  input logic [{width - 1}:0] state_i",
        ");",
        f"  localparam logic [{width - 1}:0] Observed = {width}'b{observed};",
        f"  logic [{width - 1}:0] launch;",
        f"  logic [{width - 1}:0] good;",
        f"  logic [{width - 1}:0] faulty;",
        f"  logic [{sites - 1}:0] site;",
        f"  logic [{sites - 1}:0] unused_site;",
        "",
    ]
    if transition:
        text += [
            "  kl_sample_logic_faulty u_load (",
            f"      .fault_i(16'd{count}),",
            "      .state_i(state_i),",
            "      .next_o(launch),",
            "      .site_o(site)",
            "  );",
        ]
    else:
        text += [
            "  assign launch = state_i;",
            "  assign site = '0;",
        ]
    text += [
        "  kl_sample_logic u_good (",
        "      .state_i(launch),",
        "      .next_o(good)",
        "  );",
        "  kl_sample_logic_faulty u_faulty (",
        f"      .fault_i(16'd{index}),",
        "      .state_i(launch),",
        "      .next_o(faulty),",
        "      .site_o(unused_site)",
        "  );",
        "",
        "  always_comb begin",
    ]
    if transition and index < count:
        text.append(f"    if (site[{index}] == 1'b{initial})")
        text.append("      assert ((good & Observed) == (faulty & Observed));")
    else:
        text.append("    assert ((good & Observed) == (faulty & Observed));")
    text += ["  end", "endmodule", ""]
    return "\n".join(text)


def sby_file(files, timeout):
    """SymbiYosys job that proves the miter for every input."""
    names = "\n".join(files)
    reads = "\n".join(f"read_verilog -sv -formal {f.split('/')[-1]}" for f in files)
    return f"""[options]
mode prove
depth 1
timeout {timeout}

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
