#!/usr/bin/env python3
# =============================================================================
# faultsim.py : stuck-at fault simulation of one multiplier lane
# =============================================================================

import argparse
import gzip
import multiprocessing
import os
import random
import re
import sys
import time
from itertools import permutations, product
from pathlib import Path

import numpy as np
from numba import njit

from kyupy import logic_sim, sim, verilog
from kyupy.techlib import TechLib

# =============================================================================
# Constants
# =============================================================================

WORD_W   = 32
RES_MOD  = 127
STAGES   = 7
ISSUE    = 1
OBSERVE  = ISSUE + STAGES
CYCLES   = OBSERVE + 1
LIB_GLOB = 'asap7sc7p5t_*_RVT_SS_nldm_2*.lib*'

# state elements of the library, written out because their Liberty views
# describe them with internal state rather than with a function
SEQ_CELLS = {
    'DFFHQN':    'input(CLK,D) output(QN) Q=DFF(D,CLK) QN=INV1(Q)',
    'DFFHQ':     'input(CLK,D) output(Q) Q=DFF(D,CLK)',
    'DFFASRHQN': 'input(CLK,D,RESETN,SETN) output(QN) S=INV1(SETN) DS=OR(D,S) '
                 'DR=AND(DS,RESETN) Q=DFF(DR,CLK) QN=INV1(Q)',
    'TIEHI':     'output(H) H=__const1__()',
    'TIELO':     'output(L) L=__const0__()',
}

# =============================================================================
# Cell library from Liberty functions
# =============================================================================


def block(text, start):
    depth = 0
    for i in range(text.index('{', start), len(text)):
        depth += {'{': 1, '}': -1}.get(text[i], 0)
        if depth == 0:
            return text[start:i]
    raise ValueError('unbalanced Liberty group')


class Expr:
    """Liberty function to bench gates, AND and OR up to four inputs."""

    def __init__(self, func, gates):
        self.tokens = re.findall(r"[A-Za-z_]\w*|[()!'*&+|^01]", func)
        self.gates = gates

    def gate(self, kind, ins):
        name = f'n{len(self.gates)}'
        self.gates.append(f'{name}={kind}({",".join(ins)})')
        return name

    def nary(self, kind, ins):
        while len(ins) > 4:
            ins = [self.gate(kind, ins[:4])] + ins[4:]
        return self.gate(kind, ins)

    def peek(self):
        return self.tokens[0] if self.tokens else None

    def parse(self):
        return self.orx()

    def orx(self):
        terms = [self.xorx()]
        while self.peek() in ('+', '|'):
            self.tokens.pop(0)
            terms.append(self.xorx())
        return terms[0] if len(terms) == 1 else self.nary('OR', terms)

    def xorx(self):
        out = self.andx()
        while self.peek() == '^':
            self.tokens.pop(0)
            out = self.gate('XOR', [out, self.andx()])
        return out

    def andx(self):
        terms = [self.unary()]
        while self.peek() in ('*', '&'):
            self.tokens.pop(0)
            terms.append(self.unary())
        return terms[0] if len(terms) == 1 else self.nary('AND', terms)

    def unary(self):
        tok = self.tokens.pop(0)
        if tok == '!':
            out = self.gate('INV1', [self.unary()])
        elif tok == '(':
            out = self.orx()
            self.tokens.pop(0)
        elif tok in ('0', '1'):
            out = self.gate(f'__const{tok}__', [])
        else:
            out = tok
        while self.peek() == "'":
            self.tokens.pop(0)
            out = self.gate('INV1', [out])
        return out


