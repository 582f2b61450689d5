#!/usr/bin/env python3
# =============================================================================
# prove.py  Equivalence proof of a surviving mutant against the design
# =============================================================================
"""Prove that a mutant leaves its module's behaviour unchanged.

The module holding the mutated line (one module per file) is read twice, once
as drawn in the design and once with the mutant applied. The words after
'equivalent' in the row's test column choose the method and the build:

    top=MODULE       module compared, when not the mutated file's own
    define=NAME      build define, for example KH_RAM_MACROS
    param=NAME=VALUE parameter of the top module
    method=partition eqy compares the two partition by partition (default)
    method=reset     SymbiYosys proves a miter of the two from reset
    method=pairs     yosys proves each pair of signals of equal name
    reset=PORT       active-low reset of method=reset (default i_rst_n)
    clock=PORT       clock of method=reset (default i_clk)
    arrays=registers unpacked arrays are read as registers, not memories

Memory ports are collected straight after reading, before any optimisation,
so both copies keep them in source order. eqy pairs the ports of a memory by
position, and the optimiser reorders them when the mutant shifts the
numbering of cells.

With arrays=registers every unpacked array is read as registers under its
own name, which both copies share. This is for a mutant that adds or drops a
write of an array, which would leave the two copies with memories of
different port counts that eqy cannot pair.

The partition method proves each register's next value and each output from
the matched registers and inputs, so it holds in every state, reachable or
not. It adds no assumption.

The pairs method proves, in one yosys run (equiv_make, equiv_simple), that
every pair of named signals of equal name, outputs and registers included,
carries the same value whenever the pairs that feed it and the shared inputs
do. No cone reaches back more than one register stage, so by induction over
clock edges the copies agree in every state that starts with paired
registers equal. A register found in one copy only is free, and so are the
undefined bits of the mutant. Any pair left unproved fails the proof. The
solver steps every register in every cycle, but each next value is proved
for any value of its sources, so the proof holds for any pattern of edges of
any clock, provided a paired register has the same clock and edge in both
copies. That is checked, because the solver itself ignores clocks. Memories,
black boxes and registers with an asynchronous reset or load are refused.
The method is for a module that the partition method cannot pair, or only
in close to the time limit.

The reset method is for a mutant that differs only in states the design never
reaches after reset. The two copies share every input, and an assertion
compares every output in every cycle. Every register starts with the same,
otherwise free, value in both copies, and reset is asserted in the first
cycle, after which it is free. A register found in one copy only starts
free, which can only make the proof fail. The proof is unbounded (abc pdr);
any other verdict, a bounded one included, is 'not proved'. Registers must
all be clocked by the clock port, because gated clocks are not modelled, and
black boxes are not supported.
"""

import argparse
import json
import os
import re
import signal
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run  # noqa: E402

FILE_LIST = run.ROOT / "rtl" / "kh_hnf.f"
METHODS = ("partition", "reset", "pairs")
ARRAYS = ("memories", "registers")
PROOF_LIMIT = run.TIME_LIMIT
REGISTERS = {"$dff", "$dffe", "$sdff", "$sdffe", "$sdffce", "$adff", "$adffe",
             "$aldff", "$aldffe", "$dffsr", "$dffsre", "$ff"}
ASYNCHRONOUS = {"$adff", "$adffe", "$aldff", "$aldffe", "$dffsr", "$dffsre"}


def macro_stubs():
    """Port-only copies of the RAM macro models, marked as black boxes."""
    text = []
    for path in sorted((run.ROOT / "syn" / "models").glob("*.sv")):
        body = path.read_text()
        start = body.index("module ")
        header = body[start:body.index(");", start) + 2]
        text.append(f"(* blackbox *)\n{header}\nendmodule\n")
    return "\n".join(text)


def settings(test):
    """Method, top, defines and parameters given after 'equivalent' in a row's test column.

    For example 'equivalent top=kh_ram_sp define=KH_RAM_MACROS param=DEPTH=512'
    or 'equivalent method=reset'.
    """
    found = {"method": "partition", "top": None, "defines": [], "params": [],
             "reset": "i_rst_n", "clock": "i_clk", "arrays": "memories"}
    for word in test.split()[1:]:
        key, _, value = word.partition("=")
        if key in ("top", "reset", "clock") and value:
            found[key] = value
        elif key == "method" and value in METHODS:
            found["method"] = value
        elif key == "arrays" and value in ARRAYS:
            found["arrays"] = value
        elif key == "define":
            found["defines"].append(value)
        elif key == "param":
            found["params"].append(value)
        else:
            raise ValueError(f"unknown proof setting {word!r}")
    return found


