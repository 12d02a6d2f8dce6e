#!/usr/bin/env python3
"""Self-fault campaign: sample, run and classify stuck-at faults of the BIST units."""

import argparse
import collections
import hashlib
import math
import os
import random
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

BATCH = 8
RUN_ARGS = ['+test=selffault', '+seed=1', '+verilator+seed+1', '+verilator+rand+reset+2']
DETECTED = ('self-check', 'mismatch')
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def wilson(detected, total, z=1.96):
    if total == 0:
        return 0.0, 0.0
    share = detected / total
    centre = (share + z * z / (2 * total)) / (1 + z * z / total)
    half = z * math.sqrt(share * (1 - share) / total + z * z / (4 * total * total)) / (1 + z * z / total)
    return centre - half, centre + half


def read_faults(build, unit):
    path = os.path.join(build, unit, 'faults.tsv')
    faults = []
    with open(path) as listing:
        for line in listing:
            if line.startswith('#'):
                continue
            name, index, site, value, size, net = line.rstrip('\n').split('\t')
            faults.append((int(index), int(site), int(value), int(size), net))
    # Results belong to the design the harness was built from (the netlist,
    # every other unit and the checkers) and to the test that classifies
    # them, not to the labels of the list
    digest = hashlib.sha1()
    names = open(os.path.join(build, unit, 'files.f')).read().split() + ['dv/top/tests_selffault.cpp']
    for name in names:
        digest.update(open(name if os.path.isabs(name) else os.path.join(ROOT, name), 'rb').read())
    return faults, digest.hexdigest()[:8]


def run_batch(build, unit, batch, guard, tag):
    """Runs one batch in one process and returns {index: (kind, fields, notes)}."""
    folder = os.path.join(build, unit, 'runs')
    os.makedirs(folder, exist_ok=True)
    listing = os.path.join(folder, f'{tag}.list')
    with open(listing, 'w') as out:
        for fault in batch:
            option = f' {fault[5]}' if len(fault) > 5 else ''
            out.write(f'{fault[0]} {fault[1]} {fault[2]}{option}\n')
    command = [os.path.join(build, unit, 'obj', 'Vuvl_top')] + RUN_ARGS + [f'+selffault_list={listing}']
    if guard:
        command.append('+selffault_guard')
    status = 'ended'
    try:
        run = subprocess.run(command, cwd=folder, capture_output=True, text=True, timeout=120 * len(batch) + 300)
        text = run.stdout
        if run.returncode < 0:
            status = 'killed'
        elif run.returncode:
            status = 'crash'
    except subprocess.TimeoutExpired as expired:
        text = expired.stdout.decode() if isinstance(expired.stdout, bytes) else (expired.stdout or '')
        status = 'timeout'
    with open(os.path.join(folder, f'{tag}.log'), 'w') as log:
        log.write(text)
    outcomes, notes, clean = {}, [], None
    for line in text.splitlines():
        if line.startswith('ERROR'):
            notes.append(line)
        if not line.startswith('selffault '):
            continue
        fields = line.split()
        index = int(fields[1])
        if index < 0:
            clean = fields[4]
        else:
            outcomes[index] = (fields[4], ' '.join(fields[5:]), ' | '.join(notes[:2]))
        notes = []
    expected = 'fail-reported' if guard else 'passed'
    if clean != expected:
        return None, f'{unit} batch {tag}: the fault-free run ended as {clean}, see {folder}/{tag}.log'

    # The fault that stopped a process gets its reason, the rest stay to run
    if status in ('crash', 'timeout'):
        for index, *_ in batch:
            if index not in outcomes:
                outcomes[index] = (f'no-result-{status}', '', ' | '.join(notes[:2]))
                break
    return outcomes, None


def result_path(build, unit, guard, digest):
    return os.path.join(build, unit, f'results-{"guard" if guard else "bist"}-{digest}.tsv')


def read_results(path):
    done = {}
    if os.path.exists(path):
        for line in open(path):
            index, outcome, fields, notes = line.rstrip('\n').split('\t')
            done[int(index)] = (outcome, fields, notes)
    return done


