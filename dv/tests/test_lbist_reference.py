#!/usr/bin/env python3
"""Logic BIST and test compression model cross-check"""

import argparse
import math
import os
import random
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import lbist_reference as ref  # noqa: E402

WORD = ref.WORD


def log_uniform(rng, low, high):
    return min(high, max(low, int(math.exp(rng.uniform(math.log(low), math.log(high + 1))))))


def draw_seed(rng):
    kind = rng.randrange(6)
    if kind == 0:
        return 1 << rng.randrange(32)
    if kind == 1:
        return WORD
    if kind == 2:
        return 1
    return rng.getrandbits(32) or 1


def draw_mask(rng, width):
    kind = rng.randrange(6)
    if kind == 0:
        return 0
    if kind == 1:
        return WORD
    if kind == 2:
        return ref.channel_mask(width)
    if kind == 3:
        return rng.getrandbits(32) & ~ref.channel_mask(width) & WORD
    return rng.getrandbits(32)


def hex_list(words):
    return ",".join(f"{word:x}" for word in words) if words else "-"


class Case:
    """One host's run: the core, its configuration and its record"""

    def __init__(self, rng, small=False, capture_kind=None):
        self.node = rng.randrange(64)
        self.channels = rng.randint(1, 32)
        # Mostly w up to the core's channels, sometimes above it (a configuration error)
        self.width = rng.randint(1, self.channels) if rng.random() < 0.92 else rng.randint(1, 32)
        if small:
            self.length = rng.randint(1, 12)
            self.patterns = rng.randint(1, 4)
        else:
            self.length = log_uniform(rng, 1, 400)
            self.patterns = log_uniform(rng, 1, 300)
        self.capture = rng.randint(1, 16)
        self.seed = draw_seed(rng)
        self.misr_mask = draw_mask(rng, self.width)
        if rng.random() < 0.5:
            self.lengths = [self.length] * self.channels
        else:
            self.lengths = [rng.randint(1, self.length) for _ in range(self.channels)]
            self.lengths[rng.randrange(self.channels)] = self.length
        self.preload = [rng.getrandbits(32) for _ in range(rng.randint(0, self.length))]
        self.capture_kind = capture_kind or rng.choice(("identity", "model", "model", "model",
                                                        "constant"))
        self.faults = []
        if self.capture_kind == "identity":
            self.capture_ce = 0
        else:
            self.capture_ce = rng.choice((WORD, rng.getrandbits(32), ref.channel_mask(self.width)))
        if self.capture_kind == "constant":
            value = rng.getrandbits(32)
            self.faults = [(channel, cell, value >> (cell % 32) & 1)
                           for channel in range(self.channels)
                           for cell in range(self.lengths[channel])]
        elif self.capture_kind == "model" and rng.random() < 0.3:
            self.faults = [(rng.randrange(self.channels), rng.randrange(self.length + 2),
                            rng.getrandbits(1)) for _ in range(rng.randint(1, 4))]
        # A channel with unknown values, left out of the MISR by its mask or its width
        self.unknown = -1
        effective = min(self.width, self.channels)
        outside = [channel for channel in range(self.channels)
                   if channel >= effective or not self.misr_mask >> channel & 1]
        if outside and rng.random() < 0.3:
            self.unknown = rng.choice(outside)

    @property
    def effective_width(self):
        return min(self.width, self.channels)

    def spec_text(self):
        return (f"{self.node} {self.channels} {self.width} {self.patterns} {self.length} "
                f"{self.capture} {self.capture_ce:x} {self.seed:x} {self.misr_mask:x} "
                f"{','.join(str(count) for count in self.lengths)}")

    def run_command(self):
        faults = ",".join(f"{c}:{cell}:{value}" for c, cell, value in self.faults) or "-"
        return f"run {self.spec_text()} {self.unknown} {hex_list(self.preload)} {faults}"

    def core(self):
        return ref.core_from_preload(self.lengths, self.preload,
                                     ref.model_capture(self.node, self.faults))

    def expected(self):
        core = self.core()
        return ref.run_fast(self.seed, self.effective_width, self.misr_mask, self.patterns,
                            self.length, self.capture, self.capture_ce & ref.channel_mask(self.channels),
                            self.lengths, core.chains, self.node, self.faults)

    def describe(self):
        return (f"node {self.node} channels {self.channels} w {self.width} N {self.patterns} "
                f"L {self.length} C {self.capture} ce {self.capture_ce:08x} seed {self.seed:08x} "
                f"misr_mask {self.misr_mask:08x} capture {self.capture_kind} "
                f"faults {len(self.faults)} unknown {self.unknown} lengths {self.lengths}")


def expected_pins(case):
    """Pins of every cycle from the run sequence: kind, scan_in, ce, sampled, phase"""
    width = case.effective_width
    state = case.seed
    held = 0
    pins = []
    capture_ce = case.capture_ce & ref.channel_mask(case.channels)
    for kind in ref.run_schedule(case.patterns, case.length, case.capture):
        phase = kind[1]
        if kind[0] == "shift":
            held = ref.phase_shift(state, width)
            pins.append(f"S:{held:08x}:{ref.channel_mask(width):08x}:{int(phase >= 1)}:{phase}")
            state = ref.prpg_step(state)
        elif kind[0] == "capture":
            pins.append(f"C:{held:08x}:{capture_ce:08x}:0:{phase}")
        else:
            pins.append(f"I:{held:08x}:{0:08x}:0:{phase}")
    return pins


class Check:
    def __init__(self, name):
        self.name = name
        self.count = 0
        self.failures = []

    def expect(self, condition, text):
        self.count += 1
        if not condition:
            self.failures.append(text)

    def finish(self, started):
        seconds = time.process_time() - started
        if self.failures:
            for text in self.failures[:10]:
                print(f"  {self.name}: {text}")
            print(f"FAIL lbist_reference.{self.name} ({len(self.failures)} of {self.count} "
                  f"checks, {seconds:.1f} CPU s)", flush=True)
            return False
        print(f"PASS lbist_reference.{self.name} ({self.count} checks, {seconds:.1f} CPU s)",
              flush=True)
        return True


def driver(binary, commands):
    """Replies of the model driver, one line for each command"""
    result = subprocess.run([binary], input="\n".join(commands) + "\n", capture_output=True,
                            text=True, check=False)
    lines = result.stdout.splitlines()
    if result.returncode != 0 or len(lines) != len(commands):
        raise RuntimeError(f"model driver exited with {result.returncode} after {len(lines)} of "
                           f"{len(commands)} replies: {result.stderr[-400:]}")
    return lines


# Sections