# kyupy primitives a cell of up to four inputs is matched against
PRIMS = {
    'BUF1':   lambda a: a,
    'INV1':   lambda a: 1 - a,
    'AND':    lambda *x: int(all(x)),
    'NAND':   lambda *x: 1 - int(all(x)),
    'OR':     lambda *x: int(any(x)),
    'NOR':    lambda *x: 1 - int(any(x)),
    'XOR':    lambda *x: sum(x) % 2,
    'XNOR':   lambda *x: 1 - sum(x) % 2,
    'AO21':   lambda a, b, c: (a & b) | c,
    'AOI21':  lambda a, b, c: 1 - ((a & b) | c),
    'OA21':   lambda a, b, c: (a | b) & c,
    'OAI21':  lambda a, b, c: 1 - ((a | b) & c),
    'MUX21':  lambda a, b, s: b if s else a,
    'AO22':   lambda a, b, c, d: (a & b) | (c & d),
    'AOI22':  lambda a, b, c, d: 1 - ((a & b) | (c & d)),
    'OA22':   lambda a, b, c, d: (a | b) & (c | d),
    'OAI22':  lambda a, b, c, d: 1 - ((a | b) & (c | d)),
    'AO211':  lambda a, b, c, d: (a & b) | c | d,
    'AOI211': lambda a, b, c, d: 1 - ((a & b) | c | d),
    'OA211':  lambda a, b, c, d: (a | b) & c & d,
    'OAI211': lambda a, b, c, d: 1 - ((a | b) & c & d),
}


def match_prim(func, ins):
    py = re.sub(r'!', ' 1 - ', func.replace('*', '&').replace('+', '|'))
    table = [eval(py, {}, dict(zip(ins, bits))) & 1 for bits in product((0, 1), repeat=len(ins))]
    for kind, fn in PRIMS.items():
        try:
            fn(*([0] * len(ins)))
        except TypeError:
            continue
        for order in permutations(range(len(ins))):
            if all(fn(*[bits[k] for k in order]) == v
                   for bits, v in zip(product((0, 1), repeat=len(ins)), table)):
                return kind, [ins[k] for k in order]
    return None


def cell_library(kinds):
    text = ''
    for path in sorted(Path(os.environ['FLOW_HOME'], 'platforms/asap7/lib/NLDM').glob(LIB_GLOB)):
        opener = gzip.open if path.suffix == '.gz' else open
        with opener(path, 'rt') as f:
            text += f.read()
    defs = []
    for kind in sorted(kinds):
        seq = [v for k, v in SEQ_CELLS.items() if kind.startswith(k + 'x')]
        if seq:
            defs.append(f'{kind} {seq[0]} ;')
            continue
        match = re.search(r'cell\s*\(\s*"?%s"?\s*\)' % re.escape(kind), text)
        if match is None:
            sys.exit(f'faultsim: no Liberty view of {kind}')
        body = block(text, match.start())
        pins = []
        for pin in re.finditer(r'\bpin\s*\(\s*"?(\w+)"?\s*\)', body):
            group = block(body, pin.start())
            direction = re.search(r'direction\s*:\s*(\w+)', group).group(1)
            func = re.search(r'(?<![\w])function\s*:\s*"([^"]*)"', group)
            pins.append((pin.group(1), direction, func.group(1) if func else None))
        ins = [p[0] for p in pins if p[1] == 'input']
        outs = [p for p in pins if p[1] == 'output']
        gates = []
        for name, _, func in outs:
            prim = match_prim(func, ins) if 0 < len(ins) <= 4 else None
            if prim:
                gates.append(f'{name}={prim[0]}({",".join(prim[1])})')
                continue
            root = Expr(func, gates).parse()
            if root in ins:
                gates.append(f'{name}=BUF1({root})')
            else:
                gates[-1] = name + gates[-1][len(root):]
        outs = [p[0] for p in outs]
        defs.append(f'{kind} input({",".join(ins)}) output({",".join(outs)}) {" ".join(gates)} ;')
    return TechLib('\n'.join(defs) + '\n')


# =============================================================================
# Operands and expected results from Python integers
# =============================================================================


