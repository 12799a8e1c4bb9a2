#!/usr/bin/env python3
"""Design the shipped LDPC codes and write their tables.

Usage: scripts/codes/bdg_codes.py [--check | --search NAME]

Each rate has one protograph. It is lifted by a small copy-and-permute where
it has parallel edges, then by circulants of size Z = 64 m whose shifts are
chosen greedily (fixed seed) to avoid 4-cycles and keep 6-cycles few. With
--check the outputs are rebuilt in memory and compared with the committed
files instead of being written. With --search the protograph search for one
rate is run again (it takes a few minutes) and its best results are printed.
"""

import json
import sys
from pathlib import Path

import numpy as np

from bdg_pexit import pexit_threshold, search

ROOT = Path(__file__).resolve().parents[2]
SCRIPT = "scripts/codes/bdg_codes.py"
SEED = 20250611
LANES = 64
TABLE_DEPTH = 2048

# Protographs: info columns first, then the punctured column, then the other
# parity columns in solving order. Row i solves parity column kb + i, and the
# parity part is lower triangular with single edges on the diagonal.
PROTOGRAPHS = {
    "r12": np.array(
        [
            [2, 2, 2, 2, 1, 0, 0, 0, 0],
            [0, 1, 0, 0, 2, 1, 0, 0, 0],
            [0, 0, 0, 0, 2, 1, 1, 0, 0],
            [0, 2, 1, 1, 2, 0, 1, 1, 0],
            [2, 0, 0, 0, 2, 0, 0, 1, 1],
        ]
    ),
    "r23": np.array(
        [
            [1, 1, 1, 1, 1, 1, 1, 1, 1, 0, 0, 0, 0],
            [1, 1, 0, 1, 1, 1, 1, 1, 1, 1, 0, 0, 0],
            [1, 0, 1, 1, 1, 1, 0, 1, 1, 1, 1, 0, 0],
            [1, 0, 1, 1, 0, 0, 0, 1, 1, 1, 1, 1, 0],
            [1, 1, 1, 1, 1, 0, 1, 0, 1, 0, 1, 1, 1],
        ]
    ),
    "r45": np.array(
        [
            [2, 2, 2, 2, 2, 2, 2, 2, 1, 0, 0],
            [2, 1, 0, 0, 0, 1, 0, 1, 2, 1, 0],
            [0, 0, 2, 0, 2, 0, 1, 0, 2, 1, 1],
        ]
    ),
}

# name, protograph, information bits, copy-and-permute factor
CODES = [
    ("r12_k1024", "r12", 1024, 2),
    ("r12_k4096", "r12", 4096, 2),
    ("r12_k16384", "r12", 16384, 4),
    ("r23_k1024", "r23", 1024, 1),
    ("r23_k4096", "r23", 4096, 1),
    ("r23_k16384", "r23", 16384, 2),
    ("r45_k1024", "r45", 1024, 2),
    ("r45_k4096", "r45", 4096, 2),
    ("r45_k16384", "r45", 16384, 2),
]


def protograph_info(proto):
    rows, cols = proto.shape
    return rows, cols, cols - rows


def copy_and_permute(proto, copies, rng):
    """Expand parallel edges. Row (i, l) becomes i*copies + l, column likewise."""
    rows, cols, kb = protograph_info(proto)
    base = np.zeros((rows * copies, cols * copies), dtype=int)
    for i in range(rows):
        for j in range(cols):
            mult = proto[i, j]
            if mult == 0:
                continue
            if mult > copies:
                raise ValueError("multiplicity %d needs %d copies" % (mult, mult))
            block = np.zeros((copies, copies), dtype=int)
            if j == kb + i:
                block = np.eye(copies, dtype=int)
            else:
                perm = rng.permutation(copies)
                for k in range(mult):
                    block[np.arange(copies), np.roll(perm, k)] = 1
            base[i * copies:(i + 1) * copies, j * copies:(j + 1) * copies] = block
    return base


def cycle_targets(shift, z, r, c):
    """Shift values of edge (r, c) that close 4-cycles and 6-cycles."""
    rows, cols = shift.shape
    four = []
    six = []
    col_rows = [np.nonzero(shift[:, j] >= 0)[0] for j in range(cols)]
    row_cols = [np.nonzero(shift[i, :] >= 0)[0] for i in range(rows)]
    for r2 in col_rows[c]:
        if r2 == r:
            continue
        for c2 in row_cols[r2]:
            if c2 == c:
                continue
            base = shift[r2, c] - shift[r2, c2]
            if shift[r, c2] >= 0:
                four.append((base + shift[r, c2]) % z)
            for r3 in col_rows[c2]:
                if r3 in (r, r2):
                    continue
                for c3 in row_cols[r3]:
                    if c3 in (c, c2) or shift[r, c3] < 0:
                        continue
                    six.append((base + shift[r3, c2] - shift[r3, c3] + shift[r, c3]) % z)
    return four, six


