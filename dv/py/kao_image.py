#!/usr/bin/env python3
"""Configuration image writer and checker."""

import argparse
import random
import sys
import zlib

import kao_dem

MAGIC = 0x4B414F49
VERSION = 2
IMAGE_WORDS = 1226
SECTION_WORDS = 611
SECTION_BASE = (3, 614)
CRC_WORD = 1225
MASK64 = (1 << 64) - 1

# Section offsets
PRIOR_OFFSET = 34
PRIOR_WORDS = 16
CONDITIONAL_WORDS = 8
OBS_OFFSET = 226
STRENGTH_OFFSET = 418
PARTNER_OFFSET = 610

CORR_MODE_BIT = 24
CORR_CAP_SHIFT = 32
ITERATION_LIMIT = 511

CODES = {
    "OK": 0, "LENGTH": 1, "MAGIC": 2, "PARAM": 3, "SIZE": 4, "COLUMN": 5, "SHIFT": 6,
    "DEGREE": 7, "CONFLICT": 8, "DUPLICATE": 9, "PLACEMENT": 10, "ENTRIES": 11, "CRC": 12,
    "BUS": 13, "PARTNER": 14, "PAIRING": 15, "GEOMETRY": 16,
}


def prior_word_index(base, j, c, conditional=False):
    return base + PRIOR_OFFSET + PRIOR_WORDS * j + CONDITIONAL_WORDS * conditional + c // 8


def obs_word_index(base, j, c):
    return base + OBS_OFFSET + 16 * j + c // 4


def strength_word_index(base, strength_set, j, c):
    return base + STRENGTH_OFFSET + 4 * (12 * strength_set + j) + c // 16


def partner_word(partners):
    word = 0
    for j, partner in enumerate(partners):
        if partner is not None:
            word |= (16 | partner) << (5 * j)
    return word


def partners_of(word):
    """Paired column of every column, or None, with the column field as stored."""
    return [(word >> (5 * j)) & 0xF if (word >> (5 * j + 4)) & 1 else None for j in range(12)]


def entry_word(entry):
    o, j, a, b = entry
    return 1 | (o << 1) | (j << 4) | (a << 8) | (b << 16)


def table_word_index(base, row, beat, position):
    return base + 2 + (row * 4 + beat) * 4 + position // 2


def crc_of(words):
    data = b"".join((word & MASK64).to_bytes(8, "little") for word in words[:CRC_WORD])
    return zlib.crc32(data) & 0xFFFFFFFF


def seal(words):
    words[CRC_WORD] = (words[CRC_WORD] & ~0xFFFFFFFF & MASK64) | crc_of(words)
    return words


def beat_positions(table_beat, layout):
    """Entries of one beat as (position, entry). The format fixes the word of every field,
    and only an entry's position within its beat is free. The late layout packs each beat
    into its top positions, so a 4-beat row 1 in Z puts the last table write in word 647."""
    placed = [(position, entry) for position, entry in enumerate(table_beat) if entry is not None]
    if layout == "given":
        return placed
    if layout == "late":
        first = kao_dem.SLOTS - len(placed)
        return [(first + index, entry) for index, (_, entry) in enumerate(placed)]
    raise ValueError(f"unknown layout {layout}")


def build(image, layout="given"):
    words = [0] * IMAGE_WORDS

    # Header
    words[0] = MAGIC | (VERSION << 32)
    words[1] = (image.memory_basis | (image.leg_limit << 4) | (image.sol_count << 8)
                | (image.scale_mode << 12) | (image.scale_param << 16)
                | (int(image.corr_mode) << CORR_MODE_BIT)
                | ((image.corr_cap & 0x3F) << CORR_CAP_SHIFT))
    for leg, cap in enumerate(image.caps):
        words[2] |= (cap & 0x3F) << (6 * leg)

    # Basis sections
    for basis, model in enumerate(image.bases):
        base = SECTION_BASE[basis]
        words[base] = (model.z | (model.l << 8) | (model.m << 16) | (model.beats[0] << 24)
                       | (model.beats[1] << 28) | (model.row_mask << 32)
                       | (model.final_mask << 36))
        for j, bank in enumerate(model.banks):
            words[base + 1] |= bank << (3 * j)
        for row in range(kao_dem.ROWS):
            for beat in range(kao_dem.MAX_BEATS):
                for position, entry in beat_positions(model.table[row][beat], layout):
                    index = table_word_index(base, row, beat, position)
                    words[index] |= entry_word(entry) << (32 * (position % 2))
        prior1 = kao_dem.conditional_priors(model)
        for j in range(kao_dem.COLS):
            for c in range(kao_dem.LANES):
                byte = 8 * (c % 8)
                words[prior_word_index(base, j, c)] |= int(model.priors[j, c] & 0x3F) << byte
                words[prior_word_index(base, j, c, True)] |= int(prior1[j, c] & 0x3F) << byte
                obs = int(model.obs[j, c] & 0xFFFF)
                words[obs_word_index(base, j, c)] |= obs << (16 * (c % 4))
                for strength_set in range(kao_dem.STRENGTH_SETS):
                    value = int(model.strength[strength_set, j, c]) & 0xF
                    words[strength_word_index(base, strength_set, j, c)] |= value << (4 * (c % 16))
        words[base + PARTNER_OFFSET] = partner_word(model.partner)
    return seal(words)


