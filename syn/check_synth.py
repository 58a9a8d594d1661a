#!/usr/bin/env python3
import re
import sys

from summary import read_summary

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


def fail(message):
    print(f"synthesis report check failed: {message}", file=sys.stderr)
    sys.exit(1)


def parse(path):
    figures, groups = read_summary(path, FIGURES, PATH_LINE, fail)
    paths = [(float(slack), start, end) for slack, start, end in groups]
    if not paths:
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
