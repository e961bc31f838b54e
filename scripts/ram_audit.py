#!/usr/bin/env python3
"""usage: scripts/ram_audit.py TREE.json LIMIT

Lists the register arrays of Verilator's --json-only tree of a top level that hold
more than LIMIT bits, and exits 1 if there is one. A register is a variable written
by a nonblocking assignment, and an array a variable of unpacked or packed array
type. Where every write names its element by constant indices (a pipeline or a tree
built by generate loops), only the elements written count, and one write by a
variable index counts the whole array. Copies of one declaration made by a generate
loop in one module count together. The macro models are left out.
"""
import collections
import json
import re
import sys

ARRAY_TYPES = ('UNPACKARRAYDTYPE', 'PACKARRAYDTYPE')
BASIC_BITS = {'logic': 1, 'bit': 1, 'reg': 1, 'int': 32, 'integer': 32, 'byte': 8,
              'shortint': 16, 'longint': 64}


def index_nodes(tree):
    nodes = {}
    stack = [tree]
    while stack:
        node = stack.pop()
        if isinstance(node, dict):
            if 'addr' in node:
                nodes[node['addr']] = node
            stack.extend(v for v in node.values() if isinstance(v, (list, dict)))
        elif isinstance(node, list):
            stack.extend(node)
    return nodes


def range_size(text):
    match = re.search(r'(-?\d+):(-?\d+)', text or '')
    return abs(int(match.group(1)) - int(match.group(2))) + 1 if match else None


def type_bits(nodes, addr, depth=0):
    node = nodes.get(addr)
    if node is None or depth > 50:
        return None
    kind = node['type']
    if kind == 'BASICDTYPE':
        return range_size(node.get('range')) or BASIC_BITS.get(node.get('keyword'))
    if kind in ('REFDTYPE', 'CONSTDTYPE', 'ENUMDTYPE'):
        sub = node.get('refDTypep') or node.get('subDTypep')
        if sub in (None, 'UNLINKED') or sub == addr:
            sub = node.get('dtypep') if node.get('dtypep') != addr else None
        return type_bits(nodes, sub, depth + 1)
    if kind in ARRAY_TYPES:
        sub = type_bits(nodes, node.get('refDTypep') or node.get('subDTypep'), depth + 1)
        count = range_size(node.get('declRange'))
        return sub * count if sub and count else None
    if kind in ('STRUCTDTYPE', 'UNIONDTYPE'):
        sizes = [type_bits(nodes, m.get('dtypep'), depth + 1) or 0
                 for m in node.get('membersp', [])]
        return sum(sizes) if kind == 'STRUCTDTYPE' else max(sizes, default=0)
    return None


def write_target(nodes, lhs):
    """Variable written by one left-hand side, and the part written when every index is constant."""
    constant = True
    part = []
    width = None
    node = lhs
    while node.get('type') not in ('VARREF', 'VARXREF'):
        kind = node.get('type')
        if kind == 'ARRAYSEL':
            index = node['bitp'][0]
            constant = constant and index.get('type') == 'CONST'
            part.append(index.get('name'))
            if width is None:
                width = type_bits(nodes, node.get('dtypep'))
        elif kind == 'SEL':
            index = node['lsbp'][0]
            constant = constant and index.get('type') == 'CONST'
            part.append((index.get('name'), node.get('widthConst')))
            if width is None:
                width = node.get('widthConst')
        elif kind not in ('MEMBERSEL', 'STRUCTSEL'):
            return None, None, None
        node = node['fromp'][0]
    if not part or not constant:
        return node.get('varp'), None, None
    return node.get('varp'), tuple(part), width


def registers(tree, nodes):
    """Bits written by nonblocking assignments, per variable; None for the whole variable."""
    written = collections.defaultdict(dict)
    whole = set()
    stack = [tree]
    while stack:
        node = stack.pop()
        if isinstance(node, dict):
            if node.get('type') == 'ASSIGNDLY':
                lhs = node['lhsp'][0]
                if lhs.get('type') == 'CONCAT':
                    sides = [lhs['lhsp'][0], lhs['rhsp'][0]]
                else:
                    sides = [lhs]
                for side in sides:
                    var, part, width = write_target(nodes, side)
                    if var is None:
                        continue
                    if part is None:
                        whole.add(var)
                    else:
                        written[var][part] = width or 0
            stack.extend(v for v in node.values() if isinstance(v, (list, dict)))
        elif isinstance(node, list):
            stack.extend(node)
    return written, whole


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__)
    tree = json.load(open(sys.argv[1]))
    limit = int(sys.argv[2])
    nodes = index_nodes(tree)
    written, whole = registers(tree, nodes)
    files = json.load(open(sys.argv[1].replace('.tree.json', '.tree.meta.json')))['files']

    arrays = collections.defaultdict(int)
    for module in tree['modulesp']:
        if module['type'] != 'MODULE':
            continue
        stack = [module]
        while stack:
            node = stack.pop()
            if isinstance(node, dict):
                addr = node.get('addr')
                if (node.get('type') == 'VAR' and (addr in whole or addr in written)
                        and nodes.get(node.get('dtypep'), {}).get('type') in ARRAY_TYPES):
                    file_id, position = node['loc'].split(',')[:2]
                    path = files.get(file_id, {}).get('filename', file_id)
                    if not path.startswith('dv/models/'):
                        if addr in whole:
                            bits = type_bits(nodes, node['dtypep']) or 0
                        else:
                            bits = sum(written[addr].values())
                        key = (module['name'], path, int(position.split(':')[0]), node['name'])
                        arrays[key] += bits
                stack.extend(v for v in node.values() if isinstance(v, (list, dict)))
            elif isinstance(node, list):
                stack.extend(node)

    over = sorted((bits, path, line, name, module)
                  for (module, path, line, name), bits in arrays.items() if bits > limit)
    for bits, path, line, name, module in over:
        print(f'{path}:{line}: register array {name} of {bits} bits ({module})')
    print(f'{len(over)} register arrays over {limit} bits')
    sys.exit(1 if over else 0)


if __name__ == '__main__':
    main()
