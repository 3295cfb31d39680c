from dataclasses import dataclass, field
from typing import Mapping, Optional, Sequence

ROWS = 12
MARGIN = 2
MAX_LINKS = 16
MAX_TOP_K = 8
THRESHOLDS = 8

TOWER_FULL = 1023
E3_FULL = (1 << 14) - 1
E5_FULL = (1 << 15) - 1
TOTAL_FULL = (1 << 17) - 1
MULT_MAX = 7

WORD_BITS = 128
WORD_MASK = (1 << WORD_BITS) - 1
OBJECT_BITS = 24
CLUSTER_FIELD_BASE = 192

# bank settings offsets
REG_CLUSTER_SEED = 0x00
REG_JET_SEED = 0x04
REG_ISOLATION = 0x08
REG_JET_THRESHOLD = 0x20
REG_CLUSTER_THRESHOLD = 0x40
TABLE_LINK_STRIDE = 0x30
ISO_ONLY_BIT = 31
MASK_BIT = 16


@dataclass(frozen=True)
class Row:
    towers: Sequence[int]
    frame_error: bool = False
    bcid_mismatch: bool = False
    missing: bool = False
    second_frame: bool = False

    @property
    def errored(self):
        return bool(self.frame_error or self.bcid_mismatch or self.missing or self.second_frame)


def _grid_table(value):
    return [[value] * ROWS for _ in range(MAX_LINKS)]


@dataclass
class BankSettings:
    cluster_seed: int = 0
    jet_seed: int = 0
    iso_fraction: int = 0
    iso_offset: int = 0
    jet_threshold: list = field(default_factory=lambda: [0] * THRESHOLDS)
    cluster_threshold: list = field(default_factory=lambda: [0] * THRESHOLDS)
    cluster_iso_only: list = field(default_factory=lambda: [False] * THRESHOLDS)
    noise_cut: list = field(default_factory=lambda: _grid_table(0))
    mask: list = field(default_factory=lambda: _grid_table(False))

    @classmethod
    def from_registers(cls, settings_words: Optional[Mapping[int, int]] = None,
                       table_words: Optional[Mapping[int, int]] = None):
        settings_words = settings_words or {}
        table_words = table_words or {}
        bank = cls()
        bank.cluster_seed = settings_words.get(REG_CLUSTER_SEED, 0) & 0x3FF
        bank.jet_seed = settings_words.get(REG_JET_SEED, 0) & 0x7FFF
        isolation = settings_words.get(REG_ISOLATION, 0)
        bank.iso_fraction = isolation & 0xFF
        bank.iso_offset = (isolation >> 16) & 0x3FFF
        for i in range(THRESHOLDS):
            bank.jet_threshold[i] = settings_words.get(REG_JET_THRESHOLD + 4 * i, 0) & 0x7FFF
            word = settings_words.get(REG_CLUSTER_THRESHOLD + 4 * i, 0)
            bank.cluster_threshold[i] = word & 0x3FFF
            bank.cluster_iso_only[i] = bool((word >> ISO_ONLY_BIT) & 1)
        for link in range(MAX_LINKS):
            for row in range(ROWS):
                word = table_words.get(TABLE_LINK_STRIDE * link + 4 * row, 0)
                bank.noise_cut[link][row] = word & 0x3FF
                bank.mask[link][row] = bool((word >> MASK_BIT) & 1)
        return bank

    def to_registers(self):
        settings = {
            REG_CLUSTER_SEED: self.cluster_seed,
            REG_JET_SEED: self.jet_seed,
            REG_ISOLATION: self.iso_fraction | (self.iso_offset << 16),
        }
        for i in range(THRESHOLDS):
            settings[REG_JET_THRESHOLD + 4 * i] = self.jet_threshold[i]
            settings[REG_CLUSTER_THRESHOLD + 4 * i] = (
                self.cluster_threshold[i] | (int(self.cluster_iso_only[i]) << ISO_ONLY_BIT))
        table = {}
        for link in range(MAX_LINKS):
            for row in range(ROWS):
                table[TABLE_LINK_STRIDE * link + 4 * row] = (
                    self.noise_cut[link][row] | (int(self.mask[link][row]) << MASK_BIT))
        return settings, table


@dataclass(frozen=True)
class Jet:
    energy: int
    row: int
    column: int
    saturated: bool