def recover(build, unit, guard, digest):
    """Adds the outcomes of finished batch logs that a stopped campaign did not
    write to the result file."""
    kind = 'guard' if guard else 'bist'
    path = result_path(build, unit, guard, digest)
    done = read_results(path)
    folder = os.path.join(build, unit, 'runs')
    expected = 'fail-reported' if guard else 'passed'
    added = 0
    if not os.path.isdir(folder):
        return 0

    # Only logs written by the present build belong to its design
    built = os.path.getmtime(os.path.join(build, unit, 'obj', 'Vuvl_top'))
    with open(path, 'a') as results:
        for name in sorted(os.listdir(folder)):
            if not (name.startswith(kind + '-') and name.endswith('.log')):
                continue
            if os.path.getmtime(os.path.join(folder, name)) < built:
                continue
            clean, notes = None, []
            for line in open(os.path.join(folder, name)):
                if line.startswith('ERROR'):
                    notes.append(line.strip())
                if not line.startswith('selffault '):
                    continue
                fields = line.split()
                index = int(fields[1])
                if index < 0:
                    clean = fields[4]
                elif clean == expected and index not in done:
                    done[index] = (fields[4], ' '.join(fields[5:]), ' | '.join(notes[:2]))
                    results.write(f'{index}\t' + '\t'.join(done[index]) + '\n')
                    added += 1
                notes = []
    return added


def screen(build, unit, faults, digest, jobs):
    """Faults whose unit outputs equal the fault-free run's at every recorded
    clock edge. The rest of the design then sees the fault-free run, so these
    faults pass without a top-level run. Returns the screened faults and the
    reason the screen was refused, if it was."""
    folder = os.path.join(build, unit, 'runs')
    os.makedirs(folder, exist_ok=True)
    replay = os.path.join(build, unit, 'replay', 'Vuvl_selffault_replay')
    if not os.path.exists(replay):
        return set(), f'{unit}: screen refused, there is no replay build'
    reset_list = os.path.join(build, unit, 'reset-classes.txt')
    if not os.path.exists(reset_list):
        return set(), f'{unit}: screen refused, there is no list of the faults on a reset path'
    reset = {int(line) for line in open(reset_list) if line.strip() and not line.startswith('#')}

    # The fault-free run records the unit's flop state at its first clk edge
    # and the unit's inputs and outputs at every clk edge
    trace = os.path.join(build, unit, f'fault-free-{digest}.trace')
    if not os.path.exists(trace):
        command = [os.path.join(build, unit, 'obj', 'Vuvl_top')] + RUN_ARGS + [
            '+selffault_fault=-2:0', f'+selffault_record={trace}.tmp']
        run = subprocess.run(command, cwd=folder, capture_output=True, text=True)
        if ' -2 0 passed ' not in run.stdout:
            return set(), f'{unit}: screen refused, the recording run did not pass'
        os.replace(trace + '.tmp', trace)
    edges = sum(1 for line in open(trace) if not line.startswith('state '))

    # Every replay process first replays the fault-free netlist and refuses
    # to screen unless it gives the recording at every edge
    def replay_batch(batch):
        listing = os.path.join(folder, f'replay-{batch[0][0] if batch else "fault-free"}.list')
        with open(listing, 'w') as out:
            for fault in batch:
                out.write(f'{fault[0]} {fault[1]} {fault[2]}\n')
        run = subprocess.run([replay, trace, listing], capture_output=True, text=True)
        answer, refusal = {}, None
        for line in run.stdout.splitlines():
            fields = line.split()
            if fields[:2] == ['replay', 'refused:']:
                refusal = ' '.join(fields[2:])
            elif fields[:2] == ['replay', 'fault-free']:
                answer['fault-free'] = fields[2:] == ['same', str(edges)]
            elif fields[:1] == ['replay'] and len(fields) == 4 and fields[2] == 'same' and fields[3] == str(edges):
                answer[int(fields[1])] = 'same'
        if run.returncode or not answer.get('fault-free'):
            return None, refusal or f'the replay ended with status {run.returncode} ({run.stderr.strip()[-200:]})'
        return answer, None

    _, refusal = replay_batch([])
    if refusal:
        return set(), f'{unit}: screen refused, {refusal}'
    candidates = [fault for fault in faults if fault[0] not in reset]
    if len(candidates) < len(faults):
        print(f'{unit}: {len(faults) - len(candidates)} faults on a reset path run at the top level', flush=True)
    chunks = [candidates[start:start + 64] for start in range(0, len(candidates), 64)]
    same = set()
    with ThreadPoolExecutor(jobs) as pool:
        for answer, refusal in pool.map(replay_batch, chunks):
            if refusal:
                return set(), f'{unit}: screen refused, {refusal}'
            same |= {index for index, verdict in answer.items() if verdict == 'same'}
    print(f'{unit}: {len(same)} of {len(faults)} faults leave the unit outputs unchanged at all {edges} edges',
          flush=True)
    return same, None


