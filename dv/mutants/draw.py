#!/usr/bin/env python3
"""Draws mutant lines from the RTL with shuf and appends rows to mutants.tsv; existing rows stay."""
import argparse
import hashlib
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
RETIRED = os.path.join(ROOT, "dv", "mutants", "retired.tsv")

# Unit, its files, and the test that must catch a fault in it
UNITS = {
    "setup": (["car_setup.sv", "car_setup_front.sv", "car_setup_vertex.sv", "car_setup_edge.sv",
               "car_packet_parse.sv",
               "car_setup_weight.sv", "car_setup_weight_mul.sv", "car_setup_weight_csa.sv",
               "car_setup_weight_cpa.sv", "car_setup_weight_wprod.sv", "car_setup_weight_terms.sv",
               "car_setup_weight_conv.sv", "car_setup_weight_sums.sv", "car_setup_weight_diff.sv",
               "car_setup_weight_lanes.sv", "car_setup_weight_store.sv", "car_setup_weight_entry.sv",
               "car_setup_weight_out.sv"], None),
    "coarse": (["car_coarse.sv", "car_coarse_pkg.sv", "car_coarse_prep.sv", "car_coarse_walk.sv",
                "car_coarse_test.sv"], "unit:coarse"),
    "fine": (["car_fine.sv", "car_fine_pkg.sv", "car_fine_walk.sv", "car_fine_test.sv",
              "car_fine_pack.sv"], "unit:fine"),
    "order": (["car_order.sv", "car_issue.sv"], "unit:order"),
    "recip": (["car_recip.sv", "car_fp_mul.sv", "car_fp_add.sv", "car_int2fp.sv"], "unit:recip"),
    "bary": (["car_bary.sv", "car_bary_pixel.sv", "car_bary_eval.sv", "car_bary_add3.sv"],
             "unit:bary"),
    "lod": (["car_lod.sv", "car_lod_level.sv"], "unit:lod"),
    "regs": (["car_regs.sv", "car_apb_access.sv", "car_event_regs.sv"], "top:regs"),
    "shared": (["car_delay.sv", "car_fifo.sv", "car_ram_1r1w.sv", "car_skid.sv"], None),
    "bin_front": (["car_bin_front.sv", "car_bin_front_pkg.sv", "car_bin_front_box.sv",
                   "car_bin_front_corner.sv", "car_bin_front_pass.sv"], "unit:bin_front"),
    "bin_walk": (["car_bin_walk.sv", "car_bin_walk_pkg.sv", "car_bin_walk_prep.sv"], "unit:bin_walk"),
    "bin_list": (["car_bin_list.sv", "car_bin_list_lines.sv", "car_bin_list_out.sv"], "unit:bin_list"),
    "bin_replay": (["car_bin_replay.sv", "car_bin_replay_pkg.sv", "car_bin_replay_decode.sv",
                    "car_bin_replay_emit.sv", "car_bin_replay_out.sv"], "unit:bin_replay"),
    "bin_ports": (["car_bin_axi_wr.sv", "car_bin_axi_rd.sv"], "bin:mesh"),
    "bin_bank": (["car_bin_bank.sv"], "bin:frames"),
    "bin_regs": (["car_bin_regs.sv"], "bin:regs"),
    "tex_in": (["car_tex_in.sv"], "unit:tex_front"),
    "tex_lod": (["car_tex_lod.sv", "car_tex_lod_log2.sv"], "unit:tex_front"),
    "tex_probe": (["car_tex_probe.sv"], "unit:tex_front"),
    "tex_addr": (["car_tex_addr.sv"], "unit:tex_front"),
    "tex_filter": (["car_tex_filter.sv"], "unit:tex_filter"),
    "tex_regs": (["car_tex_regs.sv"], "unit:tex_regs"),
    "tex_tag": (["car_tex_tag.sv"], "unit:tex_tag"),
    "tex_fill": (["car_tex_fill.sv"], "unit:tex_tag"),
    "tex_data": (["car_tex_data.sv"], "unit:tex_tag"),
    "tex_top": (["car_tex_top.sv"], "tex:invalidate_full"),
}

