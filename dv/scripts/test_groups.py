#!/usr/bin/env python3
# ============================================================================
# test_groups.py : move the test sequences into compile groups at -O0
# ============================================================================
# Usage: test_groups.py MDIR PREFIX SCOPE GROUPS. Run between Verilator's
# pass and make. A generated file that holds only the initial processes of
# module SCOPE, which for scd_tb are the test sequences, is taken out of the
# fast groups and compiled as a slow class (OPT_SLOW, -O0). Each test runs
# once per simulation and spends its time waiting on clocks, so its code
# gains little from -O1, while its coroutines are half of the C++.
import os
import re
import sys

mdir, prefix, scope, groups = sys.argv[1], sys.argv[2], sys.argv[3], int(sys.argv[4])
classes_mk = os.path.join(mdir, prefix + '_classes.mk')
definition = re.compile(r'^\S.*\)\s*\{$')
initial = re.compile(r'___eval_initial__TOP__%s__Vtiming__\d+' % re.escape(scope))
include = re.compile(r'^#include "([^"]+)"$')


def initial_only(name):
    count = 0
    with open(os.path.join(mdir, name)) as source:
        for line in source:
            if definition.match(line):
                if not initial.search(line):
                    return False
                count += 1
    return count > 0


# Fast class list of the generated makefile
text = open(classes_mk).read()
match = re.search(r'^VM_CLASSES_FAST \+= \\\n((?:  \S+ \\\n)*)', text, re.M)
if not match:
    sys.exit('test_groups.py: no VM_CLASSES_FAST list in %s' % classes_mk)
fast = match.group(1).split()
fast = [name for name in fast if name != '\\']

# Split every group file into its test and other members
kept = []
tests = []
for name in fast:
    path = os.path.join(mdir, name + '.cpp')
    if not re.search(r'_vm_classes_\d+$', name):
        if initial_only(name + '.cpp'):
            tests.append((os.path.getsize(path), name + '.cpp'))
        else:
            kept.append(name)
        continue
    members = [include.match(line).group(1) for line in open(path) if include.match(line.rstrip())]
    others = []
    for member in members:
        if initial_only(member):
            tests.append((os.path.getsize(os.path.join(mdir, member)), member))
        else:
            others.append(member)
    if others:
        with open(path, 'w') as group:
            group.write('// Verilated -*- C++ -*-\n')
            group.write(''.join('#include "%s"\n' % member for member in others))
        kept.append(name)

if not tests:
    sys.exit('test_groups.py: no initial process of %s found in %s' % (scope, mdir))

# Test groups of about equal size, largest file first
bins = [[0, []] for _ in range(min(groups, len(tests)))]
for size, member in sorted(tests, reverse=True):
    target = min(bins, key=lambda item: item[0])
    target[0] += size
    target[1].append(member)
test_names = []
for index, (_, members) in enumerate(bins):
    name = '%s_vm_tests_%d__Slow' % (prefix, index)
    with open(os.path.join(mdir, name + '.cpp'), 'w') as group:
        group.write('// Verilated -*- C++ -*-\n')
        group.write(''.join('#include "%s"\n' % member for member in sorted(members)))
    test_names.append(name)

# Makefile lists
fast_list = 'VM_CLASSES_FAST += \\\n' + ''.join('  %s \\\n' % name for name in kept)
text = text[:match.start()] + fast_list + text[match.end():]
slow = re.search(r'^VM_CLASSES_SLOW \+= \\\n', text, re.M)
if not slow:
    sys.exit('test_groups.py: no VM_CLASSES_SLOW list in %s' % classes_mk)
text = text[:slow.end()] + ''.join('  %s \\\n' % name for name in test_names) + text[slow.end():]
open(classes_mk, 'w').write(text)
print('test_groups.py: %d files of %d bytes in %d slow groups, %d fast groups kept' % (
    len(tests), sum(size for size, _ in tests), len(test_names), len(kept)))
