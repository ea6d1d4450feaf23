#!/usr/bin/env python3
# ============================================================================
# check_regs.py : register header against the interface document
# ============================================================================

import re
import sys

# ============================================================================
# Document names to header names
# ============================================================================
# Fields are keyed by register and by their label in the register map, with
# parenthesized remarks removed.
FIELDS = {
    ("BUILD", "max_width"): "FDB_BUILD_MAX_WIDTH",
    ("BUILD", "band"): "FDB_BUILD_BAND",
    ("BUILD", "depth_bits"): "FDB_BUILD_DEPTH",
    ("BUILD_MESH", "mesh_rows"): "FDB_BUILD_MESH_ROWS",
    ("BUILD_STRIP", "strip_min"): "FDB_BUILD_STRIP_MIN",
    ("BUILD_STRIP", "strip_pix_min"): "FDB_BUILD_STRIP_PIX_MIN",
    ("CTRL", "push"): "FDB_CTRL_PUSH",
    ("CTRL", "clr_cnt"): "FDB_CTRL_CLR_CNT",
    ("CTRL", "done_pop"): "FDB_CTRL_DONE_POP",
    ("STATUS", "queue level"): "FDB_STATUS_LEVEL",
    ("STATUS", "queue full"): "FDB_STATUS_FULL",
    ("STATUS", "idle"): "FDB_STATUS_IDLE",
    ("STATUS", "bank 0 valid"): "FDB_STATUS_BANK0_VALID",
    ("STATUS", "bank 1 valid"): "FDB_STATUS_BANK1_VALID",
    ("STATUS", "completion entry available"): "FDB_STATUS_DONE_PENDING",
    ("IRQ_STATUS", "frame_done"): "FDB_IRQ_FRAME_DONE",
    ("IRQ_STATUS", "queue_space"): "FDB_IRQ_QUEUE_SPACE",
    ("IRQ_STATUS", "error"): "FDB_IRQ_ERROR",
    ("IRQ_STATUS", "pose"): "FDB_IRQ_POSE",
    ("IRQ_STATUS", "hist_band"): "FDB_IRQ_HIST_BAND",
    ("IRQ_ENABLE", "same bits as irq_status"): "FDB_IRQ_ALL",
    ("ERR_FLAGS", "rd_err"): "FDB_ERR_RD",
    ("ERR_FLAGS", "wr_err"): "FDB_ERR_WR",
    ("ERR_FLAGS", "push_full"): "FDB_ERR_PUSH_FULL",
    ("ERR_FLAGS", "push_bad"): "FDB_ERR_PUSH_BAD",
    ("ERR_FLAGS", "isp_short"): "FDB_ERR_ISP_SHORT",
    ("ERR_FLAGS", "pose"): "FDB_ERR_POSE",
    ("ERR_FLAGS", "band_drop"): "FDB_ERR_BAND_DROP",
    ("ERR_FLAGS", "win_drop"): "FDB_ERR_WIN_DROP",
    ("ERR_FLAGS", "mesh"): "FDB_ERR_MESH",
    ("ERR_FLAGS", "hist_band"): "FDB_ERR_HIST_BAND",
    ("ERR_FLAGS", "hist_drop"): "FDB_ERR_HIST_DROP",
    ("ERR_FLAGS", "hist_rd_err"): "FDB_ERR_HIST_RD",
    ("MESH_STATUS", "pace eye 0"): "FDB_MESH_STATUS_PACE0",
    ("MESH_STATUS", "pace eye 1"): "FDB_MESH_STATUS_PACE1",
    ("JOB_SEQ", "sequence number of the next accepted push"): "FDB_JOB_SEQ",
    ("DONE_INFO", "job sequence number"): "FDB_DONE_SEQ",
    ("DONE_INFO", "read error"): "FDB_DONE_RD_ERR",
    ("DONE_INFO", "write error"): "FDB_DONE_WR_ERR",
    ("DONE_INFO", "isp short frame"): "FDB_DONE_ISP_SHORT",
    ("DONE_INFO", "pose beyond band"): "FDB_DONE_POSE",
    ("DONE_INFO", "band drops"): "FDB_DONE_BAND_DROP",
    ("DONE_INFO", "window drops"): "FDB_DONE_WIN_DROP",
    ("DONE_INFO", "mesh flag"): "FDB_DONE_MESH",
    ("DONE_INFO", "mesh pace"): "FDB_DONE_MESH_PACE",
    ("DONE_INFO", "history band"): "FDB_DONE_HIST_BAND",
    ("DONE_INFO", "history drops"): "FDB_DONE_HIST_DROP",
    ("DONE_INFO", "history read error"): "FDB_DONE_HIST_RD_ERR",
    ("DONE_INFO", "history skipped"): "FDB_DONE_HIST_SKIPPED",
    ("DONE_INFO", "overflow"): "FDB_DONE_OVERFLOW",
    ("DONE_INFO", "valid"): "FDB_DONE_VALID",
    ("EYE0_ROWS", "rows written"): "FDB_EYE_ROWS",
    ("EYE0_ROWS", "job sequence number"): "FDB_EYE_SEQ",
    ("EYE1_ROWS", "rows written"): "FDB_EYE_ROWS",
    ("EYE1_ROWS", "job sequence number"): "FDB_EYE_SEQ",
    ("ISP0", "current isp frame number"): "FDB_ISP_CUR_FRAME",
    ("ISP0", "rows done in it"): "FDB_ISP_ROWS",
    ("ISP0", "started"): "FDB_ISP_STARTED",
    ("ISP1", "current isp frame number"): "FDB_ISP_CUR_FRAME",
    ("ISP1", "rows done in it"): "FDB_ISP_ROWS",
    ("ISP1", "started"): "FDB_ISP_STARTED",
    ("SIZE", "width"): "FDB_SIZE_WIDTH",
    ("SIZE", "height"): "FDB_SIZE_HEIGHT",
    ("BLEND_THR", "blend depth threshold"): "FDB_THR",
    ("BG_THR", "hole-filler background threshold"): "FDB_THR",
    ("HOLE", "hole expansion width"): "FDB_HOLE_EXPAND",
    ("HOLE", "narrow-hole limit"): "FDB_HOLE_NARROW",
    ("ISP_FRAME", "isp frame number read from reference 0"): "FDB_ISP_FRAME_REF0",
    ("ISP_FRAME", "from reference 1"): "FDB_ISP_FRAME_REF1",
    ("PLANEp_HI", "plane base address"): "FDB_PLANE_HI",
    ("OUT_SIZE", "output width"): "FDB_OUT_SIZE_WIDTH",
    ("OUT_SIZE", "output height"): "FDB_OUT_SIZE_HEIGHT",
    ("MESH", "enable"): "FDB_MESH_ENABLE",
    ("STRIP", "enable"): "FDB_STRIP_ENABLE",
    ("STRIP", "strip_rows"): "FDB_STRIP_ROWS",
    ("POSEr_HI", "pose table base address"): "FDB_POSE_HI",
    ("HIST_STATUS", "skipped"): "FDB_HIST_STATUS_SKIPPED",
    ("TEMPORAL", "enable"): "FDB_TEMPORAL_ENABLE",
    ("TEMPORAL", "age_limit"): "FDB_TEMPORAL_AGE_LIMIT",
    ("HIST_THR", "history depth threshold"): "FDB_THR",
    ("HISTe_HI", "history plane base address"): "FDB_HIST_HI",
}