# Files whose faults another testbench catches
FILE_TESTS = {
    "car_setup_front.sv": "unit:setup_front",
    "car_setup_vertex.sv": "unit:setup_front",
    "car_setup_edge.sv": "unit:setup_front",
    "car_packet_parse.sv": "unit:setup_front",
    "car_setup.sv": "top:smoke",
    "car_setup_weight.sv": "unit:setup_weight",
    "car_setup_weight_mul.sv": "unit:setup_weight",
    "car_setup_weight_csa.sv": "unit:setup_weight",
    "car_setup_weight_cpa.sv": "unit:setup_weight",
    "car_setup_weight_wprod.sv": "unit:setup_weight",
    "car_setup_weight_terms.sv": "unit:setup_weight",
    "car_setup_weight_conv.sv": "unit:setup_weight",
    "car_setup_weight_sums.sv": "unit:setup_weight",
    "car_setup_weight_diff.sv": "unit:setup_weight",
    "car_setup_weight_lanes.sv": "unit:setup_weight",
    "car_setup_weight_store.sv": "unit:setup_weight",
    "car_setup_weight_entry.sv": "unit:setup_weight",
    "car_setup_weight_out.sv": "unit:setup_weight",
    "car_fp_mul.sv": "unit:fp",
    "car_fp_add.sv": "unit:fp",
    "car_int2fp.sv": "unit:fp",
    "car_issue.sv": "unit:order",
    "car_delay.sv": "unit:bary",
    "car_fifo.sv": "unit:fifo",
    "car_ram_1r1w.sv": "unit:ram",
    "car_skid.sv": "unit:setup_front",
    "car_tex_lod_log2.sv": "unit:tex_log2",
}

CONTROL_WORDS = re.compile(
    r"valid|ready|last|state|count|ptr|free|pop|push|busy|kind|gap|fire|stall|hold|"
    r"empty|full|start|done|rst_ni|advance|enable|\ben\b|pending|accept|reject|mask|sel")

# Fault operators, tried in a fixed order rotated per line
OPERATORS = [
    ("&&", "||"), ("||", "&&"), ("==", "!="), ("!=", "=="), (">=", ">"), ("<=", "<"),
    (" < ", " <= "), (" > ", " >= "), (" + ", " - "), (" - ", " + "), ("1'b1", "1'b0"),
    ("1'b0", "1'b1"), (" & ", " | "), (" | ", " & "), (" ^ ", " & "), ("<<", ">>"),
    (">>", "<<"), ("!", ""), ("~", ""),
]

STATEMENT = re.compile(r"(\bassign\b.*=|<=|^\s*[A-Za-z_][\w\.\[\]:+\-]*\s*=[^=]|\bif\s*\(|\?)")


def candidates(path):
    rows = []
    in_assert = False
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            body = text.split("//")[0]
            stripped = body.strip()
            if "CAR_ASSERT" in body or "CAR_COVER" in body or "assert property" in body:
                in_assert = True
            if in_assert:
                if stripped.endswith(")") or stripped.endswith(";"):
                    in_assert = False
                continue
            if not stripped or stripped.startswith(("`", "localparam", "parameter", "import",
                                                     "typedef", "module", "input", "output")):
                continue
            if "<=" in body and "if" not in body and "assign" not in body and "=" not in body.replace("<=", ""):
                pass
            if not STATEMENT.search(body):
                continue
            if "rst_ni" in body:
                continue
            if mutate(text.rstrip("\n"), "probe") is None:
                continue
            rows.append((number, text.rstrip("\n")))
    return rows


