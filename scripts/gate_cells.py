#!/usr/bin/env python3
"""Cell kind proofs of the gate-level test."""

import collections
import os
import re
import subprocess
import sys

from gate_expand import INST_RE, expand, read_liberty

MODULE_RE = re.compile(r'^\s*module\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)')
USAGE = 'usage: gate_cells.py NETLIST CELL_MODELS OUTPUT_DIR [MACRO_MODEL...] -- LIBERTY...'


def module_names(path):
    """Names of the modules that a Verilog file defines."""
    names = set()
    with open(path, encoding='utf-8') as handle:
        for line in handle:
            m = MODULE_RE.match(line)
            if m:
                names.add(m.group(1))
    return names


def netlist_kinds(path):
    """Instance count of every module that the netlist uses but does not define."""
    defined = set()
    used = collections.Counter()
    with open(path, encoding='utf-8') as handle:
        for line in handle:
            m = MODULE_RE.match(line)
            if m:
                defined.add(m.group(1))
                continue
            m = INST_RE.match(line.rstrip('\n'))
            if m:
                used[m.group(1)] += 1
    return {kind: count for kind, count in used.items() if kind not in defined}


def kind_class(cell):
    """Combinational, or a flop with its asynchronous inputs."""
    if cell.unknown:
        return ' and '.join(cell.unknown)
    if cell.ff is None:
        return 'combinational'
    asynchronous = [key for key in ('clear', 'preset') if key in cell.ff]
    return 'flop with ' + ' and '.join(asynchronous) if asynchronous else 'flop'


def one_instance(prefix, kind, cell):
    """One module that holds one instance of the kind, every pin on a port."""
    pins = sorted(cell.direction)
    lines = [f'module {prefix}{kind}({", ".join(pins)});']
    lines += [f'  {cell.direction[pin]} {pin};' for pin in pins]
    lines.append(f'  {kind} cell (')
    lines.append(',\n'.join(f'    .{pin}({pin})' for pin in pins))
    lines += ['  );', 'endmodule', '']
    return '\n'.join(lines)


def write_forms(kinds, cells, out_dir, expand_script, liberty):
    """Write the kinds on cell instances and through gate_expand.py, and
    return the kinds that it could not write with its message."""
    failed = {}
    for attempt in range(2):
        left = [kind for kind in kinds if kind not in failed]
        source = os.path.join(out_dir, 'logic_cells.v')
        with open(os.path.join(out_dir, 'gold.v'), 'w', encoding='utf-8') as handle:
            handle.write(''.join(one_instance('gold_', kind, cells[kind]) for kind in left))
        with open(source, 'w', encoding='utf-8') as handle:
            handle.write(''.join(one_instance('logic_', kind, cells[kind]) for kind in left))
        command = [sys.executable, expand_script, source, os.path.join(out_dir, 'logic.v')]
        run = subprocess.run(command + liberty, capture_output=True, text=True, check=False)
        message = (run.stderr.strip() or run.stdout.strip() or 'no output').splitlines()[-1]
        if run.returncode == 0:
            return failed
        if attempt:
            return {**failed, **{kind: message for kind in left}}

        # Find the kinds that stop the script, then write the others again
        print(f'gate-cells: {message}')
        for kind in left:
            pins = {pin: pin for pin in cells[kind].direction}
            try:
                expand(cells[kind], 'cell', pins, 0)
            except SystemExit as error:
                failed[kind] = str(error)
    return failed


