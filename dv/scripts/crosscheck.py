#!/usr/bin/env python3
# ============================================================================
# crosscheck.py : NumPy recomputation of dumped reference-model cases
# ============================================================================
"""Recompute dumped cases of the reference model and compare.

Each case holds a job, the memory lines the job reads, the lines that fail,
and the model's prediction. The visited pages, status, page count, record,
append bytes, NaN elements and scale range must match exactly, the results
and log-sum-exp within 1e-9 relative of the model's FP64 values, with NaN
in the same places. A tree job's T, row words, page fields, rows that see
no token, NaN rows and elements and rows outside the scale range must match
exactly as well. A merge job's partial list, read bursts, failing operation
and special rows and elements must match exactly, its results, log-sum-exps
and whole-context bounds within 1e-9.
"""

import argparse
import json
import pathlib
import struct
import sys

import ml_dtypes
import numpy as np

# ---- Format constants ----
LEN_MAX = 1048576
PAGE_TOKENS = 64
PAGE_MAX = 16383
TREE_T_MAX = 16
J0_NONE = -64
OUT_BEATS = 65
MERGE_K_MAX = 64
MERGE_BUFFERS = 4
LOG2E_FP32 = 0x3FB8AA3B
OP_NONE, OP_DESC_CHECK, OP_RESULT_WRITE = 0, 2, 13
OP_LIST_READ, OP_LIST_CHECK, OP_LSE_READ, OP_PARTIAL_READ = 14, 15, 16, 17
ST_OK, ST_FAULT, ST_BUSERR, ST_BADDESC = 0, 1, 2, 3
B16, I8, F8 = 0, 1, 3
RESULT_TOLERANCE = 1e-9
E4M3_MAX = 448.0