@dataclass(frozen=True)
class Cluster:
    energy: int
    row: int
    column: int
    isolated: bool
    saturated: bool


@dataclass(frozen=True)
class Record:
    words: tuple
    bcid: int
    valid: bool
    bank: int
    jet_overflow: bool
    cluster_overflow: bool
    total: int
    jet_mult: tuple
    cluster_mult: tuple
    zeroed_links: int
    inactive_links: int
    jets: tuple
    clusters: tuple
    all_jets: tuple = ()
    all_clusters: tuple = ()


@dataclass
class Prepared:
    towers: list
    saturated: list
    zeroed_links: int
    inactive_links: int


# input normalisation

def _as_row(item):
    if isinstance(item, Row):
        return item
    if hasattr(item, "towers"):
        return Row(tuple(item.towers),
                   bool(getattr(item, "frame_error", False)),
                   bool(getattr(item, "bcid_mismatch", False)),
                   bool(getattr(item, "missing", False)),
                   bool(getattr(item, "second_frame", False)))
    return Row(tuple(item))


def _as_used(used, links):
    if isinstance(used, int):
        return [bool((used >> link) & 1) for link in range(links)]
    used = [bool(flag) for flag in used]
    if len(used) != links:
        raise ValueError(f"used has {len(used)} entries, expected {links}")
    return used


def _check_build(links, top_k):
    if not (8 <= links <= MAX_LINKS and links % 2 == 0):
        raise ValueError(f"links {links} outside 8 to 16, even")
    if not (4 <= top_k <= MAX_TOP_K):
        raise ValueError(f"top_k {top_k} outside 4 to 8")


# tower preparation

def prepare(rows, used, settings, links):
    rows = [_as_row(item) for item in rows]
    if len(rows) != links:
        raise ValueError(f"{len(rows)} rows, expected {links}")
    used = _as_used(used, links)
    towers = [[0] * ROWS for _ in range(links)]
    saturated = [[False] * ROWS for _ in range(links)]
    zeroed = 0
    inactive = 0
    for link in range(links):
        row = rows[link]
        if len(row.towers) != ROWS:
            raise ValueError(f"link {link} row has {len(row.towers)} towers")
        if not used[link]:
            inactive |= 1 << link
        if not used[link] or row.errored:
            zeroed |= 1 << link
            continue
        for r in range(ROWS):
            value = row.towers[r]
            if not 0 <= value <= TOWER_FULL:
                raise ValueError(f"tower value {value} out of range")
            if settings.mask[link][r] or value < settings.noise_cut[link][r]:
                continue
            towers[link][r] = value
            saturated[link][r] = value == TOWER_FULL
    return Prepared(towers, saturated, zeroed, inactive)


# windows

def core_positions(links):
    return [(c, r) for c in range(MARGIN, links - MARGIN) for r in range(MARGIN, ROWS - MARGIN)]


def window(prepared, c, r, half):
    total = 0
    saturated = False
    for dc in range(-half, half + 1):
        for dr in range(-half, half + 1):
            total += prepared.towers[c + dc][r + dr]
            saturated = saturated or prepared.saturated[c + dc][r + dr]
    return total, saturated


NEIGHBOURS = [(dc, dr) for dc in (-1, 0, 1) for dr in (-1, 0, 1) if (dc, dr) != (0, 0)]


def is_local_maximum(value_at, c, r):
    value = value_at(c, r)
    for dc, dr in NEIGHBOURS:
        other = value_at(c + dc, r + dr)
        before = dc < 0 or (dc == 0 and dr < 0)
        if before and not value > other:
            return False
        if not before and not value >= other:
            return False
    return True