def check_specification(rng):
    check = Check("specification")
    problems = ref.check_taps_table()
    check.expect(not problems, f"typed taps differ from the rule: {problems}")
    check.expect(ref.is_primitive(ref.PRPG_POLY), "PRPG polynomial is not primitive")
    check.expect(ref.is_primitive(ref.MISR_POLY), "MISR polynomial is not primitive")
    for _ in range(50):
        seed, steps = rng.getrandbits(32) or 1, rng.randint(0, 200)
        states = ref.prpg_states(seed, steps + 1)
        check.expect(states[-1] == ref.multiply_modulo(seed, ref.x_power(steps, ref.PRPG_POLY),
                                                       ref.PRPG_POLY),
                     f"PRPG state {steps} of seed {seed:08x} is not seed x^{steps}")
    for _ in range(200):
        patterns, length, capture = rng.randint(1, 40), rng.randint(1, 40), rng.randint(1, 16)
        schedule = list(ref.run_schedule(patterns, length, capture))
        check.expect(len(schedule) == ref.run_length(patterns, length, capture),
                     f"schedule of N {patterns} L {length} C {capture} has {len(schedule)} cycles")
        starts = [i for i, kind in enumerate(schedule) if kind[0] == "shift" and kind[2] == 0]
        check.expect(starts == [ref.phase_start(p, length, capture) for p in range(patterns + 1)],
                     f"shift phases of N {patterns} L {length} C {capture} start at {starts}")
    # Scalar and phase-at-a-time runs agree, for the model's capture and for
    # identity and constant captures
    for _ in range(100):
        case = Case(rng, small=True)
        fast = case.expected()
        capture_ce = case.capture_ce & ref.channel_mask(case.channels)
        core = case.core()
        slow = ref.run_scalar(case.seed, case.effective_width, case.misr_mask, case.patterns,
                              case.length, case.capture, capture_ce, core)
        check.expect(slow == fast, f"scalar {slow} and fast {fast} runs differ: {case.describe()}")
        # An identity capture is the model's with no channel clocked, and a constant
        # capture is the model's with a stuck-at fault on every cell
        value = rng.getrandbits(32)
        constant = [(channel, cell, value >> (cell % 32) & 1) for channel in range(case.channels)
                    for cell in range(case.lengths[channel])]
        for function, ce, faults in ((ref.identity_capture, 0, []),
                                     (ref.constant_capture(value), capture_ce, constant)):
            core = case.core()
            core.capture_function = function
            plain = ref.run_scalar(case.seed, case.effective_width, case.misr_mask, case.patterns,
                                   case.length, case.capture, ce, core)
            fast = ref.run_fast(case.seed, case.effective_width, case.misr_mask, case.patterns,
                                case.length, case.capture, ce, case.lengths, case.core().chains,
                                case.node, faults)
            check.expect(plain == fast, f"scalar {plain} and fast {fast} runs differ with a plain "
                                        f"capture: {case.describe()}")
    return check


def check_words(binary, rng):
    check = Check("words")
    commands, expected = ["taps"], ["taps " + " ".join(f"{t:08x}" for t in ref.TAPS_TABLE)]
    seeds = [1 << bit for bit in range(32)] + [WORD] + [rng.getrandbits(32) or 1 for _ in range(40)]
    for seed in seeds:
        states = ref.prpg_states(seed, 101)
        commands.append(f"prpg {seed:x} 100")
        expected.append("prpg " + " ".join(f"{s:08x}" for s in states))
    for _ in range(1500):
        state = rng.choice((1 << rng.randrange(32), WORD, rng.getrandbits(32)))
        channels = rng.randint(1, 32)
        commands.append(f"phase {state:x} {channels}")
        expected.append(f"phase {ref.phase_shift(state, channels):08x}")
    for _ in range(1500):
        misr = rng.getrandbits(32) | (rng.getrandbits(1) << 31)
        sample = rng.choice((0, rng.getrandbits(32)))
        commands.append(f"misr {misr:x} {sample:x}")
        expected.append(f"misr {ref.misr_step(misr, sample):08x}")
    for _ in range(300):
        patterns = rng.choice((1, 65535, rng.randint(1, 65535)))
        length = rng.choice((1, 65536, rng.randint(1, 65536)))
        capture = rng.randint(1, 16)
        commands.append(f"cycles {patterns} {length} {capture}")
        expected.append(f"cycles {ref.run_length(patterns, length, capture)}")
    for command, want, got in zip(commands, expected, driver(binary, commands)):
        check.expect(got == want, f"{command[:60]}: model '{got[:120]}', expected '{want[:120]}'")
    return check