def last_table_word(words):
    """Index of the last image word that carries a valid base entry of a beat in use."""
    last = None
    for base in SECTION_BASE:
        geometry = words[base]
        beats = [(geometry >> 24) & 7, (geometry >> 28) & 7]
        for row in range(2):
            for beat in range(min(beats[row], 4)):
                for position in range(8):
                    index = table_word_index(base, row, beat, position)
                    if (words[index] >> (32 * (position % 2))) & 1:
                        last = index
    return last


def add_reserved_noise(words, rng):
    """Set reserved bits that the checker must ignore (the CRC still covers them)."""
    words[0] |= rng.randrange(1 << 24) << 40
    reserved = (rng.randrange(8) << 1) | (rng.randrange(8) << 13) | (rng.randrange(1 << 40) << 21)
    words[1] |= reserved & ~((1 << CORR_MODE_BIT) | (0x3F << CORR_CAP_SHIFT))
    words[2] |= rng.randrange(1 << 16) << 48
    for base in SECTION_BASE:
        words[base] |= (1 << 7) | (1 << 15) | (1 << 23) | (1 << 27) | (1 << 31) | (3 << 34)
        words[base] |= rng.randrange(1 << 16) << 48
        words[base + 1] |= rng.randrange(1 << 28) << 36
        for index in range(base + 2, base + 34):
            for half in range(2):
                field = (words[index] >> (32 * half)) & 0xFFFFFFFF
                if field & 1:
                    field |= (rng.randrange(4) << 2) | (rng.randrange(4) << 14) | (rng.randrange(1 << 10) << 22)
                else:
                    field |= rng.randrange(1 << 32) & ~1
                words[index] = (words[index] & ~(0xFFFFFFFF << (32 * half))) | (field << (32 * half))
        for index in range(base + PRIOR_OFFSET, base + OBS_OFFSET):
            for byte in range(8):
                words[index] |= rng.randrange(4) << (8 * byte + 6)
    words[CRC_WORD] |= rng.randrange(1 << 32) << 32

    # Fill the fields that only correlated mode reads, which the checker must then ignore
    corr_mode = (words[1] >> CORR_MODE_BIT) & 1
    if not corr_mode:
        words[1] |= rng.randrange(64) << CORR_CAP_SHIFT
    for base in SECTION_BASE:
        index = base + PARTNER_OFFSET
        if not corr_mode:
            words[index] = rng.randrange(1 << 60)
        for j, partner in enumerate(partners_of(words[index])):
            if corr_mode and partner is None:
                words[index] |= rng.randrange(16) << (5 * j)
        words[index] |= rng.randrange(1 << 4) << 60
    return seal(words)


