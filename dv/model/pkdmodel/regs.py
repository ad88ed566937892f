# =============================================================================
# regs.py : register map and commit check of pkd_ctrl
# =============================================================================
from dataclasses import dataclass

from .beat import Settings, STORE_BEATS

# =============================================================================
# Map
# =============================================================================
RW = "RW"
RO = "RO"
WO = "WO"
W1C = "W1C"
RSV = "RSV"


@dataclass(frozen=True)
class Register:
    name: str
    offset: int
    access: str
    mask: int
    reset: int


def build_value(lanes):
    min_symbols = 14 if lanes == 16 else 3
    return lanes | (min_symbols << 8) | (STORE_BEATS << 16)


CFG_FRAME_RESET = 32 | (64 << 16)
CFG_MODE_RESET = 2 | (2 << 4) | (2 << 8) | (1 << 12) | (7 << 16) | (15 << 24)
PN_VAR_RESET = 2698608
COND_CTRL_RESET = 7 | (8 << 4) | (8 << 8) | (6 << 12) | (91 << 16)
SYNC_CTRL_RESET = 1 | (8 << 8) | (3 << 16)
TIM_LOOP_RESET = (1 << 8) | (13 << 16)
FREQ_CTRL_RESET = (10 << 8) | (2 << 12)
FREQ_LOOP_RESET = 6 << 8


def register_map(lanes=16):
    table = [
        Register("BUILD", 0x000, RO, 0x00FF1F1F, build_value(lanes)),
        Register("CFG_FRAME", 0x010, RW, 0x0FFF01FF, CFG_FRAME_RESET),
        Register("CFG_MODE", 0x014, RW, 0x0F1F3373, CFG_MODE_RESET),
        Register("CFG_PN_VAR", 0x018, RW, 0x00FFFFFF, PN_VAR_RESET),
        Register("COMMIT", 0x01C, WO, 0x00000001, 0),
        Register("COMMIT_STATUS", 0x020, RO, 0x00000037, 0),
        Register("COMMIT_ERROR", 0x024, RO, 0x000000FF, 0),
        Register("ACTIVE_FRAME", 0x030, RO, 0x0FFF01FF, CFG_FRAME_RESET),
        Register("ACTIVE_MODE", 0x034, RO, 0x0F1F3373, CFG_MODE_RESET),
        Register("ACTIVE_PN_VAR", 0x038, RO, 0x00FFFFFF, PN_VAR_RESET),
        Register("ACTIVE_RECIP_P", 0x03C, RO, 0x0003FFFF, 65536),
        Register("COND_CTRL", 0x040, RW, 0x03FFFFF7, COND_CTRL_RESET),
        Register("TIM_STEP", 0x044, RW, 0x00FFFFFF, 0x444444),
        Register("SYNC_CTRL", 0x048, RW, 0x000F1F01, SYNC_CTRL_RESET),
        Register("SYNC_THRESHOLD", 0x04C, RW, 0x0000FFFF, 16384),
        Register("FREQ_STEP", 0x050, RW, 0x0000FFFF, 0),
        Register("N0_DEFAULT", 0x054, RW, 0x00FFFFFF, 10436),
        Register("SYNC_STATUS", 0x060, RO, 0x00070F33, 0),
        Register("TAP_INDEX", 0x070, RW, 0x0000003F, 0),
        Register("TAP_DATA", 0x074, RW, 0xFFFFFFFF, None),
        Register("TAP_CTRL", 0x078, WO, 0x00000F07, 0),
        Register("IRQ_ENABLE", 0x080, RW, 0x0000008F, 0),
        Register("IRQ_STATUS", 0x084, W1C, 0x0000008F, 0),
        Register("LOF_COUNT", 0x090, RO, 0xFFFFFFFF, 0),
        Register("DISCARD_COUNT", 0x094, RO, 0xFFFFFFFF, 0),
        Register("COMMIT_ACCEPT_COUNT", 0x098, RO, 0xFFFFFFFF, 0),
        Register("COMMIT_REFUSE_COUNT", 0x09C, RO, 0xFFFFFFFF, 0),
        Register("COUNTER_CLEAR", 0x0A0, WO, 0x0000001F, 0),
        Register("STORE_LOSS_COUNT", 0x0A4, RO, 0xFFFFFFFF, 0),
        Register("SEQ_CTRL", 0x0C0, RSV, 0, 0),
        Register("SEQ_STATUS", 0x0C4, RSV, 0, 0),
        Register("SEQ_TIMEOUT_SETTLE", 0x0C8, RSV, 0, 0),
        Register("SEQ_TIMEOUT_CMA", 0x0CC, RSV, 0, 0),
        Register("SEQ_TIMEOUT_RDE", 0x0D0, RSV, 0, 0),
        Register("SEQ_TIMEOUT_FINE", 0x0D4, RSV, 0, 0),
        Register("TIM_LOOP", 0x0E0, RW, 0x001F1F01, TIM_LOOP_RESET),
        Register("TIM_STATUS", 0x0E4, RO, 0xFFFF0001, 0),
        Register("FREQ_CTRL", 0x0F0, RW, 0x0000FF27, FREQ_CTRL_RESET),
        Register("FREQ_LOOP", 0x0F4, RW, 0x00000F0F, FREQ_LOOP_RESET),
        Register("FREQ_STATUS", 0x0F8, RO, 0xF3FFFFFF, 0),
        Register("ALIAS_STATUS", 0x0FC, RO, 0xFFFFFF03, 0),
    ]
    return {register.name: register for register in table}


