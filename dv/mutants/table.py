# ============================================================================
# table.py : mutation table reading and writing
# ============================================================================

import os

COLUMNS = [
    "id",
    "file",
    "line",
    "unit",
    "kind",
    "operator",
    "target",
    "result",
    "equivalent",
    "waiver",
    "old",
    "new",
]

HEADER = [
    "Mutation table. Every row is a deliberate test bug: a one-line fault that",
    "the mutation runner applies to a copy of the repository tree, never to the",
    "design itself. Rows are only added by draws. A row is removed only when it",
    "does not build or its line is gone.",
]


def escape(text):
    return text.replace("\\", "\\\\").replace("\t", "\\t")


def unescape(text):
    out = []
    chars = iter(text)
    for char in chars:
        if char == "\\":
            nxt = next(chars, "")
            out.append("\t" if nxt == "t" else nxt)
        else:
            out.append(char)
    return "".join(out)


def read(path):
    """Return the comment lines after the fixed header, and the rows."""
    notes = []
    rows = []
    if not os.path.exists(path):
        return notes, rows
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    columns = None
    for text in lines:
        if text.startswith("#"):
            note = text[1:].strip()
            if note not in HEADER and note:
                notes.append(note)
            continue
        if not text.strip():
            continue
        fields = text.split("\t")
        if columns is None:
            columns = fields
            if columns != COLUMNS:
                raise SystemExit(f"{path}: unexpected columns {columns}")
            continue
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append({name: unescape(value) for name, value in zip(COLUMNS, fields)})
    return notes, rows


def write(path, notes, rows):
    os.makedirs(os.path.dirname(os.path.abspath(path)), exist_ok=True)
    with open(path, "w", encoding="utf-8") as handle:
        for text in HEADER + notes:
            handle.write(f"# {text}\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(escape(str(row.get(name, ""))) for name in COLUMNS) + "\n")
