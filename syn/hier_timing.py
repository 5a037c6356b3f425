"""Slow-corner timing of a hierarchical kn_top netlist in OpenSTA, unit by unit."""

import argparse
import gzip
import json
import os
import re
import subprocess
import sys
import time

INSTANCE = re.compile(r'^  (\\\S+|[A-Za-z_][\w$]*) +(\\\S+|[A-Za-z_][\w$]*) *\($')
MODULE = re.compile(r'^module (\\\S+|[A-Za-z_][\w$]*) *\(')
SLICE = re.compile(r'^g_slice\[(\d+)\]')


def plain(name):
    return name[1:] if name.startswith('\\') else name


def unit_of(module):
    return module.split('$', 1)[0]


def read_areas(libs):
    """Area of every Liberty cell, and whether it is a memory macro."""
    areas = {}
    macros = set()
    for lib in libs:
        opener = gzip.open if lib.endswith('.gz') else open
        with opener(lib, 'rt') as handle:
            cell = None
            for line in handle:
                found = re.match(r'\s*cell\s*\(\s*"?([^")\s]+)"?\s*\)', line)
                if found:
                    cell = found.group(1)
                    continue
                found = re.match(r'\s*area\s*:\s*([0-9.eE+-]+)', line)
                if found and cell and cell not in areas:
                    areas[cell] = float(found.group(1))
                if cell and re.match(r'\s*memory\s*\(', line):
                    macros.add(cell)
    return areas, macros


def read_netlist(path):
    """Modules of the netlist: leaf cells (type, name) and child instances."""
    modules = {}
    current = None
    with open(path) as handle:
        for line in handle:
            if current is None:
                found = MODULE.match(line)
                if found:
                    current = modules.setdefault(plain(found.group(1)), [])
                continue
            if line.startswith('endmodule'):
                current = None
                continue
            found = INSTANCE.match(line)
            if found:
                current.append((plain(found.group(1)), plain(found.group(2))))
    return modules


class Sizes:
    """Cells, macros and area of a module with everything below it."""

    def __init__(self, modules, areas, macros):
        self.modules = modules
        self.areas = areas
        self.macros = macros
        self.memo = {}

    def leaf(self, cell_type):
        if cell_type not in self.areas:
            raise SystemExit(f'error: cell {cell_type} is neither a module nor a library cell')
        return (1, int(cell_type in self.macros), self.areas[cell_type])

    def total(self, module):
        if module not in self.memo:
            cells, macros, area = 0, 0, 0.0
            for cell_type, _ in self.modules[module]:
                size = self.total(cell_type) if cell_type in self.modules else self.leaf(cell_type)
                cells, macros, area = cells + size[0], macros + size[1], area + size[2]
            self.memo[module] = (cells, macros, area)
        return self.memo[module]

    def under(self, module, prefix):
        """Size of the instances of module whose path starts with prefix."""
        cells, macros, area = 0, 0, 0.0
        for cell_type, name in self.modules[module]:
            name = name.replace('/', '.')
            if name == prefix or name.startswith(prefix + '.'):
                size = self.total(cell_type) if cell_type in self.modules else self.leaf(cell_type)
            elif prefix.startswith(name + '.') and cell_type in self.modules:
                size = self.under(cell_type, prefix[len(name) + 1:])
            else:
                continue
            cells, macros, area = cells + size[0], macros + size[1], area + size[2]
        return (cells, macros, area)


def instance_counts(modules, top):
    counts = {}

    def walk(module, times):
        for cell_type, _ in modules[module]:
            if cell_type in modules:
                counts[cell_type] = counts.get(cell_type, 0) + times
                walk(cell_type, times)

    walk(top, 1)
    return counts


def run_sta(args, env, log):
    """One OpenSTA run; returns the exit status, seconds and peak memory in MB."""
    start = time.time()
    with open(log, 'w') as handle:
        process = subprocess.Popen(
            ['nice', '-n', '10', args.sta, '-no_init', '-no_splash', '-threads', str(args.threads),
             '-exit', args.script], stdout=handle, stderr=subprocess.STDOUT,
            env={**os.environ, **env, 'TMPDIR': '/tmp'})
        _, status, usage = os.wait4(process.pid, 0)
    return os.waitstatus_to_exitcode(status), time.time() - start, usage.ru_maxrss / 1024


def digest(path):
    """Size and modification time of a file, which change when it is rewritten."""
    info = os.stat(path)
    return [path, info.st_size, info.st_mtime_ns]


def read_report(path, needed):
    lines = open(path).read().splitlines() if os.path.exists(path) else []
    keys = {line.split(' ')[0] for line in lines}
    missing = [key for key in needed if key not in keys]
    return lines, missing


