#!/usr/bin/python3
"""Turns top-level case files into memory images, expected streams and a command list."""
import argparse
import os
import re
import subprocess
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(ROOT, "dv", "scripts"))
import gen_content  # noqa: E402

CASES = os.path.join(ROOT, "dv", "tests", "cases", "top")
JOB_REGION = 0x0100_0000
JOB_BASE = 0x1000_0000
CHROMA_OFFSET = 0x0080_0000
RING_BASE = 0x4000_0000
RING_SIZE = 0x1_0000
TIMEOUT = 600

JOB_KEYS = {"name", "content", "frame", "size", "qp", "slice", "luma_stride", "chroma_stride",
            "luma_addr", "chroma_addr", "chroma_offset", "deblock", "expect", "require",
            "byte_cap", "rc", "qp_min", "qp_max", "target", "aq", "full_push", "pixels"}
BUS_KNOBS = (("ar_stall", "20"), ("r_stall", "10"), ("aw_stall", "20"), ("w_stall", "20"),
             ("b_stall", "20"))
HOST_KNOBS = (("host_pause", "30"), ("host_rate", "16"), ("stall_run", "1"))
AXI_RESP = {"okay": 0, "exokay": 1, "slverr": 2, "decerr": 3}
SWITCHES = {"clk_force": "value", "first_access": "exact", "arready": "value"}
CHECKS = ("ports", "reset_transfer", "abort_errors")
SYNCS = ("drain", "clear_errors", "ring")
JOB_SLOTS = 4
EVENT_MODES = {"abort": ("at", "read", "full", "mb", "rc"),
               "reset": ("at", "read", "write", "mb")}
JOB_ALTERNATING = 1
MB_LIMIT_BITS = 3200
MB_LIMIT_SAFE = 1600
MB_FINAL_LIMIT = 16000
PCM_REQUIREMENTS = {"pcm", "coded", "pcm_first", "pcm_last", "pcm_alone", "pcm_left", "pcm_top"}


class CaseError(Exception):
    pass


def number(text):
    return int(text, 0)


def parse_line(text):
    words = text.split()
    fields = {}
    for word in words[1:]:
        key, sep, value = word.partition("=")
        if not sep:
            raise CaseError(f"expected key=value, got {word}")
        fields[key] = value
    return words[0], fields


def read_case(name):
    path = os.path.join(CASES, f"{name}.txt")
    if not os.path.exists(path):
        raise CaseError(f"no case file {path}")
    lines = []
    for line_number, line in enumerate(open(path), 1):
        line = line.split("#", 1)[0].strip()
        if line:
            try:
                lines.append(parse_line(line))
            except CaseError as error:
                raise CaseError(f"{path}:{line_number}: {error}") from None
    return lines


def model_path():
    build = os.path.abspath(os.path.join(os.environ.get("TEST_BUILD", "build/top/test/x"),
                                         "..", ".."))
    path = os.path.join(build, "model", "alr_model")
    if not os.path.exists(path):
        subprocess.run(["make", "-s", "-C", ROOT, "model", f"BUILD={build}"], check=True)
    if not os.path.exists(path):
        raise CaseError(f"reference model missing at {path}")
    return path


def macroblock_sizes(job_name, report, rows):
    """Bits and conversion of every macroblock, with the model's decisions checked against the
    limits."""
    lines = [t.split() for t in open(report)]
    if len(lines) != len(rows):
        raise CaseError(f"{job_name}: {len(lines)} lines in the macroblock report, "
                        f"{len(rows)} macroblocks")
    sizes = []
    for address, words in enumerate(lines):
        if len(words) != 8 or not all(w.isdigit() for w in words):
            raise CaseError(f"{job_name}: macroblock report line {address} unparsed: "
                            + " ".join(words))
        frame, mb_addr, pcm, bits, weight, rc_bits, decided_bits, decided_final = map(int, words)
        where = f"{job_name}: macroblock {mb_addr}"
        if frame != 0 or mb_addr != address:
            raise CaseError(f"{where}: report line {address} of frame {frame} out of order")
        if rc_bits != bits:
            raise CaseError(f"{where}: {rc_bits} bits to rate control, {bits} in the stream")
        if bits > MB_LIMIT_BITS:
            raise CaseError(f"{where}: {bits} bits in the model's stream, above {MB_LIMIT_BITS}")
        over = decided_bits > MB_LIMIT_BITS or decided_final > MB_FINAL_LIMIT
        if pcm != int(over):
            raise CaseError(f"{where}: converted {pcm} with {decided_bits} bits and "
                            f"{decided_final} final bits as decided")
        if over and weight <= MB_LIMIT_SAFE:
            raise CaseError(f"{where}: converted at a weight of {weight}, at most "
                            f"{MB_LIMIT_SAFE}")
        if not pcm and decided_bits != bits:
            raise CaseError(f"{where}: {bits} bits, {decided_bits} as decided, not converted")
        sizes.append((mb_addr, bits, pcm))
    return sizes


