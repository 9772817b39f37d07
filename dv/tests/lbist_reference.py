#!/usr/bin/env python3
"""Logic BIST reference"""

import numpy as np

WORD = 0xFFFF_FFFF
CHANNELS = 32

# PRPG x^32 + x^22 + x^2 + x + 1 and MISR x^32 + x^7 + x^5 + x^3 + x^2 + x + 1
PRPG_POLY = (1 << 22) | (1 << 2) | (1 << 1) | 1
MISR_POLY = (1 << 7) | (1 << 5) | (1 << 3) | (1 << 2) | (1 << 1) | 1

# Idle cycles around each capture window, two before and two after
IDLE_CYCLES = 4

# Phase shifter taps as typed in the specification, channel 0 first
TAPS_TABLE = (
    0x00020009, 0x40000102, 0x00002804, 0x01040008,
    0x00800030, 0x10040020, 0x80000042, 0x000010C0,
    0x02000900, 0x00010240, 0x00280400, 0x04000801,
    0x80003000, 0x04002010, 0x00004280, 0x0010C000,
    0x00090002, 0x01024000, 0x28040000, 0x00080104,
    0x00300080, 0x00201004, 0x00428000, 0x10C00000,
    0x09000200, 0x02400001, 0x04000028, 0x08010400,
    0x30008000, 0x20100400, 0x42800000, 0xC0000010,
)


def parity(value):
    return bin(value).count("1") & 1


def channel_mask(channels):
    return (1 << channels) - 1


def tap_bits(channel):
    return (channel, (5 * channel + 3) % 32, (13 * channel + 17) % 32)


def taps_from_rule(channel):
    mask = 0
    for bit in tap_bits(channel):
        mask |= 1 << bit
    return mask


TAPS = tuple(taps_from_rule(channel) for channel in range(CHANNELS))


def check_taps_table():
    """Channels whose typed taps differ from the rule or whose three taps are
    not distinct bits, as (channel, table, rule)"""
    problems = []
    for channel in range(CHANNELS):
        distinct = len(set(tap_bits(channel))) == 3
        if not distinct or TAPS_TABLE[channel] != TAPS[channel]:
            problems.append((channel, TAPS_TABLE[channel], TAPS[channel]))
    return problems


def multiply_modulo(left, right, poly):
    """Product of two polynomials over GF(2) modulo x^32 + poly"""
    product = 0
    for bit in range(32):
        if right >> bit & 1:
            product ^= left
        left = (left << 1) ^ (poly if left >> 31 & 1 else 0)
        left &= WORD
    return product


def x_power(exponent, poly):
    result, base = 1, 2
    while exponent:
        if exponent & 1:
            result = multiply_modulo(result, base, poly)
        base = multiply_modulo(base, base, poly)
        exponent >>= 1
    return result


