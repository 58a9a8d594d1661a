#!/usr/bin/env python3
import re
import sys

FIGURES = {
    "timing": {
        "period_ps": float,
        "worst_setup_slack_ps": float,
        "total_negative_slack_ps": float,
        "timed_endpoints": int,
        "failing_endpoints": int,
    },
    "area": {
        "cells": int,
        "cell_area_um2": float,
        "macro_area_um2": float,
        "flops": int,
        "macros": int,
    },
}
PATH_LINE = re.compile(r"^(-?\d+(?:\.\d+)?) (\S+) (\S+)$")
SECTION_LINE = re.compile(r"^\[(\w+)\]$")


def fail(message):
    print(f"synthesis report check failed: {message}", file=sys.stderr)
    sys.exit(1)


def parse(path):
    try:
        with open(path, encoding="utf-8") as summary:
            lines = summary.read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")

    figures = {name: {} for name in FIGURES}
    paths = []
    seen = set()
    section = None
    for number, line in enumerate(lines, 1):
        where = f"{path}:{number}"
        match = SECTION_LINE.match(line)
        if match:
            section = match.group(1)
            if section not in FIGURES and section != "paths":
                fail(f"{where}: unknown section [{section}]")
            if section in seen:
                fail(f"{where}: section [{section}] repeated")
            seen.add(section)
            continue
        if section is None:
            fail(f"{where}: line before the first section: {line!r}")
        if section == "paths":
            match = PATH_LINE.match(line)
            if not match:
                fail(f"{where}: unparsed path line: {line!r}")
            paths.append((float(match.group(1)), match.group(2), match.group(3)))
            continue
        words = line.split()
        if len(words) != 2 or words[0] not in FIGURES[section]:
            fail(f"{where}: unparsed line: {line!r}")
        if words[0] in figures[section]:
            fail(f"{where}: {words[0]} repeated")
        try:
            figures[section][words[0]] = FIGURES[section][words[0]](words[1])
        except ValueError:
            fail(f"{where}: {words[0]} is not a number: {words[1]!r}")

    for section, names in FIGURES.items():
        if section not in seen:
            fail(f"{path}: section [{section}] is missing")
        for name in names:
            if name not in figures[section]:
                fail(f"{path}: {name} is missing from [{section}]")
    if "paths" not in seen or not paths:
        fail(f"{path}: section [paths] is missing or empty")
    return figures, paths


def main():
    if len(sys.argv) != 2:
        fail("usage: check_synth.py SUMMARY")
    figures, paths = parse(sys.argv[1])
    timing = figures["timing"]
    area = figures["area"]

    if timing["timed_endpoints"] == 0:
        fail("no endpoint was timed")
    print(f"clock period          {timing['period_ps']:.1f} ps")
    print(f"worst setup slack     {timing['worst_setup_slack_ps']:.1f} ps")
    print(f"total negative slack  {timing['total_negative_slack_ps']:.1f} ps")
    print(f"failing endpoints     {timing['failing_endpoints']} of {timing['timed_endpoints']}")
    print(f"cell area             {area['cell_area_um2']:.1f} um2 "
          f"({area['macro_area_um2']:.1f} um2 in macros)")
    print(f"cells                 {area['cells']}")
    print(f"flops                 {area['flops']}")
    print(f"macros                {area['macros']}")
    print("worst paths (slack ps, start, end):")
    for slack, start, end in paths[:10]:
        print(f"  {slack:9.1f}  {start}  {end}")

    if timing["worst_setup_slack_ps"] < 0:
        fail("the clock is missed at the slow corner")


if __name__ == "__main__":
    main()
