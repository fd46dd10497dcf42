#!/usr/bin/env python3
"""Write a gate netlist with every standard cell replaced by its Liberty function.

Verilator's time on a netlist of cell instances grows with the square of the
instances in a module: the 147,030 cells of one return buffer took 488 s in
its inlining pass, against 11 s for the 18,328 cells of the fast check. This
script keeps the netlist's modules, wires, assignments and macro instances as
they are and writes each standard cell instance as the logic that its Liberty
view gives:

* a combinational cell as one continuous assignment per output pin, from the
  pin's ``function``;
* a flop as one register with an ``always`` block on ``clocked_on``, its
  ``next_state``, and its asynchronous ``clear`` and ``preset`` with
  ``clear_preset_var1`` and ``clear_preset_var2`` when both are active, and
  each output pin from its ``function`` of the two state variables.

A cell without a function or with a group this script does not know (a latch,
a state table, a clock gate) stops it with an error, as does an instance whose
pin or connection it cannot read.

Usage: gate_expand.py NETLIST OUTPUT LIBERTY...
"""

import re
import sys

CELL_RE = re.compile(r'^\s*cell\s*\(\s*"?([^")\s]+)"?\s*\)')
PIN_RE = re.compile(r'^\s*pin\s*\(\s*"?([^")\s]+)"?\s*\)')
FF_RE = re.compile(r'^\s*ff\s*\(\s*"?([^",)\s]+)"?\s*,\s*"?([^",)\s]+)"?\s*\)')
ATTR_RE = re.compile(r'^\s*(\w+)\s*:\s*"?([^";]*)"?\s*;')
UNKNOWN_GROUPS = ('latch', 'statetable', 'clock_gating_integrated_cell', 'ff_bank', 'latch_bank')


class Cell:
    """One Liberty cell: pin directions and functions, and its flop if any."""

    def __init__(self, name):
        self.name = name
        self.direction = {}
        self.function = {}
        self.ff = None
        self.unknown = []


def read_liberty(paths):
    """Read the cells of the Liberty files, with a brace count per group."""
    cells = {}
    for path in paths:
        cell = None
        cell_depth = 0
        pin = None
        pin_depth = 0
        ff_depth = 0
        depth = 0
        with open(path, encoding='utf-8', errors='replace') as handle:
            for line in handle:
                m = CELL_RE.match(line)
                if m and '{' in line:
                    cell = Cell(m.group(1))
                    cells[cell.name] = cell
                    cell_depth = depth + 1
                elif cell is not None:
                    m_pin = PIN_RE.match(line)
                    m_ff = FF_RE.match(line)
                    m_attr = ATTR_RE.match(line)
                    word = line.strip().split('(')[0].strip()
                    if m_pin and '{' in line and depth == cell_depth:
                        pin = m_pin.group(1)
                        pin_depth = depth + 1
                    elif m_ff and '{' in line and depth == cell_depth:
                        cell.ff = {'state': m_ff.group(1), 'inverse': m_ff.group(2)}
                        ff_depth = depth + 1
                    elif word in UNKNOWN_GROUPS and depth == cell_depth:
                        cell.unknown.append(word)
                    elif m_attr and pin is not None and depth == pin_depth:
                        if m_attr.group(1) == 'direction':
                            cell.direction[pin] = m_attr.group(2).strip()
                        elif m_attr.group(1) == 'function':
                            cell.function[pin] = m_attr.group(2).strip()
                    elif m_attr and ff_depth and depth == ff_depth:
                        cell.ff[m_attr.group(1)] = m_attr.group(2).strip()
                depth += line.count('{') - line.count('}')
                if cell is not None and depth < cell_depth:
                    cell = None
                if pin is not None and depth < pin_depth:
                    pin = None
                if ff_depth and depth < ff_depth:
                    ff_depth = 0
    return cells


TOKEN_RE = re.compile(r'\s*([A-Za-z_][A-Za-z0-9_]*|[01]|[!*&+|^()\'])')


def translate(expr, names, cell, where):
    """Translate a Liberty function into Verilog with names mapped by the dict."""
    out = []
    pos = 0
    prev_operand = False
    while pos < len(expr):
        if expr[pos].isspace():
            pos += 1
            continue
        m = TOKEN_RE.match(expr, pos)
        if not m:
            sys.exit(f'gate_expand: cannot read function "{expr}" of {cell} ({where})')
        tok = m.group(1)
        pos = m.end()
        starts_operand = tok[0].isalnum() or tok[0] == '_' or tok in ('(', '!')
        if starts_operand and prev_operand:
            out.append('&')
        if tok in ('*', '&'):
            out.append('&')
        elif tok in ('+', '|'):
            out.append('|')
        elif tok in ('!', '^', '(', ')'):
            out.append('~' if tok == '!' else tok)
        elif tok == "'":
            sys.exit(f'gate_expand: postfix negation in "{expr}" of {cell} is not supported')
        elif tok in ('0', '1'):
            out.append("1'b" + tok)
        else:
            if tok not in names:
                sys.exit(f'gate_expand: function "{expr}" of {cell} names {tok}, which is not known ({where})')
            out.append(names[tok])
        prev_operand = tok[0].isalnum() or tok[0] == '_' or tok == ')'
    return '(' + ' '.join(out) + ')'


def edge_of(expr, names, cell, where):
    """Turn an active-high condition on one pin ("X" or "!X") into an edge."""
    text = expr.replace(' ', '')
    m = re.fullmatch(r'(!?)\(?([A-Za-z_][A-Za-z0-9_]*)\)?', text)
    if not m or m.group(2) not in names:
        sys.exit(f'gate_expand: asynchronous condition "{expr}" of {cell} is not one pin ({where})')
    return ('negedge ' if m.group(1) else 'posedge ') + names[m.group(2)]


