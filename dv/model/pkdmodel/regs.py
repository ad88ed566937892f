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


ID_BLOCK = 0x504B
ID_MAJOR = 0x01
ID_MINOR = 0x00
ID_VALUE = (ID_BLOCK << 16) | (ID_MAJOR << 8) | ID_MINOR

CFG_FRAME_RESET = 32 | (64 << 16)
CFG_MODE_RESET = 2 | (2 << 4) | (2 << 8) | (1 << 12) | (7 << 16) | (15 << 24)
PN_VAR_RESET = 2698608
COND_CTRL_RESET = 7 | (8 << 4) | (8 << 8) | (6 << 12) | (91 << 16)
SYNC_CTRL_RESET = 1 | (8 << 8) | (3 << 16)
FREQ_CTRL_RESET = (8 << 8) | (2 << 12)
FREQ_LOOP_RESET = 6 << 8
CFG_FRAME_RESET_L = 32 * 64

# Acquisition sequencer
SEQ_SETTLE = 0
SEQ_CMA = 1
SEQ_RDE = 2
SEQ_FRAME = 3
SEQ_FINE = 4
SEQ_LOCKED = 5
SEQ_STATE_MANUAL = 7
SEQ_TIMEOUT_UNIT = 256
SEQ_TIMEOUT_RESET = {"SETTLE": 40, "CMA": 192, "RDE": 160, "FINE": 96}
SEQ_ALIAS_LIMIT_RESET = 4


