#!/usr/bin/env python3
import argparse
import json
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
RTL = os.path.join(ROOT, "rtl")
sys.path.insert(0, HERE)
from run_mutants import read_rows  # noqa: E402

SLOTS = 6  # drain slots and units per group at the default sizes
UNITS = 4


def new_group_rule(count, mask):
    return " && ".join(f"({count} > {u} || {mask}[{u * 8 + 7}:{u * 8}] == 8'd0)" for u in range(UNITS))


def fill_rule(port):
    return " && ".join(f"(!{port('s_fresh')}[{s}] || {port('s_count')}[{s * 3 + 2}:{s * 3}] > {u} || "
                       f"{port('s_mask')}[{(s * UNITS + u) * 8 + 7}:{(s * UNITS + u) * 8}] == 8'd0)"
                       for s in range(SLOTS) for u in range(UNITS))


# Registers that may differ between the original and the mutant, and the invariant that
# ties them to the rest of the state. Every other register pair is asserted equal, so the
# induction needs only a few steps.
PROOFS = {
    "M04": {
        "free": ["rb_ready_reg"],
        "invariant": "((gold.rb_ready_reg ^ gate.rb_ready_reg) & gold.rb_valid_reg) == 0",
        "depth": 1,
    },
    # The mutant reaches one unit past a fresh group's count. That unit adds nothing as long as
    # every fresh slot keeps the pick's rule that a unit at or past the count has a zero mask,
    # so the lookup alone is proved under that rule on its slot inputs. The rule is proved of
    # the pick's outputs, and of the group's slot registers and its lookup instance from reset.
    "M37": {
        "free": [],
        "assume": fill_rule(lambda name: "in_" + name),
        "depth": 1,
        "premises": [
            {"module": "lvl_sq_pick",
             "assert": new_group_rule("m_count", "m_mask")},
            {"module": "lvl_sq_group", "clock": "clk", "reset": "rst",
             "assume": new_group_rule("s_new_count", "s_new_mask"),
             "assert": fill_rule(lambda name: "{u_lookup." + name + "}") + " && " + " && ".join(
                 f"(!{{sl_fresh_reg[{s}]}} || {{sl_count_reg[{s}]}} > {u} || "
                 f"{{sl_mask_reg[{s}]}}[{u * 8 + 7}:{u * 8}] == 8'd0)"
                 for s in range(SLOTS) for u in range(UNITS))},
        ],
    },
    # A slot's defer flag is written again in S_TAG and read only in S_RDREQ, S_RD1 and S_RD2,
    # which are entered from S_TAG alone, so the value written at allocation is never read.
    "M52": {
        # the flags also appear under the names of their copies in the lookup and the read
        "free": ["fl_defer", "u_lookup.s_defer", "u_read.s_defer"] +
                [f"{scope}sl_defer_reg[{s}]" for scope in ("", "u_lookup.", "u_read.") for s in range(6)],
        "invariant": " && ".join(f"({{gold.sl_defer_reg[{s}]}} == {{gate.sl_defer_reg[{s}]}} || "
                                 f"({{gold.sl_state_reg[{s}]}} != 4'd3 && {{gold.sl_state_reg[{s}]}} != 4'd4 && "
                                 f"{{gold.sl_state_reg[{s}]}} != 4'd5))"
                                 for s in range(6)),
        "map_memories": True,
        "depth": 1,
    },
}


def mutated_text(row):
    with open(os.path.join(ROOT, row["file"])) as handle:
        lines = handle.readlines()
    hits = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not hits:
        return None, None
    target = min(hits, key=lambda i: abs(i + 1 - int(row["line"])))
    lines[target] = lines[target].replace(row["old"], row["new"], 1)
    text = "".join(lines)
    module = re.search(r"^module\s+(\w+)", text, re.M).group(1)
    text = re.sub(r"^module\s+" + module + r"\b", "module " + module + "_mutant", text, count=1,
                  flags=re.M)
    return module, text


def submodule_files(path, seen=None):
    seen = set() if seen is None else seen
    with open(path) as handle:
        text = handle.read()
    for name in re.findall(r"^\s*(lvl_\w+)\s+(?:#\s*\(|\w+\s*\()", text, re.M):
        file = os.path.join(RTL, name + ".v")
        if file not in seen and os.path.exists(file):
            seen.add(file)
            submodule_files(file, seen)
    return seen


def run(cmd, cwd, log):
    with open(os.path.join(cwd, log), "w") as handle:
        return subprocess.run(cmd, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT).returncode


def flat(name):
    return re.sub(r"\W", "_", name)


def braced(expression):
    # {name} stands for a register or an inner wire whose name holds brackets or dots
    return re.sub(r"\{([^}]+)\}", lambda m: flat(m.group(1)), expression)


