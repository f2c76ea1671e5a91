# ============================================================================
# records.py : descriptors, completion records and status codes
# ============================================================================

import dataclasses

DESC_UL_JOB = 0x01
DESC_UL_EMPTY = 0x02
DESC_UL_CPL = 0x81

# ----------------------------------------------------------------------------
# Status codes
# ----------------------------------------------------------------------------
OK = 0x00
ABORTED = 0x01
SLOT_MISSING = 0x02
INPUT_ERROR = 0x03
AXI_ERROR = 0x04
REJ_TYPE = 0x10
REJ_PRB = 0x11
REJ_LAYERS = 0x12
REJ_PASSES = 0x13
REJ_GRANULE = 0x14
REJ_MOD = 0x15
REJ_OVERLAP = 0x16
REJ_LAST = 0x17
REJ_JOB_COUNT = 0x18
REJ_DUPLICATE = 0x19
REJ_FACTORS = 0x1A
REJ_SLOT_DONE = 0x1B

FAILED = (SLOT_MISSING, INPUT_ERROR, AXI_ERROR)
MAX_JOBS_PER_SLOT = 32
NUM_PRB = 273
MAX_DFT_PRB = 270


@dataclasses.dataclass
class UplinkDescriptor:
    desc_type: int = DESC_UL_JOB
    tag: int = 0
    slot_num: int = 0
    last_in_slot: int = 0
    waveform: int = 0
    inv_mode: int = 0
    prb_start: int = 0
    prb_count: int = 1
    num_layers: int = 1
    passes: int = 1
    granule: int = 4
    neumann_factors: int = 1
    symbol_mask: int = 0x3FFF
    chan_exp: int = 0
    modulation: tuple = (2,)
    chan_addr: int = 0
    noise_addr: int = 0

    def layer_modulation(self, layer):
        if layer < len(self.modulation):
            return self.modulation[layer]
        return 0

    def words(self):
        words = [0] * 16
        words[0] = (self.desc_type & 0xFF) | (self.tag & 0xFF) << 8 | \
            (self.slot_num & 0xFF) << 16 | (self.last_in_slot & 1) << 24 | \
            (self.waveform & 1) << 25 | (self.inv_mode & 1) << 26
        words[1] = (self.prb_start & 0x1FF) | (self.prb_count & 0x1FF) << 16
        words[2] = (self.num_layers & 0x1F) | (self.passes & 0x7) << 8 | \
            (self.granule & 0xF) << 16 | (self.neumann_factors & 0x7) << 24
        words[3] = (self.symbol_mask & 0x3FFF) | (self.chan_exp & 0xFF) << 16
        modulation = 0
        for layer, bits in enumerate(self.modulation[:16]):
            modulation |= (bits & 0xF) << (4 * layer)
        words[4] = modulation & 0xFFFFFFFF
        words[5] = modulation >> 32
        words[6] = self.chan_addr & 0xFFFFFFFF
        words[7] = self.chan_addr >> 32
        words[8] = self.noise_addr & 0xFFFFFFFF
        words[9] = self.noise_addr >> 32
        return words

    def subcarriers(self):
        return 12 * self.prb_count

    def active_symbols(self):
        return [s for s in range(14) if self.symbol_mask >> s & 1]


# ----------------------------------------------------------------------------
# Validation
# ----------------------------------------------------------------------------
def smooth_prb_count(count):
    for radix in (2, 3, 5):
        while count % radix == 0:
            count //= radix
    return count == 1


def static_status(desc, num_layer):
    """Checks up to REJ_FACTORS, made when the descriptor is fetched."""
    if desc.desc_type not in (DESC_UL_JOB, DESC_UL_EMPTY):
        return REJ_TYPE
    if desc.desc_type == DESC_UL_EMPTY:
        return OK
    if desc.prb_count < 1 or desc.prb_start + desc.prb_count > NUM_PRB:
        return REJ_PRB
    if desc.waveform and (desc.prb_count > MAX_DFT_PRB or not smooth_prb_count(desc.prb_count)):
        return REJ_PRB
    if not 1 <= desc.num_layers <= num_layer:
        return REJ_LAYERS
    if not 1 <= desc.passes <= 4:
        return REJ_PASSES
    if desc.granule not in (4, 12):
        return REJ_GRANULE
    if any(desc.layer_modulation(layer) not in (2, 4, 6, 8) for layer in range(desc.num_layers)):
        return REJ_MOD
    if desc.inv_mode and not 1 <= desc.neumann_factors <= 4:
        return REJ_FACTORS
    return OK


def older(number, newest):
    return 1 <= (newest - number) % 256 <= 127


def queue_status(desc, queued, newest):
    """Checks against the queued jobs, in specification order."""
    same = [job for job in queued if job.slot_num == desc.slot_num]
    if any(job.tag == desc.tag for job in queued):
        return REJ_DUPLICATE
    if desc.desc_type == DESC_UL_JOB:
        for job in same:
            if job.desc_type != DESC_UL_JOB:
                continue
            if desc.prb_start < job.prb_start + job.prb_count and \
                    job.prb_start < desc.prb_start + desc.prb_count:
                return REJ_OVERLAP
    if any(job.last_in_slot for job in same):
        return REJ_LAST
    if len(same) >= MAX_JOBS_PER_SLOT:
        return REJ_JOB_COUNT
    if newest is not None and (desc.slot_num == newest or older(desc.slot_num, newest)):
        return REJ_SLOT_DONE
    return OK


# ----------------------------------------------------------------------------
# Completion record
# ----------------------------------------------------------------------------
@dataclasses.dataclass
class Completion:
    tag: int
    slot_num: int
    status: int
    singular_count: int = 0
    residual_count: int = 0
    passes_done: int = 0
    fallback_count: int = 0
    delta: tuple = ()
    kappa: tuple = ()
    gamma: tuple = ()
    sinr_log2: tuple = ()
    desc_type: int = DESC_UL_CPL

    def words(self):
        words = [0] * 48
        words[0] = self.desc_type | (self.tag & 0xFF) << 8 | (self.slot_num & 0xFF) << 16 | \
            (self.status & 0xFF) << 24
        words[1] = min(self.singular_count, 0xFFFF) | min(self.residual_count, 0xFFFF) << 16
        words[2] = (self.passes_done & 0x7) | min(self.fallback_count, 0xFFFF) << 16
        for base, values in ((4, self.delta), (12, self.kappa), (20, self.gamma),
                             (28, self.sinr_log2)):
            for layer, value in enumerate(values):
                words[base + layer // 2] |= (int(value) & 0xFFFF) << (16 * (layer % 2))
        return words