def operand_sets(count, rng):
    ops = []
    for n in range(count):
        bits = rng.randint(17, WORD_W)
        q = (1 << (bits - 1)) | rng.getrandbits(bits - 1) | 1
        a, b = rng.randrange(q), rng.randrange(q)
        if n % 64 == 0:
            a, b = q - 1, q - 1
        ops.append({
            'shoup_i': n % 2,
            'a_i': a,
            'a_res_i': a % RES_MOD,
            'b_i': b,
            'b_res_i': b % RES_MOD,
            'b_pre_i': (b << WORD_W) // q,
            'q_i': q,
            'mu_i': (1 << (2 * bits)) // q,
            'k_i': bits,
            'tag_i': rng.getrandbits(1),
            'r': a * b % q,
        })
    return ops


def pack(values):
    bits = np.array(values, dtype=np.uint8)
    return np.packbits(bits, bitorder='little')


def unpack_word(rows, width):
    bits = np.unpackbits(rows, axis=-1, bitorder='little')
    return sum(bits[i].astype(np.uint64) << np.uint64(i) for i in range(width))


# =============================================================================
# Cone bookkeeping over the kyupy operation list
# =============================================================================


@njit
def cone(seeds, op_out, reader_ptr, reader_op, mark, stamp):
    stack = list(seeds)
    found = []
    for s in seeds:
        mark[s] = stamp
    while stack:
        op = stack.pop()
        found.append(op)
        line = op_out[op]
        for k in range(reader_ptr[line], reader_ptr[line + 1]):
            r = reader_op[k]
            if mark[r] != stamp:
                mark[r] = stamp
                stack.append(r)
    out = np.array(found, dtype=np.int64)
    out.sort()
    return out


@njit
def union(site, flops, cone_ptr, cone_op, mark, stamp):
    for op in site:
        mark[op] = stamp
    for f in flops:
        for k in range(cone_ptr[f], cone_ptr[f + 1]):
            mark[cone_op[k]] = stamp
    return np.nonzero(mark == stamp)[0]


class View:
    """Good-machine values of every cycle over a number of pattern bytes."""

    def __init__(self, lane, width):
        self.good_c = [c[..., :width].copy() for c in lane.good_c]
        self.good_state = [s[..., :width].copy() for s in lane.good_state]
        self.start = lane.start[..., :width].copy()
        self.patterns = min(len(lane.ops), width * 8)
        self.expect = lane.outputs(self.good_c[OBSERVE])