def wrapper(ports, pairs, proof):
    free = proof["free"]
    invariant = re.sub(r"\{(gold|gate)\.([^}]+)\}", lambda m: m.group(1) + "_" + flat(m.group(2)),
                       proof.get("invariant", ""))
    invariant = re.sub(r"\b(gold|gate)\.(\w+)", r"\1_\2", invariant)
    lines = ["module lvl_equiv_top ("]
    inputs = [(n, w) for n, w in ports if n != "trigger"]
    lines += [f"    input wire [{w - 1}:0] {n}," for n, w in inputs[:-1]]
    lines += [f"    input wire [{inputs[-1][1] - 1}:0] {inputs[-1][0]}", ");"]
    lines.append("  wire trigger;")
    for name, width in pairs:
        lines.append(f"  wire [{width - 1}:0] gold_{flat(name)};")
        lines.append(f"  wire [{width - 1}:0] gate_{flat(name)};")
    lines.append("")
    lines.append("  miter u_miter (")
    conns = [f"      .{n}({n})" for n, _ in inputs] + ["      .trigger(trigger)"]
    for name, _ in pairs:
        conns.append(f"      .\\gold.{name} (gold_{flat(name)})")
        conns.append(f"      .\\gate.{name} (gate_{flat(name)})")
    lines.append(",\n".join(conns))
    lines.append("  );")
    lines.append("")
    if pairs:
        lines.append("  // Both copies power up in one state, then see the same inputs.")
        lines.append("  reg first = 1'b1;")
        lines.append("  always @(posedge in_clk) first <= 1'b0;")
        lines.append("")
    lines.append("  always @(*) begin")
    for name, _ in pairs:
        lines.append(f"    if (first) assume (gold_{flat(name)} == gate_{flat(name)});")
    if "assume" in proof:
        lines.append(f"    assume ({proof['assume']});")
    for name, _ in pairs:
        if name not in free:
            lines.append(f"    assert (gold_{flat(name)} == gate_{flat(name)});")
    if "invariant" in proof:
        lines.append(f"    assert ({invariant});")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def sby_status(folder):
    status_file = os.path.join(folder, "sby", "status")
    return open(status_file).read().split()[0] if os.path.exists(status_file) else "ERROR"


