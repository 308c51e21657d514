#!/usr/bin/env python3
import re
import sys

path, names = sys.argv[1], sys.argv[2:]
text = open(path).read()
header, body = text.split('$enddefinitions $end', 1)
ids = {}
scope = []
for token in re.finditer(r'\$scope \S+ (\S+)|\$upscope|\$var \S+ \d+ (\S+) (\S+)', header):
    if token.group(1) is not None:
        scope.append(token.group(1))
    elif token.group(0) == '$upscope':
        scope.pop()
    else:
        path = '.'.join(scope[1:] + [token.group(3)])
        if path in names:
            ids.setdefault(path, token.group(2))
values, rows, time = {}, [], None
for line in body.split('\n'):
    line = line.strip()
    if not line:
        continue
    if line.startswith('#'):
        if time is not None:
            rows.append((time, dict(values)))
        time = int(line[1:])
    elif line[0] == 'b':
        value, ident = line.split()
        values[ident] = value[1:]
    elif line[0] in '01xz':
        values[line[1:]] = line[0]
rows.append((time, dict(values)))
print('step ' + ' '.join(names))
for step, (time, row) in enumerate(rows):
    print(step, ' '.join(row.get(ids.get(name, '?'), '?').rjust(len(name)) for name in names))