RESETS = {
    "ID": "FDB_ID_VALUE",
    "EYE0_ROWS": "FDB_EYE_ROWS_RESET",
    "EYE1_ROWS": "FDB_EYE_ROWS_RESET",
}

# Fixed-point formats, by the register whose description gives the format
FORMATS = {
    "FDB_INTR_FRAC": "CAMc_FX",
    "FDB_ROT_FRAC": "CAMc_R00",
    "FDB_TRANS_FRAC": "CAMc_TX",
    "FDB_PLANE_FRAC": "NEAR",
    "FDB_QDEPTH_FRAC": "BLEND_THR",
}

# Alignments, by the row of the push check table that gives them
ALIGNMENTS = {
    "FDB_WIDTH_ALIGN": "SIZE width",
    "FDB_PLANE_ALIGN": "PLANEp address and stride",
    "FDB_POSE_ALIGN": "POSEr address, while STRIP.ENABLE is set",
}

PLANE_KINDS = {"luma": "Y", "cbcr": "C", "depth": "D", "mesh": "M"}


class Checker:
    def __init__(self):
        self.errors = 0
        self.checks = 0

    def expect(self, condition, message):
        self.checks += 1
        if not condition:
            self.errors += 1
            print(f"check_regs: {message}")


# ============================================================================
# Document tables
# ============================================================================
def read_tables(path):
    tables = []
    lines = open(path, encoding="utf-8").read().splitlines()
    i = 0
    while i < len(lines):
        if lines[i].strip() != ".. list-table::":
            i += 1
            continue
        rows = []
        i += 1
        while i < len(lines) and (lines[i].strip() == "" or lines[i].startswith("   ")):
            text = lines[i].strip()
            if text.startswith("* - "):
                rows.append([text[4:]])
            elif text.startswith("- ") and rows:
                rows[-1].append(text[2:])
            elif text and not text.startswith(":") and rows:
                rows[-1][-1] += " " + text
            i += 1
        tables.append(rows)
    return tables