def choose_shifts(base, kb, z, rng):
    rows, cols = base.shape
    shift = -np.ones((rows, cols), dtype=int)
    for i in range(rows):
        shift[i, kb + i] = 0
    edges = [(i, j) for i in range(rows) for j in range(cols) if base[i, j] and j != kb + i]
    order = rng.permutation(len(edges))
    for n in order:
        r, c = edges[n]
        four, six = cycle_targets(shift, z, r, c)
        cost = np.zeros(z)
        if four:
            cost += 1e6 * np.bincount(four, minlength=z)
        if six:
            cost += np.bincount(six, minlength=z)
        cost += rng.random(z) * 0.5
        shift[r, c] = int(np.argmin(cost))
    return shift


def count_short_cycles(shift, z):
    rows, cols = shift.shape
    fours = 0
    sixes = 0
    for r in range(rows):
        for c in range(cols):
            if shift[r, c] < 0:
                continue
            four, six = cycle_targets(shift, z, r, c)
            fours += sum(1 for v in four if v == shift[r, c])
            sixes += sum(1 for v in six if v == shift[r, c])
    return fours // 4, sixes // 6


def lifted_girth(shift, z, limit=12):
    """Girth of the lifted graph by breadth-first search from one bit per column block."""
    rows, cols = shift.shape
    var_nbrs = []
    for c in range(cols):
        var_nbrs.append([(r, shift[r, c]) for r in range(rows) if shift[r, c] >= 0])
    chk_nbrs = []
    for r in range(rows):
        chk_nbrs.append([(c, shift[r, c]) for c in range(cols) if shift[r, c] >= 0])
    best = limit + 2
    for c0 in range(cols):
        root = c0 * z
        dist = {("v", root): 0}
        parent = {("v", root): None}
        frontier = [("v", root)]
        depth = 0
        found = None
        while frontier and found is None and 2 * depth < best:
            nxt = []
            seen_now = {}
            for node in frontier:
                kind, idx = node
                if kind == "v":
                    c, i = divmod(idx, z)
                    nbrs = [("c", r * z + (i - s) % z) for r, s in var_nbrs[c]]
                else:
                    r, t = divmod(idx, z)
                    nbrs = [("v", c * z + (t + s) % z) for c, s in chk_nbrs[r]]
                for w in nbrs:
                    if w == parent[node]:
                        continue
                    if w in dist:
                        length = dist[node] + dist[w] + 1
                        found = length if found is None else min(found, length)
                    elif w in seen_now:
                        length = 2 * (depth + 1)
                        found = length if found is None else min(found, length)
                    else:
                        seen_now[w] = node
                        nxt.append(w)
            for w, p in seen_now.items():
                dist[w] = depth + 1
                parent[w] = p
            frontier = nxt
            depth += 1
        if found is not None:
            best = min(best, found)
    return best if best <= limit else None


def table_order(base, kb):
    """Circulant order per layer: columns shared with the next layer first, with the previous last."""
    rows, cols = base.shape
    layers = []
    for i in range(rows):
        nxt = base[i + 1] if i + 1 < rows else base[0]
        prv = base[i - 1] if i > 0 else base[rows - 1]
        cols_here = [j for j in range(cols) if base[i, j]]

        def key(j):
            if nxt[j]:
                return (0, j)
            if prv[j]:
                return (2, j)
            return (1, j)

        layers.append(sorted(cols_here, key=key))
    return layers


def encode(layers, shift, kb, z, info):
    """Back substitution: row i gives parity column kb + i, whose circulant has shift 0."""
    rows = len(layers)
    word = np.zeros((kb + rows, z), dtype=np.uint8)
    word[:kb] = info
    idx = np.arange(z)
    for i in range(rows):
        acc = np.zeros(z, dtype=np.uint8)
        for c in layers[i]:
            if c != kb + i:
                acc ^= word[c, (idx + shift[i, c]) % z]
        word[kb + i] = acc
    return word


def syndrome_weight(layers, shift, z, word):
    idx = np.arange(z)
    weight = 0
    for i, cols in enumerate(layers):
        acc = np.zeros(z, dtype=np.uint8)
        for c in cols:
            acc ^= word[c, (idx + shift[i, c]) % z]
        weight += int(acc.sum())
    return weight


