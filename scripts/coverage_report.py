#!/usr/bin/env python3
import re
import sys
from collections import defaultdict
from pathlib import Path

LIMIT = 90.0
EXCLUSIONS = 'dv/coverage_exclusions.txt'
KNOWN = 'dv/known_failures.txt'
DECISIONS = {'if', 'else', 'elsif', 'case'}
DATA_HEADER = '# SystemC::Coverage-3'


def known_issues():
    path = Path(KNOWN)
    if not path.exists():
        return set()
    return {line.split('#')[0].strip() for line in path.read_text().splitlines()} - {''}


def waived_units(known, units):
    # Only the cover points of a unit can be listed, as coverage/<unit>:points
    waived = set()
    for key in sorted(key for key in known if key.startswith('coverage/')):
        unit, _, figure = key[len('coverage/'):].partition(':')
        if unit not in units or figure != 'points':
            sys.exit(f'{KNOWN}: {key} is not coverage/<unit>:points for a unit of rtl/')
        waived.add(unit)
    return waived


def runs(bench):
    # Each run of runs.txt leaves <variant>.<run>.dat beside its log
    for line in (Path(bench) / 'runs.txt').read_text().splitlines():
        fields = line.split()
        if fields and not fields[0].startswith('#'):
            yield fields[0], fields[1]


def exclusions():
    rules = []
    for number, line in enumerate(Path(EXCLUSIONS).read_text().splitlines(), 1):
        if not line.strip() or line.startswith('#'):
            continue
        place, _, reason = line.partition('\t')
        if not reason.strip():
            sys.exit(f'{EXCLUSIONS}:{number}: exclusion without a reason')
        file, _, lines = place.partition(':')
        first, _, last = lines.partition('-')
        rules.append((file, int(first) if first else 0, int(last or first) if first else 1 << 30))
    return rules


def span(text, line):
    # S names the source lines of a point, as 12, 12-14 or a list of both
    lines = set()
    for part in (text or str(line)).split(','):
        first, _, last = part.partition('-')
        if first.isdigit():
            lines.update(range(int(first), int(last or first) + 1))
    return lines or {line}


def points(paths):
    hits = defaultdict(int)
    for path in paths:
        with open(path, encoding='latin-1') as data:
            for number, line in enumerate(data, 1):
                line = line.rstrip('\n')
                if number == 1 and line == DATA_HEADER:
                    continue
                match = re.match(r"C '(.*)' (\d+)$", line)
                if not match:
                    sys.exit(f'{path}:{number}: line not parsed')
                fields = dict(re.findall('\x01([^\x02]*)\x02([^\x01]*)', match.group(1)))
                if not fields.get('f', '').startswith('rtl/'):
                    continue
                key = (fields['f'], int(fields['l']), fields.get('n', ''), fields.get('t', ''),
                       fields.get('o', ''), fields.get('S', ''), fields.get('h', ''))
                hits[key] += int(match.group(2))
    return hits


def share(hit, total):
    # A unit without points of a kind has nothing to miss
    return 100.0 * hit / total if total else 100.0


def main():
    if len(sys.argv) != 3:
        sys.exit('usage: coverage_report.py BENCH_DIR DATA_DIR')
    bench, out = sys.argv[1], Path(sys.argv[2])
    name = Path(bench).name
    known = known_issues()
    units = {file.parent.name for file in Path('rtl').glob('*/*.sv')}
    waived = waived_units(known, units)
    failed = False

    # Every run gives its data unless it is listed as failing, which may stop it before it writes any
    paths = []
    missing = []
    for variant, run in runs(bench):
        path = out / f'{variant}.{run}.dat'
        if path.exists():
            paths.append(path)
        elif f'{name}/{run}' in known:
            print(f'coverage: no data from {run}, listed as failing')
        else:
            missing.append(run)
    if missing:
        print(f'coverage: no data from {len(missing)} runs: {" ".join(missing)}')
        failed = True
    hits = points(paths)
    if not hits:
        print(f'coverage: no RTL points in the data of {out}')
        sys.exit(1)

    rules = exclusions()
    lines = defaultdict(lambda: defaultdict(bool))
    branches = defaultdict(lambda: [0, 0])
    covers = defaultdict(lambda: [0, 0])
    missed_covers = []
    for (file, line, _, kind, outcome, source, where), count in hits.items():
        if any(file == rule[0] and rule[1] <= line <= rule[2] for rule in rules):
            continue
        unit = file.split('/')[1]
        if kind == 'user':
            covers[unit][0] += 1
            covers[unit][1] += count > 0
            if count == 0:
                missed_covers.append(f'{where} {file}:{line}')
            continue
        for number in span(source, line):
            lines[unit][(file, number)] |= count > 0
        if kind == 'branch' or outcome in DECISIONS:
            branches[unit][0] += 1
            branches[unit][1] += count > 0

    print(f"{'unit':10} {'lines':>21} {'branches':>21} {'cover points':>13}")
    for unit in sorted(units - set(lines)):
        print(f'{unit:10} no points in the data')
        failed = True
    for unit in sorted(lines):
        line_hit, line_total = sum(lines[unit].values()), len(lines[unit])
        branch_total, branch_hit = branches[unit]
        cover_total, cover_hit = covers[unit]
        notes = [f'{kind} under {LIMIT:.0f}%' for kind, hit, total in
                 (('lines', line_hit, line_total), ('branches', branch_hit, branch_total))
                 if share(hit, total) < LIMIT]
        if cover_hit < cover_total:
            notes.append('cover points missed, listed' if unit in waived else 'cover points missed')
        elif unit in waived:
            notes.append(f'coverage/{unit}:points listed, but every cover point hit')
        failed |= any(not note.endswith('listed') for note in notes)
        print(f'{unit:10} {line_hit:7}/{line_total:<6} {share(line_hit, line_total):5.1f}% '
              f'{branch_hit:7}/{branch_total:<6} {share(branch_hit, branch_total):5.1f}% '
              f'{cover_hit:6}/{cover_total:<6}{"  " + ", ".join(notes) if notes else ""}')
    for point in sorted(missed_covers):
        print(f'cover point never hit: {point}')
    line_total = sum(len(unit) for unit in lines.values())
    line_hit = sum(sum(unit.values()) for unit in lines.values())
    branch_total = sum(total for total, _ in branches.values())
    branch_hit = sum(hit for _, hit in branches.values())
    cover_total = sum(total for total, _ in covers.values())
    cover_hit = sum(hit for _, hit in covers.values())
    print(f'coverage of rtl/ over {len(paths)} runs of {name}: lines {share(line_hit, line_total):.1f}%, '
          f'branches {share(branch_hit, branch_total):.1f}%, cover points {cover_hit} of {cover_total}')
    for kind, hit, total in (('lines', line_hit, line_total), ('branches', branch_hit, branch_total)):
        if share(hit, total) < LIMIT:
            print(f'coverage: {kind} of rtl/ under {LIMIT:.0f}%')
            failed = True
    sys.exit(1 if failed else 0)


if __name__ == '__main__':
    main()
