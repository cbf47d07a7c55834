#!/usr/bin/env python3
import argparse
import random

MASK32 = (1 << 32) - 1
MASK16 = (1 << 16) - 1
ACC_MASK = (1 << 27) - 1
DITHER_SEED = 0x2545F491
BAND = 1

# PROFILE BUS OFFSETS (ml_profile.vh)
PBUS = dict(taps0=0, taps1=27, taps2=54, short0=81, short1=101, short2=115,
            clock=128, arm=137, ms_chips=147, period_ms=161, sec0=166,
            sec0_length=186, sec1=191, sec1_length=211)


def bits(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def put(word, lsb, width, value):
    mask = ((1 << width) - 1) << lsb
    return (word & ~mask) | ((value << lsb) & mask)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


class Profile:
    def __init__(self, taps, short, lfsr_slots, restart, select, arm_slots,
                 ms_chips, period_ms, sec, sec_length):
        self.taps = taps
        self.short = short
        self.lfsr_slots = lfsr_slots
        self.restart = restart
        self.select = select
        self.arm_slots = arm_slots
        self.ms_chips = ms_chips
        self.period_ms = period_ms
        self.sec = sec
        self.sec_length = sec_length

    def packed(self):
        word = 0
        word = put(word, PBUS['taps0'], 27, self.taps[0])
        word = put(word, PBUS['taps1'], 27, self.taps[1])
        word = put(word, PBUS['taps2'], 27, self.taps[2])
        word = put(word, PBUS['short0'], 20, self.short[0])
        word = put(word, PBUS['short1'], 14, self.short[1])
        word = put(word, PBUS['short2'], 13, self.short[2])
        clock = 0
        for k in range(3):
            clock |= self.lfsr_slots[k] << (2 * k)
            clock |= self.restart[k] << (6 + k)
        word = put(word, PBUS['clock'], 9, clock)
        arm = (self.select[0] | self.arm_slots[0] << 3 |
               self.select[1] << 5 | self.arm_slots[1] << 8)
        word = put(word, PBUS['arm'], 10, arm)
        word = put(word, PBUS['ms_chips'], 14, self.ms_chips)
        word = put(word, PBUS['period_ms'], 5, self.period_ms)
        word = put(word, PBUS['sec0'], 20, self.sec[0])
        word = put(word, PBUS['sec0_length'], 5, self.sec_length[0])
        word = put(word, PBUS['sec1'], 20, self.sec[1])
        word = put(word, PBUS['sec1_length'], 5, self.sec_length[1])
        return word


# CODE GENERATOR


class Generator:
    def __init__(self):
        self.lfsr = [0, 0, 0]
        self.count = [0, 0, 0]
        self.ms = 0
        self.parity = 0
        self.sec_index = [0, 0]
        self.window = [(0, 0, 0)] * 5  # entry k: (ref code arm 0, ref code arm 1, ms mark)

    def step(self, prof, init):
        out = [s & 1 for s in self.lfsr]
        refs = []
        for arm in range(2):
            if not (prof.arm_slots[arm] >> self.parity) & 1:
                refs.append(0b00)
                continue
            chip = 0
            for k in range(3):
                if (prof.select[arm] >> k) & 1:
                    chip ^= out[k]
            value = -1 if chip else 1
            if prof.sec_length[arm] and (prof.sec[arm] >> self.sec_index[arm]) & 1:
                value = -value
            refs.append(0b01 if value == 1 else 0b11)
        self.window = self.window[1:] + [(refs[0], refs[1], 1 if self.ms == 0 else 0)]
        for k in range(3):
            if (prof.lfsr_slots[k] >> self.parity) & 1:
                if prof.short[k] and self.count[k] + 1 == prof.short[k]:
                    self.lfsr[k] = init[k]
                    self.count[k] = 0
                else:
                    s = self.lfsr[k]
                    self.lfsr[k] = (s >> 1) ^ (prof.taps[k] if s & 1 else 0)
                    self.count[k] += 1
        width = (20, 14, 13)
        for k in range(3):
            self.count[k] &= (1 << width[k]) - 1
        self.ms += 1
        if self.ms == prof.ms_chips:
            self.ms = 0
            for k in range(3):
                if prof.restart[k]:
                    self.lfsr[k] = init[k]
                    self.count[k] = 0
            for arm in range(2):
                if prof.sec_length[arm]:
                    self.sec_index[arm] = (self.sec_index[arm] + 1) % prof.sec_length[arm]
        self.parity ^= 1

    def window_bits(self):
        value = 0
        for k, (r0, r1, mark) in enumerate(self.window):
            value |= (r0 | r1 << 2 | mark << 4) << (5 * k)
        return value

    def set_window_bits(self, value):
        self.window = []
        for k in range(5):
            entry = bits(value, 5 * k, 5)
            self.window.append((entry & 3, (entry >> 2) & 3, entry >> 4))


def ref_value(code):
    return {0b01: 1, 0b11: -1}.get(code, 0)


# CHANNEL CONTEXT


class Channel:
    def __init__(self, number, profile_index, dump_ms, dither, gate, raw_log, init, corr):
        self.number = number
        self.cfg = profile_index | dump_ms << 2 | dither << 7 | gate << 11 | raw_log << 19
        self.start = 0
        self.init = init
        self.corr = corr  # (offset, arm, gated) for each of eight correlators
        self.pending_carrier = 0
        self.pending_code = 0
        self.pending_block = 0
        self.phase = 0
        self.cycles = 0
        self.fraction = 0
        self.chips = 0
        self.carrier_rate = 0
        self.code_rate = 0
        self.dither = 0
        self.gen = Generator()
        self.dump_ms = 0
        self.started = 0
        self.late = 0
        self.replaced = 0
        self.overrun = 0
        self.acc = [[0, 0] for _ in range(8)]
        self.gaps = 0
        self.blanks = 0
        self.epoch = 0
        self.last_block = 0

    def initialize(self, prof, carrier_phase, code_fraction, chip_count, carrier_rate, code_rate):
        self.pending_carrier = carrier_rate
        self.pending_code = code_rate
        gen = Generator()
        gen.lfsr = list(self.init)
        for _ in range(5):
            gen.step(prof, self.init)
        self.gen = gen
        self.phase = carrier_phase
        self.fraction = code_fraction
        self.chips = chip_count
        self.carrier_rate = carrier_rate
        self.code_rate = code_rate
        self.dither = DITHER_SEED ^ (BAND << 5 | self.number)

    def words(self):
        w = [0] * 10
        w[0] = self.cfg | self.start << 32 | self.init[0] << 64 | self.init[1] << 96
        for k in range(8):
            offset, arm, gated = self.corr[k]
            w[1] |= ((offset & 0x7FF) | arm << 11 | gated << 12) << (16 * k)
        w[2] = (self.init[2] | self.pending_carrier << 32 | self.pending_code << 64 |
                self.pending_block << 96)
        w[3] = self.phase | self.cycles << 32 | self.fraction << 64 | self.chips << 96
        w[4] = (self.carrier_rate | self.code_rate << 32 | self.dither << 64 |
                self.gen.window_bits() << 96 | self.dump_ms << 121 | self.started << 126 |
                self.late << 127)
        g = self.gen
        w[5] = (g.lfsr[0] | g.lfsr[1] << 27 | g.lfsr[2] << 54 | g.count[0] << 81 |
                g.count[1] << 101 | g.count[2] << 115)
        for pair in range(4):
            value = 0
            for half in range(2):
                i, q = self.acc[2 * pair + half]
                value |= (i & ACC_MASK) << (54 * half) | (q & ACC_MASK) << (54 * half + 27)
            w[6 + pair] = value
        w[6] |= g.ms << 108 | g.sec_index[0] << 122 | g.parity << 127
        w[7] |= self.gaps << 108 | self.blanks << 118
        w[8] |= self.epoch << 108 | self.replaced << 124 | self.overrun << 125
        w[9] |= g.sec_index[1] << 108 | self.last_block << 113
        return w


# ENGINE SLOT


def dither_value(u, k):
    if k == 0:
        return 0
    return 2 * (u >> (9 - k)) - ((1 << (k - 1)) - 1)


COSINE = (2, 1, -1, -2, -2, -1, 1, 2)
SINE = (1, 2, 2, 1, -1, -2, -2, -1)


# The model dumps when the epoch sample arrives, where the RTL dumps after the
# sample whose advance made the epoch, so the two reach the record differently.
def run_slot(ch, prof, block, activate, pending, replaced_in, overrun_in, samples, generation):
    dumps = []
    dump_ms_period = bits(ch.cfg, 2, 5)
    dither_shift = bits(ch.cfg, 7, 4)
    gate = bits(ch.cfg, 11, 8)
    b16 = block & MASK16

    promoted = False
    if pending and ((b16 - ch.pending_block) & MASK16) < (1 << 15):
        promoted = True
    if activate:
        ch.acc = [[0, 0] for _ in range(8)]
        ch.gaps = 0
        ch.blanks = 0
        ch.started = 1
        ch.late = 0
        ch.replaced = 0
        ch.overrun = 0
        ch.epoch = b16
    if promoted:
        ch.carrier_rate = ch.pending_carrier
        ch.code_rate = ch.pending_code
        if b16 != ch.pending_block:
            ch.late = 1
        if replaced_in:
            ch.replaced = 1
    if overrun_in:
        ch.overrun = 1

    def emit(label_block, label_position):
        record = 1 | BAND << 4 | ch.number << 6 | generation << 11
        record |= ch.started << 15 | ch.late << 16 | ch.replaced << 17 | ch.overrun << 18
        record |= (ch.epoch & MASK16) << 19 | (label_block & MASK16) << 35
        record |= label_position << 51 | ch.gaps << 60 | ch.blanks << 70
        for k in range(8):
            record |= (ch.acc[k][0] & ACC_MASK) << (80 + 54 * k)
            record |= (ch.acc[k][1] & ACC_MASK) << (107 + 54 * k)
        dumps.append(record)
        ch.acc = [[0, 0] for _ in range(8)]
        ch.gaps = 0
        ch.blanks = 0
        ch.epoch = 1 if ch.started else (ch.epoch + 1) & MASK16
        ch.started = 0
        ch.late = 0
        ch.replaced = 0
        ch.overrun = 0

    epoch_next = False
    for position, data in enumerate(samples):
        # Dither
        x = ch.dither
        x ^= (x << 13) & MASK32
        x ^= x >> 17
        x ^= (x << 5) & MASK32
        ch.dither = x
        d = dither_value(x >> 24, dither_shift)

        if epoch_next:
            emit(b16, position)
            epoch_next = False

        i_level = signed(data >> 4, 4)
        q_level = signed(data & 15, 4)
        if i_level == -8 and q_level == 1:
            ch.gaps = min(ch.gaps + 1, 1023)
        elif i_level == -8 and q_level == 0:
            ch.blanks = min(ch.blanks + 1, 1023)
        else:
            q = ch.phase >> 29
            yi = i_level * COSINE[q] + q_level * SINE[q]
            yq = q_level * COSINE[q] - i_level * SINE[q]
            f = ch.fraction >> 24
            window = ch.gen.window
            for k in range(8):
                offset, arm, gated = ch.corr[k]
                p = f + signed(offset, 11) + d
                if not gated:
                    entry = max(-2, min(2, p // 256)) + 2
                    reference = ref_value(window[entry][arm])
                else:
                    e = max(-1, min(2, (p + 128) // 256))
                    t = p - 256 * e
                    if -gate <= t < gate:
                        reference = (ref_value(window[e + 2][arm]) -
                                     ref_value(window[e + 1][arm]))
                    else:
                        reference = 0
                ch.acc[k][0] = signed(ch.acc[k][0] + reference * yi, 27)
                ch.acc[k][1] = signed(ch.acc[k][1] + reference * yq, 27)

        # Advance
        rate = signed(ch.carrier_rate, 32)
        total = ch.phase + rate
        if rate > 0 and total > MASK32:
            ch.cycles = (ch.cycles + 1) & MASK32
        if rate < 0 and total < 0:
            ch.cycles = (ch.cycles - 1) & MASK32
        ch.phase = total & MASK32
        total = ch.fraction + ch.code_rate
        ch.fraction = total & MASK32
        if total > MASK32:
            ch.chips = (ch.chips + 1) & MASK32
            ch.gen.step(prof, ch.init)
            if ch.gen.window[2][2]:
                ch.dump_ms += 1
                if ch.dump_ms == dump_ms_period:
                    ch.dump_ms = 0
                    epoch_next = True

    if epoch_next:
        emit(b16 + 1, 0)
    ch.last_block = block & 0x7FFF
    return dumps, promoted


# SCENARIO


def c_a_profile():
    # Two 10-stage registers clocked every chip, restarted every millisecond.
    return Profile(taps=[0x240, 0x3A6, 0], short=[0, 0, 0], lfsr_slots=[3, 3, 0],
                   restart=[1, 1, 0], select=[3, 0], arm_slots=[3, 0], ms_chips=1023,
                   period_ms=1, sec=[0, 0], sec_length=[0, 0])


def l5_profile(ms_chips):
    return Profile(taps=[0x1B00, 0x1C28, 0x1A35], short=[ms_chips - 37, 0, 0],
                   lfsr_slots=[3, 3, 3], restart=[1, 1, 1], select=[3, 5],
                   arm_slots=[3, 3], ms_chips=ms_chips, period_ms=1,
                   sec=[0b0000110101, 0b00000100110101001110], sec_length=[10, 20])


def l2c_profile(ms_chips):
    return Profile(taps=[0x5A37E2B, 0x49A1C35, 0], short=[9 * ms_chips, ms_chips, 0],
                   lfsr_slots=[2, 1, 0], restart=[0, 0, 0], select=[2, 1],
                   arm_slots=[1, 2], ms_chips=ms_chips, period_ms=20, sec=[0, 0],
                   sec_length=[0, 0])


def chip_levels(ch, prof, rng, amplitude):
    # Samples that follow the channel's own data-arm code at zero Doppler
    gen = Generator()
    gen.count = list(ch.gen.count)
    gen.lfsr = list(ch.gen.lfsr)
    gen.ms = ch.gen.ms
    gen.parity = ch.gen.parity
    gen.sec_index = list(ch.gen.sec_index)
    gen.window = list(ch.gen.window)
    fraction = ch.fraction
    out = []
    for _ in range(512):
        level = amplitude * ref_value(gen.window[2][0])
        out.append(((level & 15) << 4) | 0)
        total = fraction + ch.code_rate
        fraction = total & MASK32
        if total > MASK32:
            gen.step(prof, ch.init)
    return out


def random_sample(rng):
    roll = rng.random()
    if roll < 0.01:
        return 0x81  # gap
    if roll < 0.015:
        return 0x80  # blank
    return (rng.randint(-7, 7) & 15) << 4 | (rng.randint(-7, 7) & 15)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--blocks', type=int, default=24)
    parser.add_argument('--stimulus', required=True)
    parser.add_argument('--expect', required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    profiles = [c_a_profile(), l5_profile(300), l2c_profile(250), c_a_profile()]
    profiles[3].ms_chips = 260
    bus = 0
    for index, prof in enumerate(profiles):
        bus |= prof.packed() << (216 * index)

    channels = []
    settings = [
        # profile, dump ms, dither, gate
        (0, 1, 0, 64),
        (1, 1, 8, 96),
        (2, 1, 3, 128),
        (3, 1, 5, 40),
        (1, 2, 1, 255),
        (3, 20, 0, 1),
        (3, 1, 2, 100),
    ]
    for number, (pidx, dump_ms, dither, gate) in enumerate(settings):
        prof = profiles[pidx]
        init = [rng.randrange(1, 1 << 10), rng.randrange(1, 1 << 13),
                rng.randrange(1, 1 << 13)]
        if pidx == 2:
            init = [rng.randrange(1, 1 << 27), rng.randrange(1, 1 << 27), 0]
        corr = []
        for k in range(8):
            offset = rng.choice([-512, -384, -256, -128, -64, 0, 0, 64, 128, 256, 512,
                                 rng.randint(-512, 512)])
            corr.append((offset, rng.randint(0, 1), rng.randint(0, 1)))
        if number == 0:
            # Point early, prompt and late on the data arm for the hand check.
            corr[0] = (-128, 0, 0)
            corr[1] = (0, 0, 0)
            corr[2] = (128, 0, 0)
            corr[3] = (0, 0, 1)
        ch = Channel(2 * number + 1, pidx, dump_ms, dither, gate, number % 2, init, corr)
        code_rate = rng.randrange(int(0.38 * 2**32), int(0.45 * 2**32))
        carrier_rate = rng.randrange(-2**30, 2**30) & MASK32
        if number == 0:
            code_rate = 0x7000_0000
            carrier_rate = 0
        ch.initialize(prof, rng.randrange(1 << 32), rng.randrange(1 << 32),
                      rng.randrange(1 << 32), carrier_rate, code_rate)
        if number == 0:
            ch.phase = 0
            ch.fraction = 0
        if number == 6:
            # 512 samples advance exactly 258 chips, so the first epoch is made by
            # the last sample of the first block.
            ch.fraction = 0
            ch.code_rate = 0x8100_0000
            ch.pending_code = ch.code_rate
        channels.append(ch)

    stim = []
    expect = []
    stim.append('B %0216x' % bus)
    first_block = 0xFFFA
    pending_flags = {}
    for n, block in enumerate(range(first_block, first_block + args.blocks)):
        for ch in channels:
            prof = profiles[ch.cfg & 3]
            activate = int(n == 0 or (ch.number == 11 and n == 9))
            pending = pending_flags.get(ch.number, (0, 0))
            overrun = int(rng.random() < 0.05)
            # NCO updates: on time, late, ahead and replaced
            # Channel 11 carries a late flag into its second activation.
            force_late = ch.number == 11 and n == 8
            chance = 0.6 if ch.number == 5 else 0.25
            if ch.number == 11 and n == 9:
                chance = 0
            # Channel 5 replaces a future update that is still waiting.
            force_future = ch.number == 5 and n in (3, 4)
            if ch.number == 5 and n in (5, 6):
                chance = 0
            if force_late or force_future or (rng.random() < chance and ch.number not in (1, 13)):
                was_pending = pending[0]
                ch.pending_carrier = rng.randrange(-2**29, 2**29) & MASK32
                ch.pending_code = rng.randrange(int(0.38 * 2**32), int(0.45 * 2**32))
                ch.pending_block = (block + rng.choice([-1, 0, 0, 1, 2, -3, 20000, -20000])) & MASK16
                if force_late:
                    ch.pending_block = (block - 1) & MASK16
                if force_future:
                    ch.pending_block = (block + 3) & MASK16
                pending = (1, pending[1] | was_pending)
            if ch.number == 1:
                samples = chip_levels(ch, prof, rng, 3)
            else:
                samples = [random_sample(rng) for _ in range(512)]
            generation = rng.randrange(16)
            words = ch.words()
            stim.append('S %d %08x %d %d %d %d %d' % (ch.number, block & MASK32, generation,
                                                      activate, pending[0], pending[1], overrun))
            for index in range(10):
                stim.append('L %d %032x' % (index, words[index]))
            # Sample 0 is the last byte of the line.
            stim.append('X ' + ''.join('%02x' % data for data in reversed(samples)))
            stim.append('E')
            dumps, promoted = run_slot(ch, prof, block, activate, pending[0], pending[1],
                                       overrun, samples, generation)
            if promoted:
                pending = (0, 0)
            pending_flags[ch.number] = pending
            expect.append('P %d' % int(promoted))
            expect.append('N %d' % len(dumps))
            for record in dumps:
                expect.append('D %d %0128x' % (int(bits(ch.cfg, 19, 1)), record))
            stored = ch.words()
            for index in range(3, 10):
                expect.append('W %d %032x' % (index, stored[index]))

    stim.append('Q')
    expect.append('Q')
    note = '# generated by corr_vectors.py --seed %d --blocks %d' % (args.seed, args.blocks)
    with open(args.stimulus, 'w') as handle:
        handle.write(note + '\n' + '\n'.join(stim) + '\n')
    with open(args.expect, 'w') as handle:
        handle.write(note + '\n' + '\n'.join(expect) + '\n')


if __name__ == '__main__':
    main()