def find_candidates(prepared, settings, links):
    s3 = {}
    e3 = {}
    for c in range(1, links - 1):
        for r in range(1, ROWS - 1):
            total, saturated = window(prepared, c, r, 1)
            s3[(c, r)] = (total, saturated)
            e3[(c, r)] = E3_FULL if saturated else total

    # equal E3 values are ordered by the unclamped S3, which tells saturated windows apart, then by
    # the centre tower and only then by position
    def jet_key(x, y):
        return e3[(x, y)], s3[(x, y)][0], prepared.towers[x][y]

    cluster_seed = max(settings.cluster_seed, 1)
    jet_seed = max(settings.jet_seed, 1)
    jets = []
    clusters = []
    for c, r in core_positions(links):
        sum3, saturated3 = s3[(c, r)]
        sum5, saturated5 = window(prepared, c, r, 2)
        energy3 = e3[(c, r)]
        energy5 = E5_FULL if saturated5 else sum5

        tower = prepared.towers[c][r]
        if tower >= cluster_seed and is_local_maximum(lambda x, y: prepared.towers[x][y], c, r):
            isolated = 16 * (sum5 - sum3) <= settings.iso_fraction * sum3 + 16 * settings.iso_offset
            clusters.append(Cluster(energy3, r, c, isolated, saturated3))

        if energy5 >= jet_seed and is_local_maximum(jet_key, c, r):
            jets.append(Jet(energy5, r, c, saturated5))
    return jets, clusters


# ranking and counts

def ranks_above(a, b):
    if a.energy != b.energy:
        return a.energy > b.energy
    return (a.column, a.row) < (b.column, b.row)


def rank(candidates):
    ordered = []
    for candidate in candidates:
        slot = 0
        while slot < len(ordered) and ranks_above(ordered[slot], candidate):
            slot += 1
        ordered.insert(slot, candidate)
    return ordered


def jet_multiplicities(jets, settings):
    counts = []
    for i in range(THRESHOLDS):
        count = sum(1 for jet in jets if jet.energy >= settings.jet_threshold[i])
        counts.append(min(count, MULT_MAX))
    return tuple(counts)


def cluster_multiplicities(clusters, settings):
    counts = []
    for i in range(THRESHOLDS):
        count = 0
        for cluster in clusters:
            if cluster.energy < settings.cluster_threshold[i]:
                continue
            if settings.cluster_iso_only[i] and not cluster.isolated:
                continue
            count += 1
        counts.append(min(count, MULT_MAX))
    return tuple(counts)


def total_energy(prepared, links):
    total = 0
    for c, r in core_positions(links):
        if prepared.saturated[c][r]:
            return TOTAL_FULL
        total += prepared.towers[c][r]
    return total


# record words

def pack_jet(jet):
    return (jet.energy & E5_FULL) | (jet.row << 15) | (jet.column << 19) | (int(jet.saturated) << 23)


def pack_cluster(cluster):
    return ((cluster.energy & E3_FULL) | (cluster.row << 14) | (cluster.column << 18)
            | (int(cluster.isolated) << 22) | (int(cluster.saturated) << 23))


def pack_summary(bcid, valid, bank, jet_overflow, cluster_overflow, total, jet_mult,
                 cluster_mult, zeroed_links, inactive_links):
    word = bcid & 0xFFF
    word |= int(valid) << 12
    word |= int(bank) << 13
    word |= int(jet_overflow) << 14
    word |= int(cluster_overflow) << 15
    word |= (total & TOTAL_FULL) << 16
    for i in range(THRESHOLDS):
        word |= jet_mult[i] << (48 + 3 * i)
        word |= cluster_mult[i] << (72 + 3 * i)
    word |= (zeroed_links & 0xFFFF) << 96
    word |= (inactive_links & 0xFFFF) << 112
    return word


def pack_objects(jets, clusters):
    objects = 0
    for slot, jet in enumerate(jets):
        objects |= pack_jet(jet) << (OBJECT_BITS * slot)
    for slot, cluster in enumerate(clusters):
        objects |= pack_cluster(cluster) << (CLUSTER_FIELD_BASE + OBJECT_BITS * slot)
    return [(objects >> (WORD_BITS * i)) & WORD_MASK for i in range(3)]