def frame_timeout(length):
    """FRAME timeout in units of 256 symbols, ceil(L / 128) + 16."""
    return -(-length // 128) + 16


TIM_LOOP_RESET = (1 << 8) | (13 << 16)
EQ_STEP_RESET = 4 | (5 << 8) | (8 << 16) | (2 << 24)
EQ_DD_RESET = 12 | (6 << 8) | (1 << 16)
EQ_SING_RESET = 1 | (1 << 1) | (8 << 4) | (128 << 8)
EQ_CONV_RESET = 7 | (84 << 8) | (4 << 16) | (4 << 20) | (94 << 24)


def register_map(lanes=16):
    table = [
        Register("BUILD", 0x000, RO, 0x00FF1F1F, build_value(lanes)),
        Register("ID", 0x004, RO, 0xFFFFFFFF, ID_VALUE),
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
        Register("IRQ_ENABLE", 0x080, RW, 0x000007FF, 0),
        Register("IRQ_STATUS", 0x084, W1C, 0x000007FF, 0),
        Register("LOF_COUNT", 0x090, RO, 0xFFFFFFFF, 0),
        Register("DISCARD_COUNT", 0x094, RO, 0xFFFFFFFF, 0),
        Register("COMMIT_ACCEPT_COUNT", 0x098, RO, 0xFFFFFFFF, 0),
        Register("COMMIT_REFUSE_COUNT", 0x09C, RO, 0xFFFFFFFF, 0),
        Register("COUNTER_CLEAR", 0x0A0, WO, 0x000003FF, 0),
        Register("STORE_LOSS_COUNT", 0x0A4, RO, 0xFFFFFFFF, 0),
        Register("SF_SENT_COUNT", 0x0A8, RO, 0xFFFFFFFF, 0),
        Register("ACQ_RESTART_COUNT", 0x0AC, RO, 0xFFFFFFFF, 0),
        Register("SING_RESTART_COUNT", 0x0B0, RO, 0xFFFFFFFF, 0),
        Register("ALIAS_FIX_COUNT", 0x0B4, RO, 0xFFFFFFFF, 0),
        Register("PILOT_SLIP_COUNT", 0x0B8, RO, 0xFFFFFFFF, 0),
        Register("COUNTER_SNAPSHOT", 0x0BC, RW, 0x00000001, 0),
        Register("SEQ_CTRL", 0x0C0, RW, 0x00000001, 0),
        Register("SEQ_STATUS", 0x0C4, RO, 0xFFFF7F77, SEQ_STATE_MANUAL),
        Register("SEQ_TIMEOUT_SETTLE", 0x0C8, RW, 0x0000FFFF, SEQ_TIMEOUT_RESET["SETTLE"]),
        Register("SEQ_TIMEOUT_CMA", 0x0CC, RW, 0x0000FFFF, SEQ_TIMEOUT_RESET["CMA"]),
        Register("SEQ_TIMEOUT_RDE", 0x0D0, RW, 0x0000FFFF, SEQ_TIMEOUT_RESET["RDE"]),
        Register("SEQ_TIMEOUT_FINE", 0x0D4, RW, 0x0000FFFF, SEQ_TIMEOUT_RESET["FINE"]),
        Register("SEQ_TIMEOUT_FRAME", 0x0D8, RO, 0x000003FF, frame_timeout(CFG_FRAME_RESET_L)),
        Register("SEQ_ALIAS", 0x0DC, RW, 0x0000000F, SEQ_ALIAS_LIMIT_RESET),
        Register("FREQ_CTRL", 0x0F0, RW, 0x0000FF27, FREQ_CTRL_RESET),
        Register("FREQ_LOOP", 0x0F4, RW, 0x00000F0F, FREQ_LOOP_RESET),
        Register("FREQ_STATUS", 0x0F8, RO, 0xF3FFFFFF, 0),
        Register("ALIAS_STATUS", 0x0FC, RO, 0xFFFFFF03, 0),
        Register("TIM_LOOP", 0x0E0, RW, 0x001F1F01, TIM_LOOP_RESET),
        Register("TIM_STATUS", 0x0E4, RO, 0xFFFF0001, 0),
        Register("EQ_CTRL", 0x100, RW, 0x00000013, 0),
        Register("EQ_STEP", 0x104, RW, 0x031F1F1F, EQ_STEP_RESET),
        Register("EQ_BLOCK", 0x108, RW, 0x000003FF, 15),
        Register("EQ_SING", 0x10C, RW, 0x0000FFF3, EQ_SING_RESET),
        Register("EQ_STATUS", 0x110, RO, 0xFFFF1F03, 0),
        Register("EQ_CONV", 0x114, RW, 0xFF7FFF0F, EQ_CONV_RESET),
        Register("EQ_CONV_STATUS", 0x118, RO, 0xFFFFFFFF, 0),
        Register("EQ_DD", 0x11C, RW, 0x00FF1F3F, EQ_DD_RESET),
        Register("MON_CTRL", 0x120, RW, 0x0000010F, 8),
        Register("MON_SNR", 0x124, RO, 0xFFFFFFFF, 0),
        Register("MON_EVM_PILOT", 0x128, RO, 0xFFFFFFFF, 0),
        Register("MON_EVM_DATA", 0x12C, RO, 0xFFFFFFFF, 0),
        Register("N0_ESTIMATE", 0x130, RO, 0x80FFFFFF, 0),
        Register("MON_STATUS", 0x134, RO, 0x0000FFFF, 0),
    ]
    return {register.name: register for register in table}


REGISTERS = register_map()
BY_OFFSET = {register.offset: register for register in REGISTERS.values()}

IRQ_COMMIT_REFUSED = 1 << 0
IRQ_EPOCH_FLIP = 1 << 1
IRQ_LOSS_OF_FRAME = 1 << 2
IRQ_SF_DISCARD = 1 << 3
IRQ_SINGULARITY = 1 << 4
IRQ_SEQ_LOCKED = 1 << 5
IRQ_SEQ_TIMEOUT = 1 << 6
IRQ_STORE_LOSS = 1 << 7
IRQ_LOCK_LOSS = 1 << 8
IRQ_COMMIT_ACCEPTED = 1 << 9
IRQ_ALIAS_FIX = 1 << 10
IRQ_DEFINED = 0x7FF

# COUNTER_CLEAR bit of each counter
COUNTER_CLEAR_BITS = {
    "LOF_COUNT": 1 << 0,
    "DISCARD_COUNT": 1 << 1,
    "COMMIT_ACCEPT_COUNT": 1 << 2,
    "COMMIT_REFUSE_COUNT": 1 << 3,
    "STORE_LOSS_COUNT": 1 << 4,
    "SF_SENT_COUNT": 1 << 5,
    "ACQ_RESTART_COUNT": 1 << 6,
    "SING_RESTART_COUNT": 1 << 7,
    "ALIAS_FIX_COUNT": 1 << 8,
    "PILOT_SLIP_COUNT": 1 << 9,
}
COUNTER_MAX = 0xFFFFFFFF
SNAPSHOT_HOLD = 1 << 0
SNAPSHOT_CLEAR = 1 << 1

SEQ_CTRL_ENABLE = 1 << 0
SEQ_CTRL_RESTART = 1 << 1
SEQ_STATUS_FREQ_DONE = 1 << 4
SEQ_STATUS_SHIFT_WAIT = 1 << 5
SEQ_STATUS_AGC_SETTLED = 1 << 6
SEQ_STATUS_COND_GEAR_SHIFT = 12

STATUS_PENDING = 1 << 0
STATUS_HELD = 1 << 1
STATUS_FLIP_WAIT = 1 << 2
STATUS_ACTIVE_EPOCH = 1 << 4
STATUS_GAINS_BUSY = 1 << 5

TAP_CTRL_BANK_RESET = 1 << 0
TAP_CTRL_ROW_RELOAD = 1 << 1
TAP_CTRL_ROW_SHIFT = 1 << 2

FREQ_CTRL_STEP_ALIAS = 1 << 4


def refused_in_datapath_reset(name, write, value=0):
    """A transfer that gives PSLVERR and changes nothing while aresetn is low.

    These transfers pass a request to logic that aresetn holds in reset. Every
    other transfer completes as usual while aresetn is low.
    """
    if name == "TAP_DATA":
        return True
    if not write:
        return False
    if name == "TAP_CTRL":
        return True
    if name == "FREQ_CTRL":
        return bool(value & FREQ_CTRL_STEP_ALIAS)
    if name == "SEQ_CTRL":
        both = SEQ_CTRL_ENABLE | SEQ_CTRL_RESTART
        return value & both == both
    return False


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


# =============================================================================
# Transfers right after datapath reset
# =============================================================================
TAP_WINDOW = ("TAP_DATA", "TAP_CTRL")


def wait_states_after_datapath_reset(name):
    """Wait states of a transfer whose first access cycle is the first cycle after aresetn.

    The tap bank's read register still holds its reset value in that cycle, so
    the tap window takes one more.
    """
    return 2 if name in TAP_WINDOW else 1