def design(name, proto_name, k, copies, rng):
    proto = PROTOGRAPHS[proto_name]
    prows, pcols, pkb = protograph_info(proto)
    kb = pkb * copies
    z = k // kb
    m = z // LANES
    if z % LANES or not 1 <= m <= 16:
        raise ValueError("%s: Z = %d is not 64 m" % (name, z))
    base = copy_and_permute(proto, copies, rng)
    rows, cols = base.shape
    shift = choose_shifts(base, kb, z, rng)
    layers = table_order(base, kb)
    info = rng.integers(0, 2, (kb, z), dtype=np.uint8)
    word = encode(layers, shift, kb, z, info)
    if syndrome_weight(layers, shift, z, word):
        raise RuntimeError("%s: encoder self-check failed" % name)
    fours, sixes = count_short_cycles(shift, z)
    girth = lifted_girth(shift, z)
    punct = [kb + l for l in range(copies)]
    circulants = []
    for i, cols_here in enumerate(layers):
        for n, c in enumerate(cols_here):
            s = int(shift[i, c])
            circulants.append(
                {
                    "layer": i,
                    "col": c,
                    "shift": s,
                    "shift_div": s // m,
                    "shift_mod": s % m,
                    "layer_end": int(n == len(cols_here) - 1),
                }
            )
    col_deg = base.sum(axis=0)
    row_deg = base.sum(axis=1)
    return {
        "name": name,
        "protograph": proto_name,
        "copies": copies,
        "k": k,
        "z": z,
        "lift_m": m,
        "rows": rows,
        "cols": cols,
        "info_cols": kb,
        "punct_cols": punct,
        "punct_mask": sum(1 << c for c in punct),
        "tx_bits": (cols - len(punct)) * z,
        "circulants": circulants,
        "code_len": len(circulants),
        "row_degrees": [int(d) for d in row_deg],
        "col_degrees": [int(d) for d in col_deg],
        "four_cycles": fours,
        "six_cycles": sixes,
        "girth": girth,
        "shift_matrix": shift.tolist(),
    }


def circ_word(circ):
    return (circ["layer_end"] << 16) | (circ["col"] << 10) | (circ["shift_div"] << 4) | circ["shift_mod"]


def build():
    rng = np.random.default_rng(SEED)
    codes = [design(name, proto, k, copies, rng) for name, proto, k, copies in CODES]
    base = 0
    for code in codes:
        code["code_base"] = base
        base += code["code_len"]
    if base > TABLE_DEPTH:
        raise RuntimeError("codes need %d circulants, table holds %d" % (base, TABLE_DEPTH))
    return codes, base


def header_line(comment):
    return "%s Generated by %s. Do not edit." % (comment, SCRIPT)