def pcm_counts(rows, sizes):
    """Converted macroblocks, those not converted, and the places of the converted ones."""
    pcm = [s[2] for s in sizes]
    width_mbs = rows[-1][1] + 1
    counts = {"pcm": sum(pcm), "coded": len(pcm) - sum(pcm)}
    counts["pcm_first"] = sum(1 for r in rows if pcm[r[0]] and r[7] and not r[8])
    counts["pcm_last"] = sum(1 for r in rows if pcm[r[0]] and r[8] and not r[7])
    counts["pcm_alone"] = sum(1 for r in rows if pcm[r[0]] and r[7] and r[8])
    counts["pcm_left"] = sum(1 for r in rows if not pcm[r[0]] and r[3] and pcm[r[0] - 1])
    counts["pcm_top"] = sum(1 for r in rows
                            if not pcm[r[0]] and r[4] and pcm[r[0] - width_mbs])
    return counts


# cabac re-encoding of the bin trace, to find carries next to emulation prevention

def c_table(source, name):
    text = open(os.path.join(ROOT, "dv", "model", source)).read()
    match = re.search(name + r"[^=]*=\s*\{(.*?)\};", text, re.S)
    if not match:
        raise CaseError(f"table {name} not found in dv/model/{source}")
    body = re.sub(r"/\*.*?\*/", "", match.group(1), flags=re.S)
    return [int(v) for v in re.findall(r"-?\d+", body)]


