#!/usr/bin/env python3
# ============================================================================
# function_eqy.py : eqy proof of a mutated function
# ============================================================================
"""Usage: function_eqy.py FILE FUNCTION GOLD_ROOT GATE_ROOT WORK_DIR

Proves with eqy that FUNCTION of FILE is the same in GOLD_ROOT and GATE_ROOT,
at P = 4 with the short frame. The rest of the file must be identical in both,
so that the unit differs in nothing but this function. Exit status 0 means
the proof passed."""
import os
import re
import shutil
import subprocess
import sys

SIZES = [("P", 4), ("FRAME_LEN", 256), ("TRAIN_LEN", 16), ("PILOT_GAP", 8)]


def split(text, function):
    """The function's text and the file with the function cut out"""
    match = re.search(r"^\s*function\b[^;]*\b%s\s*;.*?^\s*endfunction\b" % re.escape(function),
                      text, re.M | re.S)
    if not match:
        raise ValueError("function %s not found" % function)
    return match.group(0), text[:match.start()] + text[match.end():]


def wrapper(name, function_text, includes, function):
    """A module whose output is the function of its inputs"""
    inputs = re.findall(r"^\s*input\s+(?:signed\s+)?(\[[^\]]+\])?\s*(\w+)\s*;", function_text,
                        re.M)
    header = re.search(r"function\s+automatic\s+(signed\s+)?(\[[^\]]+\])?", function_text)
    signed, width = header.group(1) or "", header.group(2) or ""
    ports = ["arg_%s" % port for _, port in inputs] + ["result"]
    lines = ["module %s (" % name, ",\n".join("    %s" % port for port in ports), ");"]
    lines += ["  parameter integer %s = %d;" % (param, value) for param, value in SIZES]
    lines += includes
    lines += ["  input wire %s arg_%s;" % (bits or "", port) for bits, port in inputs]
    lines += ["  output wire %s%s result;" % (signed, width), function_text]
    lines += ["  assign result = %s(%s);" % (function, ", ".join(ports[:-1])), "endmodule", ""]
    return "\n".join(lines)


def main():
    path, function, gold, gate, work = sys.argv[1:6]
    with open(os.path.join(gold, path)) as handle:
        gold_text = handle.read()
    with open(os.path.join(gate, path)) as handle:
        gate_text = handle.read()
    gold_function, gold_rest = split(gold_text, function)
    gate_function, gate_rest = split(gate_text, function)
    if gold_rest != gate_rest:
        print("function_eqy.py: %s differs outside %s" % (path, function))
        return 1
    if gold_function == gate_function:
        print("function_eqy.py: %s is not mutated" % function)
        return 1

    # The include files and the module-level local parameters size the function
    includes = re.findall(r"^\s*`include\s+\"[^\"]+\"\s*$", gold_text, re.M)
    includes += re.findall(r"^  localparam\b.*?;", gold_rest, re.M | re.S)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for name, text in (("gold", gold_function), ("gate", gate_function)):
        with open(os.path.join(work, name + ".v"), "w") as handle:
            handle.write(wrapper("function_top", text, includes, function))
    include_dir = os.path.join(os.path.abspath(gold), "rtl", "include")
    with open(os.path.join(work, "function.eqy"), "w") as handle:
        for name in ("gold", "gate"):
            handle.write("[%s]\nread_verilog -I%s %s.v\nprep -top function_top\n\n"
                         % (name, include_dir, name))
        handle.write("[strategy sat]\nuse sat\ndepth 1\n")
    proved = subprocess.run(["eqy", "-f", "function.eqy"], cwd=work, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(work, "eqy.log"), "w") as handle:
        handle.write(proved.stdout)
    passed = proved.returncode == 0 and "DONE (PASS" in proved.stdout
    print("function_eqy.py: %s of %s %s" % (function, path, "PASS" if passed else "FAIL"))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