def check(words):
    """Image check in stream order; returns (code, word index)."""
    if len(words) != IMAGE_WORDS:
        return CODES["LENGTH"], 0
    if (words[0] & 0xFFFFFFFF) != MAGIC or ((words[0] >> 32) & 0xFF) != VERSION:
        return CODES["MAGIC"], 0

    # Header parameters
    leg_limit = (words[1] >> 4) & 0xF
    sol_count = (words[1] >> 8) & 0xF
    scale_mode = (words[1] >> 12) & 1
    scale_param = (words[1] >> 16) & 0x1F
    corr_mode = (words[1] >> CORR_MODE_BIT) & 1
    corr_cap = (words[1] >> CORR_CAP_SHIFT) & 0x3F
    if not 1 <= leg_limit <= 8 or not 1 <= sol_count <= 8:
        return CODES["PARAM"], 1
    if (scale_mode == 0 and scale_param > 7) or (scale_mode == 1 and not 8 <= scale_param <= 16):
        return CODES["PARAM"], 1
    if corr_mode and corr_cap == 0:
        return CODES["PARAM"], 1
    caps = [(words[2] >> (6 * leg)) & 0x3F for leg in range(leg_limit)]
    if 0 in caps:
        return CODES["PARAM"], 2
    if corr_mode and sum(caps) + corr_cap > ITERATION_LIMIT:
        return CODES["PARAM"], 2

    # Basis sections
    shapes = []
    partners = []
    for base in SECTION_BASE:
        geometry = words[base]
        z, l, m = geometry & 0x7F, (geometry >> 8) & 0x7F, (geometry >> 16) & 0x7F
        beats = [(geometry >> 24) & 7, (geometry >> 28) & 7]
        if not (1 <= z <= 64 and 1 <= l <= 64 and 1 <= m <= 64) or l * m != z or max(beats) > 4:
            return CODES["SIZE"], base
        shapes.append((z, l, m))
        if corr_mode and shapes[-1] != shapes[0]:
            return CODES["GEOMETRY"], base
        banks = [(words[base + 1] >> (3 * j)) & 7 for j in range(12)]
        valid_count = 0
        seen = [[] for _ in range(2)]
        slot_history = [[[None] * 8 for _ in range(4)] for _ in range(2)]
        for row in range(2):
            for beat in range(4):
                for position in range(8):
                    index = table_word_index(base, row, beat, position)
                    field = (words[index] >> (32 * (position % 2))) & 0xFFFFFFFF
                    if not field & 1:
                        continue
                    o, j = (field >> 1) & 1, (field >> 4) & 0xF
                    a, b = (field >> 8) & 0x3F, (field >> 16) & 0x3F
                    if j >= 12:
                        return CODES["COLUMN"], index
                    if a >= l or b >= m:
                        return CODES["SHIFT"], index
                    if beat >= beats[row]:
                        return CODES["DEGREE"], index
                    slot = (banks[j] - o) % 8
                    if slot_history[row][beat][slot] is not None:
                        return CODES["CONFLICT"], index
                    if (o, j, a, b) in [entry for _, entry in seen[row]]:
                        return CODES["DUPLICATE"], index
                    for earlier_beat, (eo, ej, _, _) in seen[row]:
                        if (eo, ej) != (o, j):
                            continue
                        if beat == 0 or slot_history[row][beat - 1][slot] != (o, j):
                            return CODES["PLACEMENT"], index
                    valid_count += 1
                    if valid_count > 48:
                        return CODES["ENTRIES"], index
                    slot_history[row][beat][slot] = (o, j)
                    seen[row].append((beat, (o, j, a, b)))

        # Partner table, the last word of the section
        partners.append(partners_of(words[base + PARTNER_OFFSET]))
        if corr_mode and any(p is not None and p >= 12 for p in partners[-1]):
            return CODES["PARTNER"], base + PARTNER_OFFSET

    # Mutual pairs, judged at the Z partner word
    if corr_mode:
        x_partners, z_partners = partners
        one_sided = any(p is not None and z_partners[p] != j for j, p in enumerate(x_partners))
        one_sided |= any(p is not None and x_partners[p] != j for j, p in enumerate(z_partners))
        if one_sided:
            return CODES["PAIRING"], SECTION_BASE[1] + PARTNER_OFFSET
    if (words[CRC_WORD] & 0xFFFFFFFF) != crc_of(words):
        return CODES["CRC"], CRC_WORD
    return CODES["OK"], 0


def write_hex(path, words, header):
    with open(path, "w") as handle:
        handle.write(f"// {header}\n")
        for word in words:
            handle.write(f"{word & MASK64:016x}\n")


def read_hex(path):
    words = []
    with open(path) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if line:
                words.append(int(line, 16))
    return words


def find_entry(words, basis, predicate):
    base = SECTION_BASE[basis]
    for row in range(2):
        for beat in range(4):
            for position in range(8):
                index = table_word_index(base, row, beat, position)
                field = (words[index] >> (32 * (position % 2))) & 0xFFFFFFFF
                if field & 1 and predicate(row, beat, field):
                    return index, position, field
    raise ValueError("no entry matches")


def set_field(words, index, position, field):
    shift = 32 * (position % 2)
    words[index] = (words[index] & ~(0xFFFFFFFF << shift) & MASK64) | (field << shift)


def free_position(words, basis, row, beat):
    base = SECTION_BASE[basis]
    for position in range(8):
        index = table_word_index(base, row, beat, position)
        if not (words[index] >> (32 * (position % 2))) & 1:
            return index, position
    raise ValueError("beat is full")


CORRELATED_FAULTS = ("corr_cap", "cap_sum", "geometry", "partner_x", "partner", "pairing")


