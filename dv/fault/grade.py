#!/usr/bin/env python3
import argparse
import multiprocessing
import os
import random
import re
import sys
import time
from collections import Counter

import numba
import numpy as np
from kyupy import logic_sim, techlib, verilog

# Pin order of the generic Yosys cells. D comes first so that a flop reads as a buffer.
YOSYS_CELLS = techlib.TechLib(r"""
$_NOT_ input(A) output(Y) Y=INV1(A) ;
$_AND_ input(A,B) output(Y) Y=AND2(A,B) ;
$_NAND_ input(A,B) output(Y) Y=NAND2(A,B) ;
$_OR_ input(A,B) output(Y) Y=OR2(A,B) ;
$_NOR_ input(A,B) output(Y) Y=NOR2(A,B) ;
$_XOR_ input(A,B) output(Y) Y=XOR2(A,B) ;
$_XNOR_ input(A,B) output(Y) Y=XNOR2(A,B) ;
$_MUX_ input(A,B,S) output(Y) Y=MUX21(A,B,S) ;
$_DFF_P_ input(D,C) output(Q) Q=DFF(D,C) ;
""")
SIM_KIND = {'$_NOT_': 'not', '$_AND_': 'and', '$_NAND_': 'nand', '$_OR_': 'or', '$_NOR_': 'nor',
            '$_XOR_': 'xor', '$_XNOR_': 'xnor', '$_MUX_': 'mux21'}
TARGET = 0.99
DATA_PORTS = ('lane_u', 'lane_v', 'lane_w', 'lane_ru', 'lane_rv', 'lane_rw')
STREAMS = 64  # parallel streams of the sequential cross-check
# The constant check reads only the held field constants, so it has no pipeline depth. It is not
# counted as a flag below: only the residue and range flags grade the lane.
STATIC_PORTS = ('lane_err_const',)


# REFERENCE ARITHMETIC
def is_prime(n):
    if n < 2:
        return False
    for small in (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37):
        if n % small == 0:
            return n == small
    d, s = n - 1, 0
    while d % 2 == 0:
        d, s = d // 2, s + 1
    for base in (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37):
        x = pow(base, d, n)
        if x in (1, n - 1):
            continue
        for _ in range(s - 1):
            x = x * x % n
            if x == n - 1:
                break
        else:
            return False
    return True


def residue_pair(value, width, rng):
    """Residue modulo 2^width - 1 split at random into a carry-save pair, carry word on top."""
    modulus = (1 << width) - 1
    low = rng.getrandbits(width)
    return (((value - low) % modulus) << width) | low


def field(p):
    k = p.bit_length()
    mu = (1 << (2 * k)) // p
    parity = lambda value: bin(value).count('1') & 1
    words = 64 // 32
    bits = [parity((p >> (32 * w)) & 0xFFFFFFFF) for w in range(words)]
    bits += [parity((mu >> (32 * w)) & 0xFFFFFFFF) for w in range(words)]
    bits += [(mu >> 64) & 1, parity(k)]
    return {'ctx_p': p, 'ctx_mu': mu, 'ctx_k': k, 'ctx_par': sum(b << i for i, b in enumerate(bits)),
            'ctx_rp': residue_pair(p, 64, random.Random(p))}