def prove(kinds, models, out_dir):
    """Prove each kind's two modules equal in one Yosys run and return the
    outcome of each from its own log."""
    script = os.path.join(out_dir, 'prove.ys')
    lines = [
        f'read_verilog {models}',
        f'read_verilog {os.path.join(out_dir, "gold.v")}',
        f'read_verilog {os.path.join(out_dir, "logic.v")}',
        'hierarchy -check',
        'proc',
        'flatten',
        # Turn each flop into logic on a global clock, so that the proof
        # compares its clock edge, clear and preset and not only its next state
        'clk2fflogic',
        'opt_clean',
    ]
    for kind in kinds:
        log = os.path.join(out_dir, kind + '.log')
        lines.append(f'miter -equiv -flatten -make_assert gold_{kind} logic_{kind} miter_{kind}')
        lines.append(f'tee -q -o {log} sat -tempinduct -prove-asserts -set-init-zero -show-ports '
                     f'-maxsteps 12 -timeout 120 miter_{kind}')
    with open(script, 'w', encoding='utf-8') as handle:
        handle.write('\n'.join(lines) + '\n')
    for kind in kinds:
        log = os.path.join(out_dir, kind + '.log')
        if os.path.exists(log):
            os.remove(log)

    print(f'gate-cells: proving {len(kinds)} kinds in one Yosys run')
    yosys = os.environ.get('YOSYS', 'yosys')
    run = subprocess.run([yosys, '-q', '-l', os.path.join(out_dir, 'prove.log'), script],
                         capture_output=True, text=True, check=False)
    outcome = {}
    for kind in kinds:
        log = os.path.join(out_dir, kind + '.log')
        text = ''
        if os.path.exists(log):
            with open(log, encoding='utf-8') as handle:
                text = handle.read()
        if 'Induction step proven: SUCCESS!' in text:
            outcome[kind] = 'proved'
        elif 'FAIL!' in text:
            outcome[kind] = 'FAILED, counterexample in ' + log
        elif text:
            outcome[kind] = 'FAILED, undecided, see ' + log
        else:
            outcome[kind] = f'FAILED, not run (Yosys exit {run.returncode}, see prove.log)'
    return outcome


def main():
    if '--' not in sys.argv or sys.argv.index('--') < 4:
        sys.exit(USAGE)
    split = sys.argv.index('--')
    netlist, models, out_dir = sys.argv[1:4]
    macro_files = sys.argv[4:split]
    liberty = sys.argv[split + 1:]
    os.makedirs(out_dir, exist_ok=True)
    expand_script = os.path.join(os.path.dirname(os.path.abspath(__file__)), 'gate_expand.py')

    # List the kinds of the netlist
    print(f'gate-cells: reading the cell kinds of {netlist}')
    used = netlist_kinds(netlist)
    cells = read_liberty(liberty)
    model_names = module_names(models)
    macros = set()
    for path in macro_files:
        macros |= module_names(path)

    # Sort out the kinds that cannot be proved
    outcome = {}
    to_prove = []
    for kind in sorted(used):
        if kind in macros:
            continue
        if kind not in cells:
            outcome[kind] = 'FAILED, no Liberty cell'
        elif kind not in model_names:
            outcome[kind] = 'FAILED, no cell model'
        else:
            to_prove.append(kind)

    # Write both forms and prove them equal
    if to_prove:
        failed = write_forms(to_prove, cells, out_dir, expand_script, liberty)
        for kind, message in failed.items():
            outcome[kind] = 'FAILED, no written form: ' + message
        outcome.update(prove([kind for kind in to_prove if kind not in failed], models, out_dir))

    # Report every kind
    for kind in sorted(used):
        if kind in macros:
            print(f'gate-cells: {kind:32} macro ({used[kind]} instances) runs on its own model')
            continue
        label = kind_class(cells[kind]) if kind in cells else 'unknown'
        print(f'gate-cells: {kind:32} {label:28} {used[kind]:7} instances  {outcome[kind]}')
    kinds = [kind for kind in used if kind not in macros]
    proved = sum(outcome[kind] == 'proved' for kind in kinds)
    print(f'gate-cells: {len(kinds)} cell kinds, {proved} proved, {len(kinds) - proved} failed, '
          f'{len(used) - len(kinds)} macro kinds left to their models')
    if not kinds or proved != len(kinds):
        sys.exit(1)


if __name__ == '__main__':
    main()
