# ============================================================================
# test_top_apb.py : register reset values, access types and APB errors
# ============================================================================
import pytest

import tbrun
from tbcheck import REG, Sizes, cfg_changes, read, write

SIZES = Sizes(16)

# ---- Register map of the interface specification, section 4.1 ----------------
# Field masks are the listed fields. TIMEOUT registers list no bit range, so
# only their low 16 bits are written.
#  name          access  reset        fields
REGISTERS = [
    ("ID",          "RO",  0x44540100, None),
    ("CTRL",        "RW",  0x00000000, 0x0000001F),
    ("STATUS",      "RO",  0x00000010, None),
    ("IRQ_STATUS",  "W1C", 0x00000000, None),
    ("IRQ_ENABLE",  "RW",  0x00000000, 0x0000001F),
    ("CD_SET",      "RW",  0x00000000, 0x0000FFFF),
    ("CD_APPLIED",  "RO",  0x00000000, None),
    ("CDE_CFG",     "RW",  0x00002006, 0x0000FF0F),
    ("CDE_RESULT",  "RO",  0x00000000, None),
    ("SYNTH_BASE",  "RW",  0x00000000, 0x00FFFFFF),
    ("TR_CFG",      "RW",  0x00001084, 0x00003FFF),
    ("TR_PHASE",    "RO",  0x00000000, None),
    ("FE_SKEW01",   "RW",  0x00000000, 0x01FF01FF),
    ("FE_SKEW23",   "RW",  0x00000000, 0x01FF01FF),
    ("FE_CFG",      "RW",  0x7A880060, 0x7FFF03FF),
    ("FE_LOS",      "RW",  0x00000100, 0x0000FFFF),
    ("EQ_CFG",      "RW",  0x00000007, 0x0000017F),
    ("EQ_CMA_R2",   "RW",  0x00004000, 0x0000FFFF),
    ("FOE_CFG",     "RW",  0x00000046, 0x000000FF),
    ("FOE_FREQ",    "RO",  0x00000000, None),
    ("CPR_SLIPS",   "RC",  0x00000000, None),
    ("FSYNC_STAT",  "RO",  0x00000000, None),
    ("TS_LO",       "RO",  0x00000000, None),
    ("TS_HI",       "RO",  0x00000000, None),
    ("DROP_COUNT",  "RC",  0x00000000, None),
    ("RETRY_COUNT", "RO",  0x00000000, None),
    ("NOISE_VAR",   "RO",  0x00000000, None),
    ("PILOT_ERR_X", "RO",  0x00000000, None),
    ("PILOT_ERR_Y", "RO",  0x00000000, None),
    ("EQ_STATUS",   "RO",  0x00000000, None),
    ("FE_POWER",    "RO",  0x00000000, None),
    ("TIMEOUT0",    "RW",  0x000000C8, None),
    ("TIMEOUT7",    "RW",  0x00002000, None),
    ("SNAP_CTRL",   "RW",  0x00000000, 0x0001FFFE),
    ("SNAP_STATUS", "RO",  0x00000000, None),
    ("TR_RAIL",     "RW",  0x007FFFFF, 0x007FFFFF),
    ("EQ_DD_CFG",   "RW",  0xFF000606, 0xFFFF7F7F),
    ("SNR",         "RO",  0x00000000, None),
    ("CD_CHANNEL",  "RO",  0x00000000, None),
    ("FREQ_OFFSET", "RO",  0x00000000, None),
    ("DGD",         "RO",  0x00000000, None),
    ("TIMEOUT8",    "RW",  0x00000800, None),
    ("TIMEOUT11",   "RW",  0x00000200, None),
    ("LOL_CFG",     "RW",  0x01104010, 0x011FFFFF),
]
TIMEOUT_RESETS = [0xC8, 0x1000, 0x200, 0x2000, 0x1000, 0x2000, 0x2000, 0x2000,
                  0x800, 0x2000, 0x2000, 0x200]

# Cycle from which the synchronized hard reset is released
SYNC_RELEASE = 3

UNMAPPED = [0x07C, 0x0AC, 0x0B4, 0x0C8, 0x0DC, 0x0F4, 0x0FC, 0x400, 0xFFC]


def timeout_address(index):
    if index < 8:
        return REG["DT_REG_TIMEOUT0"] + 4 * index
    return REG["DT_REG_TIMEOUT8"] + 4 * (index - 8)

# CTRL bits that would start the sequencer or reset the datapath are left out
# of the write patterns.
CTRL_SAFE = 0x0000001C