REGISTERS = register_map()
BY_OFFSET = {register.offset: register for register in REGISTERS.values()}

IRQ_COMMIT_REFUSED = 1 << 0
IRQ_EPOCH_FLIP = 1 << 1
IRQ_LOSS_OF_FRAME = 1 << 2
IRQ_SF_DISCARD = 1 << 3
IRQ_STORE_LOSS = 1 << 7
IRQ_DEFINED = IRQ_COMMIT_REFUSED | IRQ_EPOCH_FLIP | IRQ_LOSS_OF_FRAME | IRQ_SF_DISCARD | IRQ_STORE_LOSS

# COUNTER_CLEAR bit of each counter
COUNTER_CLEAR_BITS = {
    "LOF_COUNT": 1 << 0,
    "DISCARD_COUNT": 1 << 1,
    "COMMIT_ACCEPT_COUNT": 1 << 2,
    "COMMIT_REFUSE_COUNT": 1 << 3,
    "STORE_LOSS_COUNT": 1 << 4,
}
COUNTER_MAX = 0xFFFFFFFF

STATUS_PENDING = 1 << 0
STATUS_HELD = 1 << 1
STATUS_FLIP_WAIT = 1 << 2
STATUS_ACTIVE_EPOCH = 1 << 4
STATUS_GAINS_BUSY = 1 << 5

TAP_CTRL_BANK_RESET = 1 << 0
TAP_CTRL_ROW_RELOAD = 1 << 1
TAP_CTRL_ROW_SHIFT = 1 << 2


# =============================================================================
# Field packing
# =============================================================================
def frame_word(settings):
    return settings.p | (settings.m << 16)


def mode_word(settings):
    return (settings.format | (settings.k << 4) | (settings.em_iter << 8) | (settings.em_cand << 12)
            | (settings.ma_len << 16) | (settings.eq_taps << 24))


def settings_from_words(frame, mode, pn_var):
    return Settings(
        format=mode & 0x3,
        p=frame & 0x1FF,
        m=(frame >> 16) & 0xFFF,
        k=(mode >> 4) & 0x7,
        em_iter=(mode >> 8) & 0x3,
        em_cand=(mode >> 12) & 0x3,
        ma_len=(mode >> 16) & 0x1F,
        eq_taps=(mode >> 24) & 0xF,
        pn_var=pn_var & 0xFFFFFF,
    ).with_recip()


def tim_loop_word(enable, kp_shift=1, ki_shift=13):
    return int(enable) | (kp_shift << 8) | (ki_shift << 16)


def tim_integral(status):
    """INTEGRAL of TIM_STATUS as a signed number of step LSBs."""
    value = (status >> 16) & 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def cond_word(controls):
    return (controls.enable | (controls.dc_shift << 4) | (controls.iq_shift << 8)
            | (controls.agc_shift << 12) | (controls.agc_target << 16))


# =============================================================================
# Commit check
# =============================================================================
ERR_P_RANGE = 1 << 0
ERR_K_RANGE = 1 << 1
ERR_EM_CAND_RANGE = 1 << 2
ERR_MA_LEN_RANGE = 1 << 3
ERR_EQ_TAPS = 1 << 4
ERR_L_RANGE = 1 << 5
ERR_L_SHORT = 1 << 6
ERR_CAPACITY = 1 << 7


def min_symbols(lanes):
    return 14 if lanes == 16 else 3


def commit_errors(new, active, lanes=16):
    """COMMIT_ERROR bits of a set against the active bank; zero means accepted."""
    errors = 0
    if not 16 <= new.p <= 256:
        errors |= ERR_P_RANGE
    if not 1 <= new.k <= 4:
        errors |= ERR_K_RANGE
    if new.em_cand == 3:
        errors |= ERR_EM_CAND_RANGE
    if new.ma_len == 0:
        errors |= ERR_MA_LEN_RANGE
    if new.eq_taps < 3 or new.eq_taps % 2 == 0:
        errors |= ERR_EQ_TAPS
    length = new.m * new.p
    if not 1024 <= length <= 32768:
        errors |= ERR_L_RANGE
    if length < 64 + new.p:
        errors |= ERR_L_SHORT
    span = max(new.k * new.p, active.p + (active.k - 1) * new.p)
    slowest = min_symbols(lanes)
    if -(-(span + 31) // slowest) + 44 > STORE_BEATS:
        errors |= ERR_CAPACITY
    return errors


def largest_span(lanes=16):
    """Largest X that the capacity rule accepts."""
    span = 0
    while -(-(span + 1 + 31) // min_symbols(lanes)) + 44 <= STORE_BEATS:
        span += 1
    return span