def find_table(tables, header):
    found = [t for t in tables if t and t[0] == header]
    if len(found) != 1:
        sys.exit(f"check_regs: expected one table headed {header}, found {len(found)}")
    return found[0][1:]


def parse_fields(cell):
    fields = []
    pattern = r"(?:^|[,:]\s*)\[(\d+)(?::(\d+))?\]\s*([^,.\[]+)"
    for match in re.finditer(pattern, cell):
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) else high
        label = re.sub(r"\([^)]*\)", "", match.group(3))
        label = " ".join(label.split()).lower()
        fields.append((high, low, label))
    return fields


def expand_names(cell):
    # "CAMc_FX, _FY" names consecutive words, "CAMc_R00 .. CAMc_R22" a matrix
    if ".." in cell:
        first, last = [part.strip() for part in cell.split("..")]
        stem = first[:-2]
        rows, cols = int(last[-2]) + 1, int(last[-1]) + 1
        return [f"{stem}{r}{c}" for r in range(rows) for c in range(cols)]
    parts = [part.strip() for part in cell.split(",")]
    stem = parts[0][: parts[0].rfind("_")]
    return [parts[0]] + [stem + part for part in parts[1:]]


def index_letter(name):
    match = re.match(r"^[A-Z]+([a-z])_", name)
    return match.group(1) if match else None


# ============================================================================
# Header macros
# ============================================================================
def read_header(path):
    text = open(path, encoding="utf-8").read()
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    macros = {}
    scope = {}
    for line in text.splitlines():
        match = re.match(r"#define\s+(\w+)(\(([^)]*)\))?\s*(.*)$", line)
        if not match:
            continue
        name, params, body = match.group(1), match.group(3), match.group(4).strip()
        if not body:
            continue
        body = re.sub(r"\b(0[xX][0-9A-Fa-f]+|\d+)[uU]\b", r"\1", body)
        if params is not None:
            value = eval(f"lambda {params}: {body}", scope)
        else:
            value = eval(body, scope)
        scope[name] = value
        macros[name] = value
    return macros


# ============================================================================
# Checks
# ============================================================================
def bits(high, low):
    return ((1 << (high - low + 1)) - 1) << low


def header_offset(name, index, macros):
    # Returns the header's offset for a document register name
    letter = index_letter(name)
    if name.startswith("CAMc_"):
        word = name[5:]
        if re.fullmatch(r"R\d\d", word):
            return macros["FDB_CAM_R"](index, 3 * int(word[1]) + int(word[2])), "FDB_CAM_R"
        if word in ("TX", "TY", "TZ"):
            return macros["FDB_CAM_T"](index, "XYZ".index(word[1])), "FDB_CAM_T"
        macro = "FDB_CAM_" + word
    elif name.startswith("MOTION_"):
        # The rig motion has the rotation and translation layout of a camera
        word = name[7:]
        if re.fullmatch(r"R\d\d", word):
            return macros["FDB_MOTION_R"](3 * int(word[1]) + int(word[2])), "FDB_MOTION_R"
        return macros["FDB_MOTION_T"]("XYZ".index(word[1])), "FDB_MOTION_T"
    elif letter is not None:
        macro = "FDB_" + name.replace(letter + "_", "_", 1)
    else:
        match = re.fullmatch(r"([A-Z]+?)(\d)(_ROWS)?", name)
        if match:
            macro = "FDB_" + match.group(1) + (match.group(3) or "")
            index = int(match.group(2))
            letter = "n"
        else:
            macro = "FDB_" + name
    if macro not in macros:
        return None, macro
    value = macros[macro]
    return (value(index) if letter is not None else value), macro


