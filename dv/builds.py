# -----------------------------------------------------------------------------
# builds.py : reader of the build table
# -----------------------------------------------------------------------------

from pathlib import Path

TABLE = Path(__file__).resolve().parent.parent / "builds.txt"


class BuildTableError(ValueError):
    pass


def read_table(path=TABLE):
    """Returns the parameter names, each build's parameters by name, and the
    names of the shipped builds, all in table order."""
    rows = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.strip()
        if text and not text.startswith("#"):
            rows.append((number, text.split()))
    if not rows:
        raise BuildTableError(f"{path.name} holds no rows")
    _, header = rows[0]
    if header[0] != "build" or header[-1] != "shipped" or len(header) < 3:
        raise BuildTableError(f"{path.name}: header must be 'build NAMES... shipped'")
    names = tuple(header[1:-1])

    builds, shipped = {}, []
    for number, row in rows[1:]:
        if len(row) != len(header):
            raise BuildTableError(f"{path.name}:{number}: {len(row)} columns, "
                                  f"header has {len(header)}")
        name, values, flag = row[0], row[1:-1], row[-1]
        if name in builds:
            raise BuildTableError(f"{path.name}:{number}: build {name} defined twice")
        if flag not in ("yes", "no"):
            raise BuildTableError(f"{path.name}:{number}: shipped must be yes or no")
        try:
            builds[name] = dict(zip(names, (int(v) for v in values)))
        except ValueError as error:
            raise BuildTableError(f"{path.name}:{number}: {error}") from None
        if flag == "yes":
            shipped.append(name)
    return names, builds, shipped


PARAMETER_NAMES, BUILDS, SHIPPED = read_table()