class Lane:

    def __init__(self, netlist, patterns, seed):
        text = Path(netlist).read_text()
        kinds = set(re.findall(r'^\s*(\w+_ASAP7_75t_\w+)\s', text, re.M))
        lib = cell_library(kinds)
        circuit = verilog.parse(text, tlib=lib)

        # Every connected cell pin, kept as Line objects across substitution.
        # A net with one reader becomes one line, so its two pin faults share
        # a simulation.
        circuit.eliminate_1to1_forks()
        self.pins = []
        self.clock_pins = []
        for node in list(circuit.cells.values()):
            if node.kind not in lib.cells:
                continue
            for pin, (idx, is_out) in lib.cells[node.kind][1].items():
                line = (node.outs if is_out else node.ins)[idx]
                if pin == 'CLK':
                    self.clock_pins.append(node.name)
                elif line is not None:
                    self.pins.append((node.name, pin, line))
        self.cells = len(set(p[0] for p in self.pins) | set(self.clock_pins))
        circuit.resolve_tlib_cells(lib)

        self.sim = logic_sim.LogicSim(circuit, sims=patterns, m=2)
        s_nodes = circuit.s_nodes
        io_count = len(circuit.io_nodes)
        flops = s_nodes[io_count:]
        self.flop_names = [n.name.split('~')[0] for n in flops]
        pi_names = [s_nodes[i].name for i in self.sim.pi_s_locs]
        po_names = [s_nodes[i].name for i in self.sim.po_s_locs]
        self.pi_loc = dict(zip(pi_names, self.sim.pi_c_locs))
        self.po_loc = dict(zip(po_names, self.sim.po_c_locs))
        self.ppi_locs = self.sim.ppi_c_locs
        self.ppo_locs = self.sim.ppo_c_locs

        # readers of every line, and the operation that writes it
        ops = self.sim.ops
        n_lines = self.sim.c_locs_len
        self.op_out = ops[:, 1].astype(np.int64)
        single = (ops[:, 0] == sim.BUF1) | (ops[:, 0] == sim.INV1)
        used = ops[:, 2:6] != self.sim.zero_idx
        used[single, 1:] = False
        dst, col = np.nonzero(used)
        src = ops[dst, 2 + col].astype(np.int64)
        order = np.argsort(src, kind='stable')
        self.reader_op = dst[order].astype(np.int64)
        self.reader_ptr = np.searchsorted(src[order], np.arange(n_lines + 1)).astype(np.int64)
        self.writer = np.full(n_lines, -1, dtype=np.int64)
        self.writer[self.op_out] = np.arange(len(ops))
        self.mark = np.zeros(len(ops), dtype=np.int64)
        self.stamp = 0

        self.flop_q = self.sim.ppi_offset + io_count + np.arange(len(flops))
        cones = [self.cone_of(q) for q in self.flop_q]
        self.cone_ptr = np.cumsum([0] + [len(c) for c in cones]).astype(np.int64)
        self.cone_op = np.concatenate(cones).astype(np.int64)

        # lines from which r_o or r_res_o can be reached through any number
        # of cycles, so a fault elsewhere cannot change a result
        self.observable = np.zeros(n_lines, dtype=bool)
        d_line = {q: n.ins[0].index for q, n in zip(self.flop_q, flops)}
        self.flop_base = {name: re.sub(r'[\[$].*', '', name) for name in self.flop_names}
        self.d_base = {n.ins[0].index: self.flop_base[name] for n, name in zip(flops, self.flop_names)}
        todo = [s_nodes[i].ins[0].index for i in self.sim.po_s_locs
                if s_nodes[i].name.startswith(('r_o', 'r_res_o'))]
        while todo:
            line = todo.pop()
            if self.observable[line]:
                continue
            self.observable[line] = True
            if line in d_line:
                todo.append(d_line[line])
            elif self.writer[line] >= 0:
                op = self.writer[line]
                todo.extend(int(x) for x in ops[op, 2:6][used[op]])
        self.stimulus(patterns, seed)

    def registers(self, cell, line):
        """Register names a fault reaches within its own cycle."""
        if cell in self.flop_base:
            return {self.flop_base[cell]}
        reached = self.op_out[self.cone_of(line)]
        return {self.d_base[x] for x in reached if x in self.d_base}

    def cone_of(self, line):
        self.stamp += 1
        seeds = self.reader_op[self.reader_ptr[line]:self.reader_ptr[line + 1]]
        if line < len(self.writer) and self.writer[line] >= 0:
            seeds = np.array([self.writer[line]], dtype=np.int64)
        return cone(seeds, self.op_out, self.reader_ptr, self.reader_op, self.mark, self.stamp)

    # -------------------------------------------------------------------------
    # Good machine
    # -------------------------------------------------------------------------

    def stimulus(self, patterns, seed):
        rng = random.Random(seed)
        self.ops = operand_sets(patterns, rng)
        nbytes = self.sim.c.shape[-1]
        self.inputs = []
        for t in range(CYCLES):
            frame = {}
            for name in self.pi_loc:
                base, _, bit = name.partition('[')
                if t == ISSUE and base in self.ops[0]:
                    bit = int(bit[:-1]) if bit else 0
                    frame[name] = pack([(op[base] >> bit) & 1 for op in self.ops])
                else:
                    frame[name] = np.frombuffer(rng.randbytes(nbytes), dtype=np.uint8)
            frame['rst_ni'] = np.full(nbytes, 0 if t == 0 else 255, dtype=np.uint8)
            frame['in_valid_i'] = np.full(nbytes, 255 if t == ISSUE else 0, dtype=np.uint8)
            self.inputs.append(frame)
        start = np.frombuffer(rng.randbytes(len(self.ppi_locs) * nbytes), dtype=np.uint8)
        self.start = start.reshape(len(self.ppi_locs), 1, nbytes).copy()

        c = self.sim.c
        state = self.start.copy()
        self.good_c, self.good_state = [], []
        for frame in self.inputs:
            for name, value in frame.items():
                c[self.pi_loc[name], 0] = value
            c[self.ppi_locs] = state
            self.sim.c_prop()
            self.good_c.append(c.copy())
            self.good_state.append(state)
            state = c[self.ppo_locs].copy()

    def outputs(self, c):
        r = np.array([c[self.po_loc[f'r_o[{i}]'], 0] for i in range(WORD_W)])
        res = np.array([c[self.po_loc[f'r_res_o[{i}]'], 0] for i in range(7)])
        return r, res, c[self.po_loc['err_o'], 0].copy()

    def check_good(self):
        r, res, err = self.outputs(self.good_c[OBSERVE])
        n = len(self.ops)
        r_val = unpack_word(r, WORD_W)[:n]
        res_val = unpack_word(res, 7)[:n]
        err_val = np.unpackbits(err, bitorder='little')[:n]
        bad = sum(1 for i, op in enumerate(self.ops)
                  if r_val[i] != op['r'] or res_val[i] != op['r'] % RES_MOD or err_val[i])
        return bad

    # -------------------------------------------------------------------------
    # One fault, present from reset on
    # -------------------------------------------------------------------------

    def run_fault(self, view, line, model, frozen):
        if frozen >= 0:
            line = -1
        site = self.cone_of(line) if line >= 0 else np.zeros(0, dtype=np.int64)
        c_locs = self.sim.c_locs
        state = view.start.copy()
        mask = np.full(view.start.shape[-1], 255, dtype=np.uint8)
        for t in range(CYCLES):
            good_c = view.good_c[t]
            diff = np.nonzero((state != view.good_state[t]).any(axis=(1, 2)))[0]
            self.stamp += 1
            sel = union(site, diff, self.cone_ptr, self.cone_op, self.mark, self.stamp)
            ops = self.sim.ops[sel]
            out_locs = c_locs[ops[:, 1]]
            in_locs = self.ppi_locs[diff]
            saved_out = good_c[out_locs]
            saved_in = good_c[in_locs]
            good_c[in_locs] = state[diff]
            logic_sim._prop_cpu(ops, c_locs, good_c, line, mask, model)
            if t == OBSERVE:
                observed = self.outputs(good_c)
            next_state = good_c[self.ppo_locs]
            good_c[out_locs] = saved_out
            good_c[in_locs] = saved_in
            if frozen >= 0:
                next_state[frozen] = state[frozen]
            state = next_state
        return observed

    def verdict(self, view, line, model, frozen):
        r, res, err = self.run_fault(view, line, model, frozen)
        r_good, res_good, _ = view.expect
        changed = np.bitwise_or.reduce(r ^ r_good, axis=0) | np.bitwise_or.reduce(res ^ res_good, axis=0)
        return bool(changed.any()), bool((changed & err).any())