def emit(codes, image_len):
    files = {}
    image = [circ_word(c) for code in codes for c in code["circulants"]]

    # Table images
    for code in codes:
        lines = ["// " + header_line("").strip()]
        lines.append("// %s: one bdg_circ_t per line, table order" % code["name"])
        lines += ["%05x" % circ_word(c) for c in code["circulants"]]
        files["dv/tests/cases/codes/%s.hex" % code["name"]] = "\n".join(lines) + "\n"
    lines = ["// " + header_line("").strip(), "// all nine codes packed from address 0"]
    lines += ["%05x" % w for w in image]
    files["dv/tests/cases/codes/bdg_code_image.hex"] = "\n".join(lines) + "\n"

    thresholds = {}
    for key, proto in PROTOGRAPHS.items():
        value = pexit_threshold(proto, [proto.shape[1] - proto.shape[0]])
        thresholds[key] = None if value is None else round(value, 3)
    summary = {
        "generated_by": SCRIPT,
        "seed": SEED,
        "image_len": image_len,
        "pexit_threshold_db": thresholds,
        "codes": [
            {key: code[key] for key in code if key not in ("shift_matrix",)} for code in codes
        ],
        "protographs": {key: value.tolist() for key, value in PROTOGRAPHS.items()},
    }
    files["dv/tests/cases/codes/codes.json"] = json.dumps(summary, indent=1) + "\n"

    # C header
    c = ["/* " + header_line("").strip() + " */", "#ifndef BDG_CODES_H", "#define BDG_CODES_H", ""]
    c.append("#include <stdint.h>")
    c.append("")
    c.append("#define BDG_CODE_COUNT %d" % len(codes))
    c.append("#define BDG_CODE_IMAGE_LEN %d" % image_len)
    c.append("")
    c.append("/* Code fields of a modcod entry; qpsk and codewords are chosen per use */")
    c.append("struct bdg_code_entry {")
    c.append("  const char *name;")
    c.append("  uint32_t info_bits;")
    c.append("  uint32_t tx_bits;")
    c.append("  uint8_t lift_m;")
    c.append("  uint8_t cols;")
    c.append("  uint8_t rows;")
    c.append("  uint8_t info_cols;")
    c.append("  uint64_t punct_mask;")
    c.append("  uint16_t code_base;")
    c.append("  uint16_t code_len;")
    c.append("};")
    c.append("")
    for i, code in enumerate(codes):
        c.append("#define BDG_CODE_%s %d" % (code["name"].upper(), i))
    c.append("")
    c.append("static const struct bdg_code_entry bdg_codes[BDG_CODE_COUNT] = {")
    for code in codes:
        c.append(
            '  {"%s", %d, %d, %d, %d, %d, %d, 0x%012xULL, %d, %d},'
            % (
                code["name"],
                code["k"],
                code["tx_bits"],
                code["lift_m"],
                code["cols"],
                code["rows"],
                code["info_cols"],
                code["punct_mask"],
                code["code_base"],
                code["code_len"],
            )
        )
    c.append("};")
    c.append("")
    c.append("/* Code table image, one circulant per word, written from address 0 */")
    c.append("static const uint32_t bdg_code_image[BDG_CODE_IMAGE_LEN] = {")
    for n in range(0, len(image), 8):
        c.append("  " + " ".join("0x%05x," % w for w in image[n:n + 8]))
    c.append("};")
    c.append("")
    c.append("#endif")
    files["sw/bdg_codes.h"] = "\n".join(c) + "\n"

    # SystemVerilog constants for testbenches
    sv = ["// " + header_line("").strip(), "package bdg_codes_pkg;", ""]
    n = len(codes)
    sv.append("  localparam int CODE_COUNT = %d;" % n)
    sv.append("  localparam int CODE_IMAGE_LEN = %d;" % image_len)
    sv.append("  localparam int CIRC_W = 17;")
    sv.append("")

    def listing(values, fmt):
        return ",\n".join("      " + fmt % v for v in values)

    def arr(name, kind, values, fmt):
        line = "  localparam %s %s[CODE_COUNT] = '{%s};" % (kind, name, ", ".join(fmt % v for v in values))
        if len(line) <= 100:
            sv.append(line)
        else:
            sv.append("  localparam %s %s[CODE_COUNT] = '{" % (kind, name))
            sv.append(listing(values, fmt))
            sv.append("  };")

    arr("CODE_NAME", "string", [c_["name"] for c_ in codes], '"%s"')
    arr("CODE_INFO_BITS", "int", [c_["k"] for c_ in codes], "%d")
    arr("CODE_LIFT_M", "int", [c_["lift_m"] for c_ in codes], "%d")
    arr("CODE_ROWS", "int", [c_["rows"] for c_ in codes], "%d")
    arr("CODE_COLS", "int", [c_["cols"] for c_ in codes], "%d")
    arr("CODE_INFO_COLS", "int", [c_["info_cols"] for c_ in codes], "%d")
    arr("CODE_BASE", "int", [c_["code_base"] for c_ in codes], "%d")
    arr("CODE_LEN", "int", [c_["code_len"] for c_ in codes], "%d")
    arr("CODE_PUNCT_MASK", "logic [47:0]", [c_["punct_mask"] for c_ in codes], "48'h%012x")
    sv.append("")
    sv.append("  // Packed table image: {layer_end, col[5:0], shift_div[5:0], shift_mod[3:0]}")
    sv.append("  localparam logic [CIRC_W-1:0] CODE_IMAGE[CODE_IMAGE_LEN] = '{")
    sv.append(listing(image, "17'h%05x"))
    sv.append("  };")
    sv.append("")
    sv.append("endpackage")
    files["dv/common/bdg_codes_pkg.sv"] = "\n".join(sv) + "\n"
    return files


def main():
    if "--search" in sys.argv[1:]:
        search(sys.argv[sys.argv.index("--search") + 1])
        return 0
    check = "--check" in sys.argv[1:]
    codes, image_len = build()
    files = emit(codes, image_len)
    stale = []
    for rel, text in files.items():
        path = ROOT / rel
        if check:
            if not path.exists() or path.read_text() != text:
                stale.append(rel)
        else:
            path.parent.mkdir(parents=True, exist_ok=True)
            path.write_text(text)
    for code in codes:
        print(
            "%-11s Z=%4d m=%2d %2dx%2d kb=%2d circulants=%3d base=%4d 4-cycles=%d 6-cycles=%d girth=%s"
            % (
                code["name"],
                code["z"],
                code["lift_m"],
                code["rows"],
                code["cols"],
                code["info_cols"],
                code["code_len"],
                code["code_base"],
                code["four_cycles"],
                code["six_cycles"],
                code["girth"],
            )
        )
    print("image: %d of %d circulants" % (image_len, TABLE_DEPTH))
    if stale:
        print("stale outputs: " + ", ".join(stale))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