def register_script():
    lines = []

    # ---- Reset values, read first --------------------------------------------
    for name, _, reset, _ in REGISTERS:
        if not name.startswith("TIMEOUT"):
            lines.append(read(name, reset))
    for index, reset in enumerate(TIMEOUT_RESETS):
        lines.append(read(timeout_address(index), reset))

    # ---- Access types ----------------------------------------------------------
    for name, access, reset, mask in REGISTERS:
        if access == "RW" and mask is not None:
            safe = CTRL_SAFE if name == "CTRL" else mask
            lines += [write(name, 0xFFFFFFFF & (safe | ~mask)), read(name, safe),
                      write(name, 0x5A5A5A5A & safe), read(name, 0x5A5A5A5A & safe),
                      write(name, reset), read(name, reset)]
        elif access == "RW":
            lines += [write(name, 0x1234), read(name, 0x1234, 0xFFFF),
                      write(name, reset), read(name, reset)]
        else:
            lines += [write(name, 0xFFFFFFFF), read(name, reset)]

    # ---- Byte strobes ----------------------------------------------------------
    lines += [write("CD_SET", 0x0000ABCD, strb=0x1), read("CD_SET", 0x000000CD),
              write("CD_SET", 0x00001200, strb=0x2), read("CD_SET", 0x000012CD),
              write("CD_SET", 0xFFFFFFFF, strb=0x0), read("CD_SET", 0x000012CD),
              write("FE_CFG", 0x00000000, strb=0x4), read("FE_CFG", 0x7A000060),
              write("FE_CFG", 0x00880000, strb=0x4), read("FE_CFG", 0x7A880060),
              write("SYNTH_BASE", 0x00563412, strb=0x5), read("SYNTH_BASE", 0x00560012),
              write("SYNTH_BASE", 0, strb=0xF), write("CD_SET", 0)]

    # ---- Low address bits are ignored -------------------------------------------
    lines += ["read %03x %08x ffffffff 0" % (REG["DT_REG_ID"] + 3, REG["DT_ID_VALUE"]),
              "write %03x 00000777 f 0" % (REG["DT_REG_CD_SET"] + 2), read("CD_SET", 0x777),
              write("CD_SET", 0)]

    # ---- Unmapped addresses and the snapshot window -------------------------------
    for address in UNMAPPED:
        lines += ["read %03x 00000000 ffffffff 1" % address,
                  "write %03x ffffffff f 1" % address]
    lines += ["write %04x 12345678 f 1" % REG["DT_REG_SNAP_BASE"],
              "write %04x 12345678 f 1" % (REG["DT_REG_SNAP_BASE"] + 0xFFC),
              read("CD_SET", 0), read("CTRL", 0), read("IRQ_ENABLE", 0),
              "read %04x 00000000 00000000 0" % REG["DT_REG_SNAP_BASE"]]
    return lines


def check_register_run(result):
    assert result.passed(), result.summary()

    # Register accesses have no wait state and a snapshot read has one. An
    # access that meets the two-clock reset synchronizer is held by PREADY
    # until the synchronized reset is released (interface section 3).
    for cycle, fields in result.entries("apb"):
        address = int(fields[1], 16)
        waits = int(fields[5])
        if cycle < SYNC_RELEASE:
            assert waits <= SYNC_RELEASE - cycle, (cycle, fields)
        elif fields[0] == "r" and address >= REG["DT_REG_SNAP_BASE"]:
            assert waits == 1, (cycle, fields)
        else:
            assert waits == 0, (cycle, fields)


def test_registers_reset_access_and_errors(tb_build, run_dir):
    binary = tb_build(*SIZES.args())
    result = tbrun.run(binary, run_dir, register_script() + ["end"], record=False,
                       max_cycles=20000)
    check_register_run(result)


# ============================================================================
# Decision level
# ============================================================================

LEVEL_QPSK  = 91
LEVEL_16QAM = 35
LEVEL_SET   = 40


def test_decision_level_follows_modulation(tb_build, run_dir):
    """A DD_LEVEL of 0 gives ctl_eq_dd_level the level of CTRL.MOD16, and a
    written level holds in both modulations. Each change reaches the output
    one clock after the field (interface section 4.11)."""
    binary = tb_build(*SIZES.args())
    mod16 = 1 << REG["DT_CTRL_MOD16"]
    reset = [entry[2] for entry in REGISTERS if entry[0] == "EQ_DD_CFG"][0]
    level_set = (reset & ~0xFF0000) | LEVEL_SET << 16
    steps = [("CTRL", mod16, LEVEL_16QAM), ("EQ_DD_CFG", level_set, LEVEL_SET),
             ("CTRL", 0, LEVEL_SET), ("EQ_DD_CFG", reset, LEVEL_QPSK),
             ("CTRL", mod16, LEVEL_16QAM)]
    script = []
    for name, value, _ in steps:
        script += [write(name, value), "wait 4"]
    result = tbrun.run(binary, run_dir, script + ["end"], max_cycles=2000)
    assert result.passed(), result.summary()

    writes = [cycle for cycle, fields in result.entries("apb") if fields[0] == "w"]
    expected = [(0, LEVEL_QPSK)]
    for cycle, (_, _, level) in zip(writes, steps):
        if level != expected[-1][1]:
            expected.append((cycle + 2, level))
    changes = cfg_changes(result.rec_dir, "ctl_eq_dd_level")
    print("writes at %s, ctl_eq_dd_level changes %s" % (writes, changes))
    assert changes == expected, "expected %s" % expected