def mutate(text, key):
    start = int(hashlib.sha256(key.encode()).hexdigest(), 16) % len(OPERATORS)
    for step in range(len(OPERATORS)):
        old, new = OPERATORS[(start + step) % len(OPERATORS)]
        body, _, comment = text.partition("//")
        if old == "!" and "!=" in body and body.count("!") == body.count("!="):
            continue
        if old in ("<<", ">>"):
            # Not inside <<< or >>>, which would give no operator at all
            match = re.search(r"(?<![<>])" + re.escape(old) + r"(?![<>=])", body)
            if match is None:
                continue
            mutated = body[:match.start()] + new + body[match.end():]
            return mutated + ("//" + comment if comment else "")
        if old in body:
            index = body.index(old)
            if old == "<=" and re.match(r"^\s*[\w\.\[\]:+\-]+\s*$", body[:index]):
                continue
            mutated = body[:index] + new + body[index + len(old):]
            return mutated + ("//" + comment if comment else "")
    return None


def shuf(items, count, seed):
    source = os.path.join(ROOT, "build", "mutants", "random_source")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        block = hashlib.sha256(str(seed).encode()).digest()
        handle.write(block * 4096)
    text = "\n".join(items) + "\n"
    result = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source],
                            input=text, capture_output=True, text=True, check=True)
    return [line for line in result.stdout.split("\n") if line]


def read_rows(path):
    rows = []
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                rows.append(line.rstrip("\n").split("\t"))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--control", type=int, help="control rows to draw, half of --count by default")
    parser.add_argument("--data", type=int, help="data rows to draw, the rest of --count by default")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--units", default=",".join(UNITS))
    parser.add_argument("--files", help="draw only from these files of the units, all of them by default")
    parser.add_argument("--prefix", default="M",
                        help="id prefix; a branch draws under a provisional one, renumbered when merged")
    args = parser.parse_args()
    control_count = args.count // 2 if args.control is None else args.control
    data_count = args.count - control_count if args.data is None else args.data

    # Lines already in the table are matched by text, because their numbers move with edits.
    # Ids continue past the retired rows.
    rows = read_rows(TABLE)
    retired = read_rows(RETIRED)
    existing = {(fields[2], fields[5]) for fields in rows}
    own_id = re.compile(re.escape(args.prefix) + r"(\d+)")
    numbers = [int(match.group(1)) for fields in rows + retired
               if (match := own_id.fullmatch(fields[0]))]
    width = 2 if args.prefix == "M" else 1

    # A unit with its own testbench can be a subset of a draw unit's files
    units = args.units.split(",")
    chosen = set(args.files.split(",")) if args.files else None
    if chosen:
        unknown = chosen - {name for unit in units for name in UNITS[unit][0]}
        if unknown:
            parser.error("not a file of " + args.units + ": " + ", ".join(sorted(unknown)))

    control, data = [], []
    for unit in units:
        files, test = UNITS[unit]
        for name in files:
            if chosen and name not in chosen:
                continue
            path = os.path.join(ROOT, "rtl", name)
            if not os.path.exists(path):
                continue
            for number, text in candidates(path):
                if (name, text.strip()) in existing:
                    continue
                entry = f"{unit}|{name}|{number}"
                (control if CONTROL_WORDS.search(text.split("//")[0]) else data).append(entry)

    picked = []
    if control_count:
        picked += shuf(control, control_count, args.seed)
    if data_count:
        picked += shuf(data, data_count, args.seed + 1)
    next_id = max(numbers, default=0) + 1
    with open(TABLE, "a") as handle:
        if not rows:
            handle.write("# Deliberate test bugs. Each row is applied to a copy of the RTL by run.sh, never to "
                         "the product.\n")
            handle.write("# id\tunit\tfile\tline\tclass\told\tnew\ttest\tresult\n")
        for entry in picked:
            unit, name, number = entry.split("|")
            with open(os.path.join(ROOT, "rtl", name)) as source:
                text = source.read().split("\n")[int(number) - 1]
            new = mutate(text, entry)
            if new is None:
                continue
            test = FILE_TESTS.get(name, UNITS[unit][1])
            kind = "control" if entry in control else "data"
            handle.write("\t".join([f"{args.prefix}{next_id:0{width}d}", unit, name, number, kind,
                                    text.strip(), new.strip(), test, "not run"]) + "\n")
            next_id += 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