def make_patterns(count, seed):
    rng = random.Random(seed)
    prime = (1 << 63) | rng.getrandbits(63) | 1
    while not is_prime(prime):
        prime += 2
    primes = [(1 << 64) - (1 << 32) + 1, prime]
    patterns = []
    for index in range(count):
        # The prime depends on the stream only, so the constants stay static in the sequential run.
        p = primes[(index % STREAMS) * len(primes) // STREAMS]
        multiply = rng.random() < 0.5
        u = 0 if multiply else rng.randrange(p)
        v, w = rng.randrange(p), rng.randrange(p)
        pattern = dict(field(p), lane_u=u, lane_v=v, lane_w=w, multiply=multiply,
                       lane_ru=0 if multiply else residue_pair(u, 32, rng),
                       lane_rv=residue_pair(v, 64, rng), lane_rw=residue_pair(w, 64, rng))
        pattern['lane_x'] = (u + v * w) % p
        pattern['lane_y'] = (u - v * w) % p
        patterns.append(pattern)
    return primes, patterns


# NETLIST
def load_netlist(path):
    circuit = verilog.load(path, tlib=YOSYS_CELLS)
    registers = set()
    for node in list(circuit.nodes):
        if node.kind == '$_DFF_P_':
            registers.add(node.name)
            node.ins[1].remove()
            node.ins.pop()
        elif node.kind in SIM_KIND:
            node.kind = SIM_KIND[node.kind]
        elif node.kind not in ('__fork__', 'input', 'output', '__const0__', '__const1__'):
            sys.exit(f'grade: unknown cell kind {node.kind}')

    # Logic that reaches no output is dropped, because the simulator schedules from the outputs.
    live = set()
    stack = [n for n in circuit.io_nodes if n.kind == 'output']
    while stack:
        node = stack.pop()
        if node not in live:
            live.add(node)
            stack.extend(line.driver for line in node.ins if line is not None)
    dead = [n for n in circuit.nodes if n not in live and n not in circuit.io_nodes]
    for node in dead:
        for line in list(node.ins) + list(node.outs):
            if line is not None and line.circuit is not None:
                line.remove()
    for node in dead:
        node.remove()
    return circuit, registers


def set_register_kind(circuit, registers, kind):
    for node in circuit.nodes:
        if node.name in registers and node.kind != '__fork__':
            node.kind = kind


def check_balance(circuit, registers):
    """Register depth of every net from the data ports, with the field constants as static."""
    depth = {}
    skewed = []
    for node in circuit.topological_order():
        if node.kind == 'input':
            depth[node] = 0 if node.name.startswith(DATA_PORTS) else None
            continue
        seen = {depth[line.driver] for line in node.ins if line is not None} - {None}
        if len(seen) > 1:
            skewed.append(node.name)
        value = max(seen) if seen else None
        if value is not None and node.kind != '__fork__' and node.name in registers:
            value += 1
        depth[node] = value
    outputs = {depth[n] for n in circuit.io_nodes if n.kind == 'output' and not n.name.startswith(STATIC_PORTS)}
    return skewed, outputs


def fault_sites(circuit, registers):
    """Stem of every net: each fork driven by a cell or an input port."""
    sites = []
    for fork in circuit.forks.values():
        line = fork.ins[0]
        if line is None or line.driver.kind in ('__fork__', '__const0__', '__const1__'):
            continue
        driver = line.driver
        kind = 'port' if driver.kind == 'input' else ('flop' if driver.name in registers else driver.kind)
        sites.append((fork.name, kind))
    return sorted(sites)


def data_cone(circuit):
    """Every node that drives lane_x or lane_y."""
    reach = set()
    stack = [n for n in circuit.io_nodes if n.kind == 'output' and n.name.startswith(('lane_x', 'lane_y'))]
    while stack:
        node = stack.pop()
        if node not in reach:
            reach.add(node)
            stack.extend(line.driver for line in node.ins if line is not None)
    return reach


# A fault on a net with a single reader equals a fault on the output of that reader when the
# value is controlling (or for any value through a buffer or inverter). The pairs are
# (value on the input, value on the output).
EQUIVALENT = {'buf': ((0, 0), (1, 1)), 'not': ((0, 1), (1, 0)), 'and': ((0, 0),), 'nand': ((0, 1),),
              'or': ((1, 1),), 'nor': ((1, 0),)}


def collapse(circuit, sites):
    """Structural equivalence classes of the stem faults, as a map from each fault to its class."""
    parent = {(net, stuck): (net, stuck) for net, _ in sites for stuck in (0, 1)}

    def root(fault):
        while parent[fault] != fault:
            parent[fault] = parent[parent[fault]]
            fault = parent[fault]
        return fault

    for net, _ in sites:
        readers = [line.reader for line in circuit.forks[net].outs if line is not None]
        if len(readers) != 1 or readers[0].kind not in EQUIVALENT:
            continue
        output = readers[0].outs[0].reader.name
        if (output, 0) not in parent:
            continue
        for stuck_in, stuck_out in EQUIVALENT[readers[0].kind]:
            a, b = root((net, stuck_in)), root((output, stuck_out))
            parent[a] = b
    return {fault: root(fault) for fault in parent}


def group_of(circuit, registers, net):
    """Hierarchy of the flop that drives a net, or else of the flops it reaches first, two levels deep."""
    driver = circuit.forks[net].ins[0].driver
    if driver.name in registers:
        return '.'.join(driver.name.split('.')[:-1][:2]) or '(lane top)'
    found = Counter()
    stack, seen = [circuit.forks[net]], set()
    while stack and sum(found.values()) < 64:
        node = stack.pop()
        for line in node.outs:
            if line is None or line.reader in seen:
                continue
            reader = line.reader
            seen.add(reader)
            if reader.kind == 'output':
                found['(output checks)'] += 1
            elif reader.kind != '__fork__' and reader.name in registers:
                path = reader.name.split('.')[:-1]
                found['.'.join(path[:2]) or '(lane top)'] += 1
            else:
                stack.append(reader)
    return found.most_common(1)[0][0] if found else '(none)'


# SIMULATION
def apply_inputs(sim, circuit, patterns):
    rows = {}
    for index, node in enumerate(circuit.io_nodes):
        if node.kind != 'input' or node.name == 'clk':
            continue
        port, bit = re.fullmatch(r'(\w+)\[(\d+)\]', node.name).groups()
        if port not in rows:
            width = max(p[port] for p in patterns).bit_length() + 1
            values = [[(p[port] >> b) & 1 for p in patterns] for b in range(width)]
            rows[port] = np.packbits(np.array(values, dtype=np.uint8), axis=-1, bitorder='little')
        bit = int(bit)
        sim.s[0, index, 0] = rows[port][bit] if bit < len(rows[port]) else 0


def output_rows(circuit):
    rows = {'data': [], 'flag_residue': [], 'flag_range': [], 'value': {}}
    for index, node in enumerate(circuit.io_nodes):
        if node.kind != 'output':
            continue
        if node.name.startswith(('lane_x', 'lane_y')):
            rows['data'].append(index)
            port, bit = re.fullmatch(r'(\w+)\[(\d+)\]', node.name).groups()
            rows['value'][index] = (port, int(bit))
        elif node.name == 'lane_err_residue':
            rows['flag_residue'].append(index)
        elif node.name == 'lane_err_range':
            rows['flag_range'].append(index)
    return rows


def read_outputs(sim):
    return sim.c[sim.c_locs[sim.ppo_offset + np.arange(len(sim.circuit.io_nodes))], 0]


def masks(values, good, rows, count):
    wrong = np.bitwise_or.reduce(values[rows['data']] ^ good[rows['data']], axis=0)
    residue = values[rows['flag_residue'][0]]
    flagged = residue | values[rows['flag_range'][0]]
    unpack = lambda packed: np.unpackbits(packed, bitorder='little')[:count].astype(bool)
    return unpack(wrong), unpack(flagged), unpack(residue)


def first(mask):
    return int(np.argmax(mask)) if mask.any() else -1


def outcome(wrong, flagged, residue, views):
    """Wrong patterns, first wrong, first flagged and unflagged wrong patterns for every view."""
    summary = []
    for view in views:
        seen, raised = wrong & view, flagged & view
        summary.append((int(seen.sum()), first(seen), first(raised), int((seen & ~raised).sum())))
    return tuple(summary), int((wrong & residue).sum())


def schedule_inputs(sim):
    """For every schedule row, the rows that write its inputs (-1 for a port, a constant or no pin)."""
    writer = np.full(len(sim.c), -1, dtype=np.int32)
    writer[sim.c_locs[sim.ops[:, 1]]] = np.arange(len(sim.ops), dtype=np.int32)
    return writer[sim.c_locs[sim.ops[:, 2:6]]]


@numba.njit
def fanout_cone(inputs, row, cone):
    cone[:] = False
    cone[row] = True
    for index in range(row + 1, len(inputs)):
        for pin in range(inputs.shape[1]):
            if inputs[index, pin] >= 0 and cone[inputs[index, pin]]:
                cone[index] = True
                break


STATE = {}


def progress(start, text):
    print(f'[{time.time() - start:.0f} s] {text}', flush=True)


def faulty_outputs(site, stuck):
    """Outputs with one fault, from a rerun of its fanout cone only.

    The cone of the previous fault is rerun as well, which restores its rows to the fault-free values.
    """
    sim, inputs, cone, dirty = (STATE[key] for key in ('sim', 'inputs', 'cone', 'dirty'))
    fanout_cone(inputs, STATE['positions'][STATE['lines'][site]], cone)
    rows = sim.ops[np.flatnonzero(cone | dirty)]
    full = np.full(sim.c.shape[-1], 255, dtype=np.uint8)
    logic_sim._prop_cpu(rows, sim.c_locs, sim.c, STATE['lines'][site], full, stuck)
    dirty[:] = cone
    return read_outputs(sim).copy()


def grade_chunk(chunk):
    good, rows, count, views = (STATE[key] for key in ('good', 'rows', 'count', 'views'))
    results = []
    for site, stuck in chunk:
        values = faulty_outputs(site, stuck)
        results.append((site, stuck) + outcome(*masks(values, good, rows, count), views))
    return results


def classify(outcome):
    wrong, first_wrong, first_flag, _ = outcome
    if not wrong:
        return 'silent'
    if first_flag < 0:
        return 'never'
    return 'flagged' if first_flag <= first_wrong else 'late'


def sequential_masks(task):
    site, stuck = task
    sim, circuit, patterns, latency = (STATE[key] for key in ('seq_sim', 'seq_circuit', 'patterns', 'latency'))
    line = -1 if site is None else circuit.forks[site].ins[0].index
    full = np.full(sim.c.shape[-1], 255, dtype=np.uint8)
    steps = len(patterns) // STREAMS
    idle = [dict(patterns[s], **{port: 0 for port in DATA_PORTS}) for s in range(STREAMS)]
    sim.s[...] = 0
    outputs = []
    for cycle in range(steps + latency):
        issue = patterns[cycle * STREAMS:(cycle + 1) * STREAMS] if cycle < steps else idle
        apply_inputs(sim, circuit, issue)
        sim.s_to_c()
        logic_sim._prop_cpu(sim.ops, sim.c_locs, sim.c, line, full, 2 if stuck is None else stuck)
        if cycle >= latency:
            outputs.append(read_outputs(sim).copy())
        sim.c_to_s()
        sim.s_ppo_to_ppi()
    # one column per stream, so cycles concatenate in pattern order
    return np.concatenate(outputs, axis=-1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--netlist', default='build/fault/lane64.v')
    parser.add_argument('--out', default='build/fault')
    parser.add_argument('--defs', default='rtl/include/cpn_defs.vh')
    parser.add_argument('--patterns', type=int, default=2048)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--jobs', type=int, default=os.cpu_count())
    parser.add_argument('--sample', type=int, default=0, help='faults drawn at random, 0 for all')
    parser.add_argument('--cross', type=int, default=16, help='faults rerun cycle by cycle')
    parser.add_argument('--stop', type=int, default=0, help='seconds after which no more classes are graded, 0 for none')
    args = parser.parse_args()
    start = time.time()
    if args.patterns % (8 * STREAMS):
        sys.exit(f'grade: --patterns must be a multiple of {8 * STREAMS}')
    os.makedirs(args.out, exist_ok=True)
    latency = int(re.search(r'CPN_PE_LAT\s*=\s*(\d+)', open(args.defs).read()).group(1))

    # LOAD AND CHECK THE PIPELINE
    circuit, registers = load_netlist(args.netlist)
    progress(start, 'netlist read')
    seq_circuit = circuit.copy()
    set_register_kind(seq_circuit, registers, 'DFF')
    set_register_kind(circuit, registers, 'buf')
    skewed, output_depths = check_balance(circuit, registers)
    if skewed or output_depths != {latency}:
        sys.exit(f'grade: pipeline not balanced ({len(skewed)} skewed nodes, output depths {output_depths})')
    progress(start, f'netlist: {len(registers)} flops, {circuit.stats["__comb__"]} gates, balanced at {latency} stages')

    # FAULT-FREE RUN
    primes, patterns = make_patterns(args.patterns, args.seed)
    sim = logic_sim.LogicSim(circuit, sims=len(patterns), m=2, strip_forks=True)
    apply_inputs(sim, circuit, patterns)
    sim.s_to_c()
    sim.c_prop()
    rows = output_rows(circuit)
    good = read_outputs(sim).copy()
    bits = np.unpackbits(good, axis=-1, bitorder='little')[:, :len(patterns)]
    errors = 0
    for index, pattern in enumerate(patterns):
        got = {'lane_x': 0, 'lane_y': 0}
        for row, (port, bit) in rows['value'].items():
            got[port] |= int(bits[row, index]) << bit
        flags = bits[rows['flag_residue'][0], index] | bits[rows['flag_range'][0], index]
        if got['lane_x'] != pattern['lane_x'] or got['lane_y'] != pattern['lane_y'] or flags:
            errors += 1
    if errors:
        sys.exit(f'grade: fault-free netlist is wrong or flags on {errors} of {len(patterns)} patterns')
    progress(start, f'fault-free: {len(patterns)} patterns match the reference, no flag')

    # FAULT LIST
    sites = fault_sites(circuit, registers)
    kinds = dict(sites)
    faults = [(net, stuck) for net, _ in sites for stuck in (0, 1)]
    if args.sample:
        faults = random.Random(args.seed).sample(faults, min(args.sample, len(faults)))
    lines = {net: circuit.forks[net].ins[0].index for net, _ in sites}
    positions = {int(line): row for row, line in enumerate(sim.ops[:, 1])}
    prime_of = np.array([primes.index(p['ctx_p']) for p in patterns])
    views = [np.ones(len(patterns), dtype=bool)] + [prime_of == index for index in range(len(primes))]
    STATE.update(sim=sim, inputs=schedule_inputs(sim), cone=np.zeros(len(sim.ops), dtype=np.bool_),
                 dirty=np.zeros(len(sim.ops), dtype=np.bool_), lines=lines, positions=positions, rows=rows,
                 good=good, count=len(patterns), patterns=patterns, latency=latency, views=views)

    # COLLAPSE
    # Every class is graded once, on the member nearest the outputs, whose cone is the smallest.
    classes = collapse(circuit, sites)
    head = {}
    for fault, key in classes.items():
        if key not in head or positions[lines[fault[0]]] > positions[lines[head[key][0]]]:
            head[key] = fault
    graded_as = {fault: head[classes[fault]] for fault in faults}
    # A net outside the fan-in of lane_x and lane_y cannot change a result, so its class is
    # entered as silent without a run.
    reach = data_cone(circuit)
    heads = sorted(set(graded_as.values()))
    blind = [f for f in heads if circuit.forks[f[0]] not in reach]
    ranked = [f for f in heads if circuit.forks[f[0]] in reach]
    # Neighbours in schedule order share most of their cones. The chunks are shuffled so that the
    # progress lines give an even rate and a run cut short by --stop grades a spread of the list.
    ranked.sort(key=lambda f: -positions[lines[f[0]]])
    size = max(1, min(64, len(ranked) // (args.jobs * 16)))
    chunks = [ranked[i:i + size] for i in range(0, len(ranked), size)]
    random.Random(args.seed).shuffle(chunks)
    parts = len(chunks)
    progress(start, f'faults: {len(faults)} on {len(sites)} nets in {len(heads)} classes, {len(blind)} classes '
             f'outside the result cone, {len(ranked)} to simulate, {args.jobs} jobs')

    # FAULT SIMULATION
    outcomes = {f: (tuple((0, -1, -1, 0) for _ in views), 0) for f in blind}
    with multiprocessing.get_context('fork').Pool(args.jobs) as pool:
        for done, part in enumerate(pool.imap_unordered(grade_chunk, chunks), 1):
            outcomes.update({(r[0], r[1]): r[2:] for r in part})
            if done % max(parts // 50, 1) == 0:
                progress(start, f'{done} of {parts} chunks')
            if args.stop and time.time() - start > args.stop:
                pool.terminate()
                break
    results = [fault + outcomes[graded_as[fault]] for fault in faults if graded_as[fault] in outcomes]
    simulated = len(outcomes) - len(blind)
    progress(start, f'fault simulation done, {simulated} of {len(ranked)} classes simulated')

    # CROSS-CHECK CYCLE BY CYCLE
    # A sample of faults is rerun on the real flops with the patterns streamed. The wrong and
    # flagged patterns must agree exactly with a cone run of the same fault, and the outcome with
    # that of its class. Half of the sample changes an output and was graded through another member.
    changing = [(r[0], r[1]) for r in results if r[2][0][0]]
    merged = [f for f in changing if graded_as[f] != f] or changing
    pick = random.Random(args.seed + 1)
    cross = pick.sample(merged, min(args.cross // 2, len(merged)))
    graded = [(r[0], r[1]) for r in results]
    cross += pick.sample(graded, min(args.cross - len(cross), len(graded)))
    seq_sim = logic_sim.LogicSim(seq_circuit, sims=STREAMS, m=2, strip_forks=True)
    STATE.update(seq_sim=seq_sim, seq_circuit=seq_circuit)
    with multiprocessing.get_context('fork').Pool(args.jobs) as pool:
        sequential = pool.map(sequential_masks, [(None, None)] + cross)
    mismatches = 0
    for (site, stuck), values in zip([(None, None)] + cross, sequential):
        expected = good if site is None else faulty_outputs(site, stuck)
        unrolled = masks(expected, good, rows, len(patterns))
        streamed = masks(values, good, rows, len(patterns))
        same = all((a == b).all() for a, b in zip(unrolled[:2], streamed[:2]))
        if site is not None:
            # Classes outside the result cone have no first flag entered, so the class is compared.
            brief = lambda summary: [(v[0], v[1], v[3], classify(v)) for v in summary]
            same = same and brief(outcome(*streamed, views)[0]) == brief(outcomes[graded_as[(site, stuck)]][0])
        if not same:
            mismatches += 1
            print(f'cross-check mismatch: {site} stuck-at-{stuck}')
    if mismatches:
        sys.exit(f'grade: {mismatches} of {len(cross) + 1} cross-checked runs differ')
    progress(start, f'cross-check: fault-free run and {len(cross)} faults agree cycle by cycle')

    # CLASSIFY
    # Pattern order stands for time, so a fault counts as flagged only if the first wrong result
    # comes with or after a flag.
    names = ['all'] + [f'{p:#x}' for p in primes]
    table = []
    for index, name in enumerate(names):
        tally = Counter(classify(r[2][index]) for r in results)
        inner = Counter(classify(r[2][index]) for r in results if kinds[r[0]] != 'port')
        changed = sum(tally[c] for c in ('flagged', 'late', 'never'))
        inner_changed = sum(inner[c] for c in ('flagged', 'late', 'never'))
        slips = sum(1 for r in results if r[2][index][3])
        table.append([name, len(results), tally['silent'], changed, tally['flagged'], tally['late'],
                      tally['never'], slips, 100 * tally['flagged'] / max(changed, 1),
                      100 * inner['flagged'] / max(inner_changed, 1)])
    header = ['patterns', 'faults', 'silent', 'changed', 'flagged', 'late', 'never', 'slips',
              'coverage_%', 'no_ports_%']
    changed, caught = table[0][3], table[0][4]
    residue = sum(1 for r in results if classify(r[2][0]) == 'flagged' and r[3])
    notes = [f'flagged by the residue flag in a wrong pattern {residue}']
    if len(results) < len(faults):
        notes.append(f'stopped after {args.stop} s: {len(results)} of {len(faults)} faults graded')
    if args.sample:
        # Wilson score interval, 95 %
        share, z = caught / max(changed, 1), 1.96
        centre = (share + z * z / (2 * changed)) / (1 + z * z / changed)
        half = z * ((share * (1 - share) + z * z / (4 * changed)) / changed) ** 0.5 / (1 + z * z / changed)
        notes.append(f'sample 95 % interval {100 * (centre - half):.2f} to {100 * (centre + half):.2f} %')
    with open(os.path.join(args.out, 'summary.txt'), 'w') as handle:
        handle.write(f'# {len(patterns)} patterns, seed {args.seed}, {len(faults)} faults on {len(sites)} nets, '
                     f'{len(heads)} classes, {len(blind)} outside the result cone, {simulated} of {len(ranked)} '
                     f'simulated\n')
        for row in [header] + table:
            handle.write(' '.join(f'{v:.3f}' if isinstance(v, float) else str(v) for v in row) + '\n')
        handle.write(''.join(f'# {note}\n' for note in notes))

    misses = sorted((r for r in results if classify(r[2][0]) in ('late', 'never')), key=lambda r: r[:2])
    groups = Counter()
    with open(os.path.join(args.out, 'misses.txt'), 'w') as handle:
        handle.write('net stuck driver group class graded_as ' +
                     ' '.join(f'{n}:wrong/first_wrong/first_flag' for n in names) + '\n')
        for site, stuck, summary, _ in misses:
            group = 'ports' if kinds[site] == 'port' else group_of(circuit, registers, site)
            groups[group] += 1
            views_text = ' '.join('/'.join(str(v) for v in view[:3]) for view in summary)
            member = '/'.join(str(v) for v in graded_as[(site, stuck)])
            handle.write(f'{site} {stuck} {kinds[site]} {group} {classify(summary[0])} {member} {views_text}\n')
    with open(os.path.join(args.out, 'summary.txt'), 'a') as handle:
        for group, number in groups.most_common():
            handle.write(f'misses {group} {number}\n')
        handle.write(f'run_time_s {time.time() - start:.0f}\n')
    print(open(os.path.join(args.out, 'summary.txt')).read(), end='')
    return 0 if table[0][8] >= 100 * TARGET and len(results) == len(faults) else 1


if __name__ == '__main__':
    sys.exit(main())