def check_field(checker, used, register, high, low, base, macros):
    what = f"{register} [{high}:{low}] against {base}"
    mask = bits(high, low)
    if base + "_SHIFT" in macros and base + "_MASK" in macros:
        used.update({base + "_SHIFT", base + "_MASK"})
        checker.expect(macros[base + "_SHIFT"] == low, f"{what}_SHIFT = {macros[base + '_SHIFT']}")
        checker.expect(macros[base + "_MASK"] == mask, f"{what}_MASK = {macros[base + '_MASK']:#x}")
    elif base + "_MASK" in macros:
        used.add(base + "_MASK")
        checker.expect(macros[base + "_MASK"] == mask, f"{what}_MASK = {macros[base + '_MASK']:#x}")
    elif base in macros and isinstance(macros[base], int):
        used.add(base)
        checker.expect(macros[base] == mask, f"{what} = {macros[base]:#x}")
    else:
        checker.expect(False, f"{what}: no such macro")


def main():
    doc_path, header_path = sys.argv[1], sys.argv[2]
    tables = read_tables(doc_path)
    macros = read_header(header_path)
    checker = Checker()
    used = set()

    # Index tables
    cameras = find_table(tables, ["c", "Camera"])
    planes = find_table(tables, ["p", "Plane"])
    for index, label in cameras:
        kind, number = label.split()
        macro = f"FDB_CAM_{'REF' if kind == 'Reference' else 'EYE'}{number}"
        used.add(macro)
        checker.expect(macros.get(macro) == int(index), f"camera {label} against {macro}")
    for index, label in planes:
        kind, number, plane = label.split()
        macro = f"FDB_PLANE_{kind[0]}{number}_{PLANE_KINDS[plane.lower()]}"
        used.add(macro)
        checker.expect(macros.get(macro) == int(index), f"plane {label} against {macro}")
    used.update({"FDB_NUM_CAMS", "FDB_NUM_PLANES"})
    checker.expect(macros.get("FDB_NUM_CAMS") == len(cameras), "FDB_NUM_CAMS")
    checker.expect(macros.get("FDB_NUM_PLANES") == len(planes), "FDB_NUM_PLANES")
    references = [index for index, label in cameras if label.startswith("Reference")]
    eyes = [index for index, label in cameras if label.startswith("Eye")]
    ranges = {
        "c": range(len(cameras)),
        "p": range(len(planes)),
        "r": range(len(references)),
        "e": range(len(eyes)),
    }

    # Register map
    regmap = find_table(tables, ["Offset", "Name", "Access", "Reset", "Fields"])
    registers = {}
    for offset, names, access, reset, fields in regmap:
        for word, name in enumerate(expand_names(names)):
            registers[name] = (offset, 4 * word, access, reset, fields)

    for name, (offset, step, _, _, _) in registers.items():
        letter = index_letter(name)
        for index in ranges[letter] if letter else [None]:
            expected = eval(offset.replace("·", "*"), {letter or "_": index}) + step
            value, macro = header_offset(name, index, macros)
            used.add(macro)
            shown = f"{value:#05x}" if isinstance(value, int) else "nothing"
            checker.expect(value == expected, f"{name} offset {expected:#05x}, header {macro} gives {shown}")
    for base, first in (("FDB_CAM", "CAMc_FX"), ("FDB_PLANE", "PLANEp_LO"), ("FDB_HIST", "HISTe_LO")):
        used.add(base)
        for index in ranges[index_letter(first)]:
            checker.expect(macros[base](index) == header_offset(first, index, macros)[0], f"{base}({index})")

    # Fields
    mapped = set()
    for name, (_, step, _, _, cell) in registers.items():
        if step != 0:
            continue
        copied = re.match(r"As (\w+)", cell)
        source = registers[copied.group(1)][4] if copied else cell
        for high, low, label in parse_fields(source):
            key = (name, label)
            checker.expect(key in FIELDS, f"{name} field [{high}:{low}] '{label}' has no header name")
            if key in FIELDS:
                mapped.add(key)
                check_field(checker, used, name, high, low, FIELDS[key], macros)
    for key in FIELDS:
        checker.expect(key in mapped, f"header name for {key} matches no field of the document")

    def field_bits(register):
        return [bits(h, l) for h, l, _ in parse_fields(registers[register][4])]

    used.update({"FDB_ERR_ALL"})
    checker.expect(macros.get("FDB_ERR_ALL") == sum(field_bits("ERR_FLAGS")), "FDB_ERR_ALL")
    checker.expect(macros.get("FDB_IRQ_ALL") == sum(field_bits("IRQ_STATUS")), "FDB_IRQ_ALL")

    # Frame flags, from the ERR_FLAGS table
    errors = find_table(tables, ["Flag", "Set by", "Frame flag", "Software action"])
    done_bits = [int(m.group(1)) for row in errors for m in [re.fullmatch(r"DONE_INFO\[(\d+)\]", row[2])] if m]
    done_fields = {low for high, low, _ in parse_fields(registers["DONE_INFO"][4]) if high == low}
    checker.expect(done_bits and set(done_bits) <= done_fields, "frame flags are DONE_INFO fields")
    used.update({"FDB_DONE_FLAGS_SHIFT", "FDB_DONE_FLAGS_MASK"})
    checker.expect(macros.get("FDB_DONE_FLAGS_SHIFT") == min(done_bits, default=-1), "FDB_DONE_FLAGS_SHIFT")
    checker.expect(macros.get("FDB_DONE_FLAGS_MASK") == sum(1 << b for b in done_bits), "FDB_DONE_FLAGS_MASK")

    # Reset values
    for register, macro in RESETS.items():
        used.add(macro)
        checker.expect(macros.get(macro) == int(registers[register][3], 16), f"{register} reset against {macro}")

    # Formats and alignments
    for macro, register in FORMATS.items():
        used.add(macro)
        match = re.search(r"Q(\d+)\.(\d+)", registers[register][4])
        checker.expect(match and macros.get(macro) == int(match.group(2)), f"{macro} against {register}")
    checks = {row[0]: row[1] for row in find_table(tables, ["Item", "Refused when", "Flag"])}
    for macro, item in ALIGNMENTS.items():
        used.add(macro)
        match = re.search(r"multiple of (\d+)", checks.get(item, ""))
        checker.expect(match and macros.get(macro) == int(match.group(1)), f"{macro} against {item}")

    # Mesh knots, from the mesh size and knot field tables
    sizes = {row[0]: row[1] for row in find_table(tables, ["Item", "Value"])}
    cell = re.search(r"OUT_W/(\d+)", sizes.get("Knots per row, NK", ""))
    knots = find_table(tables, ["Bytes", "Field", "Format"])
    last_byte = max((int(m.group(1)) for row in knots for m in [re.search(r"to (\d+)", row[0])] if m), default=-1)
    fractions = {int(m.group(2)) for row in knots for m in [re.search(r"Q(\d+)\.(\d+)", row[2])] if m}
    used.update({"FDB_MESH_CELL", "FDB_KNOT_BYTES", "FDB_KNOT_FRAC"})
    checker.expect(cell and macros.get("FDB_MESH_CELL") == int(cell.group(1)), "FDB_MESH_CELL against the mesh sizes")
    checker.expect(macros.get("FDB_KNOT_BYTES") == last_byte + 1, "FDB_KNOT_BYTES against the knot fields")
    checker.expect(len(fractions) == 1 and macros.get("FDB_KNOT_FRAC") in fractions, "FDB_KNOT_FRAC against the knot fields")

    # Pose table entries, from the entry field table
    entry = find_table(tables, ["Word", "Bytes", "Field", "Format"])
    entry_last = max((int(m.group(1)) for row in entry for m in [re.search(r"to (\d+)", row[1])] if m), default=-1)
    used.add("FDB_POSE_ENTRY_BYTES")
    checker.expect(macros.get("FDB_POSE_ENTRY_BYTES") == entry_last + 1, "FDB_POSE_ENTRY_BYTES against the pose entry fields")

    # Every header macro checked
    for macro in macros:
        checker.expect(macro in used, f"{macro} is not checked against the document")

    print(f"check_regs: {checker.checks} checks, {checker.errors} failed")
    return 1 if checker.errors else 0


if __name__ == "__main__":
    sys.exit(main())
