import re

SECTION_LINE = re.compile(r"^\[(\w+)\]$")


def read_summary(path, figures, path_line, fail):
    """Figures of every section, typed as FIGURES gives them, and the groups of every path line."""
    try:
        with open(path, encoding="utf-8") as summary:
            lines = summary.read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")

    values = {name: {} for name in figures}
    paths = []
    seen = set()
    section = None
    for number, line in enumerate(lines, 1):
        where = f"{path}:{number}"
        match = SECTION_LINE.match(line)
        if match:
            section = match.group(1)
            if section not in figures and section != "paths":
                fail(f"{where}: unknown section [{section}]")
            if section in seen:
                fail(f"{where}: section [{section}] repeated")
            seen.add(section)
            continue
        if section is None:
            fail(f"{where}: line before the first section: {line!r}")
        if section == "paths":
            match = path_line.match(line)
            if not match:
                fail(f"{where}: unparsed path line: {line!r}")
            paths.append(match.groups())
            continue
        words = line.split()
        if len(words) != 2 or words[0] not in figures[section]:
            fail(f"{where}: unparsed line: {line!r}")
        if words[0] in values[section]:
            fail(f"{where}: {words[0]} repeated")
        try:
            values[section][words[0]] = figures[section][words[0]](words[1])
        except ValueError:
            fail(f"{where}: {words[0]} is not a number: {words[1]!r}")

    for section, names in figures.items():
        if section not in seen:
            fail(f"{path}: section [{section}] is missing")
        for name in names:
            if name not in values[section]:
                fail(f"{path}: {name} is missing from [{section}]")
    if "paths" not in seen:
        fail(f"{path}: section [paths] is missing")
    return values, paths
