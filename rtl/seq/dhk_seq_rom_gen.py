#!/usr/bin/env python3
import ast
import io
import os
import re
import sys

UNITS = ["dma", "poly", "pams", "decode", "mkeccak", "xof", "rng", "cbd", "keyslot"]

PSETS = {
    512: dict(code="PSET_512", k=2, eta1=3, eta2=2, du=10, dv=4, j_blocks=6, j_words=96),
    768: dict(code="PSET_768", k=3, eta1=2, eta2=2, du=10, dv=4, j_blocks=9, j_words=136),
    1024: dict(code="PSET_1024", k=4, eta1=2, eta2=2, du=11, dv=5, j_blocks=12, j_words=196),
}

DELAY_MAX = (1 << 13) - 1
WINDOWS = 4
N = 256


# Checks stop the script through fail(), never an assert, which python3 -O would drop
def fail(message):
    sys.exit("dhk_seq_rom_gen.py: " + message)


# UNIT PACKAGES
# Every latency below is a localparam of its unit's package, read from lines of the form
# "localparam int [unsigned] NAME = expression;". An expression may use integers, names
# read the same way, $bits of a "typedef logic [W-1:0]" type, parentheses and + - * /. A
# name that cannot be found or evaluated stops the generator.
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
PACKAGES = ["pkg/dhk_pkg.sv", "lib/dhk_keccak_pkg.sv", "seq/dhk_seq_pkg.sv", "poly/dhk_poly_pkg.sv", "dma/dhk_dma_pkg.sv", "xof/dhk_xof_pkg.sv",
            "mkeccak/dhk_mkeccak_pkg.sv", "pams/dhk_lane_pkg.sv", "pams/dhk_pams_pkg.sv",
            "decode/dhk_decode_pkg.sv", "cbd/dhk_cbd_pkg.sv", "keyslot/dhk_keyslot_pkg.sv",
            "rng/dhk_rng_pkg.sv"]
LOCALPARAM = re.compile(r"^\s*localparam\s+int(?:\s+unsigned)?\s+([A-Z][A-Z0-9_]*)\s*=\s*([^;]+);")
TYPEDEF = re.compile(r"^\s*typedef\s+logic\s*\[([^:\]]+):\s*0\s*\]\s*(\w+)\s*;")


class Packages:
    def __init__(self):
        self.text = {}
        self.values = {}
        for package in PACKAGES:
            with open(os.path.join(ROOT, "rtl", package)) as source:
                for line in source:
                    match = LOCALPARAM.match(line)
                    if match:
                        self.text[match.group(1)] = (match.group(2).strip(), package)
                    match = TYPEDEF.match(line)
                    if match:
                        self.text["BITS_" + match.group(2)] = ("%s + 1" % match.group(1), package)

    def __getitem__(self, name):
        if name not in self.values:
            if name not in self.text:
                fail("%s is not a localparam of the unit packages" % name)
            text, package = self.text[name]
            expression = re.sub(r"\$bits\((\w+)\)", r"BITS_\1", text)
            expression = re.sub(r"(?<=\d)_(?=\d)", "", expression)
            try:
                self.values[name] = self.evaluate(ast.parse(expression, mode="eval").body)
            except (SyntaxError, ValueError) as error:
                fail("cannot evaluate %s = %s in %s (%s)" % (name, text, package, error))
        return self.values[name]

    def evaluate(self, node):
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.Name):
            return self[node.id]
        if isinstance(node, ast.UnaryOp) and isinstance(node.op, ast.USub):
            return -self.evaluate(node.operand)
        if isinstance(node, ast.BinOp):
            left = self.evaluate(node.left)
            right = self.evaluate(node.right)
            if isinstance(node.op, ast.Add):
                return left + right
            if isinstance(node.op, ast.Sub):
                return left - right
            if isinstance(node.op, ast.Mult):
                return left * right
            if isinstance(node.op, ast.Div):
                return int(left / right)
        raise ValueError("unsupported expression")


PKG = Packages()

# UNIT TIMING, cycles from the command
POLY_LATENCY = dict(NTT=PKG["LATENCY_NTT"], INTT=PKG["LATENCY_NTT"], MUL=PKG["LATENCY_MUL"],
                    ADD=PKG["LATENCY_LANES"], SUB=PKG["LATENCY_LANES"], NEG=PKG["LATENCY_LANES"],
                    LOAD=PKG["LATENCY_LOAD"], STORE=PKG["LATENCY_STORE"], CLEAR=PKG["LATENCY_CLEAR"],
                    LOAD_HALF=PKG["LATENCY_LOAD_HALF"], LOAD_SPLIT=PKG["LATENCY_LOAD_SPLIT"])
POLY_IN = PKG["STREAM_IN_START"]  # input coefficient k at 7 + k
POLY_OUT = PKG["STREAM_OUT_START"]  # o_out coefficient k at 5 + k
POLY_PUB_OUT = PKG["PUB_OUT_START"]  # o_pub coefficient k at 6 + k
DMA_ITEM = PKG["STREAM_LATENCY"]  # STREAM item j at 4 + j
XOF_LATENCY = dict(SAMPLE=PKG["XOF_SAMPLE_LATENCY"], DRAIN=PKG["XOF_DRAIN_LATENCY"])
XOF_OUT = PKG["XOF_COEF_START"]  # A-hat coefficient c at 3 + c
XOF_PERMUTE = PKG["XOF_PERMUTE_CYCLES"]
MK_G = PKG["MK_G_LATENCY"]
MK_G_RHO = PKG["MK_G_RHO_LATENCY"]  # G of key generation, rho on o_rho in its o_done cycle
MK_CLEAR_ENABLE = PKG["MK_CLEAR_LATENCY"] + 1
MK_SEED = PKG["MK_SEED_START"]  # i_seed lane l sampled at 1 + l
MK_BLOCK = PKG["MK_BLOCK_CYCLES"]  # J block spacing
MK_PUB = PKG["MK_PUB_START"]
MK_PRF_FIRST_LANE = PKG["MK_PRF_FIRST_LANE"]
LANE_LATENCY = PKG["LANE_LATENCY"]
DECODE_ENABLE = POLY_OUT + N + PKG["DECODE_MSG_LATENCY"]  # through o_msg_valid
PAMS_ROW_ENABLE = POLY_OUT + N + LANE_LATENCY + PKG["PAMS_MATCH_LATENCY"]  # into the match flag
PAMS_SELECT_LATENCY = PKG["PAMS_SELECT_LATENCY"]  # SELECT to o_key_valid
DMA_PACK_DONE = POLY_PUB_OUT + N - 1 + PKG["PACK_DONE_LATENCY"]  # from the POLY_STORE
KS_FREE = dict(READ_S=PKG["KS_READ_S_FREE"], READ_T=PKG["KS_READ_T_FREE"],
               READ_Z=PKG["KS_READ_WORDS_FREE"], READ_HEK=PKG["KS_READ_WORDS_FREE"],
               READ_RHO=PKG["KS_READ_WORDS_FREE"], ZEROIZE=PKG["KS_ZEROIZE_LATENCY"],
               COMMIT=PKG["KS_CONTROL_LATENCY"], DISCARD=PKG["KS_CONTROL_LATENCY"],
               OPEN=PKG["KS_CONTROL_LATENCY"])
KS_S_OUT = PKG["KS_S_START"]  # o_s coefficient n at 4 + n
KS_T_OUT = PKG["KS_T_START"]
KS_Z_OUT = PKG["KS_Z_START"]
KS_WORD_OUT = PKG["KS_WORD_START"]
KS_FILL_WORDS_DONE = PKG["KS_FILL_WORDS_DONE"]
KS_LOAD_DONE = PKG["KS_LOAD_DONE_AFTER_BEAT"]
KS_FILL_T_DONE = PKG["KS_FILL_T_DONE_AFTER_BEAT"]
SEED_WORDS_32 = PKG["SEED_WORDS"]
# A read stays enabled until its last beat has left, so that its valid falls
KS_READ_ENABLE = dict(READ_S=max(KS_FREE["READ_S"], KS_S_OUT + N),
                      READ_T=max(KS_FREE["READ_T"], KS_T_OUT + N),
                      READ_Z=max(KS_FREE["READ_Z"], KS_Z_OUT + SEED_WORDS_32),
                      READ_RHO=max(KS_FREE["READ_RHO"], KS_WORD_OUT + SEED_WORDS_32),
                      READ_HEK=max(KS_FREE["READ_HEK"], KS_WORD_OUT + SEED_WORDS_32))

# Fresh bits reach a consumer the cycle after they are allocated
RNG_ALLOC_LEAD = PKG["RNG_ALLOC_LEAD"]
RNG_CLEAR_ENABLE = PKG["RNG_CLEAR_LATENCY"] + 1
KS_READ_S_DRAW = PKG["KS_READ_S_RES_START"] - RNG_ALLOC_LEAD
KS_FILL_S_DRAW = POLY_OUT + PKG["KS_FILL_RES_AFTER_BEAT"] - RNG_ALLOC_LEAD
# The lane gadgets of a coefficient draw from LANE_DRAW_FIRST to LANE_DRAW_LAST after it enters
DECODE_DRAW_START = POLY_OUT + PKG["LANE_DRAW_FIRST"] - RNG_ALLOC_LEAD
DECODE_DRAWS = N + PKG["LANE_DRAW_LAST"] - PKG["LANE_DRAW_FIRST"]
PAMS_DRAW_START = POLY_OUT - RNG_ALLOC_LEAD
PAMS_CLEAR_ENABLE = PKG["PAMS_CLEAR_LATENCY"] + 1
DECODE_CLEAR_ENABLE = PKG["DECODE_CLEAR_LATENCY"] + 1
CBD_CLEAR_ENABLE = PKG["CBD_CLEAR_LATENCY"] + 1
XOF_CLEAR_ENABLE = PKG["XOF_CLEAR_LATENCY"] + 1
CLEAR_ENABLES = dict(poly=POLY_LATENCY["CLEAR"], pams=PAMS_CLEAR_ENABLE, decode=DECODE_CLEAR_ENABLE,
                     mkeccak=MK_CLEAR_ENABLE, xof=XOF_CLEAR_ENABLE, rng=RNG_CLEAR_ENABLE,
                     cbd=CBD_CLEAR_ENABLE)