def check_runs(binary, rng, count):
    check = Check("runs")
    cases = [Case(rng, small=index % 3 == 0) for index in range(count)]
    # Cut N where the model's capture would update over 250,000 cells, to keep the
    # test short. Constant capture forces every cell with a fault, which the model
    # handles slowly.
    for case in cases:
        if case.capture_kind == "constant":
            case.patterns = min(case.patterns, 12)
        updates = case.capture * sum(case.lengths)
        case.patterns = max(1, min(case.patterns, 250_000 // updates))
    replies = driver(binary, [case.run_command() for case in cases])
    kinds = {}
    for number, (case, reply) in enumerate(zip(cases, replies)):
        want = case.expected()
        fields = reply.split()
        if fields[0] != "run":
            check.expect(False, f"case {number}: {reply}")
            continue
        signature, windows, cycles, prpg, shifts = (int(fields[1], 16), int(fields[2]),
                                                    int(fields[3]), int(fields[4], 16),
                                                    int(fields[5]))
        kinds[case.capture_kind] = kinds.get(case.capture_kind, 0) + 1
        what = f"case {number} ({case.describe()})"
        check.expect(signature == want["signature"],
                     f"{what}: model signature {signature:08x}, expected {want['signature']:08x}")
        check.expect(windows == case.patterns, f"{what}: {windows} windows, expected {case.patterns}")
        check.expect(cycles == want["cycles"], f"{what}: {cycles} cycles, expected {want['cycles']}")
        check.expect(prpg == want["prpg"], f"{what}: PRPG {prpg:08x} after the run, expected "
                                           f"{want['prpg']:08x}")
        check.expect(shifts == (case.patterns + 1) * case.length, f"{what}: {shifts} shifts")
        if (number + 1) % 500 == 0:
            print(f"  runs: {number + 1} of {count} compared", flush=True)
    print(f"  runs: captures {dict(sorted(kinds.items()))}, N {min(c.patterns for c in cases)} "
          f"to {max(c.patterns for c in cases)}, L {min(c.length for c in cases)} to "
          f"{max(c.length for c in cases)}, channels {min(c.channels for c in cases)} to "
          f"{max(c.channels for c in cases)}, {sum(bin(c.seed).count('1') == 1 for c in cases)} "
          f"one-bit and {sum(c.seed == WORD for c in cases)} all-ones seeds, "
          f"{sum(c.misr_mask == 0 for c in cases)} zero and {sum(c.misr_mask == WORD for c in cases)} "
          f"all-ones MISR masks, {sum(c.unknown >= 0 for c in cases)} with an unknown channel",
          flush=True)
    return check


def check_pins(binary, rng, count):
    check = Check("pins")
    cases = [Case(rng, small=True) for _ in range(count)]
    replies = driver(binary, [f"pins {case.spec_text()}" for case in cases])
    for case, reply in zip(cases, replies):
        got = reply.split()[1:]
        want = expected_pins(case)
        first = next((i for i, (g, w) in enumerate(zip(got, want)) if g != w), None)
        check.expect(len(got) == len(want) and first is None,
                     f"{case.describe()}: {len(got)} cycles, expected {len(want)}, first "
                     f"difference at cycle {first}: "
                     f"{got[first] if first is not None else ''} expected "
                     f"{want[first] if first is not None else ''}")
    return check


def check_bench(binary, rng, count):
    check = Check("bench")
    commands, cases, wanted = [], [], []
    for _ in range(count):
        case = Case(rng, small=rng.random() < 0.5, capture_kind=rng.choice(("identity", "model")))
        case.faults, case.preload, case.unknown = [], [], -1
        case.patterns = min(case.patterns, 40)
        case.length = min(case.length, 100)
        case.lengths = [min(length, case.length) for length in case.lengths]
        case.lengths[0] = case.length
        signature = case.expected()["signature"]
        passing = rng.random() < 0.8
        expected = signature if passing else signature ^ (1 << rng.randrange(32))
        # Some runs end at an abort before a cycle of the run, the first excepted
        abort = -1
        kept = {"signature": signature, "windows": case.patterns}
        if rng.random() < 0.3:
            abort = rng.randint(1, ref.run_length(case.patterns, case.length, case.capture) - 1)
            core = case.core()
            kept = ref.run_scalar(case.seed, case.effective_width, case.misr_mask, case.patterns,
                                  case.length, case.capture,
                                  case.capture_ce & ref.channel_mask(case.channels), core,
                                  stop=abort)
        nodes = rng.randint(case.node + 1, 64)
        commands.append(f"bench {nodes} {case.spec_text()} {expected:x} {abort}")
        cases.append(case)
        wanted.append((signature, passing and abort < 0, abort, kept))
    aborts = 0
    for case, (signature, passing, abort, kept_want), reply in zip(cases, wanted,
                                                                   driver(binary, commands)):
        fields = reply.split()
        what = f"{case.describe()} abort {abort}"
        if fields[0] != "bench":
            check.expect(False, f"{what}: {reply}")
            continue
        model, refused, kept, passed, aborted, patterns, kept_signature, reports = fields[1:]
        aborts += abort >= 0
        check.expect(int(model, 16) == signature,
                     f"{what}: network model signature {model}, expected {signature:08x}")
        check.expect(refused == "0" and kept == "1" and aborted == str(int(abort >= 0))
                     and reports == "0",
                     f"{what}: refused {refused} kept {kept} aborted {aborted} reports {reports}")
        check.expect(passed == str(int(passing)) and int(patterns) == kept_want["windows"]
                     and int(kept_signature, 16) == kept_want["signature"],
                     f"{what}: kept pass {passed} patterns {patterns} signature {kept_signature}, "
                     f"expected pass {int(passing)} after {kept_want['windows']} with "
                     f"{kept_want['signature']:08x}")
    print(f"  bench: {len(cases)} runs, {aborts} of them aborted", flush=True)
    return check


def check_packets(binary, rng, count):
    check = Check("packets")
    commands, expected = [], []
    for _ in range(count):
        hosts = sorted(rng.sample(range(64), rng.randint(1, 64) if rng.random() < 0.2 else
                                  rng.randint(1, 6)))
        records = [(host, rng.choice((0, rng.getrandbits(32))) if rng.random() < 0.1
                    else draw_seed(rng), rng.getrandbits(32), rng.getrandbits(32)) for host in hosts]
        patterns = rng.randint(0, 65535)
        ignored = rng.getrandbits(16)
        shuffled = list(records)
        rng.shuffle(shuffled)
        text = ",".join(f"{h}:{s:x}:{m:x}:{e:x}" for h, s, m, e in shuffled)
        words = ref.lbist_payload(patterns, records, ignored)
        commands.append(f"payload {patterns} {text} {ignored:x}")
        expected.append("payload " + " ".join(f"{w:08x}" for w in words))

        # Read back, also cut short or with words added
        variant = list(words)
        cut = rng.random()
        if cut < 0.2:
            variant = variant[:rng.randint(1, len(variant))]
        elif cut < 0.3:
            variant += [rng.getrandbits(32) for _ in range(rng.randint(1, 4))]
        parsed = ref.parse_lbist_payload(variant)
        commands.append(f"parse {hex_list(variant)}")
        expected.append(f"parse {parsed['patterns']} {parsed['map']:016x} "
                        f"{int(parsed['length_ok'])} {int(parsed['seeds_ok'])}"
                        + "".join(f" {h}:{s:08x}:{m:08x}:{e:08x}" for h, s, m, e in
                                  parsed["records"]))

        # LBIST_RESULT of the same hosts
        entries = [(host, rng.getrandbits(1), rng.getrandbits(1), rng.randint(0, 65535),
                    rng.getrandbits(32)) for host in hosts]
        sent_again = rng.getrandbits(1)
        words = ref.result_payload(entries, sent_again)
        entry_text = ",".join(f"{h}:{p}:{a}:{n}:{s:x}" for h, p, a, n, s in entries)
        commands.append(f"result {sent_again} {entry_text}")
        expected.append("result " + " ".join(f"{w:08x}" for w in words))
        variant = list(words)
        fault = rng.randrange(6)
        if fault == 1:
            variant[0] |= 1 << rng.choice([b for b in range(32) if b not in range(7) and b != 16])
        elif fault == 2 and len(variant) > 1:
            variant[1] |= 1 << rng.choice((6, 7, 10, 11, 12, 13, 14, 15))
        elif fault == 3:
            variant = variant[:-1]
        elif fault == 4 and len(entries) > 1:
            variant[1], variant[3] = variant[3], variant[1]
        decoded = []
        count_field = variant[0] & 0x7F
        for entry in range(count_field):
            if 2 + 2 * entry >= len(variant):
                break
            word_a = variant[1 + 2 * entry]
            decoded.append(f"{word_a & 0x3F}:{word_a >> 8 & 1}:{word_a >> 9 & 1}:{word_a >> 16}:"
                           f"{variant[2 + 2 * entry]:08x}")
        commands.append(f"decode {hex_list(variant)}")
        expected.append(f"decode {variant[0] >> 16 & 1} {int(not ref.result_format_ok(variant))}"
                        + "".join(" " + item for item in decoded))
    for command, want, got in zip(commands, expected, driver(binary, commands)):
        check.expect(got == want, f"{command[:80]}: model '{got[:160]}', expected '{want[:160]}'")
    return check


# Test compression

def check_compress_words(binary, rng):
    check = Check("compress_words")
    problems = ref.check_compactor_table()
    check.expect(not problems, f"compactor table: {problems}")
    commands, expected = [], []
    for _ in range(600):
        inputs = rng.choice((1, 2, 4, 8))
        state = rng.choice((0, WORD, 1 << rng.randrange(32), rng.getrandbits(32)))
        value = rng.getrandbits(8)
        log2 = inputs.bit_length() - 1
        commands.append(f"cstep {state:x} {value:x} {log2}")
        # Inputs at and above d are not injected
        expected.append(f"cstep {ref.decompressor_frame(state, value & ((1 << inputs) - 1), inputs):08x}")
    for _ in range(600):
        sample = rng.choice((1 << rng.randrange(32), WORD, rng.getrandbits(32)))
        commands.append(f"compact {sample:x}")
        expected.append(f"compact {ref.compactor_outputs(sample, 32):02x}")
    for _ in range(300):
        inputs = rng.choice((1, 2, 4, 8))
        length = log_uniform(rng, 1, 300)
        channels = rng.randint(1, 32)
        frames = [rng.getrandbits(inputs) for _ in range(ref.warmup_frames(inputs) + length)]
        commands.append(f"cexpand {inputs} {length} {channels} {hex_list(frames)}")
        expected.append("cexpand " + " ".join(f"{w:08x}" for w in ref.expand(inputs, length, channels,
                                                                            frames)))
    for _ in range(200):
        records = []
        for node in rng.sample(range(64), rng.randint(1, 6)):
            records.append({"node": node, "active": rng.getrandbits(1), "compare": rng.getrandbits(1),
                            "channels": rng.randint(1, 32), "offset": rng.randrange(8192),
                            "length": rng.randint(1, 65536), "capture": rng.randint(1, 16),
                            "ce": rng.getrandbits(32), "compressed": rng.getrandbits(1),
                            "inputs": rng.choice((1, 2, 4, 8))})
        frames, frame_bits, clear = rng.randint(1, 65536), rng.randint(1, 6144), rng.getrandbits(1)
        text = ",".join(f"{r['node']}:{r['active']}:{r['compare']}:{r['channels']}:{r['offset']}:"
                        f"{r['length']}:{r['capture']}:{r['ce']:x}:{r['compressed']}:{r['inputs']}"
                        for r in records)
        commands.append(f"cconfig {frames} {frame_bits} {clear} {text}")
        words = ref.config_words(frames, frame_bits, clear, records)
        sizes = [f"{ref.slot_size(r)}/{ref.warmup_frames(r['inputs']) if r['compressed'] else 0}"
                 for r in records]
        expected.append("cconfig " + " ".join(f"{w:08x}" for w in words) + " " + " ".join(sizes))
    for command, want, got in zip(commands, expected, driver(binary, commands)):
        check.expect(got == want, f"{command[:80]}: model '{got[:120]}', expected '{want[:120]}'")
    return check


def draw_cube(rng, inputs, length, channels, solvable):
    """Care bits (shift, channel, value) on channels below channels: shift 0
    mostly full, a few at later shifts; values from one expansion when solvable"""
    frames = [rng.getrandbits(inputs) for _ in range(ref.warmup_frames(inputs) + length)]
    words = ref.expand(inputs, length, 32, frames)
    cares = []
    first = rng.sample(range(channels), rng.randint(0, channels)) if rng.random() < 0.5 else \
        list(range(channels))
    cares += [(0, channel) for channel in first]
    for shift in range(1, length):
        if rng.random() < 0.5:
            cares += [(shift, rng.randrange(channels)) for _ in range(rng.randint(1, inputs))]
    rng.shuffle(cares)
    if solvable:
        return [(shift, channel, words[shift] >> channel & 1) for shift, channel in cares]
    return [(shift, channel, rng.getrandbits(1)) for shift, channel in cares]


def check_compress_cubes(binary, rng, count):
    check = Check("compress_cubes")
    cases = []
    for index in range(count):
        inputs = rng.choice((1, 2, 4, 8))
        # Solving by unit expansion costs one expansion per input bit, so the
        # cubes whose consistency is judged here are short
        solvable = index % 4 != 0
        length = log_uniform(rng, 1, 300) if solvable else rng.randint(1, 12)
        channels = rng.randint(1, 32)
        cares = draw_cube(rng, inputs, length, channels, solvable)
        # A bit cared both ways has no solution
        contradiction = index % 17 == 0 and bool(cares)
        if contradiction:
            shift, channel, value = rng.choice(cares)
            cares.append((shift, channel, value ^ 1))
        cases.append((inputs, length, cares, solvable, contradiction))
    commands = [f"cencode {inputs} {length} {rng.getrandbits(32)} "
                + (",".join(f"{s}:{c}:{v}" for s, c, v in cares) or "-")
                for inputs, length, cares, _, _ in cases]
    solved = refused = 0
    for (inputs, length, cares, solvable, contradiction), reply in zip(cases, driver(binary, commands)):
        what = f"d {inputs} L {length} {len(cares)} care bits"
        fields = reply.split()
        if fields[:2] == ["cencode", "none"]:
            refused += 1
            if contradiction:
                continue
            truth = solvable or not cares or ref.consistent(
                ref.care_forms(inputs, length, cares), [value for _, _, value in cares])
            check.expect(not truth, f"{what}: reported inconsistent, but it has a solution")
            continue
        check.expect(not contradiction, f"{what}: a bit cared both ways was solved")
        frames = [int(word, 16) for word in fields[1:]]
        check.expect(len(frames) == ref.warmup_frames(inputs) + length and
                     all(word < 1 << inputs for word in frames),
                     f"{what}: {len(frames)} frames or inputs past d")
        words = ref.expand(inputs, length, 32, frames)
        wrong = [(s, c, v) for s, c, v in cares if (words[s] >> c & 1) != v]
        check.expect(not wrong, f"{what}: care bits not placed {wrong[:4]}")
        solved += 1
    print(f"  compress_cubes: {solved} solved and {refused} reported inconsistent", flush=True)
    return check


class Host:
    """One node's configuration record for the compression bench"""

    def __init__(self, rng, node, channels, offset):
        self.node = node
        self.active = rng.random() < 0.9
        self.compare = rng.random() < 0.8
        self.compressed = rng.random() < 0.6
        self.inputs = rng.choice((1, 2, 4, 8))
        self.channels = rng.randint(1, 32) if rng.random() < 0.15 else rng.randint(1, channels)
        self.length = rng.randint(1, 20)
        self.capture = rng.randint(1, 16)
        self.ce = rng.getrandbits(32)
        self.offset = offset

    def record(self):
        return {"node": self.node, "active": self.active, "compare": self.compare,
                "channels": self.channels, "offset": self.offset, "length": self.length,
                "capture": self.capture, "ce": self.ce, "compressed": self.compressed,
                "inputs": self.inputs}

    @property
    def warmup(self):
        return ref.warmup_frames(self.inputs) if self.compressed else 0


class Network:
    """The network as the specification describes it, one pattern at a time"""

    def __init__(self, rng, nodes, channels, log_depth, lengths):
        self.rng = rng
        self.nodes = nodes
        self.channels = channels
        self.log_depth = log_depth
        self.cores = [ref.Core(lengths[k], [[0] * count for count in lengths[k]],
                               ref.model_capture(k)) for k in range(nodes)]
        self.hosts = {}
        self.frames, self.frame_bits = 1, 32
        self.pattern = 0
        self.sticky = 0
        self.loaded = {}
        self.held = [0] * nodes
        self.stats = {"compacted entries": 0, "plain entries": 0, "short patterns": 0,
                      "slots past the frame": 0, "aborts": 0, "logic BIST runs": 0, "resets": 0,
                      "compressed hosts": 0}

    def configure(self, hosts, frames, frame_bits):
        self.hosts = {host.node: host for host in hosts}
        self.frames, self.frame_bits = frames, max(frame_bits, 32)
        return ref.config_words(frames, frame_bits, True, [host.record() for host in hosts])

    def reset(self):
        self.hosts, self.frames, self.frame_bits, self.pattern, self.sticky = {}, 1, 32, 0, 0

    def run_pattern(self, mismatch, unmask, abort_words=None):
        """Payload words of one pattern, the pins each host must show and its
        FAIL_LOG payload, shifting and capturing the cores on the way"""
        rng = self.rng
        total = self.frames * self.frame_bits
        words_count = (total + 31) // 32
        bits = [rng.getrandbits(1) for _ in range(words_count * 32)]
        for bit in range(total, words_count * 32):
            bits[bit] = 0
        taken = words_count * 32 if abort_words is None else abort_words * 32
        channel_mask = ref.channel_mask(self.channels)
        pins, failing = [], {}
        for node in sorted(self.hosts):
            host = self.hosts[node]
            if not host.active:
                continue
            width = min(host.channels, self.channels)
            core = self.cores[node]
            shifts = []
            fits = host.offset + ref.slot_size(host.record()) <= self.frame_bits

            def take(frame, slot_bits):
                base = frame * self.frame_bits + host.offset
                return base, base + slot_bits <= taken

            def put(position, value):
                bits[position] = value & 1

            def compare(shift, out, expect, mask, outputs=None):
                if outputs is None:
                    vector = (out ^ expect) & mask & ref.channel_mask(width)
                    entry = ref.plain_entry(shift, vector) if vector else None
                else:
                    vector = (outputs ^ expect) & mask
                    entry = ref.compacted_entry(shift, vector, mask) if vector else None
                if entry:
                    self.stats["compacted entries" if outputs is not None else "plain entries"] += 1
                    self.sticky |= 1 << node
                    failing.setdefault(node, []).append(entry)

            def load(shift):
                if shift == host.length - 1:
                    self.loaded[node] = [list(cells) for cells in core.chains]

            self.stats["slots past the frame"] += not fits
            self.stats["compressed hosts"] += host.compressed
            self.stats["short patterns"] += host.compressed and host.warmup + host.length > self.frames
            if fits and host.compressed:
                state = 0
                for frame, used, kind, shift in ref.used_frames(self.frames, host.inputs, host.length):
                    value = 0
                    if frame >= 0:
                        base, ready = take(frame, ref.slot_size(host.record()))
                        if not ready:
                            break
                        value = rng.getrandbits(host.inputs)
                        for i in range(host.inputs):
                            put(base + i, value >> i)
                    state = ref.decompressor_frame(state, value, host.inputs)
                    if kind == "warmup" or frame < 0:
                        continue
                    scan_in = ref.phase_shift(state, width)
                    out = core.scan_out()
                    outputs = ref.compactor_outputs(out, width)
                    if host.compare:
                        expect = outputs ^ sum(1 << o for o in range(8) if rng.random() < mismatch)
                        mask = sum(1 << o for o in range(8) if rng.random() >= unmask)
                        for o in range(8):
                            put(base + host.inputs + o, expect >> o)
                            put(base + host.inputs + 8 + o, mask >> o)
                        compare(shift, out, expect, mask, outputs)
                    core.shift(scan_in, ref.channel_mask(width))
                    shifts.append(scan_in)
                    load(shift)
            elif fits:
                first = max(0, self.frames - host.length)
                for frame in range(first, self.frames):
                    base, ready = take(frame, ref.slot_size(host.record()))
                    if not ready:
                        break
                    shift = frame - (self.frames - host.length)
                    scan_in = rng.getrandbits(host.channels)
                    for c in range(host.channels):
                        put(base + c, scan_in >> c)
                    scan_in &= channel_mask
                    out = core.scan_out()
                    if host.compare:
                        expect = out ^ sum(1 << c for c in range(host.channels) if rng.random() < mismatch)
                        mask = sum(1 << c for c in range(host.channels) if rng.random() >= unmask)
                        for c in range(host.channels):
                            put(base + host.channels + c, expect >> c)
                            put(base + 2 * host.channels + c, mask >> c)
                        compare(shift, out, expect, mask)
                    core.shift(scan_in, ref.channel_mask(width))
                    shifts.append(scan_in)
                    load(shift)
            capture = 0
            capture_ce = host.ce & channel_mask
            if abort_words is None:
                capture = host.capture
                for _ in range(capture):
                    core.capture(capture_ce)
            if shifts:
                self.held[node] = shifts[-1]
            pins.append(f"{node}:{'.'.join(f'{w:x}' for w in shifts) or '-'}:"
                        f"{ref.channel_mask(width):x}:{capture}:{capture_ce:x}")
        payload = [sum(bits[32 * w + b] << b for b in range(32)) for w in range(words_count)]
        fail_log = None
        self.stats["aborts"] += abort_words is not None
        if abort_words is None:
            if failing:
                fail_log = ref.fail_log_payload(self.pattern, failing, self.log_depth)
            self.pattern += 1
        return payload, "|".join(pins) or "0:-:0:0:0", fail_log

    def run_lbist(self, patterns, records):
        """Signatures of a logic BIST run over the named hosts, which ignore
        their compression fields"""
        signatures = {}
        self.stats["logic BIST runs"] += 1
        for node, seed, misr_mask in records:
            host = self.hosts[node]
            width = min(host.channels, self.channels)
            result = ref.run_scalar(seed, width, misr_mask, patterns, host.length, host.capture,
                                    host.ce & ref.channel_mask(self.channels), self.cores[node])
            signatures[node] = result["signature"]
        return signatures


def bench_case(rng, mutate):
    """Steps of one compression bench run and the outcome the specification gives"""
    nodes = rng.randint(1, 6)
    channels = rng.randint(1, 32)
    log_depth = rng.randint(1, 4)
    lengths = [[rng.randint(1, 24) for _ in range(channels)] for _ in range(nodes)]
    network = Network(rng, nodes, channels, log_depth, lengths)
    steps, passes = [], []

    def configure():
        hosts, offset = [], 0
        for node in range(nodes):
            host = Host(rng, node, channels, offset)
            offset += ref.slot_size(host.record()) + rng.choice((0, 0, 0, 3))
            hosts.append(host)
        frame_bits = offset if rng.random() < 0.85 else max(1, offset - rng.randint(1, 12))
        longest = max(host.warmup + host.length for host in hosts)
        frames = longest + rng.choice((0, 0, 1, 5)) if rng.random() < 0.85 else \
            rng.randint(1, longest)
        steps.append("C=" + hex_list(network.configure(hosts, frames, frame_bits)))

    configure()
    for _ in range(rng.randint(1, 4)):
        choice = rng.random()
        if choice < 0.15:
            configure()
        elif choice < 0.22:
            steps.append("R")
            network.stats["resets"] += 1
            network.reset()
            configure()
        elif choice < 0.32:
            armed = [node for node, host in network.hosts.items() if host.active]
            if not armed:
                continue
            named = sorted(rng.sample(armed, rng.randint(1, len(armed))))
            records = [(node, rng.getrandbits(32) or 1, rng.getrandbits(32)) for node in named]
            patterns = rng.randint(1, 3)
            signatures = network.run_lbist(patterns, records)
            text = []
            for node, seed, misr_mask in records:
                good = rng.random() < 0.7
                expected = signatures[node] if good else signatures[node] ^ 1
                if not good:
                    network.sticky |= 1 << node
                passes.append(f"{node}:{int(good)}")
                text.append(f"{node}:{seed:x}:{misr_mask:x}:{expected:x}")
            steps.append(f"L={patterns};{','.join(text)}")
            continue
        # A STREAM with no active host is refused
        if not any(host.active for host in network.hosts.values()):
            continue
        mismatch = rng.choice((0.0, 0.0, 0.02, 0.2))
        unmask = rng.choice((0.0, 0.1, 0.5))
        words_total = (network.frames * network.frame_bits + 31) // 32
        abort = rng.randint(0, words_total - 1) if rng.random() < 0.1 and words_total > 1 else None
        payload, pins, fail_log = network.run_pattern(mismatch, unmask, abort)
        steps.append(f"P={hex_list(payload)};{-1 if abort is None else abort};{pins};"
                     f"{hex_list(fail_log) if fail_log else '-'}")
    mutation = None
    if mutate:
        candidates = [i for i, step in enumerate(steps) if step.startswith("P=")]
        if candidates:
            index = rng.choice(candidates)
            kind, rest = steps[index].split("=", 1)
            payload, abort, pins, fail_log = rest.split(";")
            if fail_log != "-" and rng.random() < 0.5:
                words = [int(w, 16) for w in fail_log.split(",")]
                position = rng.randrange(len(words))
                words[position] ^= 1 << rng.randrange(22 if position else 17)
                fail_log = hex_list(words)
                mutation = "FAIL_LOG word"
            else:
                parts = pins.split("|")
                shifting = [i for i, part in enumerate(parts) if part.split(":")[1] != "-"]
                if shifting:
                    which = rng.choice(shifting)
                    fields = parts[which].split(":")
                    shifts = fields[1].split(".")
                    position = rng.randrange(len(shifts))
                    ce = int(fields[2], 16)
                    bit = rng.choice([b for b in range(32) if ce >> b & 1])
                    shifts[position] = f"{int(shifts[position], 16) ^ (1 << bit):x}"
                    fields[1] = ".".join(shifts)
                    parts[which] = ":".join(fields)
                    pins = "|".join(parts)
                    mutation = "scan_in"
            steps[index] = f"{kind}={payload};{abort};{pins};{fail_log}"
    length_text = ",".join(f"{k}:{c}:{lengths[k][c]}" for k in range(nodes) for c in range(channels))
    command = f"cbench {nodes} {channels} {log_depth} {length_text} " + " ".join(steps)
    chains = ",".join(f"{k}.{c}=" + "".join(str(cell) for cell in network.loaded[k][c])
                      for k in sorted(network.loaded) for c in range(channels))
    return command, network, ",".join(passes) or "-", chains or "-", mutation


def check_compress_bench(binary, rng, count):
    check = Check("compress_bench")
    cases = [bench_case(rng, mutate=index % 8 == 7) for index in range(count)]
    mutated = caught = 0
    totals = {}
    for case in cases:
        for key, value in case[1].stats.items():
            totals[key] = totals.get(key, 0) + value
    for (command, network, passes, chains, mutation), reply in zip(
            cases, driver(binary, [case[0] for case in cases])):
        fields = reply.split()
        steps = len(command.split()) - 5
        what = f"{network.nodes} nodes, {network.channels} channels, {steps} steps"
        if fields[0] != "cbench":
            check.expect(False, f"{what}: {reply[:200]}")
            continue
        reports, sticky, idle, got_passes, got_chains = fields[1:]
        if mutation:
            mutated += 1
            caught += int(reports) > 0
            check.expect(int(reports) > 0, f"{what}: a wrong {mutation} went unreported")
            continue
        if reports != "0" or idle != "1":
            errors = subprocess.run([binary], input=command + "\n", capture_output=True, text=True,
                                    check=False).stderr
            check.expect(False, f"{what}: {reports} model reports, idle {idle}: {errors[:600]}")
        check.expect(int(sticky, 16) == network.sticky,
                     f"{what}: sticky {sticky}, expected {network.sticky:016x}")
        check.expect(got_passes == passes, f"{what}: logic BIST passes {got_passes}, expected {passes}")
        check.expect(got_chains == chains, f"{what}: loaded chains {got_chains[:200]}, expected "
                                           f"{chains[:200]}")
    print(f"  compress_bench: {len(cases)} runs, {mutated} with a wrong pin or log word, "
          f"{caught} of them reported; " + ", ".join(f"{v} {k}" for k, v in totals.items()),
          flush=True)
    return check


def check_compress_generator(binary, rng, count):
    check = Check("compress_generator")
    commands, cases = [], []
    for _ in range(count):
        nodes = rng.randint(1, 4)
        channels = rng.randint(1, 32)
        lengths = [[rng.randint(1, 16) for _ in range(channels)] for _ in range(nodes)]
        network = Network(rng, nodes, channels, 4, lengths)
        hosts, offset = [], 0
        for node in range(nodes):
            host = Host(rng, node, channels, offset)
            host.active = True
            offset += ref.slot_size(host.record())
            hosts.append(host)
        longest = max(host.warmup + host.length for host in hosts)
        frames = longest + rng.choice((0, 2)) if rng.random() < 0.85 else rng.randint(1, longest)
        config = network.configure(hosts, frames, offset)
        given_inputs, given_compare = {}, {}
        for host in hosts:
            if not host.compressed:
                continue
            if rng.random() < 0.5:
                given_inputs[host.node] = [rng.getrandbits(8) for _ in
                                           range(host.warmup + host.length - rng.choice((0, 0, 1)))]
            if host.compare and rng.random() < 0.5:
                given_compare[host.node] = [(rng.getrandbits(8), rng.getrandbits(8))
                                            for _ in range(rng.randint(1, host.length))]
        unmask = rng.choice((0.0, 0.5))
        patterns = rng.randint(1, 3)
        length_text = ",".join(f"{k}:{c}:{lengths[k][c]}" for k in range(nodes) for c in range(channels))
        inputs_text = ";".join(f"{k}=" + ".".join(f"{v:x}" for v in values)
                               for k, values in given_inputs.items()) or "-"
        compare_text = ";".join(f"{k}=" + ".".join(f"{e:x}/{m:x}" for e, m in values)
                                for k, values in given_compare.items()) or "-"
        commands.append(f"cgen {nodes} {channels} {rng.getrandbits(32)} {hex_list(config)} "
                        f"{length_text} {inputs_text} {compare_text} 0 {unmask} {patterns}")
        cases.append((network, hosts, frames, max(offset, 32), given_inputs, given_compare, unmask))
    compressed = 0
    for (network, hosts, frames, frame_bits, given_inputs, given_compare, unmask), reply in zip(
            cases, driver(binary, commands)):
        body = reply.split(" ", 1)[1] if " " in reply else ""
        payloads = [[int(w, 16) for w in part.split()] for part in body.split("/")]
        for number, payload in enumerate(payloads):
            bits = [word >> b & 1 for word in payload for b in range(32)]
            for host in hosts:
                core = network.cores[host.node]
                width = min(host.channels, network.channels)
                slot = ref.slot_size(host.record())
                what = f"pattern {number} host {host.node} (d {host.inputs} w {host.channels} " \
                       f"L {host.length} P {frames})"
                if host.offset + slot > frame_bits:
                    continue
                if host.compressed:
                    compressed += 1
                    state = 0
                    for frame, used, kind, shift in ref.used_frames(frames, host.inputs, host.length):
                        base = frame * frame_bits + host.offset
                        value = sum(bits[base + i] << i for i in range(host.inputs)) if frame >= 0 else 0
                        given = given_inputs.get(host.node) if number == 0 else None
                        if given is not None and frame >= 0 and used < len(given):
                            check.expect(value == given[used] & ((1 << host.inputs) - 1),
                                         f"{what}: used frame {used} inputs {value:x}, given "
                                         f"{given[used]:x}")
                        state = ref.decompressor_frame(state, value, host.inputs)
                        if kind == "warmup" or frame < 0:
                            continue
                        outputs = ref.compactor_outputs(core.scan_out(), width)
                        if host.compare:
                            expect = sum(bits[base + host.inputs + o] << o for o in range(8))
                            mask = sum(bits[base + host.inputs + 8 + o] << o for o in range(8))
                            pairs = given_compare.get(host.node) if number == 0 else None
                            if pairs is not None and shift < len(pairs):
                                check.expect((expect, mask) == pairs[shift],
                                             f"{what}: shift {shift} compare {expect:02x}/{mask:02x}, "
                                             f"given {pairs[shift][0]:02x}/{pairs[shift][1]:02x}")
                            else:
                                check.expect(expect == outputs and (unmask or mask == 0xFF),
                                             f"{what}: shift {shift} expect {expect:02x} mask "
                                             f"{mask:02x}, compacted scan-out {outputs:02x}")
                        core.shift(ref.phase_shift(state, width), ref.channel_mask(width))
                else:
                    for frame in range(max(0, frames - host.length), frames):
                        base = frame * frame_bits + host.offset
                        scan_in = sum(bits[base + c] << c for c in range(host.channels))
                        out = core.scan_out()
                        if host.compare:
                            for c in range(width):
                                check.expect(bits[base + host.channels + c] == out >> c & 1,
                                             f"{what}: frame {frame} expect bit {c}")
                        core.shift(scan_in & ref.channel_mask(network.channels), ref.channel_mask(width))
            for host in hosts:
                for _ in range(host.capture):
                    network.cores[host.node].capture(host.ce & ref.channel_mask(network.channels))
    print(f"  compress_generator: {compressed} compressed host patterns decoded", flush=True)
    return check


def check_wrapped(binary, rng, count):
    """Runs on a wrapped core under each instruction that allows a run, with the
    held inputs and the WBR of the reference"""
    check = Check("wrapped")
    instructions = (ref.WS_BYPASS, ref.WS_CLAMP, ref.WS_SAFE, ref.WP_EXTEST, ref.WP_INTEST)
    cases = []
    for index in range(count):
        instruction = instructions[index % len(instructions)]
        channels = rng.randint(3, 32)
        internal = channels - 2
        width = channels if instruction == ref.WP_INTEST or rng.random() < 0.5 else rng.randint(1, channels)
        length = rng.randint(7, 40)
        lengths = [rng.randint(1, length) for _ in range(channels)]
        lengths[rng.randrange(internal)] = length
        update_inputs = rng.getrandbits(8)
        func_in = rng.getrandbits(8)
        core_inputs = ref.held_core_inputs(instruction, update_inputs, func_in)
        wbr = [rng.getrandbits(1) for _ in range(ref.WRAP_CELLS)]
        case = {
            "node": rng.randrange(64), "channels": channels, "internal": internal, "width": width,
            "patterns": rng.randint(1, 12), "length": length, "capture": rng.randint(2, 6),
            "ce": rng.choice((WORD, rng.getrandbits(32))), "seed": draw_seed(rng),
            "mask": draw_mask(rng, width), "lengths": lengths, "instruction": instruction,
            "inputs": core_inputs, "wbr": wbr,
            "preload": [rng.getrandbits(32) for _ in range(rng.randint(0, length))],
        }
        cases.append(case)
    commands = []
    for case in cases:
        wbr_word = sum(bit << i for i, bit in enumerate(case["wbr"]))
        commands.append(
            f"wrun {case['node']} {case['channels']} {case['width']} {case['patterns']} {case['length']} "
            f"{case['capture']} {case['ce']:x} {case['seed']:x} {case['mask']:x} "
            f"{','.join(str(n) for n in case['lengths'])} {case['instruction']} {case['inputs']:x} "
            f"{wbr_word:x} {hex_list(case['preload'])}")
    for number, (case, reply) in enumerate(zip(cases, driver(binary, commands))):
        lengths = case["lengths"][:case["internal"]]
        core = ref.core_from_preload(lengths, case["preload"], ref.model_capture(case["node"]))
        want = ref.run_wrapped(case["seed"], case["width"], case["mask"], case["patterns"], case["length"],
                               case["capture"], case["ce"], core, case["internal"], case["instruction"],
                               case["inputs"], case["wbr"])
        fields = reply.split()
        if fields[0] != "wrun":
            check.expect(False, f"case {number}: {reply}")
            continue
        wbr_word = sum(bit << i for i, bit in enumerate(want["wbr"]))
        what = f"case {number} (instruction {case['instruction']}, w {case['width']} of {case['channels']})"
        check.expect(int(fields[1], 16) == want["signature"],
                     f"{what}: model signature {fields[1]}, expected {want['signature']:08x}")
        check.expect(int(fields[2], 16) == wbr_word, f"{what}: model WBR {fields[2]}, expected {wbr_word:04x}")

    # Held inputs do not depend on the live ones, and a run under WS_SAFE or WS_CLAMP
    # gives one signature whatever the neighbours drive
    for instruction in (ref.WS_SAFE, ref.WS_CLAMP):
        values = {ref.held_core_inputs(instruction, 0xA5, rng.getrandbits(8)) for _ in range(8)}
        check.expect(len(values) == 1, f"instruction {instruction}: held inputs follow func_in")
    check.expect(ref.held_core_inputs(ref.WS_BYPASS, 0, 0x3C) == 0x3C, "WS_BYPASS does not pass func_in")
    counts = {name: sum(c["instruction"] == value for c in cases)
              for name, value in (("bypass", ref.WS_BYPASS), ("clamp", ref.WS_CLAMP), ("safe", ref.WS_SAFE),
                                  ("wp_extest", ref.WP_EXTEST), ("wp_intest", ref.WP_INTEST))}
    print(f"  wrapped: {len(cases)} runs, {counts}", flush=True)
    return check


def check_instructions(binary, rng, count):
    """CONFIG refusals for instructions, and the WIR loads and readback flags that the
    model predicts, against a plain reading of the rules"""
    check = Check("instructions")
    commands = []
    wants = []
    for _ in range(count):
        nodes = rng.choice((4, 8))
        wrapped = rng.getrandbits(nodes)
        loaded = [0] * nodes
        held = [0] * nodes  # the WIR each wrapper holds
        error = 0
        steps = []
        want = []
        for _ in range(rng.randint(1, 6)):
            kind = rng.random()
            if kind < 0.15:
                node = rng.randrange(nodes)
                opcode = rng.randrange(8)
                steps.append(f"f:{node}:{opcode}")
                if wrapped >> node & 1:
                    held[node] = opcode
                want.append(f"A:0:{''.join(f'{v:x}' for v in loaded)}:{error:x}")
                continue
            if kind < 0.22:
                steps.append("x")
                error = 0
                want.append(f"A:0:{''.join(f'{v:x}' for v in loaded)}:{error:x}")
                continue
            if kind < 0.27:
                steps.append("r")
                loaded = [0] * nodes
                held = [0] * nodes
                error = 0
                want.append(f"A:0:{''.join(f'{v:x}' for v in loaded)}:{error:x}")
                continue
            records = []
            for node in rng.sample(range(nodes), rng.randint(1, nodes)):
                instruction = rng.choice((0, 1, 2, 3, 4, 5, 6, 7, rng.randint(8, 15)))
                serial = instruction in (1, 2, 3)
                channels = 1 if serial and rng.random() < 0.8 else rng.randint(1, 8)
                records.append({"node": node, "active": rng.random() < 0.5, "compare": False,
                                "channels": channels, "offset": 0, "length": rng.randint(1, 20),
                                "capture": rng.randint(1, 4), "ce": 0xFF,
                                "compressed": rng.random() < 0.1, "inputs": 1,
                                "instruction": instruction})
            words = ref.config_words(1, 32, rng.random() < 0.3, records)
            steps.append("c:" + ",".join(f"{word:x}" for word in words))
            if ref.config_refused(records):
                want.append(f"R:0:{''.join(f'{v:x}' for v in loaded)}:{error:x}")
                continue
            changed = 0
            for record in records:
                node = record["node"]
                if record["instruction"] == loaded[node]:
                    continue
                changed = 1
                readback = held[node] if wrapped >> node & 1 else 0
                if readback != loaded[node]:
                    error |= 1 << node
                loaded[node] = record["instruction"]
                if wrapped >> node & 1:
                    held[node] = record["instruction"]
            want.append(f"A:{changed}:{''.join(f'{v:x}' for v in loaded)}:{error:x}")
        commands.append(f"wseq {nodes} {wrapped:x} " + " ".join(steps))
        wants.append("wseq " + " ".join(want))
    refused = sum(w.count(" R:") for w in wants)
    for number, (command, want, got) in enumerate(zip(commands, wants, driver(binary, commands))):
        check.expect(got == want, f"case {number}: {command}\n    model    {got}\n    expected {want}")
    print(f"  instructions: {count} sequences, {refused} CONFIGs refused", flush=True)
    return check


def check_wrapped_flow(binary):
    """CONFIGs, patterns with expect bits from the generator and a logic BIST run right
    behind an instruction change, under every class of instruction, through hosts that
    keep the specification's timing, around wrappers at the pins, at 4 and 64 nodes.
    A wrapper forced into another instruction sets its host's wrapper-error flag at the
    next load. A clean run has no failing shift; with interconnect faults on both sides the model
    predicts the failing shifts the pins give; a fault the pins lack, a late update_wr,
    a late WIR load and a root that breaks its gap are each reported."""
    check = Check("wrapped_flow")
    sizes = ((4, 0xB, 20), (64, 0xC000000180000007, 23))
    modes = {0: "clean", 1: "fault in the model only", 2: "fault on both sides",
             3: "update_wr one cycle late", 4: "WIR load one cycle late",
             5: "root resumed four cycles early after an instruction change"}
    # At 64 nodes no host shifts the first frames, so an early root shows at 4 nodes only
    cases = [(nodes, mask, loads, seed, mode) for nodes, mask, loads in sizes
             for seed in (1, 2, 3) for mode in modes if mode != 5 or nodes == 4]
    replies = driver(binary, [f"wflow {n} {m:x} {seed} {mode}" for n, m, _, seed, mode in cases])
    for (nodes, mask, loads, seed, mode), reply in zip(cases, replies):
        fields = reply.split(" | ")[0].split()
        if fields[0] != "wflow":
            check.expect(False, f"{nodes} nodes seed {seed}: {reply}")
            continue
        values = dict(zip(fields[1::2], (int(v) for v in fields[2::2])))
        what = f"{nodes} nodes, seed {seed}, {modes[mode]}"
        check.expect(values["idle"] == 1, f"{what}: model not idle at the end")
        check.expect(values["loads"] == loads, f"{what}: {values['loads']} WIR loads seen, expected {loads}")
        check.expect(values["serial"] > 0 and values["updates"] > 0, f"{what}: no serial shift or update seen")
        if mode in (0, 2):
            check.expect(values["reports"] == 0 and values["differ"] == 0, f"{what}: {reply}")
            check.expect(values["lbist_bad"] == 0, f"{what}: logic BIST run off the prediction: {reply}")
            check.expect(values["wrapper_error"] == 1 << 1,
                         f"{what}: wrapper-error flags {values['wrapper_error']:x}, expected those of node 1 "
                         f"left in WP_INTEST")
            check.expect((values["failing"] > 0) == (mode == 2),
                         f"{what}: {values['failing']} failing shifts predicted")
        else:
            check.expect(values["reports"] > 0, f"{what}: the model reported nothing")
    print(f"  wrapped_flow: {len(cases)} runs", flush=True)
    return check


def check_wrapped_lbist(binary, rng, count):
    """Logic BIST of every host of a 4-node network (nodes 0, 1 and 3 wrapped) through
    hosts and wrappers at the pins, under random instructions, with the driver toggling
    where node 0 holds. Each kept signature must be the prediction of the whole run and
    of its host alone, and pass, and a run naming a host under a serial instruction must
    be refused."""
    check = Check("wrapped_lbist")
    choices = (ref.WS_BYPASS, ref.WS_CLAMP, ref.WS_SAFE, ref.WP_EXTEST, ref.WP_INTEST)
    cases = []
    for index in range(count):
        instructions = [rng.choice(choices) for _ in range(4)]
        instructions[2] = ref.WS_BYPASS if index % 2 else rng.choice(choices)
        if index % 7 == 3:
            instructions[rng.choice((0, 1, 2, 3))] = rng.choice((ref.WS_PRELOAD, ref.WS_EXTEST, ref.WS_INTEST))
        cases.append((rng.randint(1, 1000), rng.randint(1, 4), instructions))
    replies = driver(binary, [f"wlbist {seed} {patterns} {','.join(map(str, ins))}" for seed, patterns, ins in cases])
    refused = 0
    for (seed, patterns, instructions), reply in zip(cases, replies):
        fields = reply.split(" | ")[0].split()
        what = f"seed {seed}, N {patterns}, instructions {instructions}"
        if fields[0] != "wlbist":
            check.expect(False, f"{what}: {reply}")
            continue
        serial = any(i in (ref.WS_PRELOAD, ref.WS_EXTEST, ref.WS_INTEST) for i in instructions)
        check.expect((fields[1] == "refused") == serial, f"{what}: run {fields[1]}")
        if serial:
            refused += 1
            continue
        hosts = [field for field in fields[2:] if ":" in field]
        check.expect(len(hosts) == 4, f"{what}: {reply}")
        for host in hosts:
            node, flags = host.split(":")
            check.expect(flags == "111", f"{what}: host {node} kept signature off the prediction, the "
                                         f"predictions differ or the host failed ({reply})")
        reports = int(fields[fields.index("reports") + 1])
        differ = int(fields[fields.index("differ") + 1])
        check.expect(reports == 0 and differ == 0, f"{what}: {reply}")
    print(f"  wrapped_lbist: {len(cases)} runs, {refused} refused for a serial instruction", flush=True)
    return check


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--driver", required=True, help="model driver binary")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--runs", type=int, default=2000)
    parser.add_argument("--only", default="", help="sections to run, comma separated")
    args = parser.parse_args()

    started = time.process_time()
    results = []
    sections = (
        ("specification", lambda rng: check_specification(rng)),
        ("words", lambda rng: check_words(args.driver, rng)),
        ("runs", lambda rng: check_runs(args.driver, rng, args.runs)),
        ("pins", lambda rng: check_pins(args.driver, rng, 200)),
        ("bench", lambda rng: check_bench(args.driver, rng, 150)),
        ("packets", lambda rng: check_packets(args.driver, rng, 400)),
        ("compress_words", lambda rng: check_compress_words(args.driver, rng)),
        ("compress_cubes", lambda rng: check_compress_cubes(args.driver, rng, 300)),
        ("compress_generator", lambda rng: check_compress_generator(args.driver, rng, 150)),
        ("compress_bench", lambda rng: check_compress_bench(args.driver, rng, 200)),
        ("wrapped", lambda rng: check_wrapped(args.driver, rng, 250)),
        ("instructions", lambda rng: check_instructions(args.driver, rng, 300)),
        ("wrapped_flow", lambda rng: check_wrapped_flow(args.driver)),
        ("wrapped_lbist", lambda rng: check_wrapped_lbist(args.driver, rng, 60)),
    )
    for index, (name, section) in enumerate(sections):
        if args.only and name not in args.only.split(","):
            continue
        print(f"Checking {name}, seed {args.seed}", flush=True)
        section_start = time.process_time()
        rng = random.Random(args.seed * 1000 + index)
        try:
            check = section(rng)
        except (RuntimeError, OSError, ValueError, IndexError) as error:
            check = Check(name)
            check.expect(False, f"could not run: {error}")
        results.append(check.finish(section_start))
    children = os.times()
    print(f"Logic BIST and compression cross-check: {sum(results)} of {len(results)} sections passed, "
          f"{time.process_time() - started:.1f} CPU s here and "
          f"{children.children_user + children.children_system:.1f} CPU s in the model driver",
          flush=True)
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