def is_primitive(poly):
    """x has order 2^32 - 1 modulo x^32 + poly; 2^32 - 1 = 3 x 5 x 17 x 257 x 65537"""
    order = WORD
    if x_power(order, poly) != 1:
        return False
    return all(x_power(order // prime, poly) != 1 for prime in (3, 5, 17, 257, 65537))


# PRPG

def prpg_step(state):
    feedback = PRPG_POLY if state >> 31 & 1 else 0
    return ((state << 1) ^ feedback) & WORD


def prpg_states(seed, count):
    states = []
    state = seed & WORD
    for _ in range(count):
        states.append(state)
        state = prpg_step(state)
    return states


# Phase shifter

def phase_shift(state, channels=CHANNELS):
    """scan_in word for a PRPG state: channel c at bit c, zero at and above channels"""
    word = 0
    for channel in range(channels):
        word |= parity(state & TAPS[channel]) << channel
    return word


# MISR

def misr_input(sample, misr_mask, channels):
    return sample & misr_mask & channel_mask(channels)


def misr_step(misr, value):
    feedback = MISR_POLY if misr >> 31 & 1 else 0
    return ((misr << 1) ^ feedback ^ value) & WORD


# Run timing

def run_length(patterns, length, capture):
    """Cycles from the first to the last shift cycle of a run"""
    return (patterns + 1) * length + patterns * (capture + IDLE_CYCLES)


def phase_start(phase, length, capture):
    return phase * (length + capture + IDLE_CYCLES)


def run_schedule(patterns, length, capture):
    """Cycle kinds of a run from its first shift cycle: ('shift', phase, index),
    ('idle', phase), ('capture', phase, index)"""
    for phase in range(patterns + 1):
        for index in range(length):
            yield ("shift", phase, index)
        if phase == patterns:
            break
        for _ in range(2):
            yield ("idle", phase)
        for index in range(capture):
            yield ("capture", phase, index)
        for _ in range(2):
            yield ("idle", phase)


# LBIST_RESULT payload

def result_header(entries, sent_again):
    return (entries & 0x7F) | (int(bool(sent_again)) << 16)


def result_entry(host, passed, aborted, patterns, signature):
    word_a = ((host & 0x3F) | (int(bool(passed)) << 8) | (int(bool(aborted)) << 9)
              | ((patterns & 0xFFFF) << 16))
    return word_a, signature & WORD


def result_payload(entries, sent_again=False):
    """entries: (host, passed, aborted, patterns, signature) in ascending host order"""
    words = [result_header(len(entries), sent_again)]
    for entry in entries:
        words.extend(result_entry(*entry))
    return words


# Core of scan chains with a capture function

class Core:
    """Chains of set lengths, one per channel. Cell 0 takes scan-in and cell
    length - 1 drives scan-out. capture(chains, ce_mask) returns the chains after
    one capture cycle; cells are lists of 0 and 1."""

    def __init__(self, lengths, contents, capture):
        self.lengths = list(lengths)
        self.chains = [list(cells) for cells in contents]
        self.capture_function = capture

    def scan_out(self):
        word = 0
        for channel, cells in enumerate(self.chains):
            if cells:
                word |= cells[-1] << channel
        return word

    def shift(self, scan_in, ce):
        for channel, cells in enumerate(self.chains):
            if cells and ce >> channel & 1:
                cells.pop()
                cells.insert(0, scan_in >> channel & 1)

    def capture(self, ce_mask):
        self.chains = [list(cells) for cells in self.capture_function(self.chains, ce_mask)]


def identity_capture(chains, ce_mask):
    return chains


def constant_capture(value):
    """Every clocked cell takes bit (cell mod 32) of value"""
    def capture(chains, ce_mask):
        result = []
        for channel, cells in enumerate(chains):
            if ce_mask >> channel & 1:
                result.append([value >> (cell % 32) & 1 for cell in range(len(cells))])
            else:
                result.append(list(cells))
        return result
    return capture


# Whole run, one cycle at a time

def run_scalar(seed, channels, misr_mask, patterns, length, capture, ce_mask, core, stop=None):
    """One host's run, following the run sequence cycle by cycle. With stop, the
    run ends before that cycle, as at an abort. Returns a dictionary of the
    signature, the cycles run, the samples taken, the capture windows completed
    and the PRPG state after the run."""
    state = seed & WORD
    misr = 0
    samples = 0
    cycles = 0
    windows = 0
    shift_ce = channel_mask(channels)
    for kind in run_schedule(patterns, length, capture):
        if stop is not None and cycles >= stop:
            break
        cycles += 1
        if kind[0] == "shift":
            scan_in = phase_shift(state, channels)
            sample = core.scan_out()
            core.shift(scan_in, shift_ce)
            if kind[1] >= 1:
                misr = misr_step(misr, misr_input(sample, misr_mask, channels))
                samples += 1
            state = prpg_step(state)
        elif kind[0] == "capture":
            core.capture(ce_mask)
            if kind[2] == capture - 1:
                windows += 1
    return {"signature": misr, "cycles": cycles, "samples": samples, "windows": windows,
            "prpg": state}


# Capture function of the testbench's core model

def capture_key(node, channel, cell):
    value = ((node * 0x9E3779B1) ^ (channel * 0x85EBCA77) ^ (cell * 0xC2B2AE3D)) & WORD
    value ^= value >> 15
    value = (value * 0x2C1B3C6D) & WORD
    value ^= value >> 12
    return value & 1


def model_capture(node, faults=()):
    """One capture cycle of the core model: every clocked cell takes itself XOR
    the next cell towards scan-out (the last cell wraps to cell 0) XOR a fixed
    key, and a stuck-at fault (channel, cell, value) then forces its cell"""
    def capture(chains, ce_mask):
        result = []
        for channel, cells in enumerate(chains):
            count = len(cells)
            if not ce_mask >> channel & 1 or count == 0:
                result.append(list(cells))
                continue
            new = [cells[i] ^ cells[(i + 1) % count] ^ capture_key(node, channel, i)
                   for i in range(count)]
            for fault_channel, cell, value in faults:
                if fault_channel == channel and cell < count:
                    new[cell] = value
            result.append(new)
        return result
    return capture


# Whole run, one shift phase at a time

def bit_planes(seed, count):
    """PRPG bit planes: plane b has bit i set when bit b of S_i is set. Also
    returns the state after count steps."""
    states = np.empty(count, dtype=np.uint32)
    state = seed & WORD
    for index in range(count):
        states[index] = state
        state = ((state << 1) ^ (PRPG_POLY if state >> 31 else 0)) & WORD
    planes = []
    for bit in range(32):
        column = ((states >> np.uint32(bit)) & np.uint32(1)).astype(np.uint8)
        planes.append(int.from_bytes(np.packbits(column, bitorder="little").tobytes(), "little"))
    return planes, state


def carryless_multiply(left, right):
    product = 0
    while right:
        low = right & -right
        product ^= left << (low.bit_length() - 1)
        right ^= low
    return product


_X_POWERS = {}


def reduce_modulo(value, poly):
    """value as a polynomial over GF(2), modulo x^32 + poly, by folding its
    upper half onto the lower with x^K mod p"""
    while value >> 32:
        split = max(32, value.bit_length() // 2)
        key = (split, poly)
        if key not in _X_POWERS:
            _X_POWERS[key] = x_power(split, poly)
        value = carryless_multiply(value >> split, _X_POWERS[key]) ^ (value & ((1 << split) - 1))
    return value


def reverse_bits(value, width):
    return int(format(value, f"0{width}b")[::-1], 2)


def run_fast(seed, channels, misr_mask, patterns, length, capture, ce_mask, lengths, contents,
             node=0, faults=()):
    """Signature of a complete run on the core model, with chains as integers.
    Bit b of a chain is cell l - 1 - b, so bit 0 is the cell on scan-out. A chain
    of l cells shifted L times puts out its cells and then the first L - l bits it
    took, and keeps the last l bits it took. The MISR is linear, so the signature
    is the sum of v_j x^(T - 1 - j) over the T samples v_j, modulo its polynomial.
    Only channels below channels and in misr_mask reach it, and the core model
    captures every chain on its own."""
    total = (patterns + 1) * length
    planes, final = bit_planes(seed, total)
    samples = patterns * length
    phase_mask = (1 << length) - 1
    combined = 0
    for channel in range(min(channels, len(lengths))):
        if not misr_mask >> channel & 1:
            continue
        count = lengths[channel]
        first, second, third = tap_bits(channel)
        stream = planes[first] ^ planes[second] ^ planes[third]
        chain = 0
        for cell, bit in enumerate(contents[channel]):
            chain |= bit << (count - 1 - cell)
        cell_mask = (1 << count) - 1
        key = 0
        for cell in range(count):
            key |= capture_key(node, channel, cell) << (count - 1 - cell)
        keep, force = cell_mask, 0
        for fault_channel, cell, value in faults:
            if fault_channel == channel and cell < count:
                keep &= ~(1 << (count - 1 - cell))
                force = (force & ~(1 << (count - 1 - cell))) | value << (count - 1 - cell)
        captured = ce_mask >> channel & 1
        unloaded = 0
        for phase in range(patterns + 1):
            taken = (stream >> (phase * length)) & phase_mask
            out = (chain | (taken << count)) & phase_mask
            chain = taken >> (length - count)
            if phase >= 1:
                unloaded |= out << ((phase - 1) * length)
            if phase < patterns and captured:
                for _ in range(capture):
                    rotated = ((chain << 1) & cell_mask) | (chain >> (count - 1))
                    chain = (((chain ^ rotated ^ key) & keep) | force)
        combined ^= reverse_bits(unloaded, samples) << channel
    return {"signature": reduce_modulo(combined, MISR_POLY),
            "cycles": run_length(patterns, length, capture), "samples": samples,
            "windows": patterns, "prpg": final}


def core_from_preload(lengths, preload, capture_function):
    """Core with zero chains after the given scan_in words were shifted into
    every chain"""
    core = Core(lengths, [[0] * count for count in lengths], capture_function)
    for word in preload:
        core.shift(word, WORD)
    return core


# LBIST payload

def lbist_payload(patterns, records, ignored=0):
    """records: (host, seed, misr_mask, expected); they go in ascending host order"""
    host_map = 0
    for record in records:
        host_map |= 1 << record[0]
    words = [(patterns & 0xFFFF) | ((ignored & 0xFFFF) << 16), host_map & WORD, host_map >> 32]
    for host, seed, misr_mask, expected in sorted(records):
        words.extend((seed & WORD, misr_mask & WORD, expected & WORD))
    return words


def parse_lbist_payload(words):
    """N, the host map, whether the length is 3 + 3 H, whether every record
    present has a nonzero seed, and the records present"""
    def word(index):
        return words[index] if index < len(words) else 0
    patterns = word(0) & 0xFFFF
    host_map = word(1) | word(2) << 32
    hosts = [host for host in range(64) if host_map >> host & 1]
    records = []
    for index, host in enumerate(hosts):
        base = 3 + 3 * index
        if base + 2 >= len(words):
            break
        records.append((host, words[base], words[base + 1], words[base + 2]))
    return {"patterns": patterns, "map": host_map, "length_ok": len(words) == 3 + 3 * len(hosts),
            "seeds_ok": all(record[1] != 0 for record in records), "records": records}


def result_format_ok(words):
    """Whether an LBIST_RESULT payload keeps to its layout: zero unlisted bits,
    at most 64 entries, 1 + 2 H words and hosts in ascending order"""
    if not words:
        return False
    count = words[0] & 0x7F
    ok = not words[0] & ~0x1007F & WORD and count <= 64 and len(words) == 1 + 2 * count
    previous = -1
    for entry in range(count):
        if 2 + 2 * entry >= len(words):
            break
        word_a = words[1 + 2 * entry]
        if word_a & 0xFCC0:
            ok = False
        if word_a & 0x3F <= previous:
            ok = False
        previous = word_a & 0x3F
    return ok


# Test compression

# Injection stages of the decompressor inputs, input 0 first, by d
INJECTION_STAGES = {
    1: (0,),
    2: (0, 16),
    4: (0, 8, 16, 24),
    8: (0, 4, 8, 12, 16, 20, 24, 28),
}

# Compactor rows as typed in the specification, channel 0 first
COMPACTOR_TABLE = (
    0x0B, 0x16, 0x2C, 0x58, 0xB0, 0x61, 0xC2, 0x85,
    0x23, 0x46, 0x8C, 0x19, 0x32, 0x64, 0xC8, 0x91,
    0x15, 0x2A, 0x54, 0xA8, 0x51, 0xA2, 0x45, 0x8A,
    0x49, 0x92, 0x25, 0x4A, 0x94, 0x29, 0x52, 0xA4,
)
OUTPUTS = 8


def warmup_frames(inputs):
    return 32 // inputs


def check_compactor_table():
    """Faults of the typed compactor table: rows without three ones, repeated
    rows, and outputs that do not take twelve channels"""
    problems = []
    for channel, row in enumerate(COMPACTOR_TABLE):
        if bin(row).count("1") != 3:
            problems.append(f"channel {channel} row {row:02x} has {bin(row).count('1')} ones")
    if len(set(COMPACTOR_TABLE)) != CHANNELS:
        problems.append("rows repeat")
    for output in range(OUTPUTS):
        fed = sum(row >> output & 1 for row in COMPACTOR_TABLE)
        if fed != 12:
            problems.append(f"output {output} takes {fed} channels")
    return problems


def decompressor_frame(state, frame_inputs, inputs):
    """Register after one used frame: one PRPG step, then input i of the frame
    into its injection stage"""
    state = prpg_step(state)
    for index, stage in enumerate(INJECTION_STAGES[inputs]):
        state ^= (frame_inputs >> index & 1) << stage
    return state


def compactor_outputs(sample, channels):
    """Output o is the parity of the channels below channels whose row has bit o"""
    outputs = 0
    for output in range(OUTPUTS):
        members = [channel for channel in range(min(channels, CHANNELS))
                   if COMPACTOR_TABLE[channel] >> output & 1]
        outputs |= (sum(sample >> channel & 1 for channel in members) & 1) << output
    return outputs


def used_frames(frames, inputs, length):
    """(frame, used frame u, kind, shift j) of a compressed host in a pattern of
    frames frames; frames before the pattern (a configuration error) have a
    negative frame number and zero inputs"""
    warmup = warmup_frames(inputs)
    first = frames - warmup - length
    for used in range(warmup + length):
        frame = first + used
        if used < warmup:
            yield frame, used, "warmup", None
        else:
            yield frame, used, "shift", used - warmup


def expand(inputs, length, channels, frame_inputs):
    """scan_in word of every shift of a host whose pattern holds all I + L used
    frames, from the inputs of each used frame"""
    state = 0
    words = []
    for used in range(warmup_frames(inputs) + length):
        value = frame_inputs[used] if used < len(frame_inputs) else 0
        state = decompressor_frame(state, value, inputs)
        if used >= warmup_frames(inputs):
            words.append(phase_shift(state, min(channels, CHANNELS)))
    return words


def care_forms(inputs, length, cares):
    """Linear form of every care bit (shift, channel) over the input bits, found
    by expanding one input bit at a time (the map is linear and starts from zero);
    variable v is input v mod d of used frame v // d"""
    frames = warmup_frames(inputs) + length
    forms = [0] * len(cares)
    for variable in range(frames * inputs):
        frame_inputs = [0] * frames
        frame_inputs[variable // inputs] = 1 << (variable % inputs)
        words = expand(inputs, length, CHANNELS, frame_inputs)
        for index, (shift, channel, _) in enumerate(cares):
            if words[shift] >> channel & 1:
                forms[index] |= 1 << variable
    return forms


def consistent(forms, values):
    """Whether forms . x = values has a solution over GF(2): rank of the forms
    equals rank of the forms with values appended as a top bit"""
    def rank(rows):
        basis = {}
        for row in rows:
            while row:
                top = row.bit_length() - 1
                if top not in basis:
                    basis[top] = row
                    break
                row ^= basis[top]
        return len(basis)
    top = max((form.bit_length() for form in forms), default=0)
    return rank(forms) == rank([form | value << top for form, value in zip(forms, values)])


# Compressed and uncompressed slots of a CONFIG node record

def config_words(frames, frame_bits, clear_others, records):
    """CONFIG payload; records are dictionaries with node, active, compare,
    channels, offset, length, capture, ce, compressed and inputs"""
    words = [((frames - 1) & 0xFFFF) | (int(clear_others) << 31), frame_bits & 0x1FFF]
    for record in records:
        log2 = {1: 0, 2: 1, 4: 2, 8: 3}[record["inputs"]]
        words.append((record["node"] & 0x3F) | (int(record["active"]) << 8)
                     | (int(record["compare"]) << 9) | (((record["channels"] - 1) & 0x1F) << 10)
                     | ((record["offset"] & 0x1FFF) << 16))
        words.append(((record["length"] - 1) & 0xFFFF) | (((record["capture"] - 1) & 0xF) << 16)
                     | (int(record["compressed"]) << 20) | (log2 << 21)
                     | ((record.get("instruction", 0) & 0xF) << 24))
        words.append(record["ce"] & WORD)
    return words


def slot_size(record):
    if record["compressed"]:
        return record["inputs"] + (2 * OUTPUTS if record["compare"] else 0)
    return 3 * record["channels"] if record["compare"] else record["channels"]


# FAIL_LOG entries

def compacted_entry(shift, xor_outputs, mask):
    first = (xor_outputs & -xor_outputs).bit_length() - 1
    return (shift & 0xFFFF) | (first << 16) | (1 << 21), xor_outputs | (mask << 8)


def plain_entry(shift, xor_vector):
    first = (xor_vector & -xor_vector).bit_length() - 1
    return (shift & 0xFFFF) | (first << 16), xor_vector


def fail_log_payload(pattern, hosts, log_depth):
    """One FAIL_LOG packet of a pattern: hosts maps host to its failing shifts
    as (word a, word b), in shift order"""
    words = [(pattern & 0xFFFF) | (1 << 16)]
    for host in sorted(hosts):
        entries = hosts[host]
        logged = entries[:log_depth]
        words.append((host & 0x3F) | (len(logged) << 8) | (min(len(entries) - len(logged), 0xFFFF) << 16))
        for word_a, word_b in logged:
            words.extend((word_a, word_b))
    return words


# Wrapped cores of the testbench

WS_BYPASS, WS_PRELOAD, WS_EXTEST, WS_INTEST, WS_CLAMP, WS_SAFE, WP_EXTEST, WP_INTEST = range(8)
WRAP_INPUTS = 8
WRAP_OUTPUTS = 5
WRAP_CELLS = WRAP_INPUTS + WRAP_OUTPUTS
WRAP_WBR_CHAINS = 2
WRAP_SAFE_INPUTS = 0x5A
WRAP_SAFE_OUTPUTS = 0x13


def wbr_chains(cells=WRAP_CELLS, chains=WRAP_WBR_CHAINS):
    """(first cell, cell count) of each WBR chain, longer chains first"""
    quotient, remainder = divmod(cells, chains)
    result = []
    first = 0
    for chain in range(chains):
        count = quotient + (1 if chain < remainder else 0)
        result.append((first, count))
        first += count
    return result


def held_core_inputs(instruction, update_inputs, func_in):
    """Inputs the wrapper gives its core: the update stage under WS_CLAMP and the
    INTEST instructions, the safe values under WS_SAFE and the EXTEST ones, the
    live functional inputs otherwise"""
    if instruction in (WS_CLAMP, WS_INTEST, WP_INTEST):
        return update_inputs & 0xFF
    if instruction in (WS_SAFE, WS_EXTEST, WP_EXTEST):
        return WRAP_SAFE_INPUTS
    return func_in & 0xFF


def wrapper_holds_inputs(instruction):
    """The wrapper drives the core's inputs under every instruction but WS_BYPASS and
    WS_PRELOAD, and only then does the core's capture take them"""
    return instruction not in (WS_BYPASS, WS_PRELOAD)


def run_wrapped(seed, width, misr_mask, patterns, length, capture, ce_mask, core, internal,
                instruction, core_inputs, wbr):
    """One host's run on a wrapped core, cycle by cycle. core holds the internal
    chains on channels 0 to internal - 1, and wbr the WBR shift stage, cell i.
    Where the wrapper holds the inputs, every capture XORs core input (c mod 8)
    into cell 0 of each clocked chain c.
    Under WP_INTEST and WP_EXTEST the WBR chains shift on channels internal and
    internal + 1 with no update or capture, and under WP_EXTEST the core is not
    clocked. Returns the signature and the WBR after the run."""
    chains = [list(wbr[first:first + count]) for first, count in wbr_chains()]
    clocked = instruction != WP_EXTEST
    state = seed & WORD
    misr = 0
    shift_ce = channel_mask(width)
    internal_mask = channel_mask(internal)
    for kind in run_schedule(patterns, length, capture):
        if kind[0] == "shift":
            scan_in = phase_shift(state, width)
            sample = core.scan_out() & internal_mask
            if instruction in (WP_INTEST, WP_EXTEST):
                for index, cells in enumerate(chains):
                    channel = internal + index
                    sample |= cells[0] << channel
                    if shift_ce >> channel & 1:
                        cells.pop(0)
                        cells.append(scan_in >> channel & 1)
            if clocked:
                core.shift(scan_in & internal_mask, shift_ce & internal_mask)
            if kind[1] >= 1:
                misr = misr_step(misr, misr_input(sample, misr_mask, width))
            state = prpg_step(state)
        elif kind[0] == "capture" and clocked:
            mask = ce_mask & internal_mask
            core.capture(mask)
            for channel in range(internal if wrapper_holds_inputs(instruction) else 0):
                if mask >> channel & 1 and core.chains[channel]:
                    core.chains[channel][0] ^= core_inputs >> (channel % WRAP_INPUTS) & 1
    return {"signature": misr, "wbr": [bit for cells in chains for bit in cells]}


def config_refused(records):
    """Whether the root refuses a CONFIG for its records' instructions: an unlisted
    opcode, a test instruction with C = 1, or a serial instruction with w other
    than 1 or compression on"""
    for record in records:
        instruction = record.get("instruction", 0)
        if instruction > WP_INTEST:
            return True
        test = instruction in (WS_PRELOAD, WS_EXTEST, WS_INTEST, WP_EXTEST, WP_INTEST)
        if test and record["capture"] < 2:
            return True
        serial = instruction in (WS_PRELOAD, WS_EXTEST, WS_INTEST)
        if serial and (record["channels"] != 1 or record["compressed"]):
            return True
    return False