# dhk_cbd extracts in the phase-0 cycles 1, 3, 5 and so on after its command and gives
# each coefficient 21 cycles after its extraction. Lanes 0 to 16 of an eta 3 PRF are spent
# by coefficient 180, and coefficient 181 waits for lane 17 after the second permutation.
CBD_LATENCY = PKG["CBD_LATENCY"]
CBD_FIRST = PKG["CBD_FIRST_EXTRACT"]
CBD_DONE = PKG["CBD_DONE_LATENCY"]  # o_done after the last extraction
CBD_SPLIT_INDEX = PKG["SPLIT_INDEX"]
CBD_SPLIT_PAUSE = PKG["SPLIT_PAUSE"]
CBD_LEAD = CBD_FIRST + CBD_LATENCY - POLY_IN  # CBD command to its POLY_LOAD, 15
CBD_DRAW_TAIL = PKG["CBD_DRAW_TAIL"]  # the last residues of an extraction
# lane_gap of MK_PRF for one coefficient every second cycle: a lane lasts 16 coefficients
# at eta 2 and 64 / 6 at eta 3, where the bit buffer of dhk_cbd absorbs the remainder.
CBD_LANE_GAP = {2: 31, 3: 19}

# GLUE TIMING of dhk_top, checked by the assertions of dhk_top
XOF_RHO_ENABLE = PKG["TOP_RHO_PAIR_DONE"] + 1  # rho words paired from the keyslot
XOF_RHO_WORDS_ENABLE = PKG["TOP_RHO_WORDS_DONE"] + 1  # rho from the register of G


