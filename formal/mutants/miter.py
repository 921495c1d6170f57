# Builds a sequential miter of a unit and its mutated copy for a proof from reset.
# Run under yosys: yosys -q -y miter.py -- --gold DIR --gate DIR --top MODULE ...
import argparse
import fnmatch
import re
import sys

from pyosys import libyosys as ys


def parse():
    parser = argparse.ArgumentParser(prog="miter.py")
    parser.add_argument("--gold", required=True, help="unchanged rtl folder")
    parser.add_argument("--gate", required=True, help="mutated rtl folder")
    parser.add_argument("--top", required=True)
    parser.add_argument("--files", required=True, help="comma-separated, relative to the rtl folder")
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE")
    parser.add_argument("--free", action="append", default=[],
                        help="NAME[:MSB:LSB][@WHEN]: register or output bits left out of the "
                        "equality checks, or checked only while WHEN holds in the golden copy: terms "
                        "joined by '&', each a 1-bit signal (NAME high, !NAME low), "
                        "SIGNAL!=VALUE, or 'run' (reset was high in this and the previous cycle)")
    parser.add_argument("--zero", action="append", default=[],
                        help="input bits assumed zero, as PORT:MSB:LSB, or a whole input PORT tied to zero")
    parser.add_argument("--hold", action="append", default=[],
                        help="SystemVerilog file of invariants, bound into the golden copy only")
    parser.add_argument("--out", required=True)
    return parser.parse_args(sys.argv[1:])


def build(design, label, folder, args, extra=()):
    files = " ".join([f"{folder}/{name}" for name in args.files.split(",")] + list(extra))
    params = " ".join(f"-G {item}" for item in args.param)
    ys.run_pass(f"read_slang -I{folder}/include --unroll-limit=100000 {files} --top {args.top} {params}", design)
    ys.run_pass(f"hierarchy -top {args.top}", design)
    ys.run_pass("proc", design)
    ys.run_pass("flatten", design)
    ys.run_pass("memory -nomap", design)
    ys.run_pass("memory_map", design)
    ys.run_pass("opt_clean", design)
    ys.run_pass(f"rename {args.top} {label}", design)


def sig_of(module, name, width, offset=0):
    wire = module.wire(ys.IdString(name))
    if wire is None or wire.width < offset + width:
        return None
    return ys.SigSpec(wire, offset, width)


def condition_of(module, term, run, label):
    """One term of a free register's check condition, on the golden copy."""
    if term == "run":
        return ys.SigSpec(run)
    if "!=" in term:
        name, value = term.split("!=")
        wire = module.wire(ys.IdString(f"\\gold.{name}"))
        if wire is None:
            sys.exit(f"miter.py: no golden signal {name}")
        constant = ys.SigSpec(ys.Const(int(value, 0), wire.width))
        return module.Ne(ys.IdString(f"$miter_when_{label}"), ys.SigSpec(wire), constant)
    name = term[1:] if term.startswith("!") else term
    signal = sig_of(module, f"\\gold.{name}", 1)
    if signal is None:
        sys.exit(f"miter.py: no golden signal {name}")
    if term.startswith("!"):
        return module.Not(ys.IdString(f"$miter_when_{label}"), signal)
    return signal