class Coder:
    def __init__(self, tables, slice_qp, long_run):
        range_lps, next_lps, init = tables
        self.range_lps, self.next_lps = range_lps, next_lps
        qp = min(max(slice_qp, 0), 51)
        self.state, self.mps = [], []
        for ctx in range(len(init) // 2):
            pre = min(max(((init[2 * ctx] * qp) >> 4) + init[2 * ctx + 1], 1), 126)
            self.state.append(63 - pre if pre <= 63 else pre - 64)
            self.mps.append(0 if pre <= 63 else 1)
        self.low, self.range, self.first, self.outstanding = 0, 510, True, 0
        self.bits = []
        self.long_run = long_run
        self.carries = []

    def put(self, bit):
        if bit and self.outstanding >= self.long_run:
            self.carries.append((len(self.bits), self.outstanding))
        if self.first:
            self.first = False
        else:
            self.bits.append(bit)
        self.bits.extend([1 - bit] * self.outstanding)
        self.outstanding = 0

    def renormalize(self):
        while self.range < 256:
            if self.low < 256:
                self.put(0)
            elif self.low >= 512:
                self.low -= 512
                self.put(1)
            else:
                self.low -= 256
                self.outstanding += 1
            self.range <<= 1
            self.low <<= 1

    def decision(self, ctx, bin_value):
        state = self.state[ctx]
        lps = self.range_lps[4 * state + ((self.range >> 6) & 3)]
        self.range -= lps
        if bin_value != self.mps[ctx]:
            self.low += self.range
            self.range = lps
            if state == 0:
                self.mps[ctx] = 1 - self.mps[ctx]
            self.state[ctx] = self.next_lps[state]
        elif state < 62:
            self.state[ctx] = state + 1
        self.renormalize()

    def bypass(self, bin_value):
        self.low = (self.low << 1) + (self.range if bin_value else 0)
        if self.low >= 1024:
            self.put(1)
            self.low -= 1024
        elif self.low < 512:
            self.put(0)
        else:
            self.low -= 512
            self.outstanding += 1

    def terminate(self, bin_value):
        self.range -= 2
        if not bin_value:
            self.renormalize()
            return
        self.low += self.range
        self.range = 2
        self.renormalize()
        self.put((self.low >> 9) & 1)
        self.bits.extend([(self.low >> 8) & 1, 1])

    def pcm(self, samples):
        """Alignment zeros and the samples of an I_PCM macroblock after the flush of its
        mb_type, then the coder starts again with its contexts kept."""
        self.bits.extend([0] * (-len(self.bits) % 8))
        for sample in samples:
            self.bits.extend((sample >> shift) & 1 for shift in range(7, -1, -1))
        self.low, self.range, self.first, self.outstanding = 0, 510, True, 0

    def data(self):
        bits = self.bits + [0] * (-len(self.bits) % 8)
        return bytes(int("".join(map(str, bits[i:i + 8])), 2) for i in range(0, len(bits), 8))


def slice_nals(stream):
    """Escaped payloads of the slice NAL units, in stream order."""
    units = [unit for unit in stream.split(b"\x00\x00\x00\x01") if unit]
    return [unit[1:] for unit in units if unit[0] & 0x1F == 5]


def unescape(payload):
    """The RBSP and, for each RBSP byte, whether an emulation prevention byte precedes it."""
    rbsp, escaped_before, zeros, skip = bytearray(), [], 0, False
    for value in payload:
        if zeros >= 2 and value == 3:
            zeros, skip = 0, True
            continue
        rbsp.append(value)
        escaped_before.append(skip)
        skip = False
        zeros = zeros + 1 if value == 0 else 0
    return bytes(rbsp), escaped_before


def carry_events(job_dir, stream, long_run):
    """Carries through at least long_run outstanding bits within a byte of an escape."""
    tables = (c_table("cabac.c", "range_lps"), c_table("cabac.c", "next_lps"),
              c_table("cabac_tables.c", "cabac_init_i"))
    nals = slice_nals(stream)
    coders = []
    coder = None
    for line in open(os.path.join(job_dir, "bins_0.txt")):
        item = line.split()
        if item[0] == "S":
            coder = Coder(tables, int(item[2]), long_run)
        elif item[0] == "R":
            coder.decision(int(item[1]), int(item[2]))
        elif item[0] == "B":
            coder.bypass(int(item[1]))
        elif item[0] == "T":
            coder.terminate(int(item[1]))
        elif item[0] == "P":
            coder.pcm([int(sample) for sample in item[1:]])
        elif item[0] == "E":
            coders.append(coder)
    if len(coders) != len(nals):
        raise CaseError(f"{len(coders)} slices in the bin trace, {len(nals)} in the stream")

    found = []
    for index, (coder, payload) in enumerate(zip(coders, nals)):
        expected = open(os.path.join(job_dir, f"slice_0_{index}.bin"), "rb").read()
        if coder.data() != expected:
            raise CaseError(f"re-encoded slice {index} differs from the model's slice data")
        rbsp, escaped_before = unescape(payload)
        end = len(rbsp.rstrip(b"\x00"))
        start = end - len(expected)
        if rbsp[start:end] != expected:
            raise CaseError(f"slice {index} data not found at the end of its NAL unit")
        for position, run in coder.carries:
            first = start + position // 8
            last = start + (position + run) // 8
            near = range(max(first - 1, 0), min(last + 3, len(rbsp)))
            if any(escaped_before[i] for i in near):
                found.append((index, position, run))
    return found


def fourth_run(rows):
    """Longest run of consecutive 8x8 blocks won by their fourth candidate."""
    best = run = 0
    for row in rows:
        for block in range(4):
            fourth = (not row[10] and row[12 + block] == 4
                      and row[33 + block] == row[16 + 4 * block + 3])
            run = run + 1 if fourth else 0
            best = max(best, run)
    return best


def type_changes(rows):
    return sum(1 for a, b in zip(rows, rows[1:]) if a[10] != b[10])


def rank_wins(rows):
    """Blocks won by the candidate at each rank, first to fourth."""
    wins = [0] * 4
    for row in rows:
        if row[10]:
            continue
        for block in range(4):
            modes = row[16 + 4 * block:16 + 4 * block + row[12 + block]]
            wins[modes.index(row[33 + block])] += 1
    return wins


def terminate_groups(job_dir):
    """Terminate bins coded right after four regular bins, by the slice's count of regular
    and terminate bins modulo 4 at that point, and how many of them end a slice."""
    residues = [0] * 4
    slice_ends = run = count = 0
    for line in open(os.path.join(job_dir, "bins_0.txt")):
        item = line.split()
        if item[0] == "S":
            run = count = 0
        elif item[0] == "R":
            run += 1
            count += 1
        elif item[0] == "B":
            run = 0
        elif item[0] == "T":
            if run >= 4:
                residues[count % 4] += 1
                slice_ends += item[1] == "1"
            run = 0
            count += 1
    return residues, slice_ends


def dense_ends(job_dir):
    """Slice-ending terminate bins that follow four regular bins on the regular channel, where
    bypass bins in between do not count, by the slice's count of regular and terminate bins
    modulo 4 at that point."""
    residues = [0] * 4
    run = count = 0
    for line in open(os.path.join(job_dir, "bins_0.txt")):
        item = line.split()
        if item[0] == "S":
            run = count = 0
        elif item[0] == "R":
            run += 1
            count += 1
        elif item[0] == "T":
            if run >= 4 and item[1] == "1":
                residues[count % 4] += 1
            run = 0
            count += 1
    return residues


def qp_changes(rows):
    """Intra 8x8 macroblocks with cbp 0 quantized with another QP than the macroblock before
    them in the slice, whether every intra 8x8 macroblock has cbp 0, and the slices whose QP
    differs from the slice before."""
    after_change = sum(1 for a, b in zip(rows, rows[1:])
                       if not b[7] and not b[10] and b[46] == 0 and b[47] == 0 and a[9] != b[9])
    all_zero = all(r[46] == 0 and r[47] == 0 for r in rows if not r[10])
    firsts = [r[9] for r in rows if r[7]]
    slice_changes = sum(1 for a, b in zip(firsts, firsts[1:]) if a != b)
    return after_change, all_zero, slice_changes


def check_requirements(job, job_dir, stream, rows, zero_words, ring, reduced, sizes):
    notes = [f"{sum(r[10] for r in rows)} intra 16x16", f"fourth run {fourth_run(rows)}",
             "rank wins " + "/".join(map(str, rank_wins(rows))),
             f"{type_changes(rows)} type changes",
             f"largest macroblock {max(s[1] for s in sizes)} bits"]
    counts = pcm_counts(rows, sizes)
    notes.append("I_PCM " + ", ".join(f"{key} {counts[key]}" for key in sorted(counts)))
    for need in filter(None, job.get("require", "").split(",")):
        key, _, value = need.partition(":")
        value = int(value) if value else 1
        if key in PCM_REQUIREMENTS:
            if counts[key] < value:
                raise CaseError(f"job {job['name']}: {key} {counts[key]}, {value} wanted")
        elif key == "largest":
            if max(s[1] for s in sizes) < value:
                raise CaseError(f"job {job['name']}: largest macroblock "
                                f"{max(s[1] for s in sizes)} bits, {value} wanted")
        elif key == "fourth":
            if fourth_run(rows) < value:
                raise CaseError(f"job {job['name']}: no run of {value} blocks won by the "
                                "fourth candidate")
        elif key == "last_i8":
            if rows[-1][10]:
                raise CaseError(f"job {job['name']}: last macroblock is intra 16x16")
        elif key == "alternate":
            if type_changes(rows) < value:
                raise CaseError(f"job {job['name']}: {type_changes(rows)} type changes, "
                                f"{value} wanted")
        elif key == "ranks":
            if min(rank_wins(rows)) < value:
                raise CaseError(f"job {job['name']}: rank wins {rank_wins(rows)}, {value} of "
                                "each wanted")
        elif key == "zero_words":
            if zero_words < value:
                raise CaseError(f"job {job['name']}: {zero_words} cabac_zero_word, {value} "
                                "wanted")
        elif key == "terminate":
            residues, slice_ends = terminate_groups(job_dir)
            if sum(residues) < value or min(residues) == 0 or slice_ends == 0:
                raise CaseError(f"job {job['name']}: terminate bins after four regular bins "
                                f"by count modulo 4 {residues}, {slice_ends} ending a slice, "
                                f"{value} wanted with every residue and a slice end")
            notes.append("terminate after four regular bins " + "/".join(map(str, residues))
                         + f", {slice_ends} ending a slice")
        elif key == "dense_end":
            residues = dense_ends(job_dir)
            if sum(residues) < value or min(residues) == 0:
                raise CaseError(f"job {job['name']}: slice ends after four regular bins by "
                                f"count modulo 4 {residues}, {value} wanted with every residue")
            notes.append("slice ends after four regular bins " + "/".join(map(str, residues)))
        elif key in ("wrap_in_padding", "wrap_after_padding"):
            offset, size = ring
            if offset is None:
                raise CaseError(f"job {job['name']}: ring offset unknown after an abort or reset")
            end = offset + len(stream)
            first = end - 3 * zero_words
            if key == "wrap_in_padding":
                wraps = zero_words > 0 and (end - 1) // size * size > first
            else:
                wraps = zero_words > 0 and end % size == 0
            if not wraps:
                raise CaseError(f"job {job['name']}: padding at ring offsets {first} to {end} "
                                f"of a {size}-byte ring does not meet {key}")
            notes.append(f"padding at ring offsets {first % size} to {end % size}")
        elif key == "i8_cbp0_all":
            after_change, all_zero, _ = qp_changes(rows)
            if after_change < value or not all_zero:
                raise CaseError(f"job {job['name']}: {after_change} intra 8x8 macroblocks at "
                                f"cbp 0 after a qp change, {value} wanted, every intra 8x8 "
                                f"macroblock at cbp 0: {all_zero}")
            notes.append(f"every intra 8x8 macroblock at cbp 0, {after_change} after a qp "
                         "change")
        elif key == "i8_cbp0":
            after_change, all_zero, _ = qp_changes(rows)
            if after_change < value:
                raise CaseError(f"job {job['name']}: {after_change} intra 8x8 macroblocks at "
                                f"cbp 0 after a qp change, {value} wanted")
            notes.append(f"{after_change} intra 8x8 macroblocks at cbp 0 after a qp change, "
                         f"every intra 8x8 macroblock at cbp 0: {all_zero}")
        elif key == "slice_qp":
            _, _, slice_changes = qp_changes(rows)
            if slice_changes < value:
                raise CaseError(f"job {job['name']}: {slice_changes} slice qp changes, {value} "
                                "wanted")
            notes.append(f"{slice_changes} slice qp changes")
        elif key == "cap_row":
            width_mbs = rows[-1][1] + 1
            first = next((r[0] for r in rows if reduced[r[0]]), None)
            if first is None or first // width_mbs >= value:
                raise CaseError(f"job {job['name']}: no macroblock reduced before row {value}")
            notes.append(f"reduced from macroblock {first}, row {first // width_mbs}")
        elif key == "cap_escapes":
            escapes, counted = cap_escapes(job_dir, stream)
            if escapes < value:
                raise CaseError(f"job {job['name']}: {escapes} emulation prevention bytes after "
                                f"the last full macroblock, {value} wanted")
            notes.append(f"{escapes} emulation prevention bytes in the {counted} bytes after the "
                         "last full macroblock")
        elif key == "carry":
            events = carry_events(job_dir, stream, value)
            if not events:
                raise CaseError(f"job {job['name']}: no carry through {value} outstanding "
                                "bits next to an emulation prevention byte")
            slice_index, position, run = max(events, key=lambda e: e[2])
            notes.append(f"carry over {run} bits at bit {position} of slice {slice_index}")
        else:
            raise CaseError(f"job {job['name']}: unknown requirement {key}")
    return notes


def cap_escapes(job_dir, stream):
    """Emulation prevention bytes between the counts of the last full and of the last
    macroblock, and all bytes there."""
    counts = [list(map(int, t.split())) for t in open(os.path.join(job_dir, "cap_0.txt"))]
    first = next((c[0] for c in counts if c[4]), None)
    if first is None:
        return 0, 0
    start, end = counts[first - 1][1], counts[-1][1]
    escapes = sum(1 for i in range(max(start, 2), end)
                  if stream[i] == 3 and stream[i - 1] == 0 and stream[i - 2] == 0)
    return escapes, end - start


def byte_cap(model, text, width, height, slice_mbs):
    """BYTE_CAP as given, or floor, floor+N or floor-N from the model's push floor."""
    if not text.startswith("floor"):
        return number(text)
    result = subprocess.run([model, "--width", str(width), "--height", str(height), "--qp", "0",
                             "--slice-mbs", str(slice_mbs), "--print-floor"],
                            capture_output=True, text=True, timeout=TIMEOUT)
    words = result.stdout.split()
    if result.returncode != 0 or len(words) != 2 or words[0] != "floor":
        raise CaseError(f"model gave no floor for {width}x{height}: {result.stderr.strip()}")
    return int(words[1]) + int(text[5:] or "0")


def job_registers(job):
    qp = number(job.get("qp", "26"))
    qp_reg = (qp | number(job.get("qp_min", "0")) << 8 | number(job.get("qp_max", "51")) << 16
              | number(job.get("rc", "0")) << 24)
    offset = number(job.get("chroma_offset", "0"))
    options = (number(job.get("deblock_disable", "0")) | (offset & 0x1F) << 8
               | number(job.get("aq", "0")) << 16)
    return qp, qp_reg, offset, options


def read_pixels(name, width, height):
    """NV12 bytes from a pixel file: lines of a plane ("y" or "uv"), a line or range of lines
    and the hex bytes of each of those lines."""
    path = os.path.join(CASES, "pixels", f"{name}.txt")
    if not os.path.exists(path):
        raise CaseError(f"no pixel file {path}")
    planes = {"y": [None] * height, "uv": [None] * (height // 2)}
    for line_number, line in enumerate(open(path), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        where = f"{path}:{line_number}"
        if words[0] not in planes or len(words) != 2 + width:
            raise CaseError(f"{where}: expected a plane, lines and {width} bytes")
        first, _, last = words[1].partition("-")
        lines = range(int(first), int(last or first) + 1)
        values = bytes(int(word, 16) for word in words[2:])
        for y in lines:
            if y >= len(planes[words[0]]) or planes[words[0]][y] is not None:
                raise CaseError(f"{where}: line {y} outside the plane or given twice")
            planes[words[0]][y] = values
    for plane, rows in planes.items():
        if None in rows:
            raise CaseError(f"{path}: line {rows.index(None)} of plane {plane} missing")
    return b"".join(planes["y"]) + b"".join(planes["uv"])


def line_runs(rng, width, height):
    """Lines of random values, each repeated over a run of random length, in luma and in
    interleaved chroma."""
    planes = []
    for lines in (height, height // 2):
        plane = np.empty((lines, width), dtype=np.uint8)
        y = 0
        while y < lines:
            run = int(rng.integers(1, max(2, lines // 3)))
            plane[y:y + run] = rng.integers(0, 256, size=width)
            y += run
        planes.append(plane)
    return planes[0].tobytes() + planes[1].tobytes()


def random_narrow(fields):
    """Job lines one macroblock wide under target-bits rate control, drawn from a seed."""
    rng = np.random.default_rng(number(fields["seed"]))
    jobs = []
    for index in range(number(fields["count"])):
        width = 2 * int(rng.integers(1, 9))
        height = 2 * int(rng.integers(8, 97))
        qp_min = int(rng.integers(0, 40))
        qp_max = int(rng.integers(qp_min, 52))
        mbs = (height + 15) // 16
        job = {"name": f"random{fields['seed']}_{index}", "size": f"{width}x{height}",
               "qp": str(int(rng.integers(0, 52))), "qp_min": str(qp_min),
               "qp_max": str(qp_max), "rc": "1", "target": str(mbs * int(rng.integers(8, 400))),
               "aq": str(int(rng.integers(0, 8))), "deblock": str(int(rng.integers(0, 2)))}
        if rng.integers(0, 4) == 0:
            job["slice"] = str(int(rng.integers(1, mbs + 1)))
        jobs.append((job, line_runs(rng, width, height)))
    return jobs


def run_model(model, name, job, base, idr, level, cap):
    """The model on one job with one idr_pic_id, and its results."""
    width, height = (int(v) for v in job["size"].split("x"))
    qp, _, offset, _ = job_registers(job)
    job_dir = base + "_trace"
    command = [model, "--width", str(width), "--height", str(height), "--qp", str(qp),
               "--slice-mbs", str(job["slice_mbs"]), "--chroma-offset", str(offset),
               "--deblock-disable", job["deblock_disable"], "--level", str(level),
               "--idr-pic-id", str(idr), "--in", job["source"], "--out", base + ".264",
               "--recon", base + ".yuv", "--trace", job_dir]
    if job.get("rc", "0") == "1":
        command += ["--rc-enable", "1", "--target-bits", str(number(job.get("target", "0"))),
                    "--qp-min", job.get("qp_min", "0"), "--qp-max", job.get("qp_max", "51"),
                    "--aq-strength", job.get("aq", "0")]
    if cap:
        command += ["--byte-cap", str(cap)]
    report = base + "_mb.txt"
    command += ["--mb-report", report]
    result = subprocess.run(command, capture_output=True, text=True, timeout=TIMEOUT)
    if result.returncode != 0:
        raise CaseError(f"{name}: model failed on {job['name']}: {result.stderr.strip()}")
    line = dict(zip(result.stdout.split()[::2], result.stdout.split()[1::2]))
    if int(line["idr_pic_id"]) != idr:
        raise CaseError(f"{name}: model coded {job['name']} with idr_pic_id "
                        f"{line['idr_pic_id']}, {idr} asked")
    stream = open(base + ".264", "rb").read()
    if len(stream) != int(line["bytes"]):
        raise CaseError(f"{name}: model reported {line['bytes']} bytes, wrote {len(stream)}")
    rows = [list(map(int, t.split())) for t in open(os.path.join(job_dir, "mb_0.txt"))]
    sizes = macroblock_sizes(job["name"], report, rows)
    with open(base + "_bits.txt", "w") as handle:
        handle.writelines(f"{a} {b} {int(bool(p))}\n" for a, b, p in sizes)
    return line, stream, rows, sizes


def alternate(model, name, job, index, idr, level, cap):
    """The command line and summary of the model's run with the other idr_pic_id."""
    base = os.path.join(os.path.dirname(job["source"]), f"job_{index}_alt")
    line, _, _, sizes = run_model(model, name, job, base, idr ^ 1, level, cap)
    return (f"alternate {index} {line['bins']} {line['bytes']} {sum(s[1] for s in sizes)} "
            f"{line['status']}", f"{line['bytes']} bytes with idr_pic_id {idr ^ 1}")


def prepare_case(name, out, model):
    case_dir = os.path.join(out, name)
    content_dir = os.path.join(out, "content")
    os.makedirs(case_dir, exist_ok=True)
    os.makedirs(content_dir, exist_ok=True)
    commands = []
    level = 62
    index = 0
    jobs = {}
    ring_offset, ring_size = 0, RING_SIZE

    # idr_pic_id alternates over accepted jobs until an abort, after which it depends on the
    # frames written whole. Every job that can be pushed after an abort is therefore coded with
    # both values, and the testbench takes the one that the reports decide. Jobs listed since
    # the host last drained the queue can be pushed after an abort or a bus error listed after
    # them: for an abort those beyond the four that fill the queue, for a read error those after
    # the job it hits, and for a write error all but the first.
    idr = 0
    idr_known = True
    unsettled = []

    def settle(first):
        for position, index, job, job_idr, job_level, job_cap in reversed(unsettled[first:]):
            command, note = alternate(model, name, job, index, job_idr, job_level, job_cap)
            commands.insert(position + 1, command)
            print(f"{name} job {index} {job['name']}: {note} as well")
        unsettled.clear()

    statements = []
    for keyword, fields in read_case(name):
        if keyword == "random_narrow":
            statements += [("job", job, pixels) for job, pixels in random_narrow(fields)]
        else:
            statements.append((keyword, fields, None))

    for keyword, fields, pixels in statements:
        if keyword == "ring":
            ring_offset, ring_size = 0, number(fields.get("size", hex(RING_SIZE)))
            commands.append(f"ring {number(fields.get('base', hex(RING_BASE)))} {ring_size}")
        elif keyword == "level":
            level = number(fields["value"])
            commands.append(f"level {level}")
        elif keyword == "job":
            unknown = set(fields) - JOB_KEYS
            if unknown:
                raise CaseError(f"{name}: unknown job fields {sorted(unknown)}")
            job = dict(fields)
            job.setdefault("name", f"job{index}")
            width, height = (int(v) for v in job["size"].split("x"))
            accept = job.get("expect", "ok") == "ok"
            wm, hm = (width + 15) // 16, (height + 15) // 16
            mbs = wm * hm
            slice_mbs = mbs if job.get("slice", "frame") == "frame" else number(job["slice"])
            job["slice_mbs"] = slice_mbs
            aligned = (width + 15) & ~15
            luma_stride = number(job.get("luma_stride", str(aligned)))
            chroma_stride = number(job.get("chroma_stride", str(aligned)))
            luma_addr = number(job.get("luma_addr", str(JOB_BASE + index * JOB_REGION)))
            chroma_addr = number(job.get("chroma_addr", str(luma_addr + CHROMA_OFFSET)))
            job["deblock_disable"] = "0" if job.get("deblock", "1") == "1" else "1"
            qp, qp_reg, offset, options = job_registers(job)
            cap = byte_cap(model, job.get("byte_cap", "0"), width, height, slice_mbs)
            target = number(job.get("target", "0"))
            bins = nbytes = mb_bits = 0
            flags = 0
            status = 0
            summary = "refused at push"
            other = None

            if accept:
                frame_bytes = width * height * 3 // 2
                if pixels is None and "pixels" in job:
                    pixels = read_pixels(job["pixels"], width, height)
                if pixels is None:
                    content, _, frame = job["content"].partition(":")
                    frame = int(frame or job.get("frame", "0"))
                    source = gen_content.generate(content_dir, content, width, height, frame + 1)
                    with open(source, "rb") as handle:
                        handle.seek(frame * frame_bytes)
                        pixels = handle.read(frame_bytes)
                base = os.path.join(case_dir, f"job_{index}")
                with open(base + ".nv12", "wb") as handle:
                    handle.write(pixels)
                job["source"] = base + ".nv12"
                line, stream, rows, sizes = run_model(model, name, job, base, idr, level, cap)
                bins, nbytes = int(line["bins"]), int(line["bytes"])
                mb_bits = sum(s[1] for s in sizes)
                job_dir = base + "_trace"
                reduced = [int(t.split()[4]) for t in open(os.path.join(job_dir, "cap_0.txt"))]
                status = int(line["status"])
                notes = check_requirements(job, job_dir, stream, rows, int(line["zero_words"]),
                                           (ring_offset, ring_size), reduced, sizes)
                if ring_offset is not None:
                    ring_offset += nbytes
                if mbs > 1 and type_changes(rows) == mbs - 1:
                    flags |= JOB_ALTERNATING
                summary = (f"{nbytes} bytes, {bins} bins, {line['zero_words']} zero words, "
                           f"psnr {line['psnr_y']}, " + ", ".join(notes))
                if target:
                    summary += (f", {mb_bits} macroblock bits against a target of {target}, "
                                f"qp {min(r[9] for r in rows)} to {max(r[9] for r in rows)}")
                if cap:
                    summary += f", cap {cap}, {sum(reduced)} macroblocks reduced"
                summary += f", idr_pic_id {idr}"
                if not idr_known:
                    other, note = alternate(model, name, job, index, idr, level, cap)
                    summary += f" ({note})"

            commands.append(
                f"job {index} {int(accept)} {width} {height} {mbs} {qp} {luma_addr} {chroma_addr} "
                f"{luma_stride} {chroma_stride} {height << 16 | width} {slice_mbs} {qp_reg} "
                f"{target} {cap} {options} {bins} {nbytes} {int(job.get('full_push', '0'))} "
                f"{flags} {mb_bits} {status} {idr if accept else 0} {job['name']}")
            if other:
                commands.append(other)
            elif accept:
                unsettled.append((len(commands) - 1, index, job, idr, level, cap))
            if accept:
                idr ^= 1
            if cap and not accept:
                summary += f", cap {cap}"
            print(f"{name} job {index} {job['name']} {job.get('content', '-')} {width}x{height} "
                  f"qp {qp} slice {slice_mbs}: {summary}")
            jobs[job["name"]] = (index, luma_addr, chroma_addr, luma_stride, chroma_stride,
                                 width, height)
            index += 1
        elif keyword == "bus":
            known = {"read_latency", "b_latency"} | {key for key, _ in BUS_KNOBS + HOST_KNOBS}
            if set(fields) - known:
                raise CaseError(f"{name}: unknown bus fields {sorted(set(fields) - known)}")
            low, _, high = fields.get("read_latency", "1:300").partition(":")
            values = [number(low), number(high or low)]
            values += [number(fields.get(key, default)) for key, default in BUS_KNOBS]
            low, _, high = fields.get("b_latency", "0:40").partition(":")
            values += [number(low), number(high or low)]
            values += [number(fields.get(key, default)) for key, default in HOST_KNOBS]
            commands.append("bus " + " ".join(map(str, values)))
        elif keyword in ("drain", "wait_irq", "clear_errors"):
            commands.append(keyword)
            if keyword in SYNCS:
                unsettled.clear()
        elif keyword == "hold":
            commands.append(f"hold {number(fields['cycles'])}")
        elif keyword == "write_stall":
            commands.append(f"write_stall {number(fields['cycles'])}")
        elif keyword in EVENT_MODES:
            modes = [mode for mode in EVENT_MODES[keyword] if mode in fields]
            if len(modes) != 1:
                raise CaseError(f"{name}: {keyword} needs one of {EVENT_MODES[keyword]}")
            mode = modes[0]
            commands.append(f"{keyword} {EVENT_MODES[keyword].index(mode)} "
                            f"{number(fields[mode])}")
            ring_offset = None
            if keyword == "reset":
                idr, idr_known = 0, True
                unsettled.clear()
            else:
                settle(JOB_SLOTS)
                idr_known = False
        elif keyword == "read_error":
            target_job = jobs[fields["job"]]
            _, luma_addr, _, luma_stride, _, _, height = target_job
            row = number(fields.get("row", "0"))
            low = luma_addr + 16 * row * luma_stride
            high = min(low + 16 * luma_stride, luma_addr + height * luma_stride)
            resp = AXI_RESP[fields.get("resp", "slverr")]
            commands.append(f"read_error {low} {high} {resp}")
            ring_offset = None
            if resp & 2:
                hits = [place for place, entry in enumerate(unsettled)
                        if entry[1] == target_job[0]]
                settle(hits[0] + 1 if hits else 0)
                idr_known = False
        elif keyword == "write_error":
            resp = AXI_RESP[fields.get("resp", "slverr")]
            commands.append(f"write_error {resp}")
            ring_offset = None
            if resp & 2:
                settle(1)
                idr_known = False
        elif keyword in CHECKS:
            commands.append(keyword)
            ring_offset = 0
            idr, idr_known = 0, True
            unsettled.clear()
        elif keyword in SWITCHES:
            commands.append(f"{keyword} {number(fields[SWITCHES[keyword]])}")
        else:
            raise CaseError(f"{name}: unknown statement {keyword}")

    commands.append("drain")
    with open(os.path.join(case_dir, "commands.txt"), "w") as handle:
        handle.write("\n".join(commands) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.environ.get("TEST_BUILD"))
    parser.add_argument("args", nargs="*", help="case names or +cases=a,b plusargs")
    options = parser.parse_args()
    if not options.out:
        raise SystemExit("no output folder (--out or TEST_BUILD)")

    names = []
    for arg in options.args:
        if arg.startswith("+cases="):
            names += arg.split("=", 1)[1].split(",")
        elif not arg.startswith("+"):
            names.append(arg)
    if not names:
        raise SystemExit("no case named")
    try:
        model = model_path()
        for name in names:
            prepare_case(name, options.out, model)
    except (CaseError, subprocess.SubprocessError, OSError, KeyError, ValueError) as error:
        print(f"prepare failed: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