# A SHA3-256 block is absorbed the cycle after its last word, and no sooner than 24 cycles
# after the previous absorb. The hash is done 24 cycles after the last absorb.
def xof_hash_latency(arrivals):
    absorb = None
    for block in range((len(arrivals) + 16) // 17):
        last = arrivals[min(17 * block + 16, len(arrivals) - 1)] + 1
        absorb = last if absorb is None else max(last, absorb + XOF_PERMUTE)
    return absorb + XOF_PERMUTE


def mk_j_latency(blocks):
    return MK_BLOCK * blocks + 1


# o_done of a PRF is its last lane, with gap = lane_gap + 1
def mk_prf_latency(eta, gap):
    if eta == 2:
        return MK_PRF_FIRST_LANE + (PKG["MK_PRF_LANES_ETA2"] - 1) * gap
    return PKG["MK_PRF_SECOND_LANE"] + (PKG["MK_PRF_LANES_ETA3"] - 2) * gap


# Extraction cycle of coefficient k after the CBD command
def cbd_extraction(eta, k):
    pause = CBD_SPLIT_PAUSE if eta == 3 and k >= CBD_SPLIT_INDEX else 0
    return CBD_FIRST + 2 * k + pause


# PROGRAM LISTING

class Segment:
    def __init__(self, phase):
        self.phase = phase
        self.commands = []  # (cycle, unit, fields, enable, cond, links)
        self.draws = []  # (cycle, length, draw, links), length 0 holds to a close or the program end
        self.closes = []  # cycles that close every held window
        self.wait = None
        self.end = None
        self.poly_issues = set()  # dhk_poly takes one command a cycle
        self.load_free = 0  # first cycle the load channel of dhk_poly takes a POLY_LOAD


class Program:
    def __init__(self, name, pset):
        self.name = name
        self.pset = pset
        self.segments = []

    def segment(self, phase):
        self.segments.append(Segment(phase))
        return self

    def at(self, cycle, unit, enable, cond="COND_ALWAYS", links=(), **fields):
        if unit not in UNITS or cycle < 0:
            fail("%s-%d: command of unit %s in cycle %d" % (self.name, self.pset, unit, cycle))
        self.segments[-1].commands.append((cycle, unit, fields, enable, cond, tuple(links)))
        return cycle + max(enable, 1)

    def draw(self, cycle, length, alternate=False, links=(), **draw):
        draw["alternate"] = int(alternate)
        self.segments[-1].draws.append((cycle, length, draw, tuple(links)))

    def close(self, cycle):
        self.segments[-1].closes.append(cycle)

    def wait(self, kind):
        self.segments[-1].wait = kind

    def end_at(self, cycle):
        self.segments[-1].end = cycle


# dhk_poly runs POLY_LOAD on a load channel beside the other commands, each channel one
# command at a time. Its command port takes one command a cycle, so a command that would
# meet one of the other channel goes a cycle later.
def poly_free(prog, cycle, load=False):
    segment = prog.segments[-1]
    if load:
        cycle = max(cycle, segment.load_free)
    while cycle in segment.poly_issues:
        cycle += 1
    return cycle


def poly(prog, cycle, op, links=(), **fields):
    segment = prog.segments[-1]
    if cycle in segment.poly_issues:
        fail("%s-%d: two poly commands in cycle %d" % (prog.name, prog.pset, cycle))
    segment.poly_issues.add(cycle)
    name = "POLY_LOAD" if op.startswith("LOAD") else "POLY_" + op
    end = prog.at(cycle, "poly", POLY_LATENCY[op], links=links, op=name, **fields)
    if op.startswith("LOAD"):
        if cycle < segment.load_free:
            fail("%s-%d: POLY_LOAD in cycle %d, load channel busy to %d"
                 % (prog.name, prog.pset, cycle, segment.load_free))
        segment.load_free = end
    return end


def dma_stream(prog, cycle, fmt, word, count, dest, width=0, links=()):
    # Item j at cycle + 4 + j. The DMA stays enabled up to its done.
    return prog.at(cycle, "dma", 0, links=links, op="DMA_STREAM", format=fmt, width=width,
                   word=word, count=count, dest=dest)


def dma_wait(prog, op, part, addr, cycle=0):
    prog.at(cycle, "dma", 0, op=op, part=part, addr=addr)
    prog.wait("WAIT_DMA")


# CBD runs and their half-rate POLY_LOAD. The CBD command goes out CBD_LEAD cycles before
# the load, so that coefficient k reaches poly in cycle 7 + 2k of the load (with the pause
# of the split form for eta 3). The draw windows cover the phase-0 cycles up to the last
# residues of the last extraction, and skip the eta 3 pause. The windows carry the link of
# the run. A stop at the step that loads the second window would leave dhk_cbd sampling
# coefficients 181 to 255 under a held residue draw, because the sampler runs on after a stop.
class Sampler:
    def __init__(self, prog, mk_free):
        self.prog = prog
        self.mk_free = mk_free  # o_done cycle of the last dhk_mkeccak command
        self.cbd_free = 0  # o_done cycle of the last CBD command
        self.quiet = 0  # first cycle without a lane draw

    def earliest(self, after):
        after = max(after, self.cbd_free + CBD_LEAD, self.quiet + CBD_LEAD - 1)
        return poly_free(self.prog, after, load=True)

    def cbd_load(self, load, op, eta, dst, link):
        prog = self.prog
        cbd = load - CBD_LEAD
        if cbd < self.cbd_free:
            fail("%s-%d: %s in cycle %d, dhk_cbd busy to %d"
                 % (prog.name, prog.pset, op, cbd, self.cbd_free))
        last = cbd_extraction(eta, 255)
        fields = dict(eta3=int(eta == 3)) if op == "CBD_SAMPLE" else {}
        prog.at(cbd, "cbd", last + CBD_DONE + 1, op=op, links=[link], **fields)
        if eta == 3:
            first_end = cbd_extraction(eta, CBD_SPLIT_INDEX - 1) + CBD_DRAW_TAIL
            second = cbd_extraction(eta, CBD_SPLIT_INDEX)
            prog.draw(cbd + 1, first_end, alternate=True, links=[link], cbd=1, cbd_residues=1)
            prog.draw(cbd + second, last + CBD_DRAW_TAIL - second + 1, alternate=True,
                      links=[link], cbd=1, cbd_residues=1)
        else:
            prog.draw(cbd + 1, last + CBD_DRAW_TAIL, alternate=True, links=[link], cbd=1,
                      cbd_residues=1)
        self.cbd_free = cbd + last + CBD_DONE
        form = "LOAD_SPLIT" if eta == 3 else "LOAD_HALF"
        return poly(prog, load, form, links=[link], dst=dst, stream="STREAM_CBD_" + form[5:])

    # PRF and CBD of one polynomial, placed at the first cycle where poly, dhk_mkeccak and
    # dhk_cbd are all free
    def sample(self, after, nonce, eta, dst):
        lead = MK_PRF_FIRST_LANE - CBD_FIRST + CBD_LEAD
        load = self.earliest(max(after, self.mk_free + lead))
        prf = load - lead
        lane_gap = CBD_LANE_GAP[eta]
        link = "prf%d" % nonce
        self.prog.at(prf, "mkeccak", mk_prf_latency(eta, lane_gap + 1) + 1, op="MK_PRF",
                     eta3=int(eta == 3), nonce=nonce, lane_gap=lane_gap, links=[link])
        self.mk_free = prf + mk_prf_latency(eta, lane_gap + 1)
        return self.cbd_load(load, "CBD_SAMPLE", eta, dst, link)

    # Decompress_1 of the message bits, which come 1 + 2n cycles after the command
    def message(self, after, dst):
        return self.cbd_load(self.earliest(after), "CBD_MESSAGE", 2, dst, "m")


# DMA word streams into the J sponge. A STREAM covers whole 128-bit buffer words, so an
# odd first or last word of a block is padded with its neighbour, which arrives in a
# cycle without o_pub_req and is dropped at the top.
def j_feed(prog, start, p, links):
    words = p["j_words"]
    first = 0
    for block in range(p["j_blocks"]):
        slots = range(4, 17) if block == 0 else range(0, 17)
        count = min(len(slots), words - first)
        last = first + count - 1
        low = first - (first % 2)
        high = last + (1 - last % 2)
        take = start + MK_BLOCK * block + slots[0] + MK_PUB - (first - low)
        dma_stream(prog, take - DMA_ITEM, "FMT_WORD", low // 2, high - low + 1, "DEST_MKECCAK",
                   links=links)
        first = last + 1


# Every job starts with a reseed of both Trivium instances from the entropy source, which
# runs alongside the first memory load.
def load_and_reseed(prog, part, open_slot=False):
    prog.segment("PHASE_LOAD")
    if open_slot:
        prog.at(0, "keyslot", KS_FREE["OPEN"], op="KS_OPEN")
    prog.at(0, "rng", 0, op="RNG_RESEED")
    dma_wait(prog, "DMA_LOAD", part, "ADDR_IN", cycle=1)
    prog.segment("PHASE_LOAD")
    prog.wait("WAIT_RNG")


def decaps(pset):
    p = PSETS[pset]
    k = p["k"]
    prog = Program("DECAPS", pset)

    # LOAD PHASE
    load_and_reseed(prog, "PART_C")

    # DECRYPTION
    # u_j and v stream back to back on the load channel, and each NTT follows its load.
    prog.segment("PHASE_COMPUTE")
    ready = []
    for j in range(k + 1):
        load = poly_free(prog, 0, load=True)
        width = p["du"] if j < k else p["dv"]
        link = "u%d" % j if j < k else "v"
        dma_stream(prog, load + POLY_IN - DMA_ITEM, "FMT_DECOMPRESS", 2 * p["du"] * j, 256,
                   "DEST_POLY", width=width, links=[link])
        ready.append(poly(prog, load, "LOAD", dst=j if j < k else 5, stream="STREAM_DMA",
                          addend=int(j == k), links=[link]))

    # J(z || c) runs alongside the transforms, once the buffer is no longer streamed to poly
    z_read = ready[k]
    prog.at(z_read, "keyslot", KS_READ_ENABLE["READ_Z"], op="KS_READ_Z", links=["j"])
    prog.draw(z_read, SEED_WORDS_32, keyslot=1)
    j_start = z_read + KS_Z_OUT + SEED_WORDS_32 - MK_SEED
    j_end = prog.at(j_start, "mkeccak", mk_j_latency(p["j_blocks"]) + 1, op="MK_J", links=["j"])
    j_feed(prog, j_start, p, ["j"])

    # rho for SampleNTT and h for G, read while the keyslot stores are free
    rho_read = z_read + KS_FREE["READ_Z"]
    prog.at(rho_read, "keyslot", KS_READ_ENABLE["READ_RHO"], op="KS_READ_RHO", links=["rho"])
    prog.at(rho_read + KS_WORD_OUT, "xof", XOF_RHO_ENABLE, op="XOF_RHO", links=["rho"])
    prog.at(rho_read + KS_FREE["READ_RHO"], "keyslot", KS_READ_ENABLE["READ_HEK"], op="KS_READ_HEK")

    t = 0
    for j in range(k):
        t = poly(prog, poly_free(prog, max(t, ready[j])), "NTT", dst=j)
    for j in range(k):
        t = poly_free(prog, t)
        read_s = t + POLY_IN - KS_S_OUT
        prog.at(read_s, "keyslot", KS_READ_ENABLE["READ_S"], op="KS_READ_S", poly=j,
                links=["s%d" % j])
        prog.draw(read_s + KS_READ_S_DRAW, N, residues=3, links=["s%d" % j])
        t = poly(prog, t, "MUL", dst=4, src_b=j, accumulate=int(j > 0), stream="STREAM_KEYSLOT",
                 links=["s%d" % j])
    t = poly(prog, poly_free(prog, t), "INTT", dst=4)
    t = poly(prog, poly_free(prog, max(t, ready[k])), "SUB", dst=4, src_a=5, src_b=4)

    # m' from w, then G(m' || h) once J has left the sponge
    t = poly_free(prog, t)
    prog.at(t, "decode", DECODE_ENABLE, op="DECODE_OP_START", links=["w"])
    prog.draw(t + DECODE_DRAW_START, DECODE_DRAWS, links=["w"], decode=1)
    store_w = t
    t = poly(prog, t, "STORE", src_a=4, links=["w"])
    m_ready = store_w + DECODE_ENABLE
    g_start = max(m_ready, j_end - 1)
    g_end = prog.at(g_start, "mkeccak", MK_G + 1, op="MK_G") - 1

    # Decompress_1(m') into slot 7 while G runs
    sampler = Sampler(prog, g_end)
    ready_m = sampler.message(m_ready + CBD_LEAD, 7)

    # The lane runs while its command's enable lasts, and its match flag gadget draws in
    # every one of those cycles. The lane windows of decode and of every row carry the link of
    # their stream, because both units run on after a stop and would otherwise take the whole
    # polynomial under one held draw. SELECT loads its window in its own step.
    def compare(store, index):
        width = p["du"] if index < k else p["dv"]
        op = "PAMS_OP_BEGIN" if index == 0 else "PAMS_OP_WIDTH"
        prog.at(store, "pams", PAMS_ROW_ENABLE, op=op, d=width, links=["c%d" % index])
        prog.draw(store + PAMS_DRAW_START, PAMS_ROW_ENABLE - PAMS_DRAW_START - 1, pams=1,
                  links=["c%d" % index])
        sampler.quiet = store + PAMS_ROW_ENABLE - 1
        dma_stream(prog, store + POLY_OUT - DMA_ITEM, "FMT_RAW", 2 * p["du"] * index, 256,
                   "DEST_PAMS", width=width, links=["c%d" % index])
        return poly(prog, store, "STORE", src_a=4, links=["c%d" % index])

    t, mk_free, last_store = reencrypt(prog, p, t, ready_m, sampler, compare, scratch=0)

    # Selection of K' or K-bar into the keyslot, then the output phase
    # SELECT follows the last coefficient into the lane and gives K in 47 cycles
    select = last_store + POLY_OUT + N
    prog.at(select, "pams", PAMS_SELECT_LATENCY + 1, op="PAMS_OP_SELECT")
    # K reaches i_key of dhk_keyslot without a command, so a NOP opens its enable for that cycle
    prog.at(select + PAMS_SELECT_LATENCY, "keyslot", 1, op="KS_NOP")
    prog.draw(select, PAMS_SELECT_LATENCY, pams=1)
    prog.at(t, "poly", POLY_LATENCY["CLEAR"], op="POLY_CLEAR")
    prog.at(t, "decode", DECODE_CLEAR_ENABLE, op="DECODE_OP_CLEAR")
    prog.at(mk_free, "mkeccak", MK_CLEAR_ENABLE, op="MK_CLEAR")
    prog.end_at(max(select + PAMS_SELECT_LATENCY + 1, t + POLY_LATENCY["CLEAR"]))
    key_output(prog, pams=True)
    return prog


def encaps(pset):
    p = PSETS[pset]
    k = p["k"]
    prog = Program("ENCAPS", pset)

    # ek into the buffer, m from the entropy source
    load_and_reseed(prog, "PART_EK")
    prog.segment("PHASE_LOAD")
    prog.at(0, "rng", 0, op="RNG_SECRET")
    prog.wait("WAIT_RNG")

    # t-hat and rho into the scratch region, with the modulus check of every coefficient
    prog.segment("PHASE_LOAD")
    prog.at(0, "keyslot", 0, scratch=1, op="KS_LOAD_EK", links=["ek"])
    for j in range(k):
        dma_stream(prog, 1 + (DMA_ITEM + 256) * j, "FMT_DECODE_CHECK", 24 * j, 256,
                   "DEST_KEYSLOT", links=["ek"])
    dma_stream(prog, 1 + (DMA_ITEM + 256) * k, "FMT_WORD", 24 * k, 4, "DEST_KEYSLOT",
               links=["ek"])
    prog.wait("WAIT_DMA")
    prog.segment("PHASE_LOAD")
    prog.wait("WAIT_KEYSLOT")

    # H(ek), which also leaves rho in the XOF. Its words come from the buffer at fixed
    # times, so the segment ends on a count once the hash is done.
    prog.segment("PHASE_LOAD")
    words = 48 * k + 4
    arrivals = []
    for burst in range((words + 15) // 16):
        count = min(16, words - 16 * burst)
        dma_stream(prog, 1 + XOF_PERMUTE * burst, "FMT_WORD", 8 * burst, count, "DEST_XOF",
                   links=["hash"])
        arrivals += [1 + XOF_PERMUTE * burst + DMA_ITEM + i for i in range(count)]
    hash_done = prog.at(0, "xof", xof_hash_latency(arrivals) + 1, op="XOF_HASH",
                        links=["hash"]) - 1
    prog.end_at(hash_done + 1)

    # G(m || H(ek)) gives K and r. Decompress_1(m) goes into slot 7 meanwhile.
    prog.segment("PHASE_COMPUTE")
    g_end = prog.at(0, "mkeccak", MK_G + 1, op="MK_G") - 1
    prog.at(g_end, "keyslot", 1, op="KS_NOP")  # K of G into the keyslot
    sampler = Sampler(prog, g_end)
    ready_m = sampler.message(CBD_LEAD, 7)

    # u and v leave through the unmask point of dhk_poly into the Compress of dhk_dma
    def publish(store, index):
        width = p["du"] if index < k else p["dv"]
        prog.at(store, "dma", 0, op="DMA_PACK", format="FMT_COMPRESS", width=width,
                word=2 * p["du"] * index, count=256, links=["c%d" % index])
        return poly(prog, store, "STORE", src_a=4, unmask=1, links=["c%d" % index])

    t, mk_free, _ = reencrypt(prog, p, 0, ready_m, sampler, publish, scratch=1)
    prog.at(t, "poly", POLY_LATENCY["CLEAR"], op="POLY_CLEAR")
    prog.at(mk_free, "mkeccak", MK_CLEAR_ENABLE, op="MK_CLEAR")
    prog.end_at(max(t + POLY_LATENCY["CLEAR"], t - POLY_LATENCY["STORE"] + DMA_PACK_DONE + 1))

    # c to memory, then K by the descriptor policy
    prog.segment("PHASE_OUTPUT")
    dma_wait(prog, "DMA_WRITE", "PART_C", "ADDR_OUT")
    key_output(prog, pams=False)
    return prog


def keygen(pset):
    p = PSETS[pset]
    k = p["k"]
    prog = Program("KEYGEN", pset)

    # Open the slot, reseed, then d and z in one draw, share group by share group
    prog.segment("PHASE_LOAD")
    prog.at(0, "keyslot", KS_FREE["OPEN"], op="KS_OPEN")
    prog.at(1, "rng", 0, op="RNG_RESEED")
    prog.wait("WAIT_RNG")
    prog.segment("PHASE_LOAD")
    prog.at(0, "rng", 0, op="RNG_SECRET", pair=1)
    prog.wait("WAIT_RNG")

    # G(d || k) gives rho, unmasked for one cycle, and sigma for the PRF
    prog.segment("PHASE_COMPUTE")
    g_end = prog.at(0, "mkeccak", MK_G_RHO + 1, op="MK_G", keygen=1, unmask_rho=1) - 1
    rho = g_end + 1
    prog.at(rho, "xof", XOF_RHO_WORDS_ENABLE, op="XOF_RHO", links=["rho"])
    prog.at(rho, "keyslot", 0, op="KS_FILL_RHO", links=["rho"])
    prog.at(rho, "dma", 0, op="DMA_PACK", format="FMT_WORD", word=24 * k, count=4,
            links=["rho"])
    sampler = Sampler(prog, g_end)

    # s-hat_j in slot j, stored in the keyslot with a refresh as it streams
    # The next CBD window opens only after the residues of a fill, because the two with a
    # PRF permutation would exceed 768 bits.
    t = 0
    residues_end = 0
    for j in range(k):
        ready = sampler.sample(residues_end + CBD_LEAD, j, p["eta1"], j)
        t = poly(prog, poly_free(prog, max(t, ready)), "NTT", dst=j)
        t = poly_free(prog, t)
        prog.at(t, "keyslot", 0, op="KS_FILL_S", poly=j, links=["s%d" % j])
        prog.draw(t + KS_FILL_S_DRAW, N, residues=3, links=["s%d" % j])
        residues_end = t + KS_FILL_S_DRAW + N
        t = poly(prog, t, "STORE", src_a=j, links=["s%d" % j])

    # t-hat_i = A-hat[i] o s-hat + e-hat_i, unmasked into the keyslot and the ek buffer. e_i
    # is loaded into slot 5 beside the products of its row and transformed after them.
    buffer = 0
    slot5_free = 0
    for row in range(k):
        ready = sampler.sample(max(slot5_free, residues_end + CBD_LEAD), k + row, p["eta1"], 5)
        link = "a%d" % row
        t = poly_free(prog, t)
        prog.at(t + POLY_IN - XOF_OUT - XOF_LATENCY["SAMPLE"], "xof", XOF_LATENCY["SAMPLE"] + 1,
                op="XOF_SAMPLE", row=row, column=0, buffer=buffer, links=[link])
        for j in range(k):
            t = poly_free(prog, t)
            drain_at = t + POLY_IN - XOF_OUT
            if j + 1 < k:
                prog.at(drain_at, "xof", XOF_LATENCY["SAMPLE"] + 1, op="XOF_SAMPLE", row=row,
                        column=j + 1, buffer=1 - buffer, drain=1, links=[link])
            else:
                prog.at(drain_at, "xof", XOF_LATENCY["DRAIN"] + 1, op="XOF_DRAIN", buffer=buffer,
                        links=[link])
            buffer = 1 - buffer
            t = poly(prog, t, "MUL", dst=4, src_b=j, accumulate=int(j > 0), stream="STREAM_XOF",
                     links=[link])
        t = poly(prog, poly_free(prog, max(t, ready)), "NTT", dst=5)
        t = poly(prog, poly_free(prog, t), "ADD", dst=4, src_a=4, src_b=5)
        slot5_free = t
        t = poly_free(prog, t)
        prog.at(t, "keyslot", 0, op="KS_FILL_T", poly=row, links=["t%d" % row])
        prog.at(t, "dma", 0, op="DMA_PACK", format="FMT_ENCODE", word=24 * row, count=256,
                links=["t%d" % row])
        t = poly(prog, t, "STORE", src_a=4, unmask=1, links=["t%d" % row])
    last_pack = t - POLY_LATENCY["STORE"] + DMA_PACK_DONE
    prog.at(t, "poly", POLY_LATENCY["CLEAR"], op="POLY_CLEAR")
    prog.at(sampler.mk_free, "mkeccak", MK_CLEAR_ENABLE, op="MK_CLEAR")

    # H(ek) over the encoded ek, then into the keyslot
    hash_start = last_pack + 1
    words = 48 * k + 4
    arrivals = []
    for burst in range((words + 15) // 16):
        count = min(16, words - 16 * burst)
        dma_stream(prog, hash_start + 1 + XOF_PERMUTE * burst, "FMT_WORD", 8 * burst, count, "DEST_XOF",
                   links=["hash"])
        arrivals += [1 + XOF_PERMUTE * burst + DMA_ITEM + i for i in range(count)]
    hash_done = hash_start + xof_hash_latency(arrivals)
    prog.at(hash_start, "xof", xof_hash_latency(arrivals) + 1, op="XOF_HASH", links=["hash"])
    prog.at(hash_done + 1, "keyslot", 0, op="KS_FILL_HEK", links=["hash"])
    prog.end_at(max(hash_done + 1 + KS_FILL_WORDS_DONE + 1, t + POLY_LATENCY["CLEAR"]))

    # ek to memory, then z into the keyslot, and the commit
    prog.segment("PHASE_OUTPUT")
    dma_wait(prog, "DMA_WRITE", "PART_EK", "ADDR_OUT")
    prog.segment("PHASE_OUTPUT")
    prog.at(0, "keyslot", 0, op="KS_FILL_Z")
    prog.draw(0, SEED_WORDS_32, keyslot=1)
    prog.wait("WAIT_KEYSLOT")
    prog.segment("PHASE_OUTPUT")
    prog.at(0, "keyslot", KS_FREE["COMMIT"], op="KS_COMMIT")
    prog.at(0, "rng", RNG_CLEAR_ENABLE, op="RNG_CLEAR")
    return prog


# K-PKE.Encrypt from r onwards, shared by DECAPS and ENCAPS. Slots 0 to k - 1 take r-hat,
# slot 4 the row accumulator, slot 6 e1_i and e2, and slot 7 must already hold
# Decompress_1(m). Each finished polynomial (u'_0 to u'_(k-1), then v') is handed to
# output(store cycle, index), which issues its POLY_STORE.
def reencrypt(prog, p, t, ready_m, sampler, output, scratch):
    k = p["k"]
    sample = sampler.sample

    # r-hat in slots 0 to k - 1, each r_j loaded beside the NTT before it
    ready = [sample(t, j, p["eta1"], j) for j in range(k)]
    for j in range(k):
        t = poly(prog, poly_free(prog, max(t, ready[j])), "NTT", dst=j)

    # u' row by row, with A-hat transposed from the XOF one polynomial ahead. e1_i is
    # loaded into slot 6 beside the products once e1 of the row before has been added.
    buffer = 0
    slot6_free = 0
    for row in range(k):
        ready_e = sample(slot6_free, k + row, p["eta2"], 6)
        link = "a%d" % row
        t = poly_free(prog, t)
        prog.at(t + POLY_IN - XOF_OUT - XOF_LATENCY["SAMPLE"], "xof", XOF_LATENCY["SAMPLE"] + 1,
                op="XOF_SAMPLE", row=0, column=row, buffer=buffer, links=[link])
        for j in range(k):
            t = poly_free(prog, t)
            drain_at = t + POLY_IN - XOF_OUT
            if j + 1 < k:
                prog.at(drain_at, "xof", XOF_LATENCY["SAMPLE"] + 1, op="XOF_SAMPLE", row=j + 1,
                        column=row, buffer=1 - buffer, drain=1, links=[link])
            else:
                prog.at(drain_at, "xof", XOF_LATENCY["DRAIN"] + 1, op="XOF_DRAIN", buffer=buffer,
                        links=[link])
            buffer = 1 - buffer
            t = poly(prog, t, "MUL", dst=4, src_b=j, accumulate=int(j > 0), stream="STREAM_XOF",
                     links=[link])
        t = poly(prog, poly_free(prog, t), "INTT", dst=4)
        t = poly(prog, poly_free(prog, max(t, ready_e)), "ADD", dst=4, src_a=4, src_b=6)
        slot6_free = t
        t = output(poly_free(prog, t), row)

    # v' = INTT(t-hat o r-hat) + e2 + Decompress_1(m)
    ready_e = sample(slot6_free, 2 * k, p["eta2"], 6)
    for j in range(k):
        t = poly_free(prog, t)
        prog.at(t + POLY_IN - KS_T_OUT, "keyslot", KS_READ_ENABLE["READ_T"], op="KS_READ_T", poly=j,
                scratch=scratch, links=["t%d" % j])
        t = poly(prog, t, "MUL", dst=4, src_b=j, accumulate=int(j > 0), stream="STREAM_KEYSLOT_PUB",
                 links=["t%d" % j])
    t = poly(prog, poly_free(prog, t), "INTT", dst=4)
    t = poly(prog, poly_free(prog, max(t, ready_e)), "ADD", dst=4, src_a=4, src_b=6)
    t = poly(prog, poly_free(prog, max(t, ready_m)), "ADD", dst=4, src_a=4, src_b=7)
    last_store = poly_free(prog, t)
    t = output(last_store, k)
    return t, sampler.mk_free, last_store


# K leaves through the keyslot, to memory as one burst or on the key bus
def key_output(prog, pams):
    prog.segment("PHASE_OUTPUT")
    prog.at(0, "keyslot", 0, op="KS_KEY_OUT")
    prog.wait("WAIT_KEYSLOT")
    prog.segment("PHASE_OUTPUT")
    if pams:
        prog.at(0, "pams", PAMS_CLEAR_ENABLE, op="PAMS_OP_CLEAR")
    prog.at(0, "rng", RNG_CLEAR_ENABLE, op="RNG_CLEAR")
    prog.at(1, "dma", 0, cond="COND_MEMORY", op="DMA_STORE_K", addr="ADDR_KEY")
    prog.wait("WAIT_DMA")


def import_key(pset):
    p = PSETS[pset]
    k = p["k"]
    prog = Program("IMPORT", pset)

    # The slot is opened as the load starts, so its valid bit falls before any failure can
    # end the job. Then s of dk, masked by the keyslot as it streams.
    load_and_reseed(prog, "PART_DK_S", open_slot=True)
    prog.segment("PHASE_LOAD")
    prog.at(0, "keyslot", 0, op="KS_IMPORT")
    prog.draw(0, 0, keyslot=1, residues=3)
    for j in range(k):
        dma_stream(prog, 1 + (DMA_ITEM + 256) * j, "FMT_DECODE_REDUCE", 24 * j, 256,
                   "DEST_KEYSLOT")
    prog.wait("WAIT_DMA")

    # ek of dk: H(ek) in bursts that keep the SHA3 block spacing, then t-hat and rho
    prog.segment("PHASE_LOAD")
    dma_wait(prog, "DMA_LOAD", "PART_DK_EK", "ADDR_IN")
    prog.segment("PHASE_LOAD")
    words = 48 * k + 4
    arrivals = []
    for burst in range((words + 15) // 16):
        count = min(16, words - 16 * burst)
        dma_stream(prog, 1 + XOF_PERMUTE * burst, "FMT_WORD", 8 * burst, count, "DEST_XOF",
                   links=["hash"])
        arrivals += [1 + XOF_PERMUTE * burst + DMA_ITEM + i for i in range(count)]
    prog.at(0, "xof", xof_hash_latency(arrivals) + 1, op="XOF_HASH", links=["hash"])
    prog.wait("WAIT_DMA")
    prog.segment("PHASE_LOAD")
    for j in range(k):
        dma_stream(prog, (DMA_ITEM + 256) * j, "FMT_DECODE_CHECK", 24 * j, 256, "DEST_KEYSLOT",
                   links=["ek"])
    dma_stream(prog, (DMA_ITEM + 256) * k, "FMT_WORD", 24 * k, 4, "DEST_KEYSLOT", links=["ek"])
    prog.wait("WAIT_DMA")

    # H(ek) and z, then the commit that checks the hash
    # The load of H(ek) and z carries the link of the checked streams, so that a stop for a
    # bad ek value falls only after the whole dk has been read.
    prog.segment("PHASE_LOAD")
    prog.at(0, "dma", 0, op="DMA_LOAD", part="PART_DK_HZ", addr="ADDR_IN", links=["ek"])
    prog.wait("WAIT_DMA")
    prog.segment("PHASE_LOAD")
    dma_stream(prog, 0, "FMT_WORD", 0, 8, "DEST_KEYSLOT")
    prog.wait("WAIT_DMA")
    prog.segment("PHASE_LOAD")
    prog.wait("WAIT_KEYSLOT")
    prog.segment("PHASE_LOAD")
    prog.at(0, "keyslot", KS_FREE["COMMIT"], op="KS_COMMIT")
    # The clear step closes the KS_IMPORT window. Held to the program end, the window would
    # reload o_rand_keyslot and the residues after dhk_rng has cleared them.
    prog.at(0, "rng", RNG_CLEAR_ENABLE, op="RNG_CLEAR")
    prog.close(0)
    return prog


def zeroize():
    prog = Program("ZEROIZE", 512)
    prog.segment("PHASE_OUTPUT")
    prog.at(0, "keyslot", KS_FREE["ZEROIZE"], op="KS_ZEROIZE")
    prog.wait("WAIT_IDLE")
    return prog


def clear_units(prog, cycle):
    prog.at(cycle, "poly", POLY_LATENCY["CLEAR"], op="POLY_CLEAR")
    prog.at(cycle, "mkeccak", MK_CLEAR_ENABLE, op="MK_CLEAR")
    prog.at(cycle, "pams", PAMS_CLEAR_ENABLE, op="PAMS_OP_CLEAR")
    prog.at(cycle, "decode", DECODE_CLEAR_ENABLE, op="DECODE_OP_CLEAR")
    prog.at(cycle, "xof", XOF_CLEAR_ENABLE, op="XOF_CLEAR")
    prog.at(cycle, "rng", RNG_CLEAR_ENABLE, op="RNG_CLEAR")
    prog.at(cycle, "cbd", CBD_CLEAR_ENABLE, op="CBD_CLEAR")


def sweep():
    prog = Program("SWEEP", 512)
    prog.segment("PHASE_CLEAR")
    clear_units(prog, 0)
    prog.wait("WAIT_IDLE")
    return prog


def clear():
    prog = Program("CLEAR", 512)
    prog.segment("PHASE_CLEAR")
    prog.at(0, "dma", 0, op="DMA_ABORT")
    prog.wait("WAIT_DMA")
    prog.segment("PHASE_CLEAR")
    clear_units(prog, 0)
    prog.at(1, "keyslot", KS_FREE["DISCARD"], cond="COND_TARGET", op="KS_DISCARD")
    prog.wait("WAIT_IDLE")
    return prog


# STEPS
def steps_of(prog):
    steps = []
    window_free = [0] * WINDOWS  # cycle from which a window may be loaded, in segment time
    for segment_index, segment in enumerate(prog.segments):
        window_free = [0 if free is not None and free >= 0 else free for free in window_free]
        cycles = sorted({c[0] for c in segment.commands} | {d[0] for d in segment.draws}
                        | set(segment.closes) | {0})
        if segment.end is None and segment.wait is None:
            segment.end = max([c[0] + max(c[3], 1) for c in segment.commands] + [1])
        for index, cycle in enumerate(cycles):
            commands = [c for c in segment.commands if c[0] == cycle]
            conds = {c[4] for c in commands} or {"COND_ALWAYS"}
            if len(conds) != 1:
                fail("%s-%d: conditions %s in cycle %d"
                     % (prog.name, prog.pset, ", ".join(sorted(conds)), cycle))
            last_of_segment = index == len(cycles) - 1
            if not last_of_segment:
                wait, delay = "WAIT_COUNT", cycles[index + 1] - cycle
            elif segment.wait:
                wait, delay = segment.wait, 1
            else:
                wait, delay = "WAIT_COUNT", segment.end - cycle
            units = {}
            for c in commands:
                if c[1] in units:
                    fail("%s-%d: two %s commands in cycle %d" % (prog.name, prog.pset, c[1], cycle))
                # dhk_dma never finishes a stream or pack of no items
                if c[2]["op"] in ("DMA_STREAM", "DMA_PACK") and c[2]["count"] < 1:
                    fail("%s-%d: %s of %d items in cycle %d"
                         % (prog.name, prog.pset, c[2]["op"], c[2]["count"], cycle))
                units[c[1]] = c
            draws = [d for d in segment.draws if d[0] == cycle]
            windows = {}
            if cycle in segment.closes:
                for w in range(WINDOWS):
                    if window_free[w] is None:
                        windows[w] = (0, dict(alternate=0))
                        window_free[w] = cycle + 1
            for _, length, draw, _ in draws:
                free = [w for w in range(WINDOWS)
                        if window_free[w] is not None and window_free[w] <= cycle and w not in windows]
                if not free:
                    fail("%s-%d: no draw window free in cycle %d" % (prog.name, prog.pset, cycle))
                windows[free[0]] = (length, draw)
                window_free[free[0]] = None if length == 0 else cycle + length
            rng = units.get("rng")
            if rng and rng[2]["op"] == "RNG_CLEAR" and None in window_free:
                fail("%s-%d: draw window held past RNG_CLEAR in cycle %d"
                     % (prog.name, prog.pset, cycle))
            checks = dict(check_end=set(), check_issue=set())
            for unit in units:
                kind, on = segment.checks.get((cycle, unit), (None, False))
                if on:
                    checks[kind].add(unit)
            step = dict(phase=segment.phase, wait=wait, delay=delay, cond=conds.pop(),
                        units=units, windows=windows, segment=segment_index, cycle=cycle,
                        check_end=checks["check_end"], check_issue=checks["check_issue"],
                        links={l for c in commands for l in c[5]} | {l for d in draws for l in d[3]})
            # Long waits are split into empty steps
            while step["delay"] > DELAY_MAX:
                rest = step["delay"] - DELAY_MAX
                step["delay"] = DELAY_MAX
                steps.append(step)
                step = dict(phase=segment.phase, wait=wait, delay=rest, cond="COND_ALWAYS",
                            units={}, windows={}, links=set(), segment=segment_index,
                            check_end=set(), check_issue=set(),
                            cycle=step["cycle"] + DELAY_MAX)
            steps.append(step)

    # A delay of 0 counts down from the top of the delay range in dhk_seq
    for index, step in enumerate(steps):
        if step["delay"] < 1:
            fail("%s-%d: step %d has delay %d" % (prog.name, prog.pset, index, step["delay"]))

    # A step is a barrier when no link of a command or a draw window is open across its start
    for index, step in enumerate(steps):
        before = set().union(*(s["links"] for s in steps[:index])) if index else set()
        after = set().union(*(s["links"] for s in steps[index:]))
        step["barrier"] = not (before & after)
    steps[-1]["last"] = True
    return steps


# dhk_rng takes the chunks of a CBD draw in its own cycle and the next, and no lane,
# decode or residue draw may share those cycles.
def check_cbd_draws(prog):
    for segment in prog.segments:
        cbd_cycles = set()
        other_cycles = set()
        for cycle, length, draw, _ in segment.draws:
            step = 2 if draw["alternate"] else 1
            cycles = set(range(cycle, cycle + length, step))
            if draw.get("cbd_residues"):
                cbd_cycles |= cycles | {c + 1 for c in cycles}
            if draw.get("pams") or draw.get("decode") or draw.get("residues"):
                other_cycles |= cycles if length else set(range(cycle, cycle + 100000))
        if cbd_cycles & other_cycles:
            fail("%s-%d: CBD draw meets a lane, decode or residue draw in cycle %d"
                 % (prog.name, prog.pset, min(cbd_cycles & other_cycles)))


# A window loaded after the command it feeds must carry a link of that command, so that
# no barrier, and no stop, falls between the two.
DRAW_UNITS = dict(pams="pams", decode="decode", cbd="cbd", cbd_residues="cbd", keyslot="keyslot",
                  residues="keyslot")


def check_draw_links(prog):
    for segment in prog.segments:
        for cycle, _, draw, links in segment.draws:
            units = {DRAW_UNITS[name] for name, value in draw.items() if name in DRAW_UNITS and value}
            feeds = [c for c in segment.commands if c[1] in units and c[0] <= cycle]
            if any(c[0] == cycle for c in feeds):
                continue
            if not any(set(links) & set(c[5]) for c in feeds):
                fail("%s-%d: draw window in cycle %d without the link of its command"
                     % (prog.name, prog.pset, cycle))


# Slots a poly command reads or writes
def poly_slots(fields):
    op = fields["op"]
    if op == "POLY_CLEAR":
        return set(range(8))
    if op == "POLY_STORE":
        return {fields.get("src_a", 0)}
    used = {fields.get("dst", 0)}
    if op == "POLY_MUL":
        used.add(fields.get("src_b", 0))
    if op in ("POLY_ADD", "POLY_SUB", "POLY_NEG"):
        used.add(fields.get("src_a", 0))
    if op in ("POLY_ADD", "POLY_SUB"):
        used.add(fields.get("src_b", 0))
    return used


# Each channel of dhk_poly runs one command at a time, and a load never shares a slot with
# the command beside it.
def poly_channels(prog):
    for segment in prog.segments:
        commands = sorted((c for c in segment.commands if c[1] == "poly"), key=lambda c: c[0])
        for index, first in enumerate(commands):
            for second in commands[index + 1:]:
                if second[0] >= first[0] + first[3]:
                    continue
                load_first = first[2]["op"] == "POLY_LOAD"
                load_second = second[2]["op"] == "POLY_LOAD"
                if load_first == load_second:
                    fail("%s-%d: poly commands in cycles %d and %d share a channel"
                         % (prog.name, prog.pset, first[0], second[0]))
                if poly_slots(first[2]) & poly_slots(second[2]):
                    fail("%s-%d: poly commands in cycles %d and %d share a slot"
                         % (prog.name, prog.pset, first[0], second[0]))


# The sequencer reloads one enable counter a unit, so the enable of each command is
# stretched over whatever an earlier command of the same unit still needs, such as a
# command on the other channel of dhk_poly.
def stretch_enables(prog):
    for segment in prog.segments:
        stretched = {}
        for unit in UNITS:
            ends = 0
            for command in sorted((c for c in segment.commands if c[1] == unit), key=lambda c: c[0]):
                if command[3] == 0:
                    continue
                stretched[id(command)] = max(command[3], ends - command[0])
                ends = max(ends, command[0] + command[3])
        segment.commands = [c[:3] + (stretched[id(c)],) + c[4:] if id(c) in stretched else c
                            for c in segment.commands]


# LATENESS CHECKS
# dhk_seq compares the o_busy of these units with their enable windows. A unit is gated
# once its window runs out and its o_busy holds its last value, so the first gated cycle
# shows whether every command of the window finished inside it. A clear takes the unit in
# any state and would hide a late command, so o_busy is also checked in the issue cycle of
# a clear that follows the unit's last command in the same segment.
CHECKED = ("poly", "pams", "decode", "mkeccak", "xof", "cbd")
CLEAR_OPS = dict(poly="POLY_CLEAR", pams="PAMS_OP_CLEAR", decode="DECODE_OP_CLEAR",
                 mkeccak="MK_CLEAR", xof="XOF_CLEAR", cbd="CBD_CLEAR")


# Cycles from a command to the first cycle with o_busy low. dhk_mkeccak, dhk_xof and
# dhk_cbd drop o_busy in their o_done cycle, the last one enabled, and dhk_poly in the cycle
# after its last one. The lane of dhk_pams and dhk_decode is empty, and the match flag and
# the selection of dhk_pams done, by the end of the command's enable.
def busy_fall(unit, enable):
    return enable - 1 if unit in ("mkeccak", "xof", "cbd") else enable


# Marks each command of a checked unit, before the enables are stretched: check_end when its
# window is checked as it runs out, check_issue for a clear whose unit must already be idle.
# Every window end is checked, so the busy of every command must fall inside its own enable.
# A late command of a job must stop the job before its outputs, so in the segment ahead of
# the output phase the fault, one cycle after the first gated cycle, must come by the cycle
# that fetches the first output step.
def mark_checks(prog):
    job = prog.name not in ("SWEEP", "CLEAR")
    for index, segment in enumerate(prog.segments):
        segment.checks = {}
        before_output = index + 1 < len(prog.segments) \
            and prog.segments[index + 1].phase == "PHASE_OUTPUT" and segment.phase != "PHASE_OUTPUT"
        if not job:
            continue
        end = segment.end
        if end is None:
            end = max([c[0] + max(c[3], 1) for c in segment.commands] + [1])
        for unit in CHECKED:
            commands = sorted((c for c in segment.commands if c[1] == unit), key=lambda c: c[0])
            falls = None
            window_end = 0
            for cycle, _, fields, enable, _, _ in commands:
                if fields["op"] == CLEAR_OPS[unit]:
                    if falls is not None and falls > cycle:
                        fail("%s-%d: %s in cycle %d, the unit is busy to %d"
                             % (prog.name, prog.pset, fields["op"], cycle, falls))
                    segment.checks[(cycle, unit)] = ("check_issue", falls is not None)
                    window_end = max(window_end, cycle + enable)
                    falls = None
                    continue
                if busy_fall(unit, enable) > enable:
                    fail("%s-%d: %s in cycle %d is busy past its enable"
                         % (prog.name, prog.pset, fields["op"], cycle))
                falls = max(falls or 0, cycle + busy_fall(unit, enable))
                window_end = max(window_end, cycle + enable)
                segment.checks[(cycle, unit)] = ("check_end", True)
                if before_output and (segment.wait is not None or window_end + 2 > end):
                    fail("%s-%d: %s window ends in cycle %d, too late for the end of its segment"
                         " in cycle %d" % (prog.name, prog.pset, unit, window_end, end))


# ENABLE FIGURES
# Cycle of o_done of a command that runs until its done, or None where it waits on memory,
# the entropy source, the key bus or a load from memory.
def done_cycle(cycle, unit, fields):
    op = fields["op"]
    if op == "DMA_STREAM":
        return cycle + DMA_ITEM + fields["count"] - 1
    if op == "DMA_PACK" and fields["format"] == "FMT_WORD":
        return cycle + PKG["TOP_RHO_WORDS_LAST"] + PKG["PACK_DONE_LATENCY"]
    if op == "DMA_PACK":
        return cycle + DMA_PACK_DONE
    if op == "KS_FILL_S":
        return cycle + POLY_OUT + N - 1 + KS_LOAD_DONE
    if op == "KS_FILL_T":
        return cycle + POLY_PUB_OUT + N - 1 + KS_FILL_T_DONE
    if op in ("KS_FILL_RHO", "KS_FILL_HEK"):
        return cycle + KS_FILL_WORDS_DONE
    return None


# Fresh-bit requests of dhk_mkeccak, in cycles from its command: P + 11 r + t for each
# permutation starting in P, round r and t below 8
def mk_requests(cycle, fields, pset):
    op = fields["op"]
    gap = fields.get("lane_gap", 0) + 1
    if op == "MK_G":
        starts = [PKG["MK_G_PERMUTE_START"]]
    elif op == "MK_J":
        starts = [MK_BLOCK * block + PKG["MK_PERMUTE_START"] for block in range(PSETS[pset]["j_blocks"])]
    elif op == "MK_PRF":
        starts = [PKG["MK_PERMUTE_START"]]
        if fields.get("eta3"):
            starts.append(MK_PRF_FIRST_LANE + (PKG["MK_PRF_SPLIT_LANE"] - 1) * gap)
    else:
        starts = []
    return {cycle + start + PKG["ROUND_STEPS"] * r + t for start in starts
            for r in range(PKG["ROUNDS"]) for t in range(PKG["CHI_GROUPS"])}


# Enabled cycles of each unit in one job of a program: a fixed count, and whether the unit
# is also enabled while a step waits. dhk_rng is enabled in every cycle that allocates
# fresh bits and in the cycle after it.
def enable_figures(prog):
    fixed = dict((unit, 0) for unit in UNITS)
    waits = dict((unit, False) for unit in UNITS)
    for segment in prog.segments:
        cycles = dict((unit, set()) for unit in UNITS)
        for cycle, unit, fields, enable, cond, _ in segment.commands:
            if cond == "COND_TARGET":
                continue
            if enable:
                cycles[unit] |= set(range(cycle, cycle + enable))
                continue
            done = done_cycle(cycle, unit, fields)
            cycles[unit] |= set(range(cycle, cycle + 1 if done is None else done + 1))
            waits[unit] |= done is None
        draws = set()
        for cycle, length, draw, _ in segment.draws:
            if length == 0:
                waits["rng"] = True
                continue
            draws |= set(range(cycle, cycle + length, 2 if draw["alternate"] else 1))
        for cycle, unit, fields, _, _, _ in segment.commands:
            if unit == "mkeccak":
                draws |= mk_requests(cycle, fields, prog.pset)
        cycles["rng"] |= draws | {cycle + 1 for cycle in draws}
        for unit in UNITS:
            fixed[unit] += len(cycles[unit])
    return fixed, waits


def enable_table(programs):
    rows = [["Program"] + UNITS]
    for prog in programs:
        if prog.name in ("SWEEP", "CLEAR"):
            continue
        fixed, waits = enable_figures(prog)
        name = prog.name if prog.name == "ZEROIZE" else "%s-%d" % (prog.name, prog.pset)
        rows.append([name] + ["{:,}".format(fixed[u]) + (" + W" if waits[u] else "") for u in UNITS])
    widths = [max(len(row[column]) for row in rows) for column in range(len(rows[0]))]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(cell.ljust(width) for cell, width in zip(rows[0], widths)).rstrip(), rule]
    for row in rows[1:]:
        lines.append("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    lines.append(rule)
    return "\n".join(lines) + "\n"


def cycles_of(prog):
    return sum(segment.end for segment in prog.segments
               if segment.phase == "PHASE_COMPUTE" and segment.wait is None)


# STOP BOUND
# Cycles from the acceptance of an abort (cycle 0) to the first cycle of o_axi_awvalid of the
# ABORTED record of the running job, for an abort with an empty zeroize mask, no descriptor
# fetch outstanding, and memory that takes every address and beat at once and answers each
# read burst (first beat) and each write burst (response) L cycles after its address or last
# beat. A time is a pair (cycles, multiple of L), and a maximum of two pairs is bounded by the
# pair of their maxima, which holds for every L.
HOST_REQUEST = 2  # CTRL write to i_ctrl_valid of dhk_seq
HOST_RECORD = 3  # o_ctrl_done to the record address, through ctrl_finish and the record request
HOST_DONE_RECORD = 2  # o_job_done to the record address
DMA_ABORT_DONE = 2  # DMA_ABORT to o_done with nothing in flight, from the dhk_dma notes
DMA_WIPE = PKG["DMA_WIPE_CYCLES"]  # secret words of an IMPORT
# A load or write of B beats is done within B + margin + L cycles of its command, which covers
# the address, burst and buffer pipelines of dhk_dma
DMA_LOAD_MARGIN = 8
DMA_WRITE_MARGIN = 12
RNG_ABORT_END = PKG["WARMUP_CYCLES"] + PKG["FILL_CYCLES"] + 2  # a reseed past its last word
PART_BYTES = dict(PART_C=lambda p: 32 * (p["du"] * p["k"] + p["dv"]),
                  PART_EK=lambda p: 384 * p["k"] + 32, PART_DK_S=lambda p: 384 * p["k"],
                  PART_DK_EK=lambda p: 384 * p["k"] + 32, PART_DK_HZ=lambda p: 64)


def later(*times):
    return (max(t[0] for t in times), max(t[1] for t in times))


def plus(time, cycles):
    return (time[0] + cycles, time[1])


def dma_done(prog, issue, fields):
    op = fields["op"]
    p = PSETS[prog.pset]
    if op in ("DMA_LOAD", "DMA_WRITE", "DMA_STORE_K"):
        beats = 2 if op == "DMA_STORE_K" else PART_BYTES[fields["part"]](p) // 16
        margin = DMA_LOAD_MARGIN if op == "DMA_LOAD" else DMA_WRITE_MARGIN
        return (issue[0] + beats + margin, issue[1] + 1)
    done = done_cycle(0, "dma", fields)
    if done is None:
        fail("%s-%d: no done cycle for %s" % (prog.name, prog.pset, op))
    return plus(issue, done)


# Runs the program from the issue cycle of step p, with the request reaching dhk_seq in that
# cycle (time (0, 0)), and returns the issue time of every later step and its end.
def walk(prog, steps, p, last):
    issue = {p: (0, 0)}
    ends = {}
    # Commands issued earlier in the segment of p keep their listing offsets
    placed = []
    for i in range(p):
        if steps[i]["segment"] == steps[p]["segment"]:
            placed.append((i, (steps[i]["cycle"] - steps[p]["cycle"], 0)))
    for i in range(p, last + 1):
        step = steps[i]
        placed.append((i, issue[i]))
        if i == last and last + 1 < len(steps):
            break
        wait = step["wait"]
        if wait == "WAIT_COUNT":
            end = plus(issue[i], step["delay"] - 1)
        else:
            awaited = None
            unit = dict(WAIT_DMA="dma", WAIT_RNG="rng", WAIT_KEYSLOT="keyslot").get(wait)
            for j, at in placed:
                command = steps[j]["units"].get(unit)
                if command and command[3] == 0:
                    awaited = (command, at)
            event = plus(issue[i], 1)
            if wait == "WAIT_DMA" and awaited:
                event = dma_done(prog, awaited[1], awaited[0][2])
            elif wait == "WAIT_RNG" and awaited:
                # o_rng_abort ends a draw that waits on the source, but not the warm-up and fill
                event = plus(later(awaited[1], (0, 0)), RNG_ABORT_END)
            elif wait == "WAIT_KEYSLOT" and awaited:
                # o_ks_abort in cycle 0 ends the wait on any command issued by then
                if awaited[1][0] > 0 or awaited[1][1] > 0:
                    done = done_cycle(0, "keyslot", awaited[0][2])
                    if done is None:
                        fail("%s-%d: keyslot wait after the request" % (prog.name, prog.pset))
                    event = plus(awaited[1], done)
                else:
                    event = (1, 0)
            elif wait == "WAIT_IDLE":
                for j, at in placed:
                    for command in steps[j]["units"].values():
                        event = later(event, plus(at, command[3]))
                        if command[2]["op"] == "KS_ZEROIZE":
                            event = later(event, plus(at, command[3] + KS_PASS_GAP + KS_FREE["ZEROIZE"]))
            end = later(plus(issue[i], 1), event)
        ends[i] = end
        if i + 1 < len(steps):
            issue[i + 1] = plus(end, 1)
    return issue, ends, placed


# The clear program after a stop in cycle stop, from the drain to the record address
def after_stop(prog, steps, placed, stop, clear_idle):
    drain = plus(stop, 1)
    dma_last = (0, 0)
    for j, at in placed:
        step = steps[j]
        if plus(at, 0) > stop:
            continue
        for unit, command in step["units"].items():
            if command[3]:
                drain = later(drain, plus(at, command[3]))
            elif unit == "dma":
                dma_last = later(dma_last, dma_done(prog, at, command[2]))
            elif unit == "rng":
                drain = later(drain, plus(later(at, (0, 0)), RNG_ABORT_END))
        for length, _ in step["windows"].values():
            if length:
                drain = later(drain, plus(at, length))
    wipe = DMA_WIPE if prog.name == "IMPORT" else 0
    abort_done = later(plus(drain, 2 + DMA_ABORT_DONE + wipe), plus(dma_last, 2))
    idle = plus(abort_done, 1 + clear_idle)
    if prog.name in ("IMPORT", "KEYGEN"):
        # The DISCARD of the clear program meets the zeroize of the abort if it still runs,
        # and dhk_keyslot then runs a second pass after the first
        discard = plus(abort_done, 2)
        idle = later(idle, plus(discard, KS_FREE["ZEROIZE"]),
                     plus(abort_zeroize_end(steps, placed, stop), KS_PASS_GAP + KS_FREE["ZEROIZE"]))
    return plus(idle, HOST_RECORD)


# dhk_host adds the target of an IMPORT, KEYGEN or ZEROIZE to the zeroize mask of an abort,
# so dhk_keyslot starts a zeroize of the slot at the request. The abort ends a load, but a
# read runs on and holds its store. A keyslot command issued after the request takes its
# store from the zeroize, which starts again once the store is free, and a load issued then
# holds its store up to its done or the keyslot stop in the cycle after the stop. A ZEROIZE under way
# holds the request's pass until it ends. Returns when the last such pass ends.
KS_PASS_GAP = 2  # end of a pass to the end of the first cycle of the next


def abort_zeroize_end(steps, placed, stop):
    end = (KS_PASS_GAP + KS_FREE["ZEROIZE"], 0)
    for j, at in placed:
        if plus(at, 0) > stop:
            continue
        command = steps[j]["units"].get("keyslot")
        if not command or command[2]["op"] in ("KS_NOP", "KS_OPEN", "KS_COMMIT", "KS_DISCARD"):
            continue
        done = done_cycle(0, "keyslot", command[2])
        if command[3]:
            free = plus(at, command[3])
        elif at <= (0, 0):
            continue
        elif done is not None and plus(at, done + 1) < plus(stop, 2):
            free = plus(at, done + 1)
        else:
            free = plus(stop, 2)
        end = later(end, plus(free, KS_PASS_GAP + KS_FREE["ZEROIZE"]))
    return end


# Worst stop of a program: over every pair of barriers the request reaches dhk_seq just after
# the first is fetched and the job stops at the second, and after the last barrier the job
# runs to its end and completes.
def stop_bound(prog, steps, clear_idle):
    barriers = [i for i, step in enumerate(steps) if step["barrier"]]
    worst = {}
    stretch = None
    for index, p in enumerate(barriers):
        last = barriers[index + 1] if index + 1 < len(barriers) else len(steps) - 1
        issue, ends, placed = walk(prog, steps, p, last)
        if index + 1 < len(barriers):
            b = barriers[index + 1]
            stop = plus(issue[b], -1)
            record = after_stop(prog, steps, [x for x in placed if x[0] < b], stop, clear_idle)
        else:
            record = plus(ends[len(steps) - 1], HOST_DONE_RECORD)
        total = plus(record, HOST_REQUEST)
        if total[1] > 1:
            fail("%s-%d: stop wait with two memory transfers" % (prog.name, prog.pset))
        worst[total[1]] = max(worst.get(total[1], 0), total[0])
        if steps[p]["phase"] == "PHASE_COMPUTE" and index + 1 < len(barriers):
            b = barriers[index + 1]
            length = steps[b]["cycle"] - steps[p]["cycle"] if steps[b]["segment"] == steps[p]["segment"] else None
            if length is not None and (stretch is None or length > stretch[1]):
                stretch = (steps[p]["cycle"], length, p)
    return worst, stretch


def stop_table(programs, starts):
    clear = [prog for prog in programs if prog.name == "CLEAR"][0]
    clear_idle = max(c[3] for c in clear.segments[-1].commands if c[4] == "COND_ALWAYS")
    bounds = [["Program", "Fixed", "With L"]]
    stretches = [["Program", "Start", "Cycles", "pc_r"]]
    for prog in programs:
        if prog.name in ("SWEEP", "CLEAR"):
            continue
        worst, stretch = stop_bound(prog, prog.steps, clear_idle)
        name = prog.name if prog.name == "ZEROIZE" else "%s-%d" % (prog.name, prog.pset)
        fixed = worst.get(0, 0)
        with_l = worst.get(1)
        bounds.append([name, "{:,}".format(fixed),
                       "-" if with_l is None else "{:,} + L".format(with_l)])
        if stretch:
            stretches.append([name, "{:,}".format(stretch[0]), "{:,}".format(stretch[1]),
                              str(starts[id(prog)] + stretch[2])])
    return rst_table(bounds) + "\n" + rst_table(stretches)


def rst_table(rows):
    widths = [max(len(row[column]) for row in rows) for column in range(len(rows[0]))]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(cell.ljust(width) for cell, width in zip(rows[0], widths)).rstrip(), rule]
    for row in rows[1:]:
        lines.append("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    lines.append(rule)
    return "\n".join(lines) + "\n"


# SYSTEMVERILOG
DMA_FIELDS = [("op", "DMA_LOAD"), ("part", "PART_C"), ("addr", "ADDR_IN"), ("format", "FMT_WORD"),
              ("width", 4), ("word", 7), ("count", 9), ("dest", "DEST_NONE")]
POLY_FIELDS = [("op", "POLY_NTT"), ("dst", 3), ("src_a", 3), ("src_b", 3), ("accumulate", 1),
               ("stream", "STREAM_DMA"), ("addend", 1), ("unmask", 1)]
MK_FIELDS = [("op", "MK_CLEAR"), ("keygen", 1), ("unmask_rho", 1), ("eta3", 1), ("nonce", 8),
             ("lane_gap", 5)]
XOF_FIELDS = [("op", "XOF_RHO"), ("row", 2), ("column", 2), ("buffer", 1), ("drain", 1)]
KS_FIELDS = [("op", "KS_NOP"), ("scratch", 1), ("poly", 2)]
RNG_FIELDS = [("op", "RNG_CLEAR"), ("pair", 1)]
CBD_FIELDS = [("op", "CBD_SAMPLE"), ("eta3", 1)]
PAMS_FIELDS = [("op", "PAMS_OP_CLEAR"), ("d", 4)]
DECODE_FIELDS = [("op", "DECODE_OP_CLEAR")]
DRAW_FIELDS = [("pams", 1), ("decode", 1), ("cbd", 1), ("keyslot", 1), ("residues", 2),
               ("cbd_residues", 1)]

TEMPLATES = dict(dma=DMA_FIELDS, poly=POLY_FIELDS, mkeccak=MK_FIELDS, xof=XOF_FIELDS,
                 keyslot=KS_FIELDS, rng=RNG_FIELDS, cbd=CBD_FIELDS, pams=PAMS_FIELDS,
                 decode=DECODE_FIELDS, draw=DRAW_FIELDS)


# Enum fields carry their default name, number fields their width
def pattern(unit, fields):
    template = TEMPLATES[unit]
    names = [name for name, _ in template]
    for name in fields:
        if name not in names:
            fail("%s template has no field %s" % (unit, name))
    items = []
    for name, default in template:
        if isinstance(default, str):
            items.append("%s: %s" % (name, fields.get(name, default)))
        else:
            value = fields.get(name, 0)
            if not 0 <= value < (1 << default):
                fail("%s field %s = %d does not fit in %d bits" % (unit, name, value, default))
            items.append("%s: %d'd%d" % (name, default, value))
    return "'{" + ", ".join(items) + "}"


def emit(programs, out):
    entries = []
    starts = []
    for prog in programs:
        check_cbd_draws(prog)
        check_draw_links(prog)
        poly_channels(prog)
        mark_checks(prog)
        stretch_enables(prog)
        starts.append((prog, len(entries)))
        prog.steps = steps_of(prog)
        entries.extend(prog.steps)
    addr_w = max(1, (len(entries) - 1).bit_length())
    lines = [
        "// Generated by rtl/seq/dhk_seq_rom_gen.py (make seq-rom) from its program listing and the unit"
        " packages. Do not edit.",
        "package dhk_seq_rom_pkg;",
        "",
        "  import dhk_pkg::*;",
        "  import dhk_dma_pkg::*;",
        "  import dhk_poly_pkg::*;",
        "  import dhk_mkeccak_pkg::*;",
        "  import dhk_xof_pkg::*;",
        "  import dhk_keyslot_pkg::*;",
        "  import dhk_rng_pkg::*;",
        "  import dhk_cbd_pkg::*;",
        "  import dhk_pams_pkg::*;",
        "  import dhk_decode_pkg::*;",
        "  import dhk_seq_pkg::*;",
        "",
        "  localparam int unsigned STEPS = %d;" % len(entries),
        "  localparam int unsigned STEP_ADDR_W = %d;" % addr_w,
        "  typedef logic [STEP_ADDR_W-1:0] step_addr_t;",
        "",
    ]
    for prog, start in starts:
        lines.append("  localparam step_addr_t START_%s_%d = %d'd%d;"
                     % (prog.name, prog.pset, addr_w, start))
    # CLEAR takes the default arm, so that the unused program number has no arm of its own
    lines += ["", "  function automatic step_addr_t program_start(program_e prog, pset_e pset);"]
    lines += ["    unique case (prog)"]
    by_name = {}
    for prog, start in starts:
        by_name.setdefault(prog.name, []).append(prog)
    for name, progs in by_name.items():
        if len(progs) == 1:
            if name != "CLEAR":
                lines.append("      PROG_%s: program_start = START_%s_%d;"
                             % (name, name, progs[0].pset))
            continue
        lines.append("      PROG_%s: begin" % name)
        lines.append("        unique case (pset)")
        for prog in progs:
            label = "default" if prog.pset == 1024 else PSETS[prog.pset]["code"]
            lines.append("          %s: program_start = START_%s_%d;" % (label, name, prog.pset))
        lines.append("        endcase")
        lines.append("      end")
    lines += ["      default: program_start = START_CLEAR_%d;" % by_name["CLEAR"][0].pset,
              "    endcase", "  endfunction", ""]

    lines += ["  function automatic seq_step_t step_at(step_addr_t addr);",
              "    step_at = '0;", "    unique case (addr)"]
    for index, step in enumerate(entries):
        issue = "".join("1" if u in step["units"] else "0" for u in reversed(UNITS))
        enable = ", ".join("13'd%d" % (step["units"][u][3] if u in step["units"] else 0)
                           for u in reversed(UNITS))
        body = [
            "last = 1'b%d" % int(step.get("last", False)),
            "barrier = 1'b%d" % int(step["barrier"]),
            "phase = %s" % step["phase"],
            "wait_on = %s" % step["wait"],
            "delay = 13'd%d" % step["delay"],
            "cond = %s" % step["cond"],
            "issue = 9'b%s" % issue,
            "enable = {%s}" % enable,
            "check_end = 9'b%s" % "".join("1" if u in step["check_end"] else "0" for u in reversed(UNITS)),
            "check_issue = 9'b%s" % "".join("1" if u in step["check_issue"] else "0" for u in reversed(UNITS)),
        ]
        for unit in UNITS:
            if unit in step["units"]:
                body.append("%s = %s" % (unit, pattern(unit, step["units"][unit][2])))
        for w, (length, draw) in sorted(step["windows"].items()):
            draw = dict(draw)
            alternate = draw.pop("alternate")
            body.append("window[%d] = '{load: 1'b1, alternate: 1'b%d, length: 13'd%d, draw: %s}"
                        % (w, alternate, length, pattern("draw", draw)))
        lines.append("      %d'd%d: begin" % (addr_w, index))
        lines += ["        step_at.%s;" % item for item in body]
        lines.append("      end")
    lines += ["      default: ;", "    endcase", "  endfunction", "", "endpackage", ""]
    out.write("\n".join(lines))


def main():
    programs = [sweep(), clear(), zeroize()]
    for pset in (512, 768, 1024):
        programs.append(import_key(pset))
    for pset in (512, 768, 1024):
        programs.append(decaps(pset))
    for pset in (512, 768, 1024):
        programs.append(encaps(pset))
    for pset in (512, 768, 1024):
        programs.append(keygen(pset))
    if sys.argv[1] == "--clear-enables":
        for unit in UNITS:
            if unit in CLEAR_ENABLES:
                sys.stdout.write("%s %d\n" % (unit, CLEAR_ENABLES[unit]))
        return
    if sys.argv[1] == "--enables":
        for prog in programs:
            check_cbd_draws(prog)
            check_draw_links(prog)
            poly_channels(prog)
            stretch_enables(prog)
        sys.stdout.write(enable_table(programs))
        return
    # The table is built in full before the file is opened, so that a failed check leaves no
    # empty table for make to take as up to date
    table = io.StringIO()
    emit(programs, table)
    if sys.argv[1] == "--stop-bound":
        starts = {}
        address = 0
        for prog in programs:
            starts[id(prog)] = address
            address += len(prog.steps)
        sys.stdout.write(stop_table(programs, starts))
        return
    with open(sys.argv[1], "w") as out:
        out.write(table.getvalue())
    for prog in programs:
        sys.stderr.write("%-8s %4d  compute %d cycles\n" % (prog.name, prog.pset, cycles_of(prog)))


if __name__ == "__main__":
    main()