def field(lines, key):
    for line in lines:
        if line.startswith(key + ' '):
            return line[len(key) + 1:]
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--top', default='kn_top')
    parser.add_argument('--out', required=True)
    parser.add_argument('--report', required=True)
    parser.add_argument('--sdc', required=True)
    parser.add_argument('--libs', required=True)
    parser.add_argument('--units', required=True,
                        help='unit and instance path pairs, the path of its first instance in kn_top')
    parser.add_argument('--paths', default='',
                        help='named paths as name and comma-separated pins below slice 0')
    parser.add_argument('--sta', default='sta')
    parser.add_argument('--threads', type=int, default=2)
    parser.add_argument('--script', default=os.path.join(os.path.dirname(__file__), 'hier_timing.tcl'))
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    libs = args.libs.split()
    failed = []

    modules = read_netlist(args.netlist)
    if args.top not in modules:
        raise SystemExit(f'error: no module {args.top} in {args.netlist}')
    areas, macros = read_areas(libs)
    sizes = Sizes(modules, areas, macros)
    counts = instance_counts(modules, args.top)
    units = args.units.split()
    units = list(zip(units[0::2], units[1::2]))

    # Slice units outside slice 0, or in every slice, are abstracted at the top
    slice_units = {}
    for cell_type, name in modules[args.top]:
        found = SLICE.match(name)
        if found and cell_type in modules:
            slice_units[name] = (found.group(1), cell_type)
    if not slice_units:
        raise SystemExit(f'error: {args.top} holds no slice instance')
    kept_slice = any(name == 'g_slice[0].u_slice' for _, name in modules[args.top])
    flat_prefix = 'g_slice[0].u_slice' + ('/' if kept_slice else '.')
    # kn_dist is a black box in the slice 0 run only where it is one module,
    # because the glue that synthesis flattens into kn_top has no name to go by
    dist = {name: 'kn_dist_black_box' for cell_type, name in modules[args.top]
            if unit_of(cell_type) == 'kn_dist'}
    abstract = {name: cell_type for name, (index, cell_type) in slice_units.items()}

    # One run per unit module, with a model where the top needs one
    runs = {}
    for unit, _ in units:
        for module in modules:
            if unit_of(module) == unit and counts.get(module):
                runs[module] = unit
    for module in set(abstract.values()):
        runs.setdefault(module, unit_of(module))
    model_names = {}
    for module in sorted(set(abstract.values())):
        name = unit_of(module) + '_model'
        while name in model_names.values():
            name += '_'
        model_names[module] = name

    lines_out = []
    results = {}
    for module, unit in sorted(runs.items(), key=lambda item: -sizes.total(item[0])[0]):
        tag = re.sub(r'[^\w]+', '_', module).strip('_')
        env = {'KN_HIER_STEP': 'unit', 'KN_NETLIST': args.netlist, 'KN_MODULE': module,
               'KN_UNIT': unit, 'KN_SDC': args.sdc, 'KN_LIB_FILES': args.libs,
               'KN_REPORT': os.path.join(args.out, tag + '.rpt')}
        needed = ['cells', 'wns', 'path', 'internal']
        if module in model_names:
            env['KN_MODEL'] = os.path.join(args.out, model_names[module] + '.lib')
            env['KN_MODEL_CELL'] = model_names[module]
            needed.append('model')
        # A unit run is kept when its inputs are unchanged, so a failed kn_top
        # run can be repeated without the models
        stamp_file = os.path.join(args.out, tag + '.stamp')
        stamp = json.dumps([env, [digest(name) for name in (args.netlist, args.sdc, args.script)]])
        lines, missing = read_report(env['KN_REPORT'], needed)
        if (not missing and os.path.exists(stamp_file) and open(stamp_file).read() == stamp
                and ('KN_MODEL' not in env or os.path.exists(env['KN_MODEL']))):
            status, seconds, memory, kept = 0, 0, 0, True
        else:
            kept = False
            if os.path.exists(stamp_file):
                os.remove(stamp_file)
            status, seconds, memory = run_sta(args, env, os.path.join(args.out, tag + '.log'))
            lines, missing = read_report(env['KN_REPORT'], needed)
            if status == 0 and not missing:
                with open(stamp_file, 'w') as handle:
                    handle.write(stamp)
        size = sizes.total(module)
        counted = field(lines, 'cells')
        if status != 0 or missing:
            failed.append(f'{module}: exit {status}, missing {" ".join(missing) or "nothing"}')
        elif int(counted.split()[0]) != size[0]:
            failed.append(f'{module}: OpenSTA counts {counted}, the netlist {size[0]} cells')
        results[module] = lines
        lines_out.append(f'run {unit} {seconds:.0f} s {memory:.0f} MB'
                         + (', kept from an earlier run' if kept else ''))
        print(lines_out[-1], flush=True)

    # kn_top twice: slice 0 in gates with the other slices as models and
    # kn_dist as a black box, then kn_dist in gates with every slice as models.
    # kn_csr is in gates in both.
    regions = []
    for unit, path in units:
        regions += [unit, path.replace('/', '.')]
    top_runs = [('slice0', {name: model_names[cell_type] for name, (index, cell_type)
                           in slice_units.items() if index != '0'}
                 | dist, flat_prefix),
                ('dist', {name: model_names[cell_type] for name, (index, cell_type)
                          in slice_units.items()}, '')]
    top_lines = {}
    for run, swap, prefix in top_runs:
        netlist = os.path.join(args.out, f'{args.top}_{run}.v')
        with open(args.netlist) as source, open(netlist, 'w') as target:
            in_top = False
            for line in source:
                found = MODULE.match(line)
                if found:
                    in_top = plain(found.group(1)) == args.top
                elif in_top:
                    found = INSTANCE.match(line)
                    if found and plain(found.group(2)) in swap:
                        line = f'  {swap[plain(found.group(2))]} {found.group(2)} (\n'
                target.write(line)
        env = {'KN_HIER_STEP': 'top', 'KN_NETLIST': netlist, 'KN_MODULE': args.top,
               'KN_UNIT': args.top, 'KN_SDC': args.sdc, 'KN_LIB_FILES': args.libs,
               'KN_MODEL_LIBS': ' '.join(os.path.join(args.out, name + '.lib')
                                         for name in model_names.values()),
               'KN_FLAT_PREFIX': prefix, 'KN_NAMED_PATHS': args.paths if prefix else '',
               'KN_REGIONS': ' '.join(regions),
               'KN_REPORT': os.path.join(args.out, f'{args.top}_{run}.rpt')}
        needed = ['cells', 'wns', 'path', 'region']
        needed += ['inside', 'named'] if prefix else []
        if failed:
            top_lines[run] = []
            failed.append(f'{args.top} {run}: not run, because an earlier run failed')
            continue
        status, seconds, memory = run_sta(args, env, os.path.join(args.out, f'{args.top}_{run}.log'))
        top_lines[run], missing = read_report(env['KN_REPORT'], needed)
        if status != 0 or missing:
            failed.append(f'{args.top} {run}: exit {status}, missing {" ".join(missing) or "nothing"}')
        lines_out.append(f'run {args.top} {run} {seconds:.0f} s {memory:.0f} MB')
        print(lines_out[-1], flush=True)

    # Summary
    def slack(text):
        found = re.match(r'(above )?(-?[0-9.]+) ps', text or '')
        return float(found.group(2)) if found else None

    def worst(texts):
        known = [text for text in texts if slack(text) is not None]
        return min(known, key=slack) if known else 'none'

    report = []
    total = sizes.total(args.top)
    report.append(f'netlist {args.netlist}')
    top_wns = worst(field(lines, 'wns') for lines in top_lines.values())
    top_limited = worst(field(lines, 'limited wns') for lines in top_lines.values())
    report.append(f'top {args.top} cells {total[0]} ({total[1]} macros) area {total[2]:.1f} um2, '
                  f'wns {top_wns}, limited {top_limited}')
    for module, unit in sorted(runs.items(), key=lambda item: item[1]):
        cells, macro_count, area = sizes.total(module)
        times = counts[module]
        report.append(
            f'unit {unit} module {module} instances {times} cells {cells} ({macro_count} macros) '
            f'area {area:.1f} um2, all instances {cells * times} cells area {area * times:.1f} um2, '
            f'wns alone {field(results[module], "wns") or "none"}, '
            f'limited {field(results[module], "limited wns") or "none"}')
    for unit, path in units:
        regions = [line.split(' wns ', 1)[1].split(', limited ') for lines in top_lines.values()
                   for line in lines if line.startswith(f'region {unit} ')]
        cells, macro_count, area = sizes.under(args.top, path.replace('/', '.'))
        report.append(
            f'instance {unit} {path} cells {cells} ({macro_count} macros) area {area:.1f} um2, '
            f'wns in {args.top} {worst(region[0] for region in regions)}, '
            f'limited {worst(region[-1] for region in regions)}')
    for module in sorted(runs, key=lambda item: runs[item]):
        for line in results.get(module, []):
            if line.startswith(('path ', 'internal ', 'overloaded ')):
                report.append(f'{runs[module]} {line}')
    for run, lines in top_lines.items():
        for line in lines:
            if line.startswith(('wns ', 'limited ', 'overloaded ', 'path ', 'inside ', 'outside ',
                                'named ', 'region ')):
                report.append(f'{args.top} {run} {line}')
    report += lines_out
    report += [f'failed {line}' for line in failed]
    report.append('hier timing FAIL' if failed else 'hier timing done')
    with open(args.report, 'w') as handle:
        handle.write('\n'.join(report) + '\n')
    print('\n'.join(report))
    sys.exit(1 if failed else 0)


if __name__ == '__main__':
    main()