def prove_premise(folder, premise):
    """Prove a property of one module at its default sizes, with every input free but for an
    optional assumption. Without a reset the property must hold in every state. With one, the
    first cycle is a reset and the property is proved from the next cycle on by 1-induction."""
    module = premise["module"]
    os.makedirs(folder)
    source = os.path.join(RTL, module + ".v")
    files = " ".join(sorted(submodule_files(source)) + [source])
    inner = re.findall(r"\{([^}]+)\}", premise["assert"] + premise.get("assume", ""))
    exposed = " ".join(sorted({"w:" + n.replace("[", "?").replace("]", "?") for n in inner}))
    script = [f"read_verilog -I{RTL} {files}", f"prep -top {module}", "memory_map", "flatten",
              f"expose {exposed}" if exposed else "", "write_json ports.json", "write_rtlil dut.il"]
    if run(["yosys", "-q", "-p", "; ".join(s for s in script if s)], folder, "dut.log") != 0:
        return "ERROR"
    with open(os.path.join(folder, "ports.json")) as handle:
        ports = json.load(handle)["modules"][module]["ports"]
    missing = [n for n in inner if n not in ports]
    if missing:
        print(f"{module}: no signal {' '.join(missing)}")
        return "ERROR"
    inputs = [(n, len(p["bits"])) for n, p in ports.items() if p["direction"] == "input"]
    outputs = [(n, len(p["bits"])) for n, p in ports.items() if p["direction"] == "output"]
    lines = ["module lvl_premise_top ("]
    lines.append(",\n".join(f"    input wire [{w - 1}:0] {n}" for n, w in inputs))
    lines.append(");")
    lines += [f"  wire [{w - 1}:0] {flat(n)};" for n, w in outputs]
    lines.append(f"  {module} u_dut (")
    lines.append(",\n".join(f"      .\\{n} ({flat(n)})" for n, _ in inputs + outputs))
    lines.append("  );")
    check = "1'b1"
    if "reset" in premise:
        lines.append("  reg first = 1'b1;")
        lines.append(f"  always @(posedge {premise['clock']}) first <= 1'b0;")
        check = "!first"
    lines.append("  always @(*) begin")
    if "reset" in premise:
        lines.append(f"    if (first) assume ({premise['reset']});")
    if "assume" in premise:
        lines.append(f"    assume ({braced(premise['assume'])});")
    lines.append(f"    if ({check}) assert ({braced(premise['assert'])});")
    lines.append("  end")
    lines.append("endmodule")
    with open(os.path.join(folder, "premise.sv"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(folder, "premise.sby"), "w") as handle:
        handle.write("\n".join([
            "[options]", "mode prove", "depth 1", "",
            "[engines]", "smtbmc bitwuzla", "",
            "[script]", "read_rtlil dut.il", "read_verilog -sv -formal premise.sv",
            "prep -top lvl_premise_top", "flatten", "",
            "[files]", "dut.il", "premise.sv", ""]))
    run(["sby", "-f", "-d", "sby", "premise.sby"], folder, "sby.log")
    return sby_status(folder)


def main():
    parser = argparse.ArgumentParser(
        description="Prove a row of the mutation table equivalent to the RTL: a miter of the "
        "original and the mutated module, proved by k-induction in SymbiYosys.")
    parser.add_argument("--row", required=True)
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants", "equiv"))
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    rows = {r["id"]: r for r in read_rows(args.table)}
    if args.row not in rows or args.row not in PROOFS:
        print(f"equiv_{args.row}: no such row or no proof set up for it")
        return 1
    row, proof = rows[args.row], PROOFS[args.row]
    folder = os.path.abspath(os.path.join(args.build, args.row))
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)

    for number, premise in enumerate(proof.get("premises", []), 1):
        status = prove_premise(os.path.join(folder, f"premise{number}"), premise)
        if status != "PASS":
            print(f"equiv_{args.row}: premise {number} is not proved of {premise['module']}: "
                  f"{status} (log {folder}/premise{number}/sby.log)")
            return 1

    # Mutated copy under its own module name
    module, text = mutated_text(row)
    if text is None:
        print(f"equiv_{args.row}: old text not found in {row['file']}")
        return 1
    with open(os.path.join(folder, "mutant.v"), "w") as handle:
        handle.write(text)

    # Miter of the two modules
    source = os.path.join(ROOT, row["file"])
    files = sorted(submodule_files(source)) + [source, "mutant.v"]
    script = "; ".join(step for step in [
        f"read_verilog -I{RTL} " + " ".join(files),
        "prep",
        "memory_map" if proof.get("map_memories") else "",
        f"miter -equiv -flatten -make_assert {module} {module}_mutant miter",
        "hierarchy -top miter",
        "opt_clean",
        "write_json miter.json",
        "write_rtlil miter.il",
    ] if step)
    if run(["yosys", "-q", "-p", script], folder, "miter.log") != 0:
        print(f"equiv_{args.row}: the miter does not build (see {folder}/miter.log)")
        return 1
    with open(os.path.join(folder, "miter.json")) as handle:
        design = json.load(handle)["modules"]["miter"]
    ports = [(n, len(p["bits"])) for n, p in design["ports"].items()]
    state = set()
    for cell in design["cells"].values():
        if "dff" in cell["type"]:
            state.update(b for b in cell["connections"]["Q"] if isinstance(b, int))
    named = {n: w for n, w in design["netnames"].items() if not w["hide_name"]}
    pairs = []
    covered = set()
    for name, wire in sorted(named.items()):
        if not name.startswith("gold.") or not any(b in state for b in wire["bits"]):
            continue
        other = named.get("gate." + name[5:])
        if other is None:
            continue
        pairs.append((name[5:], len(wire["bits"])))
        covered.update(wire["bits"])
        covered.update(other["bits"])
    missing = [f for f in proof["free"] if f not in dict(pairs)]
    if missing:
        print(f"equiv_{args.row}: registers {' '.join(missing)} not found in the miter")
        return 1
    loose = len(state - covered)
    with open(os.path.join(folder, "lvl_equiv_top.sv"), "w") as handle:
        handle.write(wrapper(ports, pairs, proof))

    # k-induction
    # a bracket is a character class in a selection, so it is matched by ? instead
    exposed = " ".join(f"w:gold.{n} w:gate.{n}" for n, _ in pairs).replace("[", "?").replace("]", "?")
    with open(os.path.join(folder, "equiv.sby"), "w") as handle:
        handle.write("\n".join([
            "[options]", "mode prove", f"depth {proof['depth']}", f"timeout {args.timeout}", "",
            "[engines]", "smtbmc bitwuzla", "",
            "[script]", "read_rtlil miter.il", f"expose {exposed}",
            "read_verilog -sv -formal lvl_equiv_top.sv", "prep -top lvl_equiv_top", "flatten",
            "opt_clean", "",
            "[files]", "miter.il", "lvl_equiv_top.sv", ""]))
    run(["sby", "-f", "-d", "sby", "equiv.sby"], folder, "sby.log")
    status = sby_status(folder)
    print(f"equiv_{args.row}: {status}, {len(pairs)} register pairs, {loose} register bits "
          f"outside them, k-induction depth {proof['depth']} (log {folder}/sby.log)")
    return 0 if status == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
