# ============================================================================
# recwrite.py : writer for the stream record format
# ============================================================================
import os

from .pack import int_to_hex


def write_stream(rec_dir, name, cycles, columns):
    """columns: list of hex string lists, one per field, in record order."""
    with open(os.path.join(rec_dir, name + ".rec"), "w") as handle:
        for index, cycle in enumerate(cycles):
            handle.write("%d %s\n" % (int(cycle), " ".join(column[index] for column in columns)))


def write_events(rec_dir, entries, params):
    """entries: (cycle, name, [(value, width), ...])."""
    with open(os.path.join(rec_dir, "events.rec"), "w") as handle:
        for cycle, name, values in sorted(entries, key=lambda item: item[0]):
            tokens = [int_to_hex(value, width) for value, width in values]
            handle.write(" ".join([str(int(cycle)), name] + tokens) + "\n")


def write_cfg(rec_dir, changes, widths):
    """changes: (cycle, name, value)."""
    with open(os.path.join(rec_dir, "cfg.rec"), "w") as handle:
        for cycle, name, value in sorted(changes, key=lambda item: item[0]):
            handle.write("%d %s %s\n" % (int(cycle), name, int_to_hex(value, widths[name])))