def claim(test):
    """What a passed proof of the row shows, with the assumption it rests on."""
    method = settings(test)["method"]
    if method == "reset":
        return ("from reset, assuming reset in the first cycle and every register "
                "starting equal in both copies")
    if method == "pairs":
        return "in every state, assuming registers of equal name start equal in both copies"
    return "in every state, without assumption"


def run_tool(command, work, log_name):
    """Exit status and output of a proof tool; status None past the proof limit."""
    process = subprocess.Popen(command, cwd=work, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        log, _ = process.communicate(timeout=PROOF_LIMIT)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        log, _ = process.communicate()
        log += f"\nstopped after {PROOF_LIMIT} s\n"
        status = None
    else:
        status = process.returncode
    (work / log_name).write_text(log)
    return status, log


def read_design(flags, files, top, map_memories=False):
    """Yosys lines reading one copy.

    Memory ports are collected straight after reading, in source order, because
    eqy pairs the ports of a memory by position and the optimiser reorders
    them when the mutant shifts the numbering of cells.
    """
    text = (f"read_slang {flags} {files} --top {top}\n"
            "memory_collect\n"
            f"prep -top {top}\n")
    if map_memories:
        text += "memory_map\nopt_clean\n"
    return text


def both_copies(flags, gold, gate, top, map_memories=False, gate_steps=""):
    """Yosys lines leaving the design as module gold and the mutant as gate."""
    return (f"{read_design(flags, gold, top, map_memories)}"
            "flatten\n"
            f"rename {top} gold\n"
            "design -stash gold\n"
            f"{read_design(flags, gate, top, map_memories)}"
            "flatten\n"
            f"rename {top} gate\n"
            f"{gate_steps}"
            "design -stash gate\n"
            "design -copy-from gold -as gold gold\n"
            "design -copy-from gate -as gate gate\n")


# -----------------------------------------------------------------------------
# Partition by partition
# -----------------------------------------------------------------------------

def prove_partitions(work, flags, gold, gate, top, jobs):
    (work / "proof.eqy").write_text(
        "[gold]\n"
        f"{read_design(flags, gold, top)}\n"
        "[gate]\n"
        f"{read_design(flags, gate, top)}\n"
        "[strategy sat]\n"
        "use sat\n"
        "depth 5\n")
    status, log = run_tool(["eqy", "-f", "proof.eqy", "-j", str(jobs), "-d", "run"],
                           work, "proof.log")
    if status is None:
        return False, f"stopped after {PROOF_LIMIT} s"
    if status == 0 and "DONE (PASS" in log:
        count = len((work / "run" / "partition.list").read_text().splitlines())
        return True, f"{count} partitions"
    return False, "see proof.log"


# -----------------------------------------------------------------------------
# Signal pairs of equal name
# -----------------------------------------------------------------------------

def register_clocks(module):
    """Clock of every named register bit of one copy, or an error text.

    A bit is keyed by wire name and index, and a clock is given as its edge
    with each name its net carries.
    """
    names = {}
    for name, net in module["netnames"].items():
        if not net["hide_name"]:
            for index, bit in enumerate(net["bits"]):
                names.setdefault(bit, set()).add((name, index))
    clocks = {}
    for name, cell in module["cells"].items():
        kind = cell["type"]
        if not kind.startswith("$"):
            return None, f"black box {kind} ({name}) is not supported"
        if kind.startswith(("$mem", "$dlatch", "$adlatch")) or kind in ASYNCHRONOUS:
            return None, f"{kind} {name} is not supported"
        if kind not in REGISTERS:
            continue
        if kind == "$ff":
            clock = {"every cycle"}
        else:
            edge = "rising" if int(str(cell["parameters"]["CLK_POLARITY"]), 2) else "falling"
            clock = {f"{edge} {alias}[{index}]"
                     for alias, index in names.get(cell["connections"]["CLK"][0], ())}
            if not clock:
                return None, f"register {name} has a clock without a name"
        for bit in cell["connections"]["Q"]:
            for alias in names.get(bit, ()):
                clocks[alias] = clock
    return clocks, None


def prove_pairs(work, flags, gold, gate, top, stubs):
    if stubs:
        return False, "black boxes are not supported by method=pairs"
    (work / "copies.ys").write_text(
        both_copies(flags, gold, gate, top,
                    gate_steps="setundef -undriven -anyseq\nsetundef -anyseq\n")
        + "write_rtlil copies.il\n"
        "write_json copies.json\n")
    status, log = run_tool(["yosys", "-q", "-l", "copies.log", "copies.ys"], work, "yosys.log")
    if status != 0:
        return False, "copies not read, see copies.log"

    # The solver steps every register in every cycle, so a register must
    # have the same clock in both copies
    modules = json.loads((work / "copies.json").read_text())["modules"]
    gold_clocks, error = register_clocks(modules["gold"])
    if not error:
        gate_clocks, error = register_clocks(modules["gate"])
    if error:
        return False, error
    for name in sorted(gold_clocks.keys() & gate_clocks.keys()):
        if not gold_clocks[name] & gate_clocks[name]:
            return False, f"register {name[0]}[{name[1]}] changes clock"

    (work / "pairs.ys").write_text(
        "read_rtlil copies.il\n"
        "equiv_make gold gate equiv\n"
        "hierarchy -top equiv\n"
        "equiv_simple\n"
        "equiv_status -assert\n")
    status, log = run_tool(["yosys", "-l", "proof.log", "pairs.ys"], work, "pairs.log")
    if status is None:
        return False, f"stopped after {PROOF_LIMIT} s"
    found = re.findall(r"Of those cells (\d+) are proven and (\d+) are unproven", log)
    if status == 0 and found and found[-1][1] == "0" and int(found[-1][0]) > 0:
        return True, f"{found[-1][0]} signal bits paired"
    return False, "see proof.log"


# -----------------------------------------------------------------------------
# Miter from reset
# -----------------------------------------------------------------------------

def escaped(name):
    return "\\" + name + " "


def register_pairs(miter, clock):
    """Paired state bits of the two copies, or an error text.

    Each register bit of the gold copy is paired with the bit of the same
    name in the mutant, when that bit is a register too.
    """
    module = miter["modules"]["miter"]
    clock_bits = module["ports"][f"in_{clock}"]["bits"]
    state = set()
    for name, cell in module["cells"].items():
        kind = cell["type"]
        if not kind.startswith("$"):
            return None, f"black box {kind} ({name}) is not supported"
        if kind in ("$dlatch", "$adlatch", "$dlatchsr", "$mem", "$mem_v2"):
            return None, f"{kind} {name} is not supported"
        if kind not in REGISTERS:
            continue
        if kind != "$ff" and cell["connections"]["CLK"] != clock_bits:
            return None, f"register {name} is not clocked by {clock}"
        state.update(bit for bit in cell["connections"]["Q"] if isinstance(bit, int))

    aliases = {}
    for name, net in module["netnames"].items():
        if net["hide_name"] or not name.startswith(("gold.", "gate.")):
            continue
        for index, bit in enumerate(net["bits"]):
            if bit in state:
                aliases.setdefault(bit, []).append((name, index))
    named = {alias: bit for bit, names in aliases.items() for alias in names}
    pairs = []
    for bit, names in aliases.items():
        for name, index in sorted(names):
            other = named.get(("gate." + name[5:], index))
            if name.startswith("gold.") and other is not None:
                pairs.append((name, index))
                break
    return sorted(pairs), None


def check_module(miter, pairs, reset):
    """Top module of the proof: inputs shared, reset in the first cycle, outputs compared."""
    module = miter["modules"]["miter"]
    inputs = [(name, len(port["bits"])) for name, port in module["ports"].items()
              if port["direction"] == "input"]
    exposed = sorted({name for name, _ in pairs} | {"gate." + name[5:] for name, _ in pairs})
    widths = {name: len(module["netnames"][name]["bits"]) for name in exposed}
    lines = ["module kh_seq_check ("]
    lines += [f"    input [{width - 1}:0] {name}," for name, width in inputs[:-1]]
    lines += [f"    input [{width - 1}:0] {name}" for name, width in inputs[-1:]]
    lines += [");", "", "  wire trigger;"]
    lines += [f"  wire [{widths[name] - 1}:0] {escaped(name)};" for name in exposed]
    lines += ["", "  miter u_miter ("]
    ports = [f"      .{name}({name})" for name, _ in inputs]
    ports += [f"      .{escaped(name)}({escaped(name)})" for name in exposed]
    ports += ["      .trigger(trigger)"]
    lines += [",\n".join(ports), "  );", ""]
    lines += ["  always @* begin", "    if ($initstate) begin", f"      assume (!in_{reset});"]
    lines += [f"      assume ({escaped(name)}[{index}] == {escaped('gate.' + name[5:])}[{index}]);"
              for name, index in pairs]
    lines += ["    end", "    assert (!trigger);", "  end", "", "endmodule", ""]
    return "\n".join(lines), exposed


def prove_from_reset(work, flags, gold, gate, top, found, stubs):
    if stubs:
        return False, "black boxes are not supported by method=reset"
    (work / "miter.ys").write_text(
        both_copies(flags, gold, gate, top, map_memories=True)
        + "miter -equiv -flatten gold gate miter\n"
        "hierarchy -top miter\n"
        "write_rtlil miter.il\n"
        "write_json miter.json\n")
    status, log = run_tool(["yosys", "-q", "-l", "miter.log", "miter.ys"], work, "yosys.log")
    if status != 0:
        return False, "miter not built, see miter.log"
    miter = json.loads((work / "miter.json").read_text())
    ports = miter["modules"]["miter"]["ports"]
    for port in (found["clock"], found["reset"]):
        if f"in_{port}" not in ports:
            return False, f"no port {port}"
    pairs, error = register_pairs(miter, found["clock"])
    if error:
        return False, error
    text, exposed = check_module(miter, pairs, found["reset"])
    (work / "check.v").write_text(text)
    (work / "state.sel").write_text("".join(f"miter/{name}\n" for name in exposed))

    # Register outputs are made ports of the miter so the check can see them;
    # the comparison of outputs was built before, so it does not cover them
    (work / "proof.sby").write_text(
        "[options]\n"
        "mode prove\n\n"
        "[engines]\n"
        "abc pdr\n\n"
        "[script]\n"
        "read_rtlil miter.il\n"
        "select -read state.sel\n"
        "expose\n"
        "select -clear\n"
        "read_verilog -formal check.v\n"
        "prep -top kh_seq_check\n"
        "select -assert-count 1 t:$check r:FLAVOR=assert %i\n\n"
        "[files]\n"
        "miter.il\n"
        "state.sel\n"
        "check.v\n")
    status, log = run_tool(["sby", "-f", "proof.sby", "-d", "run"], work, "proof.log")
    if status is None:
        return False, f"stopped after {PROOF_LIMIT} s"
    unbounded = re.search(r"engine_0 \(abc pdr\) returned PASS", log) is not None
    if status == 0 and "DONE (PASS" in log and unbounded:
        return True, f"{len(pairs)} register bits paired"
    return False, "see proof.log"


def prove(row, jobs, top=None, defines=()):
    work = run.ROOT / "build" / "proofs" / row["id"]
    work.mkdir(parents=True, exist_ok=True)
    found = settings(row["test"])
    defines = list(defines) + found["defines"]
    sources = [line.strip() for line in FILE_LIST.read_text().splitlines()
               if line.strip() and not line.strip().startswith("#")]
    lines = (run.ROOT / row["file"]).read_text().split("\n")
    index = run.locate(lines, row)
    if index is None:
        print(f"{row['id']}: drawn text and neighbourhood not at the recorded line")
        return False
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    mutated = work / Path(row["file"]).name
    mutated.write_text("\n".join(lines))

    top = top or found["top"] or Path(row["file"]).stem
    flags = " ".join(["-DSYNTHESIS", "--unroll-limit=200000"]
                     + [f"-D{name}" for name in defines]
                     + [f"-G {value}" for value in found["params"]])
    if found["arrays"] == "registers":
        flags += " --no-implicit-memories"
    gold = " ".join(str(run.ROOT / name) for name in sources)
    gate = " ".join(str(mutated) if name == row["file"] else str(run.ROOT / name) for name in sources)
    stubs = "KH_RAM_MACROS" in defines
    if stubs:
        # The RAM macros stay black boxes, compared at their pins
        stub_file = work / "macro_stubs.sv"
        stub_file.write_text(macro_stubs())
        gold = f"{stub_file} {gold}"
        gate = f"{stub_file} {gate}"

    if found["method"] == "reset":
        passed, note = prove_from_reset(work, flags, gold, gate, top, found, stubs)
    elif found["method"] == "pairs":
        passed, note = prove_pairs(work, flags, gold, gate, top, stubs)
    else:
        passed, note = prove_partitions(work, flags, gold, gate, top, jobs)
    verdict = f"proved equivalent {claim(row['test'])}" if passed else "not proved"
    print(f"{row['id']}: {verdict} ({top}, method={found['method']}: {note})")
    return passed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="mutant IDs; default every row whose test is 'equivalent'")
    parser.add_argument("--jobs", type=int, default=run.CPUS)
    parser.add_argument("--top", default=None, help="module compared, when not the mutated file's own")
    parser.add_argument("--define", action="append", default=[], help="build define, for example KH_CFG_REDUCED")
    args = parser.parse_args()
    rows = {row["id"]: row for row in run.read_rows()}
    wanted = args.ids or [key for key, row in rows.items() if row["test"].split()[0] == "equivalent"]
    if not wanted:
        print("no mutant to prove")
        return 1
    results = [prove(rows[key], args.jobs, args.top, args.define) for key in wanted]
    print(f"proofs: {sum(results)} proved, {len(results) - sum(results)} not proved")
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