def bits(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def hex_double(text):
    return struct.unpack(">d", bytes.fromhex(text))[0]


# ---- Memory of one case ----
class Memory:
    def __init__(self, case):
        self.lines = {}
        for line, first, data in case["lines"]:
            raw = bytearray(64)
            chunk = bytes.fromhex(data)
            raw[first:first + len(chunk)] = chunk
            self.lines[int(line, 16)] = bytes(raw)
        self.rd_err = {int(line, 16) for line in case["rd_err"]}
        self.wr_err = {int(line, 16) for line in case["wr_err"]}

    def read(self, addr, count):
        out = bytearray()
        while count > 0:
            line, offset = (addr >> 6) & ((1 << 42) - 1), addr & 63
            take = min(count, 64 - offset)
            out += self.lines.get(line, bytes(64))[offset:offset + take]
            addr, count = addr + take, count - take
        return bytes(out)

    def word(self, addr, size):
        return int.from_bytes(self.read(addr, size), "little")

    def read_fails(self, addr, lines):
        return any(((addr >> 6) + i) & ((1 << 42) - 1) in self.rd_err for i in range(lines))

    def write_fails(self, addr, count):
        first, last = addr >> 6, (addr + count - 1) >> 6
        return any(line in self.wr_err for line in range(first, last + 1))


# ---- Number formats ----
def bf16_values(raw):
    """BF16 bytes to float64, subnormal inputs read as zero."""
    half = np.frombuffer(raw, dtype="<u2")
    values = half.view(ml_dtypes.bfloat16).astype(np.float64)
    values[(half & 0x7F80) == 0] = 0.0
    return values


def fp32_value(word):
    return float(np.array([word], dtype=np.uint32).view(np.float32)[0])


def scale_value(word):
    """Page scale, a subnormal read as a zero of its sign."""
    if bits(word, 23, 8) == 0:
        return -0.0 if word >> 31 else 0.0
    return fp32_value(word)


def kv8_values(raw, variant):
    """8-bit elements to float64, E4M3 through ml_dtypes, NaN codes as NaN."""
    codes = np.frombuffer(raw, dtype=np.uint8)
    if variant == F8:
        return codes.view(ml_dtypes.float8_e4m3fn).astype(np.float64)
    return codes.view(np.int8).astype(np.float64)


def scale_in_range(scale):
    """Zero, or between 2^-64 and 2^64 in magnitude, as the accuracy bound needs."""
    magnitude = abs(scale)
    return magnitude == 0.0 or 2.0 ** -64 <= magnitude <= 2.0 ** 64


def round_to_odd_float32(values):
    """Float64 to float32, truncated with the sticky bit in the last place.

    Rounding this value to E4M3 gives the same result as rounding the float64
    value once, because float32 keeps at least two bits more than E4M3 at
    every E4M3 magnitude. It keeps a conversion through float32 inside
    ml_dtypes from rounding twice.
    """
    rounded = values.astype(np.float32)
    toward_zero = np.where(np.abs(rounded.astype(np.float64)) > np.abs(values),
                           np.nextafter(rounded, np.float32(0.0)), rounded)
    bits = toward_zero.view(np.uint32).copy()
    inexact = toward_zero.astype(np.float64) != values
    bits[inexact] |= 1
    return bits.view(np.float32)


def quantize_e4m3(raw, scale_word):
    """-F8 append of one BF16 row, the first row of the append table that applies.

    The product of a BF16 element and the float32 reciprocal is exact in
    float64. ml_dtypes rounds it to E4M3 after round_to_odd_float32. It turns
    values above 464 into NaN, so saturation is decided here from the
    magnitude first, and NaN elements and products are decided before it.
    """
    with np.errstate(divide="ignore", over="ignore", invalid="ignore"):
        scale = scale_value(scale_word)
        recip = np.float64(np.float32(1.0) / np.float32(scale))
        half = np.frombuffer(raw, dtype="<u2")
        values = half.view(ml_dtypes.bfloat16).astype(np.float64)
        zero = (half & 0x7F80) == 0
        values[zero] = 0.0
        sign = ((half >> 15) ^ (scale_word >> 31)).astype(np.uint8) << 7
        product = values * recip
        nan = ~zero & (np.isnan(values) | np.isnan(product))
        infinite = ~zero & ~nan & np.isinf(product)
        magnitude = np.where(zero | nan | infinite, 0.0, np.abs(product))
        codes = round_to_odd_float32(magnitude).astype(ml_dtypes.float8_e4m3fn).view(np.uint8)
        large = ~zero & ~nan & ~infinite & (magnitude > 464.0)
        codes = np.where(large | infinite, 0x7E, codes) | sign
        codes = np.where(nan, 0x00, codes).astype(np.uint8)
        saturated = nan | infinite | large
    return codes.tobytes(), int(saturated.sum())


def quantize(raw, scale):
    """-I8 append of one BF16 row with the page scale."""
    with np.errstate(divide="ignore", over="ignore", invalid="ignore"):
        recip = np.float64(np.float32(1.0) / np.float32(scale))
        values = bf16_values(raw)
        nan = np.isnan(values)
        product = values * recip
        rounded = np.rint(product)
        clamped = np.clip(np.nan_to_num(rounded, nan=0.0, posinf=127.0, neginf=-127.0), -127, 127)
        zero = (values == 0.0) & ~nan
        saturated = ~zero & (nan | np.isnan(product) | np.isinf(product) | (np.abs(rounded) > 127))
        clamped[zero | nan] = 0.0
    return clamped.astype(np.int8).tobytes(), int(saturated.sum())


# ---- Job ----
class Job:
    def __init__(self, case):
        d = int(case["descriptor"], 16)
        self.tag = bits(d, 0, 32)
        self.len = bits(d, 64, 21)
        self.kind = bits(d, 85, 1)
        self.tree = bits(d, 86, 1)
        self.append = bits(d, 87, 1)
        self.head = bits(d, 88, 8)
        self.scale = bits(d, 96, 32)
        self.qaddr, self.btaddr, self.scaddr, self.maskaddr, self.outaddr, self.apaddr = (
            bits(d, 128 + 64 * i, 64) for i in range(6))
        self.qp = (self.len - 1) // PAGE_TOKENS if self.len > 0 else 0


def address_bad(addr, align):
    return (addr >> 48) != 0 or addr % align != 0


def descriptor_bad(job, variant, heads):
    return (job.len > LEN_MAX or (job.len == 0 and job.append) or (job.tree and job.len == 0)
            or job.head >= heads or bits(job.scale, 23, 8) == 0xFF
            or address_bad(job.qaddr, 64) or address_bad(job.btaddr, 64)
            or address_bad(job.maskaddr, 128) or address_bad(job.outaddr, 64)
            or (variant != B16 and address_bad(job.scaddr, 64))
            or (job.append and address_bad(job.apaddr, 64)))


# ---- Mask ----
class Mask:
    """Mask header, the row words of a tree job and the leaf words.

    With TREE set, T sits in bits [40:36], only bits [63:41] are reserved,
    line 1 holds the row words and the leaf words start at line 2.
    """

    def __init__(self, memory, addr, job):
        header = memory.word(addr, 64)
        self.tree, self.len = job.tree, job.len
        self.win_en, self.bitmap = bits(header, 0, 1), bits(header, 1, 1)
        self.w, self.n, self.d, self.g = (bits(header, 8, 8), bits(header, 16, 8),
                                          bits(header, 24, 8), bits(header, 32, 4))
        self.t = bits(header, 36, 5)
        self.globals = [bits(header, 64 + 16 * g, 16) for g in range(8)]
        self.summary = bits(header, 256, 256)
        reserved = bits(header, 41, 23) if self.tree else bits(header, 36, 28)
        self.bad = (bits(header, 2, 6) != 0 or reserved != 0
                    or bits(header, 192, 64) != 0 or self.n > 64
                    or (self.n > 0 and not 1 <= self.d <= 64) or self.g > 8
                    or any(self.globals[g] > PAGE_MAX for g in range(min(self.g, 8)))
                    or (self.tree and not 1 <= self.t <= min(TREE_T_MAX, job.len)))
        self.first_leaf_line = 2 if self.tree else 1
        rows = memory.word(addr + 64, 32) if self.tree else 0
        self.rows = [bits(rows, 16 * r, 16) for r in range(16)]
        self.memory, self.addr = memory, addr

    def leaf_words(self, qp):
        """Set summary bits up to the query page's, with their leaf words."""
        words, k = {}, 0
        for i in range(256):
            if self.summary >> i & 1:
                if i <= qp // PAGE_TOKENS:
                    words[i] = self.memory.word(self.addr + 64 * self.first_leaf_line + 8 * k, 8)
                k += 1
        return words

    def selected(self, qp):
        """Pages that the window, dilated, global and bitmap rules select."""
        pages = np.zeros(qp + 1, dtype=bool)
        if self.win_en:
            pages[max(0, qp - self.w):] = True
        strides = qp - self.d * np.arange(1, self.n + 1)
        pages[strides[strides >= 0]] = True
        for g in range(min(self.g, 8)):
            if self.globals[g] <= qp:
                pages[self.globals[g]] = True
        if self.bitmap:
            for i, word in self.leaf_words(qp).items():
                for j in range(64):
                    if word >> j & 1 and 64 * i + j <= qp:
                        pages[64 * i + j] = True
        return pages

    def block_pages(self, qp):
        """Pages that hold a token of the tree block."""
        if not self.tree:
            return set()
        first = self.len - self.t
        return set(range(first // PAGE_TOKENS, qp + 1))

    def visited(self, qp):
        pages = self.selected(qp)
        for page in self.block_pages(qp):
            pages[page] = True
        return [int(p) for p in np.flatnonzero(pages)]

    def page_fields(self, qp):
        """block_only and j0 of every visited page."""
        selected, block = self.selected(qp), self.block_pages(qp)
        fields = []
        for page in self.visited(qp):
            j0 = PAGE_TOKENS * page - (self.len - self.t) if page in block else J0_NONE
            fields.append((int(self.tree and not selected[page]), j0))
        return fields

    def seen(self, qp, page, valid):
        """Rows by tokens of one page: which row sees which valid token."""
        seen = np.ones((16, valid), dtype=bool)
        if not self.tree:
            return seen
        selected = self.selected(qp)[page]
        first = self.len - self.t
        for t in range(valid):
            i = PAGE_TOKENS * page + t
            if i >= first:
                seen[:, t] = [self.rows[r] >> (i - first) & 1 for r in range(16)]
            else:
                seen[:, t] = selected
        return seen


# ---- Recomputation ----
class Prediction:
    def __init__(self):
        self.status, self.pages, self.visited = ST_OK, 0, []
        self.saturations, self.append, self.append_optional = 0, None, False
        self.result = self.lse = None
        self.nan_k, self.nan_v, self.scale_out_of_range = False, [], False
        self.tree, self.tree_t, self.rows, self.block_only, self.j0 = None, 0, [0] * 16, [], []


def recompute(case):
    memory, job = Memory(case), Job(case)
    variant, heads, kv_base = case["variant"], case["kv_heads"], int(case["kv_base"], 16)
    page_shift = 15 if variant == B16 else 14
    out = Prediction()

    def fail(status, pages=0):
        out.status, out.pages = status, pages
        return out

    if case["desc_read_err"]:
        return fail(ST_BUSERR)
    if descriptor_bad(job, variant, heads):
        return fail(ST_BADDESC)

    # Mask, append source and Q
    mask = None
    if job.len > 0:
        # The header read is line 0, and line 1 as well in a tree job
        if memory.read_fails(job.maskaddr, 2 if job.tree else 1):
            return fail(ST_BUSERR)
        mask = Mask(memory, job.maskaddr, job)
        if job.tree:
            out.tree_t, out.rows = mask.t, mask.rows
        if mask.bad:
            return fail(ST_BADDESC)
        out.visited = mask.visited(job.qp)
        if job.tree:
            out.tree = mask
            out.block_only = [block_only for block_only, _ in mask.page_fields(job.qp)]
            out.j0 = [j0 for _, j0 in mask.page_fields(job.qp)]
        if mask.bitmap:
            # Leaf line k is needed when c > 8 (k - first leaf line)
            count, last = len(mask.leaf_words(job.qp)), mask.first_leaf_line + job.qp // 512
            for k in range(mask.first_leaf_line, last + 1):
                if count > 8 * (k - mask.first_leaf_line) and memory.read_fails(
                        job.maskaddr + 64 * k, 1):
                    return fail(ST_BUSERR)
    if job.append and memory.read_fails(job.apaddr, 8):
        return fail(ST_BUSERR)
    if memory.read_fails(job.qaddr, 64):
        return fail(ST_BUSERR)

    def translate(page):
        """Status, page address and scales of one logical page."""
        entry_addr = job.btaddr + 4 * page
        scale_addr = job.scaddr + 8 * (page * heads + job.head)
        if memory.read_fails(entry_addr & ~63, 1):
            return ST_BUSERR, None
        if variant != B16 and memory.read_fails(scale_addr & ~63, 1):
            return ST_BUSERR, None
        entry = memory.word(entry_addr, 4)
        if not entry >> 31:
            return ST_FAULT, None
        addr = (kv_base + (((entry & 0x7FFFFFFF) * heads + job.head) << page_shift)) % (1 << 48)
        scales = (0x3F800000, 0x3F800000)
        if variant != B16:
            scales = (memory.word(scale_addr, 4), memory.word(scale_addr + 4, 4))
        return ST_OK, (addr, scales)

    def append_bytes(page):
        addr, (kscale, vscale) = page
        slot = (job.len - 1) % PAGE_TOKENS
        source = memory.read(job.apaddr, 512)
        if variant == F8:
            kbytes, ksat = quantize_e4m3(source[:256], kscale)
            vbytes, vsat = quantize_e4m3(source[256:], vscale)
            return (addr + 128 * slot, kbytes, addr + 8192 + 128 * slot, vbytes, ksat + vsat)
        if variant == I8:
            kbytes, ksat = quantize(source[:256], scale_value(kscale))
            vbytes, vsat = quantize(source[256:], scale_value(vscale))
            return (addr + 128 * slot, kbytes, addr + 8192 + 128 * slot, vbytes, ksat + vsat)
        return (addr + 256 * slot, source[:256], addr + 16384 + 256 * slot, source[256:], 0)

    def append_fails(data):
        return memory.write_fails(data[0], len(data[1])) or memory.write_fails(data[2], len(data[3]))

    def optional_append(failed_index):
        """Append that a failed KV read below the tail may not stop."""
        later = [page for page in out.visited[failed_index + 1:]]
        if job.qp not in later:
            later.append(job.qp)
        for page in later:
            status, info = translate(page)
            if status != ST_OK:
                return
        data = append_bytes(info)
        if not append_fails(data):
            out.append, out.append_optional, out.saturations = data, True, data[4]

    # Pages in ascending order, then the append of an unvisited tail
    kv_lines = 512 if variant == B16 else 256
    translated = []
    for index, page in enumerate(out.visited):
        status, info = translate(page)
        if status != ST_OK:
            return fail(status, index)
        translated.append(info)
        if job.append and page == job.qp:
            out.append = append_bytes(info)
            if append_fails(out.append):
                out.saturations = out.append[4]
                return fail(ST_BUSERR, index)
        if memory.read_fails(info[0], kv_lines):
            if job.append and page < job.qp:
                optional_append(index)
            return fail(ST_BUSERR, index)
    if job.append and job.qp not in out.visited:
        status, info = translate(job.qp)
        if status != ST_OK:
            return fail(status, len(out.visited))
        out.append = append_bytes(info)
        if append_fails(out.append):
            out.saturations = out.append[4]
            return fail(ST_BUSERR, len(out.visited))
    out.pages = len(out.visited)
    if out.append:
        out.saturations = out.append[4]
    if memory.write_fails(job.outaddr, OUT_BEATS * 64):
        return fail(ST_BUSERR, len(out.visited))
    if not out.visited:
        return out

    # FP64 attention over the valid tokens of the visited pages
    q = bf16_values(memory.read(job.qaddr, 4096)).reshape(16, 128)
    keys, values, key_nan, value_nan, seen, token_in_range = [], [], [], [], [], []
    for page, (addr, (kword, vword)) in zip(out.visited, translated):
        valid = job.len - PAGE_TOKENS * job.qp if page == job.qp else PAGE_TOKENS
        if out.tree:
            seen.append(out.tree.seen(job.qp, page, valid))
        token_in_range.append(np.ones(valid, dtype=bool))
        if variant != B16:
            kscale, vscale = scale_value(kword), scale_value(vword)
            if not (scale_in_range(kscale) and scale_in_range(vscale)):
                out.scale_out_of_range = True
                token_in_range[-1][:] = False
            k = kv8_values(memory.read(addr, 128 * valid), variant).reshape(valid, 128)
            v = kv8_values(memory.read(addr + 8192, 128 * valid), variant).reshape(valid, 128)
            if job.append and page == job.qp:
                k[-1] = kv8_values(out.append[1], variant)
                v[-1] = kv8_values(out.append[3], variant)
            key_nan.append(np.isnan(k))
            value_nan.append(np.isnan(v))
            with np.errstate(invalid="ignore"):
                k, v = k * kscale, v * vscale
        else:
            k = bf16_values(memory.read(addr, 256 * valid)).reshape(valid, 128)
            v = bf16_values(memory.read(addr + 16384, 256 * valid)).reshape(valid, 128)
            if job.append and page == job.qp:
                k[-1] = bf16_values(out.append[1])
                v[-1] = bf16_values(out.append[3])
            key_nan.append(np.isnan(k))
            value_nan.append(np.isnan(v))
        keys.append(k)
        values.append(v)
    keys, values = np.concatenate(keys), np.concatenate(values)
    if out.tree:
        return tree_attention(out, q, keys, values, np.concatenate(seen, axis=1),
                              np.concatenate(key_nan), np.concatenate(value_nan),
                              np.concatenate(token_in_range), job)
    # NaN elements are counted before the scales, which can be NaN themselves
    out.nan_k = bool(np.concatenate(key_nan).any())
    out.nan_v = [int(d) for d in np.flatnonzero(np.concatenate(value_nan).any(axis=0))]
    # NaN spreads as the interface specification has it: a NaN key makes
    # every score, result and log-sum-exp NaN, a NaN value only its column
    with np.errstate(invalid="ignore", over="ignore"):
        scores = fp32_value(job.scale) * (q @ keys.T)
        peak = scores.max(axis=1, keepdims=True)
        weights = np.exp(scores - peak)
        sums = weights.sum(axis=1)
        out.result = (weights @ values) / sums[:, None]
        out.lse = peak[:, 0] + np.log(sums)
    return out


def tree_attention(out, q, keys, values, seen, key_nan, value_nan, in_range, job):
    """FP64 attention of a tree job, each row over the tokens that it sees.

    A hidden token adds nothing, whatever its K and V hold, and a NaN
    reaches only the rows that see its token. A row that sees no token gets
    zero results and a log-sum-exp of negative infinity. A row leaves the
    scale range of the bound only through a page on which it sees a token.
    """
    out.scale_out_of_range = False
    out.row_out_of_range = (seen & ~in_range[None, :]).any(axis=1)
    out.row_nan_k = (seen & key_nan.any(axis=1)[None, :]).any(axis=1)
    out.row_nan_v = (seen[:, :, None] & value_nan[None, :, :]).any(axis=1)
    out.row_empty = ~seen.any(axis=1)
    with np.errstate(invalid="ignore", over="ignore", divide="ignore"):
        scores = np.where(seen, fp32_value(job.scale) * (q @ keys.T), -np.inf)
        peak = scores.max(axis=1, keepdims=True)
        weights = np.where(seen, np.exp(scores - peak), 0.0)
        sums = weights.sum(axis=1)
        terms = np.where(seen[:, :, None], weights[:, :, None] * values[None, :, :], 0.0)
        out.result = terms.sum(axis=1) / sums[:, None]
        out.lse = peak[:, 0] + np.log(sums)
    out.result[out.row_empty] = 0.0
    out.lse[out.row_empty] = -np.inf
    return out


# ---- Merge jobs ----
class MergePrediction:
    def __init__(self):
        self.status, self.pages, self.fail_op, self.saturations = ST_OK, 0, OP_NONE, 0
        self.partial_check = self.fail_partial = -1
        self.partials, self.reads = [], []
        self.result = self.lse = None


def merge_descriptor_bad(job, heads):
    return (not 1 <= job.len <= MERGE_K_MAX or job.append or job.tree or job.head >= heads
            or address_bad(job.qaddr, 64) or address_bad(job.outaddr, 64))


def split_at_4k(addr, beats):
    """One burst, or two where it would cross a 4 KiB boundary."""
    room = (4096 - addr % 4096) // 64
    if beats <= room:
        return [(addr, beats)]
    return [(addr, room), (addr + 64 * room, beats - room)]


def partial_bursts(addr, index):
    bursts = [((addr + 4096) % (1 << 48), 1, OP_LSE_READ)]
    for n in range(4):
        for start, beats in split_at_4k((addr + 1024 * n) % (1 << 48), 16):
            bursts.append((start, beats, OP_PARTIAL_READ))
    return [[start, beats, op, index, 1] for start, beats, op in bursts]


def recompute_merge(case):
    memory, job, heads = Memory(case), Job(case), case["kv_heads"]
    out = MergePrediction()

    def fail(status, pages, op):
        out.status, out.pages, out.fail_op = status, pages, op
        return out

    if case["desc_read_err"]:
        out.status = ST_BUSERR
        return out
    if merge_descriptor_bad(job, heads):
        return fail(ST_BADDESC, 0, OP_DESC_CHECK)

    # List, read whole, then its K entries checked
    lines = -(-job.len // 8)
    out.reads = [[start, beats, OP_LIST_READ, -1, 1]
                 for start, beats in split_at_4k(job.qaddr, lines)]
    if memory.read_fails(job.qaddr, lines):
        return fail(ST_BUSERR, 0, OP_LIST_READ)
    entries = [memory.word(job.qaddr + 8 * e, 8) for e in range(job.len)]
    out.partials = [entry & ((1 << 48) - 1) for entry in entries]
    bad = [e for e, entry in enumerate(entries) if address_bad(entry, 64)]
    if bad:
        out.partial_check = bad[0]
        return fail(ST_BADDESC, 0, OP_LIST_CHECK)

    # Partials in list order. A failing partial needs its bursts up to the
    # first one that fails, and up to three later partials may hold the
    # other buffers.
    for index, addr in enumerate(out.partials):
        bursts = partial_bursts(addr, index)
        lse_fails = memory.read_fails(addr + 4096, 1)
        if not lse_fails and not memory.read_fails(addr, 64):
            out.reads += bursts
            continue
        first = next(i for i, burst in enumerate(bursts) if memory.read_fails(burst[0], burst[1]))
        for i, burst in enumerate(bursts):
            burst[4] = int(i <= first)
        out.reads += bursts
        for later in range(index + 1, min(index + MERGE_BUFFERS, job.len)):
            out.reads += [burst[:4] + [0] for burst in partial_bursts(out.partials[later], later)]
        out.fail_partial = index
        return fail(ST_BUSERR, index, OP_LSE_READ if lse_fails else OP_PARTIAL_READ)
    if memory.write_fails(job.outaddr, OUT_BEATS * 64):
        return fail(ST_BUSERR, job.len, OP_RESULT_WRITE)
    out.pages = job.len

    raw = [memory.read(addr, 4160) for addr in out.partials]
    results = np.stack([bf16_values(part[:4096]).reshape(16, 128) for part in raw])
    lse_words = np.stack([np.frombuffer(part[4096:], dtype="<u4") for part in raw])
    lse = lse_words.view(np.float32).astype(np.float64)
    lse[(lse_words & 0x7F800000) == 0] = 0.0
    merge_rows(out, lse, results)
    return out


def merge_rows(out, lse, results):
    """FP64 merge in natural-log units, each partial classified by the float32
    product y of its log-sum-exp and log2(e). NaN and infinite elements follow
    float32 exp2 arguments, where one below -126 gives a weight or alpha of +0.
    """
    smallest, largest_fp32 = 2.0 ** -126, float(np.finfo(np.float32).max)

    def tiny(values):
        return (values != 0.0) & (np.abs(values) < smallest)

    with np.errstate(over="ignore", invalid="ignore", divide="ignore", under="ignore"):
        y = lse.astype(np.float32) * np.array([LOG2E_FP32], dtype=np.uint32).view(np.float32)[0]
        y = np.where(np.abs(y) < np.float32(smallest), np.float32(0.0), y)
        finite_lse = np.isfinite(lse)
        largest = np.where(finite_lse, lse, -np.inf).max(axis=0)
        out_of_range = np.any(np.isnan(lse) | (lse == np.inf)
                              | (finite_lse & (largest - lse > 87.0))
                              | (finite_lse & ~np.isfinite(y)), axis=0)
        out.row_nan = np.any(np.isnan(y) | (y == np.inf), axis=0)
        active = np.isfinite(y)
        top = np.full(16, -np.inf, dtype=np.float32)
        nan_state = np.zeros((16, 128), dtype=bool)
        inf_state = np.zeros((16, 128), dtype=int)
        peak, total, acc = np.full(16, -np.inf), np.zeros(16), np.zeros((16, 128))
        for e in range(len(lse)):
            live = active[e]
            new_top = np.where(live, np.maximum(top, y[e]), top)
            alpha_zero = live & (new_top != top) & ((top - new_top) < -126.0)
            weight_zero = live & ((y[e] - new_top) < -126.0)
            top = new_top
            killed = alpha_zero[:, None] & (inf_state != 0)
            nan_state |= killed
            inf_state[killed] = 0

            values = results[e]
            special = live[:, None] & ~np.isfinite(values)
            out_of_range |= special.any(axis=1)
            sign = np.where(values < 0, 2, 1)
            to_nan = special & (np.isnan(values) | weight_zero[:, None] | (inf_state == 3 - sign))
            nan_state |= to_nan
            inf_state[to_nan] = 0
            to_inf = special & ~to_nan & ~nan_state
            inf_state[to_inf] = sign[to_inf]

            rise = live & (lse[e] > peak)
            alpha = np.where(rise, np.where(total == 0.0, 0.0, np.exp(peak - lse[e])), 1.0)
            total, acc = total * alpha, acc * alpha[:, None]
            peak = np.where(rise, lse[e], peak)
            weight = np.where(live, np.exp(lse[e] - peak), 0.0)
            total = total + weight
            product = np.where(live[:, None] & np.isfinite(values), weight[:, None] * values, 0.0)
            acc = acc + product
            out_of_range |= (live & (weight < smallest)) | (total > largest_fp32)
            out_of_range |= np.any(tiny(product) | tiny(acc) | (np.abs(acc) > largest_fp32),
                                   axis=1)
        out.row_empty = ~out.row_nan & (peak == -np.inf)
        out.result = np.where(nan_state, np.nan, np.where(
            inf_state == 1, np.inf, np.where(inf_state == 2, -np.inf, acc / total[:, None])))
        out.result[out.row_empty] = 0.0
        out.result[out.row_nan] = np.nan
        out.lse = np.where(out.row_nan, np.nan,
                           np.where(out.row_empty, -np.inf, peak + np.log(total)))
    out.result_nan = nan_state & ~out.row_nan[:, None]
    out.result_inf = np.where(out.row_nan[:, None], 0, inf_state)
    out.out_of_range = out_of_range
    out.results = results


def whole_bound(out, whole):
    """Bound of each row against FP64 attention over the whole context."""
    whole_lse = np.array([hex_double(value) for value in whole["lse"]])
    part_lse = np.array([[hex_double(text[16 * r:16 * r + 16]) for r in range(16)]
                         for text, _ in whole["parts"]])
    part_norm = np.array([[hex_double(text[16 * r:16 * r + 16]) for r in range(16)]
                          for _, text in whole["parts"]])
    finite = np.isfinite(part_lse)
    epsilon = np.maximum(2.0 ** -8, np.where(finite, np.abs(part_lse), 0.0).max(axis=0) / 4096.0)
    written = np.sqrt((out.results ** 2).sum(axis=2))
    with np.errstate(invalid="ignore"):
        terms = np.exp(part_lse - whole_lse) * (np.where(part_norm == 0.0, 1.0, part_norm) / 256.0
                                                + np.expm1(2.0 * epsilon) * written)
    merged = np.sqrt((out.result ** 2).sum(axis=1))
    return merged / 256.0 + np.where(finite, terms, 0.0).sum(axis=0)


def compare_merge(case):
    notes = []
    expect, job = case["expect"], Job(case)
    out = recompute_merge(case)
    if (out.status, out.pages) != (expect["status"], expect["pages"]):
        notes.append(f"status {out.status} pages {out.pages} against "
                     f"{expect['status']} {expect['pages']}")
    record = record_of(case, job, out)
    if record != int(expect["record"], 16):
        notes.append(f"record {record:032x} against {expect['record']}")
    if case["desc_read_err"]:
        return notes
    if not expect.get("merge"):
        return notes + ["model does not predict a merge"]
    for name in ("fail_op", "partial_check", "fail_partial"):
        if getattr(out, name) != expect[name]:
            notes.append(f"{name} {getattr(out, name)} against {expect[name]}")
    if out.partials != [int(addr, 16) for addr in expect["partials"]]:
        notes.append("partial list differs")
    model_reads = [[int(burst[0], 16)] + burst[1:] for burst in expect["reads"]]
    if out.reads != model_reads:
        index = next((i for i, (a, b) in enumerate(zip(out.reads, model_reads)) if a != b),
                     min(len(out.reads), len(model_reads)))
        notes.append(f"{len(out.reads)} read bursts against {len(model_reads)}, "
                     f"first difference at burst {index}")
    writes = out.result is not None
    if writes != bool(expect["writes_results"]):
        notes.append(f"results written {writes} against {bool(expect['writes_results'])}")
    if writes and expect["writes_results"]:
        notes += compare_merge_results(out, expect)
        outside = [int(r) for r in np.flatnonzero(out.out_of_range)]
        if outside != expect["out_of_range"]:
            notes.append(f"rows out of range {outside} against {expect['out_of_range']}")
        if "whole" in expect:
            notes += compare_whole(out, expect["whole"])
    return notes


def compare_whole(out, whole):
    """The model's bound, and the FP64 merge within it of the whole context."""
    notes = []
    bound = whole_bound(out, whole)
    model_bound = np.array([hex_double(value) for value in whole["bound"]])
    if not np.all(np.abs(bound - model_bound) <= RESULT_TOLERANCE * model_bound):
        row = int(np.argmax(np.abs(bound - model_bound) / model_bound))
        notes.append(f"whole-context bound of row {row} {bound[row]!r} "
                     f"against {model_bound[row]!r}")
    context = np.zeros((16, 128))
    for row, dim, value in whole["result"]:
        context[row, dim] = hex_double(value)
    error = np.sqrt(((out.result - context) ** 2).sum(axis=1))
    if not np.all(error <= bound):
        row = int(np.argmax(error / bound))
        notes.append(f"FP64 merge row {row} is {error[row] / bound[row]:.3f} bounds "
                     "from the whole context")
    return notes


def compare_merge_results(out, expect):
    notes = []
    rows = np.arange(16)
    nan_rows, empty_rows = list(rows[out.row_nan]), list(rows[out.row_empty])
    if nan_rows != expect["row_nan"] or empty_rows != expect["row_empty"]:
        notes.append(f"NaN rows {nan_rows} and rows at -inf {empty_rows} "
                     f"against {expect['row_nan']} and {expect['row_empty']}")
    live = ~out.row_nan
    nan_cells = [[int(r), int(d)] for r, d in np.argwhere(out.result_nan & live[:, None])]
    inf_cells = [[int(r), int(d), int(out.result_inf[r, d])]
                 for r, d in np.argwhere((out.result_inf != 0) & live[:, None])]
    if nan_cells != expect["result_nan"] or inf_cells != expect["result_inf"]:
        notes.append(f"NaN results {nan_cells} and Inf results {inf_cells} against "
                     f"{expect['result_nan']} and {expect['result_inf']}")

    # Values of the rows and dimensions that hold numbers
    model = np.zeros((16, 128))
    for row, dim, value in expect["result"]:
        model[row, dim] = hex_double(value)
    model_lse = np.array([hex_double(value) for value in expect["lse"]])
    numbers = (live & ~out.row_empty)[:, None] & ~out.result_nan & (out.result_inf == 0)
    result = np.where(numbers, out.result, 0.0)
    model = np.where(numbers, model, 0.0)
    if not np.all(np.isfinite(result)):
        notes.append("a recomputed result that should be a number is not")
    row_scale = np.maximum(np.abs(model).max(axis=1, keepdims=True), np.finfo(float).tiny)
    error = np.abs(result - model) / np.maximum(np.abs(model), row_scale)
    if not np.all(error <= RESULT_TOLERANCE):
        row, dim = np.unravel_index(np.nanargmax(error), error.shape)
        notes.append(f"merge result [{row}][{dim}] {result[row, dim]!r} "
                     f"against {model[row, dim]!r}")
    same_special = np.all(np.isnan(model_lse[out.row_nan])) and np.all(
        model_lse[out.row_empty] == -np.inf) and np.all(out.lse[out.row_empty] == -np.inf)
    normal = live & ~out.row_empty
    lse_error = (np.abs(out.lse[normal] - model_lse[normal])
                 / np.maximum(np.abs(model_lse[normal]), 1.0))
    if not same_special or not np.all(lse_error <= RESULT_TOLERANCE):
        notes.append(f"merge log-sum-exps {out.lse!r} against {model_lse!r}")
    return notes


# ---- Comparison ----
def record_of(case, job, out):
    tag = 0 if case["desc_read_err"] else job.tag
    return (tag | out.status << 32 | case["ring_urgent"] << 36 | case["ring_index"] << 48
            | out.pages << 64 | out.saturations << 80)


def compare(case):
    notes = []
    expect = case["expect"]
    job = Job(case)
    if job.kind:
        return compare_merge(case)
    out = recompute(case)

    if out.visited != expect["visited"]:
        notes.append(f"visited pages {out.visited} against {expect['visited']}")
    if (out.status, out.pages) != (expect["status"], expect["pages"]):
        notes.append(f"status {out.status} pages {out.pages} against "
                     f"{expect['status']} {expect['pages']}")
    if bool(expect.get("tree", 0)) != bool(job.tree):
        notes.append(f"tree {expect.get('tree', 0)} against TREE {job.tree}")
    if job.tree:
        for name in ("t", "rows", "block_only", "j0"):
            ours = {"t": out.tree_t, "rows": out.rows, "block_only": out.block_only,
                    "j0": out.j0}[name]
            if ours != expect.get(name):
                notes.append(f"tree {name} {ours} against {expect.get(name)}")
    model_record = int(expect["record"], 16)
    record = record_of(case, job, out)
    if record != model_record:
        notes.append(f"record {record:032x} against {model_record:032x}")

    # Append bytes
    if expect["append_written"] or expect["append_optional"]:
        if out.append is None:
            notes.append("model appends, recomputation does not")
        else:
            for name, addr, data in (("K", 0, 1), ("V", 2, 3)):
                if (int(expect[f"append_{name.lower()}_addr"], 16) != out.append[addr]
                        or bytes.fromhex(expect[f"append_{name.lower()}"]) != out.append[data]):
                    notes.append(f"append {name} row differs")
    elif out.append is not None and (out.status == ST_OK or out.append_optional):
        notes.append("recomputation appends, model does not")
    if out.append_optional != bool(expect["append_optional"]):
        notes.append(f"optional append {out.append_optional} against "
                     f"{bool(expect['append_optional'])}")

    # Results
    writes = out.status == ST_OK and out.result is not None
    if writes != bool(expect["writes_results"]):
        notes.append(f"results written {writes} against {bool(expect['writes_results'])}")
    zero = out.status == ST_OK and not out.visited
    if zero != bool(expect["zero_results"]):
        notes.append(f"zero results {zero} against {bool(expect['zero_results'])}")
    if writes and expect["writes_results"]:
        notes += compare_tree_results(out, expect) if job.tree else compare_results(out, expect)
    return notes


def compare_tree_results(out, expect):
    """Rows that see no token and NaN rows and cells exactly, then the numbers."""
    notes = []
    rows = np.arange(16)
    empty, nan_k = [int(r) for r in rows[out.row_empty]], [int(r) for r in rows[out.row_nan_k]]
    nan_v = [[int(r), int(d)] for r, d in np.argwhere(out.row_nan_v & ~out.row_nan_k[:, None])]
    if (empty, nan_k, nan_v) != (expect["row_empty"], expect["row_nan_k"], expect["row_nan_v"]):
        notes.append(f"rows without tokens {empty}, NaN K rows {nan_k} and NaN V cells {nan_v} "
                     f"against {expect['row_empty']}, {expect['row_nan_k']} and "
                     f"{expect['row_nan_v']}")
    if expect.get("nan_k") or expect.get("nan_v") or expect.get("scale_out_of_range"):
        notes.append("a tree job lists NaN elements or the scale range for every row")
    outside = [int(r) for r in rows[out.row_out_of_range]]
    if outside != expect["row_out_of_range"]:
        notes.append(f"rows outside the scale range {outside} against "
                     f"{expect['row_out_of_range']}")
    model = np.zeros((16, 128))
    for row, dim, value in expect["result"]:
        model[row, dim] = hex_double(value)
    numbers = (~out.row_nan_k & ~out.row_out_of_range)[:, None] & ~out.row_nan_v
    if not np.array_equal(np.isnan(out.result) & numbers, np.zeros((16, 128), dtype=bool)):
        notes.append("a tree result that should be a number is NaN")
    if not np.array_equal(np.isnan(model) & numbers, np.isnan(out.result) & numbers):
        notes.append("NaN results differ from the model's")
    result, model = np.where(numbers, out.result, 0.0), np.where(numbers, model, 0.0)
    row_scale = np.maximum(np.abs(model).max(axis=1, keepdims=True), np.finfo(float).tiny)
    error = np.abs(result - model) / np.maximum(np.abs(model), row_scale)
    if not np.all(error <= RESULT_TOLERANCE):
        row, dim = np.unravel_index(np.nanargmax(error), error.shape)
        notes.append(f"result [{row}][{dim}] {result[row, dim]!r} against {model[row, dim]!r}")
    model_lse = np.array([hex_double(value) for value in expect["lse"]])
    normal = ~out.row_empty & ~out.row_nan_k & ~out.row_out_of_range
    lse_error = np.abs(out.lse[normal] - model_lse[normal]) / np.maximum(
        np.abs(model_lse[normal]), 1.0)
    special = (np.all(model_lse[out.row_empty] == -np.inf)
               and np.all(np.isnan(model_lse[out.row_nan_k])))
    if not special or not np.all(lse_error <= RESULT_TOLERANCE):
        notes.append(f"log-sum-exps {out.lse!r} against {model_lse!r}")
    return notes


def compare_results(out, expect):
    """NaN flags exactly, then results and log-sum-exp where they are numbers."""
    notes = []
    flags = (out.nan_k, out.nan_v, out.scale_out_of_range)
    model_flags = (bool(expect.get("nan_k", 0)), expect.get("nan_v", []),
                   bool(expect.get("scale_out_of_range", 0)))
    if flags != model_flags:
        notes.append(f"NaN K, NaN V dimensions and scale range {flags} against {model_flags}")
    if out.nan_k:
        if not np.all(np.isnan(out.result)) or not np.all(np.isnan(out.lse)):
            notes.append("a NaN key leaves a number among the results")
        return notes
    if out.scale_out_of_range:
        return notes
    nan_columns = np.zeros(128, dtype=bool)
    nan_columns[out.nan_v] = True
    if not np.array_equal(np.isnan(out.result), np.broadcast_to(nan_columns, (16, 128))):
        notes.append("NaN results lie outside the NaN V dimensions")
    model = np.zeros((16, 128))
    for row, dim, value in expect["result"]:
        model[row, dim] = hex_double(value)
    if not np.array_equal(np.isnan(model), np.isnan(out.result)):
        notes.append("NaN results differ from the model's")
    result = np.where(nan_columns, 0.0, out.result)
    model = np.where(nan_columns, 0.0, model)
    row_scale = np.maximum(np.abs(model).max(axis=1, keepdims=True), np.finfo(float).tiny)
    error = np.abs(result - model) / np.maximum(np.abs(model), row_scale)
    if not np.all(error <= RESULT_TOLERANCE):
        row, dim = np.unravel_index(np.nanargmax(error), error.shape)
        notes.append(f"result [{row}][{dim}] {result[row, dim]!r} against {model[row, dim]!r}")
    model_lse = np.array([hex_double(value) for value in expect["lse"]])
    lse_error = np.abs(out.lse - model_lse) / np.maximum(np.abs(model_lse), 1.0)
    if not np.all(lse_error <= RESULT_TOLERANCE):
        row = int(np.nanargmax(lse_error))
        notes.append(f"log-sum-exp row {row} {out.lse[row]!r} against {model_lse[row]!r}")
    return notes


def main():
    here = pathlib.Path(__file__).resolve().parent
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("paths", nargs="*", type=pathlib.Path,
                        default=[here.parent / "tests" / "cases"],
                        help="case files or folders of them")
    args = parser.parse_args()
    files = []
    for path in args.paths:
        files += sorted(path.glob("*.json")) if path.is_dir() else [path]
    if not files:
        print("no case found")
        return 1

    passed = failed = 0
    for path in files:
        case = json.loads(path.read_text())
        notes = compare(case)
        if notes:
            failed += 1
            print(f"FAIL   {case['case']}")
            for note in notes:
                print(f"       {note}")
        else:
            passed += 1
            print(f"PASS   {case['case']}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