def main():
    args = parse()
    design = ys.Design()
    build(design, "gold", args.gold, args, args.hold)
    ys.run_pass("design -stash gold_design", design)
    build(design, "gate", args.gate, args)
    ys.run_pass("design -copy-from gold_design -as gold gold", design)
    ys.run_pass("miter -equiv -flatten -make_outputs gold gate miter", design)
    ys.run_pass("hierarchy -top miter", design)
    ys.run_pass("opt_clean", design)

    module = design.module(ys.IdString("\\miter"))
    initstate = module.Initstate(ys.IdString("$miter_initstate"))

    # reset in the first cycle
    reset = sig_of(module, "\\in_rst_n", 1)
    if reset is None:
        sys.exit("miter.py: the unit has no rst_n input")
    in_reset = module.LogicNot(ys.IdString("$miter_reset"), reset)
    module.addAssume(ys.IdString("$miter_assume_reset"), in_reset, ys.SigSpec(initstate))

    for item in args.zero:
        if ":" not in item:
            # a whole input tied to zero
            wire = module.wire(ys.IdString(f"\\in_{item}"))
            if wire is None:
                sys.exit(f"miter.py: no input {item}")
            wire.port_input = False
            module.connect(ys.SigSpec(wire), ys.SigSpec(ys.State.S0, wire.width))
            continue
        port, msb, lsb = item.split(":")
        bits = sig_of(module, f"\\in_{port}", int(msb) - int(lsb) + 1, int(lsb))
        if bits is None:
            sys.exit(f"miter.py: no input bits {item}")
        zero = module.LogicNot(ys.IdString(f"$miter_zero_{port}"), bits)
        module.addAssume(ys.IdString(f"$miter_assume_{port}"), zero, ys.SigSpec(ys.State.S1, 1))

    run = module.addWire(ys.IdString("$miter_run"), 1)
    reset_q = module.addWire(ys.IdString("$miter_reset_q"), 1)
    module.addDff(ys.IdString("$miter_reset_dff"), sig_of(module, "\\in_clk", 1), reset, ys.SigSpec(reset_q))
    module.addAnd(ys.IdString("$miter_run_and"), reset, ys.SigSpec(reset_q), ys.SigSpec(run))

    free = {}
    for item in args.free:
        name, _, when = item.partition("@")
        fields = name.split(":")
        bits = None
        if len(fields) == 3:
            bits = set(range(int(fields[2]), int(fields[1]) + 1))
        condition = None
        for term in when.split("&") if when else []:
            label = f"{len(free)}_" + re.sub(r"\W", "_", term)
            signal = condition_of(module, term, run, label)
            condition = signal if condition is None else module.And(
                ys.IdString(f"$miter_when_{label}_and"), condition, signal)
        free[f"\\gate.{fields[0]}"] = (bits, condition)
    unused = set(free)

    # Registers without reset and RAM words start with the same value in both
    # copies, so the mutant's register shows the golden one in the first cycle.
    # Every register pair is checked equal, except the bits named free. The
    # mutant's logic reads the golden twin of every checked register, which
    # is sound because the check holds in every cycle up to the one at hand,
    # and it leaves the solver only the logic that the fault changed.
    # An array that a hold file reads through a port is one wide register in
    # the golden copy, so the mutant's words find their twins by the golden
    # register of each word.
    packed = {}
    for cell in module.cells_.values():
        match = re.match(r"^\$flatten\\gold\.\$driver\$(.+)$", cell.name.str())
        if match and cell.is_builtin_ff():
            packed[match.group(1)] = cell.getPort(ys.IdString("\\Q"))

    unreset = {"$dff", "$dffe", "$ff"}
    tied = 0
    checked = 0
    unmatched = []
    for number, cell in enumerate(list(module.cells_.values())):
        if not cell.is_builtin_ff():
            continue
        q = cell.getPort(ys.IdString("\\Q"))
        gate_bits = q.to_sigbit_vector()
        if not gate_bits or not all(bit.wire is not None for bit in gate_bits):
            continue
        names = {bit.wire.name.str() for bit in gate_bits}
        if not all(name.startswith("\\gate.") for name in names):
            continue
        gold = ys.SigSpec()
        for bit in gate_bits:
            word = bit.wire.name.str()[len("\\gate."):]
            twin = module.wire(ys.IdString("\\gold." + word))
            if twin is not None and twin.width == bit.wire.width:
                gold.append(ys.SigSpec(twin, bit.offset, 1))
            elif word in packed and packed[word].size() == bit.wire.width:
                gold.append(packed[word].extract(bit.offset, 1))
            else:
                gold = None
                break
        if gold is None:
            unmatched.extend(sorted(names))
            continue
        label = sorted(names)[0][1:]

        own = ys.SigSpec(module.addWire(ys.IdString(f"$miter_own_{number}"), q.size()))
        cell.setPort(ys.IdString("\\Q"), own)
        if cell.type.str() in unreset:
            shown = ys.SigSpec(module.addWire(ys.IdString(f"$miter_shown_{number}"), q.size()))
            module.addMux(ys.IdString(f"$miter_tie_{number}"), own, gold, ys.SigSpec(initstate), shown)
            tied += 1
        else:
            shown = own

        groups = {None: (ys.SigSpec(), ys.SigSpec(), ys.SigSpec(ys.State.S1, 1))}
        for index, bit in enumerate(gate_bits):
            name = bit.wire.name.str()
            pattern = next((key for key in free if fnmatch.fnmatchcase(name, key)), None)
            entry = free.get(pattern)
            if entry is not None and (entry[0] is None or bit.offset in entry[0]):
                unused.discard(pattern)
                if entry[1] is None:
                    module.connect(q.extract(index, 1), shown.extract(index, 1))
                    continue
                # A bit checked under a condition shows the golden value while
                # the condition holds, for the same reason as above.
                module.addMux(ys.IdString(f"$miter_when_{number}_{index}"), shown.extract(index, 1),
                              gold.extract(index, 1), entry[1], q.extract(index, 1))
                key = name
                groups.setdefault(key, (ys.SigSpec(), ys.SigSpec(), entry[1]))
            else:
                if entry is not None:
                    unused.discard(pattern)
                module.connect(q.extract(index, 1), gold.extract(index, 1))
                key = None
            groups[key][0].append(gold.extract(index, 1))
            groups[key][1].append(shown.extract(index, 1))
        for key, group in groups.items():
            if group[0].size() == 0:
                continue
            same = module.Eq(ys.IdString(f"$miter_eq_{checked}"), group[0], group[1])
            assertion = module.addAssert(ys.IdString(f"$miter_same_{checked}"), same, group[2])
            assertion.set_string_attribute(ys.IdString("\\src"), f"same {label}")
            checked += 1

    # outputs, each pair checked equal in every cycle unless named free
    for wire in list(module.wires_.values()):
        name = wire.name.str()
        if not (wire.port_output and name.startswith("\\gold_")):
            continue
        port = name[len("\\gold_"):]
        twin = module.wire(ys.IdString(f"\\gate_{port}"))
        if twin is None or twin.width != wire.width:
            sys.exit(f"miter.py: no mutant output {port}")
        every = set(range(wire.width))
        groups = [(every, None)]
        entry = free.get(f"\\gate.{port}")
        if entry is not None:
            unused.discard(f"\\gate.{port}")
            named = every if entry[0] is None else entry[0] & every
            groups = [(every - named, None)]
            if entry[1] is not None:
                groups.append((named, entry[1]))
        for bits, when in groups:
            if not bits:
                continue
            gold = ys.SigSpec()
            gate = ys.SigSpec()
            for index in sorted(bits):
                gold.append(ys.SigSpec(wire, index, 1))
                gate.append(ys.SigSpec(twin, index, 1))
            same = module.Eq(ys.IdString(f"$miter_out_eq_{checked}"), gold, gate)
            enable = ys.SigSpec(ys.State.S1, 1) if when is None else when
            assertion = module.addAssert(ys.IdString(f"$miter_out_{checked}"), same, enable)
            assertion.set_string_attribute(ys.IdString("\\src"), f"same output {port}")
            checked += 1

    if unused:
        sys.exit("miter.py: no register or output " + " ".join(sorted(unused)))
    if unmatched:
        sys.exit("miter.py: registers without a golden twin: " + " ".join(unmatched[:20]))
    module.fixup_ports()
    ys.log(f"miter: {tied} registers tied at the start, {checked} register and output pairs checked equal\n")
    ys.run_pass("check -assert", design)
    ys.run_pass(f"write_rtlil {args.out}", design)


main()