def faulty(words, fault):
    """Return a copy of a good css image with one fault, and the expected (code, index).
    Entry faults go into the Z section, so the X section passing first is also tested.
    Faults of correlated mode set the mode first, with a phase-2 cap of 8."""
    bad = list(words)
    if fault in CORRELATED_FAULTS:
        bad[1] &= ~(0x3F << CORR_CAP_SHIFT)
        bad[1] |= (1 << CORR_MODE_BIT) | (8 << CORR_CAP_SHIFT)
    basis = 1
    base = SECTION_BASE[basis]
    banks = [(bad[base + 1] >> (3 * j)) & 7 for j in range(12)]
    geometry = bad[base]
    beats0 = (geometry >> 24) & 7
    if fault == "magic":
        bad[0] ^= 1 << 3
        expect = (CODES["MAGIC"], 0)
    elif fault == "version":
        bad[0] = (bad[0] & ~(0xFF << 32)) | ((VERSION - 1) << 32)
        expect = (CODES["MAGIC"], 0)
    elif fault == "param":
        bad[1] = (bad[1] & ~(0xF << 8)) | (9 << 8)
        expect = (CODES["PARAM"], 1)
    elif fault == "cap":
        leg_limit = (bad[1] >> 4) & 0xF
        bad[2] &= ~(0x3F << (6 * (leg_limit - 1)))
        expect = (CODES["PARAM"], 2)
    elif fault == "size":
        bad[base] = (bad[base] & ~0x7F) | (((geometry & 0x7F) + 1) & 0x7F)
        expect = (CODES["SIZE"], base)
    elif fault == "beats":
        bad[SECTION_BASE[0]] = (bad[SECTION_BASE[0]] & ~(7 << 28)) | (5 << 28)
        expect = (CODES["SIZE"], SECTION_BASE[0])
    elif fault == "column":
        index, position, field = find_entry(bad, basis, lambda r, t, f: t == 1)
        set_field(bad, index, position, (field & ~(0xF << 4)) | (12 << 4))
        expect = (CODES["COLUMN"], index)
    elif fault == "shift":
        l = (geometry >> 8) & 0x7F
        index, position, field = find_entry(bad, basis, lambda r, t, f: t == 2)
        set_field(bad, index, position, (field & ~(0x3F << 8)) | (l << 8))
        expect = (CODES["SHIFT"], index)
    elif fault == "degree":
        index, position = free_position(bad, basis, 0, beats0)
        set_field(bad, index, position, entry_word((0, 5, 0, 0)))
        expect = (CODES["DEGREE"], index)
    elif fault == "conflict":
        index, position, field = find_entry(bad, basis, lambda r, t, f: t == 1)
        column = (field >> 4) & 0xF
        slot = banks[column]
        other = next(j for j in range(3, 12) if j != column)
        bad[base + 1] = (bad[base + 1] & ~(7 << (3 * other))) | (slot << (3 * other))
        free_index, free_pos = free_position(bad, basis, 0, 1)
        set_field(bad, free_index, free_pos, entry_word((0, other, 0, 0)))
        later = max((index, position), (free_index, free_pos))
        expect = (CODES["CONFLICT"], later[0])
    elif fault == "duplicate":
        first = find_entry(bad, basis, lambda r, t, f: t == 0 and (f >> 4) & 0xF == 0)
        index, position, field = find_entry(bad, basis, lambda r, t, f: t == 1 and (f >> 4) & 0xF == 0)
        set_field(bad, index, position, first[2])
        expect = (CODES["DUPLICATE"], index)
    elif fault == "placement":
        index, position, field = find_entry(bad, basis, lambda r, t, f: t == 1 and (f >> 4) & 0xF == 0)
        other = 5
        bad[base + 1] = (bad[base + 1] & ~(7 << (3 * other))) | (banks[0] << (3 * other))
        set_field(bad, index, position, entry_word((0, other, 0, 0)))
        later = find_entry(bad, basis, lambda r, t, f: t == 2 and (f >> 4) & 0xF == 0)
        expect = (CODES["PLACEMENT"], later[0])
    elif fault == "corr_cap":
        bad[1] &= ~(0x3F << CORR_CAP_SHIFT)
        expect = (CODES["PARAM"], 1)
    elif fault == "cap_sum":
        # Every leg at 63 and phase 2 at 8 give 512, one above the limit
        bad[1] = (bad[1] & ~(0xF << 4)) | (8 << 4)
        bad[2] = (bad[2] & ~((1 << 48) - 1)) | int("111111" * 8, 2)
        expect = (CODES["PARAM"], 2)
    elif fault == "geometry":
        # Keep Z and swap in another factorization, so only l and m differ
        z, l = geometry & 0x7F, (geometry >> 8) & 0x7F
        other = next(f for f in range(1, z + 1) if z % f == 0 and f != l)
        bad[base] &= ~((0x7F << 8) | (0x7F << 16))
        bad[base] |= (other << 8) | ((z // other) << 16)
        expect = (CODES["GEOMETRY"], base)
    elif fault == "partner_x":
        x_word = SECTION_BASE[0] + PARTNER_OFFSET
        pairs = partners_of(bad[x_word])
        pairs[next(j for j, p in enumerate(pairs) if p is not None)] = 12
        bad[x_word] = partner_word(pairs)
        expect = (CODES["PARTNER"], x_word)
    elif fault == "partner":
        # The Z word is also one-sided now, and PARTNER must win over PAIRING
        pairs = partners_of(bad[base + PARTNER_OFFSET])
        column = next(j for j, p in enumerate(pairs) if p is not None)
        pairs[column] = 14
        bad[base + PARTNER_OFFSET] = partner_word(pairs)
        expect = (CODES["PARTNER"], base + PARTNER_OFFSET)
    elif fault == "pairing":
        pairs = partners_of(bad[base + PARTNER_OFFSET])
        column = max(j for j, p in enumerate(pairs) if p is not None)
        pairs[column] = None
        bad[base + PARTNER_OFFSET] = partner_word(pairs)
        expect = (CODES["PAIRING"], base + PARTNER_OFFSET)
    elif fault == "crc":
        bad[CRC_WORD] ^= 1 << 17
        return bad, (CODES["CRC"], CRC_WORD)
    elif fault == "reserved_crc":
        bad[base + 40] |= 1 << 6
        return bad, (CODES["CRC"], CRC_WORD)
    else:
        raise ValueError(f"unknown fault {fault}")
    return seal(bad), expect


def entries_overflow(seed, params):
    """A well-formed image whose X section holds 64 valid entries; the 49th is rejected."""
    rng = random.Random(seed)
    model = kao_dem.random_basis(8, 8, [4, 4], 0.001, rng, fill=1.0)
    other = kao_dem.random_basis(8, 8, [1, 0], 0.001, rng, fill=0.5)
    words = build(kao_dem.ImageModel(0, [model, other], **params))
    count = 0
    for row in range(2):
        for beat in range(4):
            for position in range(8):
                index = table_word_index(SECTION_BASE[0], row, beat, position)
                if (words[index] >> (32 * (position % 2))) & 1:
                    count += 1
                    if count == 49:
                        return words, (CODES["ENTRIES"], index)
    raise ValueError("fewer than 49 entries")


def selftest():
    failures = 0

    def expect(name, got, want):
        nonlocal failures
        verdict = "PASS" if got == want else "FAIL"
        print(f"{verdict} {name}: got {got}, expected {want}", flush=True)
        failures += got != want

    # Check good images with the mode clear and set
    image, _ = kao_dem.css_image("bb72", 0, 0.003, 5)
    plain = build(image)
    expect("mode clear", check(plain), (0, 0))
    expect("mode clear, ignored fields filled",
           check(add_reserved_noise(list(plain), random.Random(6))), (0, 0))
    image.corr_mode, image.corr_cap = 1, 20
    correlated = build(image)
    expect("mode set", check(correlated), (0, 0))
    expect("mode set, reserved bits filled",
           check(add_reserved_noise(list(correlated), random.Random(7))), (0, 0))
    expect("partner words", [partners_of(correlated[base + PARTNER_OFFSET])[:3]
                             for base in SECTION_BASE], [[0, 1, None], [0, 1, None]])

    # Check the cap sum at the limit and one above it
    image.leg_limit, image.caps, image.corr_cap = 8, [63] * 8, 7
    expect("cap sum 511", check(build(image)), (0, 0))
    image.corr_cap = 8
    expect("cap sum 512", check(build(image)), (CODES["PARAM"], 2))

    # Check every fault against its expected code and index
    for fault in CORRELATED_FAULTS + ("version",):
        bad, want = faulty(plain, fault)
        expect(f"fault {fault}", check(bad), want)
    print(f"selftest: {failures} failed", flush=True)
    return failures


def main():
    parser = argparse.ArgumentParser(description="Check a configuration image")
    parser.add_argument("image", nargs="?")
    parser.add_argument("--selftest", action="store_true")
    args = parser.parse_args()
    if args.selftest:
        sys.exit(1 if selftest() else 0)
    if not args.image:
        parser.error("an image or --selftest is needed")
    words = read_hex(args.image)
    code, index = check(words)
    name = [key for key, value in CODES.items() if value == code][0]
    print(f"{args.image}: code {code} ({name}) index {index}")
    sys.exit(0)


if __name__ == "__main__":
    main()