def running_elsewhere(build):
    """Faults of batches that another campaign is running now."""
    busy = set()
    listing = subprocess.run(['ps', '-eo', 'args'], capture_output=True, text=True).stdout
    for line in listing.splitlines():
        for word in line.split():
            if word.startswith('+selffault_list=') and word[16:].startswith(build):
                path = word[16:]
                unit = os.path.relpath(path, build).split(os.sep)[0]
                if os.path.exists(path):
                    busy |= {(unit, int(entry.split()[0])) for entry in open(path) if entry.strip()}
    return busy


def run_faults(build, plan, guard, jobs, deadline, rng, use_screen=True):
    """Runs the planned faults that have no result yet, in random order, so
    that the faults run by the deadline are still a uniform sample."""
    work = []
    problems = []
    busy = running_elsewhere(build)
    for unit, (faults, digest) in plan.items():
        done = read_results(result_path(build, unit, guard, digest))
        todo = [fault for fault in faults if fault[0] not in done and (unit, fault[0]) not in busy]
        if not guard and todo and use_screen:
            same, refusal = screen(build, unit, todo, digest, jobs)

            # A refused screen is an error of the campaign, and every fault
            # of the unit runs at the top level
            if refusal:
                print(refusal, flush=True)
                problems.append(refusal)

            # A share of the screened faults still runs at the top level, to
            # check that the screen agrees with the full run
            checked = set(rng.sample(sorted(same), min(len(same), max(5, len(same) // 50))))
            with open(os.path.join(build, unit, f'replay-check-{digest}.txt'), 'a') as out:
                out.writelines(f'{index}\n' for index in sorted(checked))
            same -= checked
            with open(result_path(build, unit, guard, digest), 'a') as results:
                for fault in todo:
                    if fault[0] in same:
                        results.write(f'{fault[0]}\tpassed\treplay: unit outputs as in the fault-free run\t\n')
            todo = [fault for fault in todo if fault[0] not in same]
        elif not guard and todo:
            print(f'{unit}: screen off, every fault runs at the top level', flush=True)
        rng.shuffle(todo)
        work += [(unit, todo[start:start + BATCH]) for start in range(0, len(todo), BATCH)]
    rng.shuffle(work)
    kind = 'guard' if guard else 'bist'

    def job(unit, batch):
        if deadline and time.time() > deadline:
            return None, None
        return run_batch(build, unit, batch, guard, f'{kind}-{batch[0][0]}')

    with ThreadPoolExecutor(jobs) as pool:
        futures = [(unit, batch, pool.submit(job, unit, batch)) for unit, batch in work]
        finished = 0
        for unit, batch, future in futures:
            outcomes, problem = future.result()
            if problem:
                problems.append(problem)
            if not outcomes:
                continue
            with open(result_path(build, unit, guard, plan[unit][1]), 'a') as results:
                for fault in batch:
                    if fault[0] in outcomes:
                        results.write(f'{fault[0]}\t' + '\t'.join(outcomes[fault[0]]) + '\n')
            finished += len(outcomes)
            print(f'{kind}: {finished} faults run', flush=True)
    results = {}
    for unit, (faults, digest) in plan.items():
        done = read_results(result_path(build, unit, guard, digest))
        results[unit] = {fault[0]: done[fault[0]] for fault in faults if fault[0] in done}
    return results, problems


def reproduce(unit, site, value, guard):
    extra = ' +selffault_guard' if guard else ''
    return (f'make self-fault-build && build/selffault/{unit}/obj/Vuvl_top ' + ' '.join(RUN_ARGS) +
            f' +selffault_fault={site}:{value}{extra}')


# Kinds that the test prints, by class. A detection whose rh_req came late, a
# log left at running after the exit, a clamp dropped before the handoff and
# a safe state that misses a property are safety faults of the block that
# still end. A run that did not end stalled clamped without rh_req, or was
# still going when any legal run would have ended.
SAFETY = ('late-rh-req', 'stuck-running', 'released-early', 'bad-safe-state')
RIGHT = ('fail-reported', 'self-check', 'mismatch')


def classify(outcome):
    if outcome in DETECTED or outcome in ('passed', 'fail-reported', 'wrong-pass', 'empty-log'):
        return outcome
    if outcome in SAFETY:
        return 'safety'
    if outcome.startswith('did-not-end'):
        return 'did-not-end'
    return 'unknown'


def screened(fields):
    return fields.startswith('replay:')


def summarize(units, sampled, results, listing):
    """Per unit and weighted overall figures. The screen decides every sampled
    fault at the start, so a campaign stopped early has all its screened
    faults and only part of the rest. The estimate then scales the share
    detected among the faults run at the top level by the unscreened share."""
    print()
    print(f'{"unit":<12} {"collapsed":>9} {"sampled":>7} {"run":>5} {"self-check":>10} {"mismatch":>8} '
          f'{"passed":>6} {"other":>5} {"safety":>6} {"no-end":>6} {"unknown":>7} {"detected":>8}  95% interval')
    totals = collections.Counter()

    def row(name, collapsed, planned, counts, estimate=None):
        run = sum(counts.values())
        detected = counts['self-check'] + counts['mismatch']
        share = detected / max(run, 1)
        low, high = wilson(detected, run)
        if estimate:
            share, low, high = estimate
        other = counts['wrong-pass'] + counts['empty-log'] + counts['fail-reported']
        print(f'{name:<12} {collapsed:>9} {planned:>7} {run:>5} {counts["self-check"]:>10} '
              f'{counts["mismatch"]:>8} {counts["passed"]:>6} {other:>5} {counts["safety"]:>6} '
              f'{counts["did-not-end"]:>6} {counts["unknown"]:>7} '
              f'{100 * share:>7.1f}%  {100 * low:.1f}% to {100 * high:.1f}%'
              f'{"  (estimate, run incomplete)" if estimate else ""}')

    planned = 0
    share, variance = 0.0, 0.0
    for unit in units:
        outcomes = results[unit].values()
        counts = collections.Counter(classify(outcome) for outcome, _, _ in outcomes)
        total = len(sampled[unit])
        run = sum(counts.values())
        detected = counts['self-check'] + counts['mismatch']
        weight = listing[unit] / sum(listing.values())
        estimate = None
        if run == total:
            unit_share = detected / max(run, 1)
            unit_variance = unit_share * (1 - unit_share) / max(run - 1, 1)
        else:
            screen = sum(1 for _, fields, _ in outcomes if screened(fields))
            top = run - screen
            scale = (total - screen) / max(total, 1)
            top_share = detected / max(top, 1)
            top_low, top_high = wilson(detected, top)
            unit_share = scale * top_share
            unit_variance = scale * scale * top_share * (1 - top_share) / max(top - 1, 1)
            estimate = (unit_share, scale * top_low, scale * top_high)
        row(unit, listing[unit], total, counts, estimate)
        totals.update(counts)
        planned += total
        share += weight * unit_share
        variance += weight * weight * unit_variance
    row('unweighted', sum(listing.values()), planned, totals)

    if any(not results[unit] for unit in units):
        print(f'{"overall":<12} not available: a unit has no fault run')
        return 0.0, sum(totals.values())
    low, high = share - 1.96 * math.sqrt(variance), share + 1.96 * math.sqrt(variance)
    print(f'{"overall":<12} weighted by collapsed faults per unit: {100 * share:.1f}%, '
          f'95% interval {100 * low:.1f}% to {100 * high:.1f}%')
    return low, sum(totals.values())


def guard_campaign(args, everything, chosen, deadline, rng):
    """The guard's sample and its named faults, with the partition fault. The
    named faults are reported on their own and do not count in the figure."""
    problems = []
    faults, digest = everything[args.guard]
    named = []
    for unit, value, expected, net, options in read_cases(args.named) if args.named else []:
        if unit != args.guard or 'guard' not in options:
            continue
        matches = resolve(faults, net, value)
        if not matches:
            problems.append(f'named fault {net} stuck-at-{value}: no fault in the list matches')
        named += [(fault, net, expected) for fault in matches]
    planned = chosen + sorted({fault for fault, _, _ in named} - set(chosen))
    if not args.report and (not args.only or args.guard in args.only):
        _, guard_problems = run_faults(args.build, {args.guard: (planned, digest)}, True, args.jobs, deadline, rng)
        problems += guard_problems
    done = read_results(result_path(args.build, args.guard, True, digest))
    missing = [fault for fault in planned if fault[0] not in done]
    if missing and not deadline:
        problems.append(f'{args.guard}: {len(missing)} planned faults have no result')

    ran = [fault for fault in chosen if fault[0] in done]
    counts = collections.Counter(done[fault[0]][0] for fault in ran)
    classes = collections.Counter(classify(done[fault[0]][0]) for fault in ran)
    right = sum(counts[outcome] for outcome in RIGHT)
    low, high = wilson(right, len(ran))
    print(f'\n{args.guard} with a partition fault: {len(ran)} of {len(chosen)} sampled faults run '
          f'({len(faults)} collapsed), {right} end with the fail or a self-check error reported '
          f'({100 * right / max(len(ran), 1):.1f}%, 95% interval {100 * low:.1f}% to {100 * high:.1f}%)')
    for outcome, count in sorted(counts.items()):
        print(f'  {outcome}: {count}')
    print(f'wrong passes {counts["wrong-pass"]}, safety faults {classes["safety"]}, '
          f'runs that did not end {classes["did-not-end"]}, unknown outcomes {classes["unknown"]}')
    print('sampled faults that did not end with the fail or a self-check error:')
    for index, site, value, size, net in ran:
        outcome, fields, notes = done[index]
        if outcome not in RIGHT:
            print(f'  {args.guard} {net} stuck-at-{value}: {outcome}; {fields}')
            print(f'    {reproduce(args.guard, site, value, True)}')

    if named:
        print('named faults:')
    for fault, net, expected in named:
        index, site, value, size, label = fault
        outcome, fields, notes = done.get(index, ('no-result', '', ''))
        verdict = 'ok' if classify(outcome) in expected else 'UNEXPECTED'
        print(f'  {label} (site {site}, named as {net}) stuck-at-{value}: {outcome}, expected '
              f'{"|".join(expected)}, {verdict}; {fields}')
        if verdict != 'ok':
            print(f'    {reproduce(args.guard, site, value, True)}')

    # An outcome that no class takes is an error of the campaign
    for index, site, value, size, net in planned:
        if index in done and classify(done[index][0]) == 'unknown':
            problems.append(f'{args.guard} {net} stuck-at-{value}: unknown outcome {done[index][0]}')
    return problems


def campaign(args):
    rng = random.Random(args.seed)
    units = list(args.units)
    deadline = time.time() + 60 * args.minutes if args.minutes else 0
    listing, sampled, digests = {}, {}, {}
    problems = []
    everything = {unit: read_faults(args.build, unit) for unit in units + ([args.guard] if args.guard else [])}
    total = sum(len(everything[unit][0]) for unit in units)

    # The same number of faults from each unit, and the overall figure
    # weighted by each unit's collapsed list
    for unit in units:
        faults, digests[unit] = everything[unit]
        listing[unit] = len(faults)
        count = len(faults) if args.sample <= 0 else min(len(faults), math.ceil(args.sample / len(units)))
        sampled[unit] = sorted(rng.sample(faults, count))
        print(f'{unit}: {len(sampled[unit])} of {listing[unit]} collapsed faults sampled', flush=True)
    chosen = []
    if args.guard:
        faults, digest = everything[args.guard]
        count = len(faults) if args.guard_sample <= 0 else min(len(faults), args.guard_sample)
        chosen = sorted(rng.sample(faults, count))
        print(f'{args.guard}: {len(chosen)} of {len(faults)} collapsed faults sampled', flush=True)

    # The units' samples are drawn all the same, so that the guard's sample
    # is the one of the whole campaign
    if args.guard_only:
        recover(args.build, args.guard, True, everything[args.guard][1])
        problems = guard_campaign(args, everything, chosen, deadline, rng)
        for problem in problems:
            print(f'ERROR: {problem}')
        return 1 if problems else 0

    for unit in units:
        recover(args.build, unit, False, digests[unit])
    if args.guard:
        recover(args.build, args.guard, True, everything[args.guard][1])
    results = {}
    if not args.report:
        plan = {unit: (sampled[unit], digests[unit]) for unit in units if not args.only or unit in args.only}
        if plan:
            _, problems = run_faults(args.build, plan, False, args.jobs, deadline, rng, not args.no_screen)
    for unit in units:
        done = read_results(result_path(args.build, unit, False, digests[unit]))
        results[unit] = {fault[0]: done[fault[0]] for fault in sampled[unit] if fault[0] in done}

    # Screened faults that also ran at the top level must have passed there
    for unit in units:
        path = os.path.join(args.build, unit, f'replay-check-{digests[unit]}.txt')
        if not os.path.exists(path):
            continue
        checked = {int(line) for line in open(path) if line.strip()}
        ran = [index for index in checked if index in results[unit]]
        wrong = [index for index in ran if results[unit][index][0] != 'passed']
        print(f'{unit}: {len(ran)} screened faults also run at the top level, {len(wrong)} did not pass there')
        for index in wrong:
            problems.append(f'{unit} fault {index}: the replay saw no change, the top-level run ended as '
                            f'{results[unit][index][0]}')

    low, run = summarize(units, sampled, results, listing)
    print(f'target: at least 90% detected, lower bound of the 95% interval {100 * low:.1f}% over {run} faults: '
          f'{"met" if low >= 0.9 and run >= min(4000, total) else "not met"}')

    # Every detection that ends in the exit is held to the 256-cycle bound to
    # rh_req; a late one counts as undetected
    gaps = [int(detail(fields, 'rh_gap')) for unit in units for outcome, fields, _ in results[unit].values()
            if classify(outcome) in DETECTED and detail(fields, 'ending') == 'exit'
            and detail(fields, 'rh_gap') not in ('?', '-1')]
    late = sum(1 for unit in units for outcome, _, _ in results[unit].values() if outcome == 'late-rh-req')
    unseen = sum(1 for unit in units for outcome, fields, _ in results[unit].values()
                 if classify(outcome) in DETECTED and detail(fields, 'ending') == 'exit'
                 and detail(fields, 'rh_gap') in ('?', '-1'))
    print(f'detections ending in the exit: {len(gaps)} with rh_req at most {max(gaps, default=0)} cycles after, '
          f'{late} later than 256 cycles, {unseen} with no detection cycle seen')

    print('\nundetected faults by net:')
    for unit in units:
        for index, site, value, size, net in sampled[unit]:
            if index in results[unit] and classify(results[unit][index][0]) != 'self-check' \
                    and classify(results[unit][index][0]) != 'mismatch':
                outcome, fields, notes = results[unit][index]
                print(f'  {unit} {net} stuck-at-{value} ({outcome}; {fields})')

    print('\nsafety faults, runs that did not end and unknown outcomes:')
    for unit in units:
        for index, site, value, size, net in sampled[unit]:
            if index in results[unit] and classify(results[unit][index][0]) in ('safety', 'did-not-end', 'unknown'):
                outcome, fields, notes = results[unit][index]
                print(f'  {unit} {net} stuck-at-{value}: {outcome}; {fields}; {notes}')
                print(f'    {reproduce(unit, site, value, False)}')

    if args.guard:
        problems += guard_campaign(args, everything, chosen, deadline, rng)

    for problem in problems:
        print(f'ERROR: {problem}')
    return 1 if problems else 0


# Stands for "no fault" in the known list, with index and site out of range
NO_FAULT = 10 ** 7


def detail(fields, name):
    words = fields.split()
    return words[words.index(name) + 1] if name in words[:-1] else '?'


def read_cases(path):
    """Rows of a fault list: unit, stuck value, expected class (or several,
    joined by |), net (or "site N"), and optionally a comma-separated list of
    no_ack and guard."""
    cases = []
    for line in open(path):
        if line.strip() and not line.startswith('#'):
            fields = line.rstrip('\n').split('\t')
            unit, value, expected, net = fields[:4]
            options = set(fields[4].split(',')) if len(fields) > 4 and fields[4] else set()
            cases.append((unit, int(value), expected.split('|'), net, options))
    return cases


def resolve(faults, net, value):
    """Faults of the list that a row names: "site N", a label ending in * for
    every label with that beginning, or a label, which several faults can
    share."""
    if net.startswith('site '):
        return [fault for fault in faults if fault[1] == int(net[5:]) and fault[2] == value]
    if net.endswith('*'):
        return [fault for fault in faults if fault[4].startswith(net[:-1]) and fault[2] == value]
    return [fault for fault in faults if fault[4] == net and fault[2] == value]


def known(args):
    """Faults of known outcome, one row each (see read_cases). The net "none"
    runs without a fault, and a net that names several faults runs each of
    them. A guard row runs with the partition fault of the guard campaign, and
    a no_pass row also fails when RESULT ends at pass, intermittent or
    complete, whatever its class."""
    failures = 0
    batches = {}
    for unit, value, expected, net, options in read_cases(args.known):
        guard = 'guard' in options
        option = 'no_ack' if 'no_ack' in options else ''
        if options - {'guard', 'no_ack', 'no_pass'}:
            print(f'{unit} {net} stuck-at-{value}: unknown option {",".join(sorted(options))}')
            failures += 1
            continue
        if net == 'none':
            matches = [(NO_FAULT + len(batches.get((unit, guard), [])), -1, 0, 1, 'no fault')]
        else:
            matches = resolve(read_faults(args.build, unit)[0], net, value)
            if not matches:
                print(f'{unit} {net} stuck-at-{value}: no fault in the list matches')
                failures += 1
                continue
        for fault in matches:
            batches.setdefault((unit, guard), []).append(
                (fault + (option,) if option else fault, expected, 'no_pass' in options))

    # Each process runs the fault-free netlist first, then up to a batch of
    # faults
    name = os.path.splitext(os.path.basename(args.known))[0]
    chunks = [(unit, guard, cases[start:start + BATCH]) for (unit, guard), cases in batches.items()
              for start in range(0, len(cases), BATCH)]

    def run(chunk):
        unit, guard, cases = chunk
        tag = f'list-{name}-{"guard-" if guard else ""}{cases[0][0][0]}'
        return run_batch(args.build, unit, [fault for fault, _, _ in cases], guard, tag)

    with ThreadPoolExecutor(args.jobs) as pool:
        answers = list(pool.map(run, chunks))
    for (unit, guard, cases), (outcomes, problem) in zip(chunks, answers):
        if problem:
            print(problem)
            failures += 1
            continue
        for fault, expected, no_pass in cases:
            outcome = outcomes.get(fault[0], ('no-result', '', ''))
            seen = classify(outcome[0])
            wrong = seen not in expected or (no_pass and detail(outcome[1], 'pass_code') != '0')
            failures += wrong
            what = f'{fault[4]} (site {fault[1]}) stuck-at-{fault[2]}' if fault[1] >= 0 else 'no fault'
            if len(fault) > 5:
                what += f', {fault[5]}'
            if guard:
                what += ', partition fault'
            print(f'{unit} {what}: expected {"|".join(expected)}{" and no pass code" if no_pass else ""}, '
                  f'seen {outcome[0]}, ending {detail(outcome[1], "ending")}, cycles {detail(outcome[1], "cycles")} '
                  f'({outcome[1]}) {"MISMATCH" if wrong else "ok"}')
    print('FAIL' if failures else 'PASS')
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--build', required=True)
    parser.add_argument('--units', nargs='*', default=[])
    parser.add_argument('--guard')
    parser.add_argument('--jobs', type=int, default=3)
    parser.add_argument('--sample', type=int, default=4000, help='faults over the units, 0 for all')
    parser.add_argument('--guard-sample', type=int, default=600, help='guard faults, 0 for all')
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--known', help='run the listed faults of known outcome instead')
    parser.add_argument('--named', help='fault list whose guard rows also run in the guard campaign')
    parser.add_argument('--guard-only', action='store_true', help='run and report the guard campaign alone')
    parser.add_argument('--only', nargs='*', help='run only these units, then report on all')
    parser.add_argument('--no-screen', action='store_true', help='run every fault at the top level')
    parser.add_argument('--report', action='store_true', help='report on the results so far, run nothing')
    parser.add_argument('--minutes', type=float, default=0, help='start no batch after this many minutes')
    args = parser.parse_args()
    sys.exit(known(args) if args.known else campaign(args))


if __name__ == '__main__':
    main()