# =============================================================================
# Workers
# =============================================================================

LANE = None
VIEWS = []


def simulate(job):
    width, faults = job
    view = VIEWS[width]
    return [LANE.verdict(view, *fault) for fault in faults]


def run_all(pool, width, faults, jobs):
    chunks = [faults[i::jobs * 16] for i in range(jobs * 16)]
    parts = pool.map(simulate, [(width, chunk) for chunk in chunks])
    return {f: v for chunk, part in zip(chunks, parts) for f, v in zip(chunk, part)}


def main():
    global LANE
    parser = argparse.ArgumentParser(description='stuck-at fault simulation of one lane')
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--out', required=True)
    parser.add_argument('--patterns', type=int, default=4096)
    parser.add_argument('--first', type=int, default=256)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--jobs', type=int, default=4)
    parser.add_argument('--sample', type=int, default=0)
    parser.add_argument('--target', type=float, default=0.99)
    args = parser.parse_args()

    begin = time.time()
    LANE = Lane(args.netlist, args.patterns, args.seed)
    bad = LANE.check_good()
    print(f'faultsim: {LANE.cells} cells, {len(LANE.sim.ops)} kyupy operations, '
          f'{len(LANE.ops)} operand sets, {bad} wrong fault-free results')

    # both stuck-at values on every pin, a stuck clock pin freezing its flop
    flop_index = {name: i for i, name in enumerate(LANE.flop_names)}
    faults = {}
    for cell, pin, line in LANE.pins:
        for model in (0, 1):
            faults[f'{cell}/{pin}/{model}'] = (line.index, model, -1)
    for cell in LANE.clock_pins:
        q = LANE.flop_q[flop_index[cell]]
        for model in (0, 1):
            faults[f'{cell}/CLK/{model}'] = (q, 2, flop_index[cell])
    if args.sample:
        keys = random.Random(args.seed).sample(sorted(faults), args.sample)
        faults = {k: faults[k] for k in keys}

    # Faults that cannot reach a result are settled without simulation. The
    # rest run on the first patterns, and those not yet both changed and
    # flagged run again on all of them.
    setup = time.time() - begin
    unique = sorted(set(f for f in faults.values() if LANE.observable[f[0]]))
    VIEWS.append(View(LANE, args.first // 8))
    VIEWS.append(View(LANE, args.patterns // 8))
    with multiprocessing.get_context('fork').Pool(args.jobs) as pool:
        verdict = run_all(pool, 0, unique, args.jobs)
        rerun = [f for f, v in verdict.items() if v != (True, True)]
        verdict.update(run_all(pool, 1, rerun, args.jobs))
    print(f'faultsim: {len(unique)} distinct faults simulated, {len(rerun)} on all patterns, '
          f'{setup:.0f} s setup')

    result = {k: verdict.get(f, (False, False)) for k, f in faults.items()}
    changed = [k for k, v in result.items() if v[0]]
    missed = sorted(k for k, v in result.items() if v[0] and not v[1])
    flagged = len(changed) - len(missed)
    coverage = flagged / len(changed) if changed else 0.0
    with open(args.out, 'w') as f:
        f.write(f'faults {len(result)}\noutput-changing {len(changed)}\nflagged {flagged}\n')
        f.write(''.join(f'missed {m}\n' for m in missed))

    # unflagged faults by the registers they disturb
    lines = {f'{cell}/{pin}': line.index for cell, pin, line in LANE.pins}
    groups = {'only the r_o and r_res_o output registers': 0,
              'the valid chain or a stage enable': 0, 'other registers': 0}
    for key in missed:
        cell, pin, _ = key.rsplit('/', 2)
        reached = LANE.registers(cell, lines.get(f'{cell}/{pin}', -1))
        if reached <= {'r_o', 'r_res_o'}:
            groups['only the r_o and r_res_o output registers'] += 1
        elif 'valid_q' in reached:
            groups['the valid chain or a stage enable'] += 1
        else:
            groups['other registers'] += 1
    for name, count in groups.items():
        print(f'faultsim: unflagged faults reaching {name}: {count}')

    print(f'faultsim: {len(result)} stuck-at faults on cell pins, {len(changed)} change '
          f'r_o or r_res_o, {flagged} of them raise err_o')
    print(f'faultsim: residue check coverage {100 * coverage:.2f}% '
          f'(target {100 * args.target:.0f}%), {time.time() - begin:.0f} s')
    passed = (bad == 0) + (coverage >= args.target)
    print(f'faultsim: {passed} passed, {2 - passed} failed')
    sys.exit(0 if passed == 2 else 1)


if __name__ == '__main__':
    main()