def process_crossing(rows, used, settings, links, top_k, bcid=0, bank=0):
    _check_build(links, top_k)
    prepared = prepare(rows, used, settings, links)
    jets, clusters = find_candidates(prepared, settings, links)
    jets = rank(jets)
    clusters = rank(clusters)
    kept_jets = tuple(jets[:top_k])
    kept_clusters = tuple(clusters[:top_k])
    jet_mult = jet_multiplicities(jets, settings)
    cluster_mult = cluster_multiplicities(clusters, settings)
    total = total_energy(prepared, links)
    jet_overflow = len(jets) > top_k
    cluster_overflow = len(clusters) > top_k

    summary = pack_summary(bcid, True, bank, jet_overflow, cluster_overflow, total, jet_mult,
                           cluster_mult, prepared.zeroed_links, prepared.inactive_links)
    words = (summary, *pack_objects(kept_jets, kept_clusters))
    return Record(words=words, bcid=bcid & 0xFFF, valid=True, bank=int(bank),
                  jet_overflow=jet_overflow, cluster_overflow=cluster_overflow, total=total,
                  jet_mult=jet_mult, cluster_mult=cluster_mult,
                  zeroed_links=prepared.zeroed_links, inactive_links=prepared.inactive_links,
                  jets=kept_jets, clusters=kept_clusters,
                  all_jets=tuple(jets), all_clusters=tuple(clusters))


def invalid_record(bcid, bank):
    summary = pack_summary(bcid, False, bank, False, False, 0, [0] * THRESHOLDS,
                           [0] * THRESHOLDS, 0, 0)
    return Record(words=(summary, 0, 0, 0), bcid=bcid & 0xFFF, valid=False, bank=int(bank),
                  jet_overflow=False, cluster_overflow=False, total=0,
                  jet_mult=(0,) * THRESHOLDS, cluster_mult=(0,) * THRESHOLDS,
                  zeroed_links=0, inactive_links=0, jets=(), clusters=())


# decoding and comparison

def _bits(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def decode_record(words):
    words = tuple(int(word) for word in words)
    if len(words) != 4:
        raise ValueError(f"{len(words)} record words, expected 4")
    summary = words[0]
    objects = words[1] | (words[2] << WORD_BITS) | (words[3] << (2 * WORD_BITS))
    jets = []
    clusters = []
    for slot in range(MAX_TOP_K):
        value = _bits(objects, OBJECT_BITS * slot, OBJECT_BITS)
        if value:
            jets.append(Jet(_bits(value, 0, 15), _bits(value, 15, 4), _bits(value, 19, 4),
                            bool(_bits(value, 23, 1))))
        value = _bits(objects, CLUSTER_FIELD_BASE + OBJECT_BITS * slot, OBJECT_BITS)
        if value:
            clusters.append(Cluster(_bits(value, 0, 14), _bits(value, 14, 4), _bits(value, 18, 4),
                                    bool(_bits(value, 22, 1)), bool(_bits(value, 23, 1))))
    return Record(words=words, bcid=_bits(summary, 0, 12), valid=bool(_bits(summary, 12, 1)),
                  bank=_bits(summary, 13, 1), jet_overflow=bool(_bits(summary, 14, 1)),
                  cluster_overflow=bool(_bits(summary, 15, 1)), total=_bits(summary, 16, 17),
                  jet_mult=tuple(_bits(summary, 48 + 3 * i, 3) for i in range(THRESHOLDS)),
                  cluster_mult=tuple(_bits(summary, 72 + 3 * i, 3) for i in range(THRESHOLDS)),
                  zeroed_links=_bits(summary, 96, 16), inactive_links=_bits(summary, 112, 16),
                  jets=tuple(jets), clusters=tuple(clusters))


def diff_records(expected, seen):
    if not isinstance(expected, Record):
        expected = decode_record(expected)
    if not isinstance(seen, Record):
        seen = decode_record(seen)
    differences = []
    for name in ("bcid", "valid", "bank", "jet_overflow", "cluster_overflow", "total",
                 "jet_mult", "cluster_mult", "zeroed_links", "inactive_links"):
        if getattr(expected, name) != getattr(seen, name):
            differences.append(f"{name}: expected {getattr(expected, name)}, "
                               f"seen {getattr(seen, name)}")
    for name in ("jets", "clusters"):
        want = getattr(expected, name)
        got = getattr(seen, name)
        for slot in range(max(len(want), len(got))):
            a = want[slot] if slot < len(want) else None
            b = got[slot] if slot < len(got) else None
            if a != b:
                differences.append(f"{name}[{slot}]: expected {a}, seen {b}")
    reserved = _bits(seen.words[0], 33, 15)
    if reserved:
        differences.append(f"reserved bits 47:33 of word 0 are {reserved:#x}")
    for index, (a, b) in enumerate(zip(expected.words, seen.words)):
        if a != b and not differences:
            differences.append(f"word {index}: expected {a:#034x}, seen {b:#034x}")
    return differences