def preset_value(code, cell):
    """Value of a state variable when clear and preset are both active."""
    values = {'L': "1'b0", 'H': "1'b1"}
    if code not in values:
        sys.exit(f'gate_expand: clear_preset_var "{code}" of {cell} is not supported')
    return values[code]


def expand(cell, inst, conns, serial):
    """Return the declarations and statements of one cell instance."""
    where = f'instance {inst}'
    if cell.unknown:
        sys.exit(f'gate_expand: {cell.name} has {", ".join(cell.unknown)}, which is not supported')
    names = {}
    for pin, direction in cell.direction.items():
        if direction == 'input':
            if pin not in conns or not conns[pin].strip():
                sys.exit(f'gate_expand: input {pin} of {where} ({cell.name}) is not connected')
            names[pin] = '(' + conns[pin] + ' )'
    for pin in conns:
        if pin not in cell.direction:
            sys.exit(f'gate_expand: {where} connects {pin}, which {cell.name} does not have')
    decls = []
    stmts = []
    if cell.ff is not None:
        ff = cell.ff
        state = f'hf_gate_q{serial}'
        decls.append(f'  reg {state};')
        for key in ('clocked_on', 'next_state'):
            if key not in ff:
                sys.exit(f'gate_expand: the flop of {cell.name} has no {key}')
        clock = edge_of(ff['clocked_on'], names, cell.name, where)
        if not clock.startswith('posedge'):
            sys.exit(f'gate_expand: {cell.name} is not clocked on a rising edge')
        events = [clock]
        clear = translate(ff['clear'], names, cell.name, where) if 'clear' in ff else None
        preset = translate(ff['preset'], names, cell.name, where) if 'preset' in ff else None
        if clear is not None:
            events.append(edge_of(ff['clear'], names, cell.name, where))
        if preset is not None:
            events.append(edge_of(ff['preset'], names, cell.name, where))
        nxt = translate(ff['next_state'], names, cell.name, where)
        body = []
        if clear is not None and preset is not None:
            # The state takes clear_preset_var1 when both are active, so the one that
            # gives that value is tested first
            both = preset_value(ff.get('clear_preset_var1', ''), cell.name)
            first, second = ((clear, "1'b0"), (preset, "1'b1")) if both == "1'b0" else \
                ((preset, "1'b1"), (clear, "1'b0"))
            body.append(f'    if ({first[0]}) {state} <= {first[1]};')
            body.append(f'    else if ({second[0]}) {state} <= {second[1]};')
            body.append(f'    else {state} <= {nxt};')
            inverse_both = preset_value(ff.get('clear_preset_var2', ''), cell.name)
            inverse = f'(({clear} && {preset}) ? {inverse_both} : ~{state})'
        elif clear is not None or preset is not None:
            cond, value = (clear, "1'b0") if clear is not None else (preset, "1'b1")
            body.append(f'    if ({cond}) {state} <= {value};')
            body.append(f'    else {state} <= {nxt};')
            inverse = f'(~{state})'
        else:
            body.append(f'    {state} <= {nxt};')
            inverse = f'(~{state})'
        stmts.append(f'  always @({" or ".join(events)})')
        stmts.extend(body)
        names = dict(names)
        names[ff['state']] = state
        names[ff['inverse']] = inverse
    for pin, direction in cell.direction.items():
        if direction != 'output':
            continue
        if pin not in cell.function:
            sys.exit(f'gate_expand: output {pin} of {cell.name} has no function')
        if pin not in conns or not conns[pin].strip():
            continue
        value = translate(cell.function[pin], names, cell.name, where)
        stmts.append(f'  assign {conns[pin]} = {value};')
    return decls, stmts


INST_RE = re.compile(r'^\s*(\S+)\s+(\\\S+\s|\S+)\s*\($')
CONN_RE = re.compile(r'^\s*\.(\w+)\((.*)\),?$')


def main():
    if len(sys.argv) < 4:
        sys.exit('usage: gate_expand.py NETLIST OUTPUT LIBERTY...')
    netlist, output = sys.argv[1:3]
    cells = read_liberty(sys.argv[3:])
    if not cells:
        sys.exit('gate_expand: no cells in the Liberty files')
    expanded = 0
    serial = 0
    with open(netlist, encoding='utf-8') as src, open(output, 'w', encoding='utf-8') as dst:
        dst.write('// Generated by scripts/gate_expand.py from ' + netlist + ': every standard cell\n')
        dst.write('// instance written as the logic of its Liberty view. Do not edit.\n')
        lines = iter(src)
        for line in lines:
            m = INST_RE.match(line.rstrip('\n'))
            if not m or m.group(1) not in cells:
                dst.write(line)
                continue
            cell = cells[m.group(1)]
            inst = m.group(2).strip()
            conns = {}
            for conn in lines:
                text = conn.rstrip('\n')
                if text.strip() == ');':
                    break
                mc = CONN_RE.match(text)
                if not mc:
                    sys.exit(f'gate_expand: cannot read the connection "{text.strip()}" of {inst}')
                conns[mc.group(1)] = mc.group(2)
            else:
                sys.exit(f'gate_expand: instance {inst} has no end')
            decls, stmts = expand(cell, inst, conns, serial)
            serial += 1
            expanded += 1
            dst.write('\n'.join(decls + stmts) + '\n')
    if expanded == 0:
        sys.exit('gate_expand: no standard cell instance in ' + netlist)
    print(f'gate_expand: {expanded} cell instances written as logic to {output}')


if __name__ == '__main__':
    main()
