#!/usr/bin/env python3
"""Check that the software register header and the testbench package match the RTL register map."""

import os
import re
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
RTL_MAP = "rtl/include/gb_regmap.vh"
RTL_PARAMS = "rtl/include/gb_params.vh"
SW_HEADER = "sw/gb_ttc_regs.h"
TB_PACKAGE = "dv/tb/gb_regs_pkg.sv"

# Names are compared after these prefixes are taken off, so that REG_CH_SF in
# the RTL and GB_TTC_CH_SF in the header are one name.
RTL_PREFIX = "REG_"
SW_PREFIX = "GB_TTC_"

# Names that differ by more than the prefix: RTL or package name, header name.
RENAMED = {
    # the header's RING_BASE(r) and its kin give whole addresses, so the
    # offsets within a ring take an _OFS suffix there
    "REG_RING_BASE": "GB_TTC_RING_BASE_OFS",
    "REG_RING_SIZE": "GB_TTC_RING_SIZE_OFS",
    "REG_RING_WPTR": "GB_TTC_RING_WPTR_OFS",
    "REG_RING_RPTR": "GB_TTC_RING_RPTR_OFS",
    # the build words are values of BUILD, named as such in the package
    "REG_BUILD_LARGE": "GB_TTC_BUILD_LARGE",
    "REG_BUILD_SMALL": "GB_TTC_BUILD_SMALL",
}

# Header macros with arguments, which compute addresses and bits from the
# constants that are checked. Each one is listed so that a new one is seen.
HEADER_MACROS = {
    "GB_TTC_DMA_STATUS_HALT": "bit of ring r in DMA_STATUS.HALT",
    "GB_TTC_RING_BASE": "address of RING_BASE of ring r",
    "GB_TTC_RING_SIZE": "address of RING_SIZE of ring r",
    "GB_TTC_RING_WPTR": "address of RING_WPTR of ring r",
    "GB_TTC_RING_RPTR": "address of RING_RPTR of ring r",
    "GB_TTC_RING_DROP": "address of RING_DROP of ring r",
    "GB_TTC_IRQ_CH": "interrupt bit of a channel source",
    "GB_TTC_CH": "address of a channel register",
    "GB_TTC_PAR_RING_BASE": "parity word number of RING_BASE of ring r",
    "GB_TTC_PAR_RING_SIZE": "parity word number of RING_SIZE of ring r",
    "GB_TTC_PAR_RING_RPTR": "parity word number of RING_RPTR of ring r",
    "GB_TTC_PAR_CH_SHADOW": "parity word number of a shadow copy",
    "GB_TTC_PAR_CH_ACTIVE": "parity word number of an active copy",
    "GB_TTC_PAR_CH_DIRECT": "parity word number of a word written at once",
    "GB_TTC_PAR_CH_WEAK_SHADOW": "parity word number of a weak-search shadow copy",
    "GB_TTC_PAR_CH_WEAK_ACTIVE": "parity word number of a weak-search active copy",
    "GB_TTC_DMA_STATUS_RANGE": "bit of ring r in DMA_STATUS.RANGE",
    "GB_TTC_DMA_STATUS_PARITY": "bit of ring r in DMA_STATUS.PARITY",
}

# The sequencer states of CH_STATUS.STATE, the state width and the ring count
# are shared parameters of the RTL, so they are read from there.
RTL_PARAMS_RENAMED = {
    "GB_SEQ_IDLE": "SEQ_IDLE",
    "GB_SEQ_FREQ_ACQ": "SEQ_FREQ_ACQ",
    "GB_SEQ_CODE_SEARCH": "SEQ_CODE_SEARCH",
    "GB_SEQ_WEAK_SEARCH": "SEQ_WEAK_SEARCH",
    "GB_SEQ_PULL_IN": "SEQ_PULL_IN",
    "GB_SEQ_TRACK": "SEQ_TRACK",
    "GB_SEQ_HOLDOFF": "SEQ_HOLDOFF",
    "GB_SEQ_W": "CH_STATUS_STATE_W",
    "GB_RING_MAX": "RING_COUNT",
}

# Names that one file has on purpose and the other has not, with the reason:
# the file that has the name, then the file compared with it.
PARITY_NUMBERS = "parity word numbers are local to the register block RTL"
REGS_LOCAL = "kept inside the register block RTL, which sizes the stored bits itself"
ONLY_IN = {
    (SW_HEADER, RTL_MAP): {
        "GB_TTC_PAR_IF_FCW": PARITY_NUMBERS,
        "GB_TTC_PAR_CODE_FCW": PARITY_NUMBERS,
        "GB_TTC_PAR_IRQ_ENABLE": PARITY_NUMBERS,
        "GB_TTC_PAR_DMA_CTRL": PARITY_NUMBERS,
        "GB_TTC_PAR_MEAS_CTRL": PARITY_NUMBERS,
        "GB_TTC_PAR_MEAS_PERIOD": PARITY_NUMBERS,
        "GB_TTC_PAR_CH_CTRL": PARITY_NUMBERS,
        "GB_TTC_PAR_TX_CTRL": PARITY_NUMBERS,
        "GB_TTC_PAR_TX_SF": PARITY_NUMBERS,
        "GB_TTC_PAR_TX_FRAME": PARITY_NUMBERS,
        "GB_TTC_PAR_TX_SF_ACTIVE": PARITY_NUMBERS,
        "GB_TTC_PAR_TX_FRAME_ACTIVE": PARITY_NUMBERS,
        "GB_TTC_PAR_TX_CODE_TAPS": PARITY_NUMBERS,
        "GB_TTC_PAR_TX_CODE_INIT": PARITY_NUMBERS,
        "GB_TTC_PAR_TX_AMP": PARITY_NUMBERS,
        "GB_TTC_PAR_TX_COH_CTRL": PARITY_NUMBERS,
        "GB_TTC_PAR_TX_COH_RATIO": PARITY_NUMBERS,
        "GB_TTC_PAR_TX_COH_CWORD": PARITY_NUMBERS,
        "GB_TTC_PAR_TX_COH_CNUM": PARITY_NUMBERS,
        "GB_TTC_PAR_TX_COH_CTRL_ACTIVE": PARITY_NUMBERS,
        "GB_TTC_PAR_TX_COH_RATIO_ACTIVE": PARITY_NUMBERS,
        "GB_TTC_PAR_TX_COH_CWORD_ACTIVE": PARITY_NUMBERS,
        "GB_TTC_PAR_TX_COH_CNUM_ACTIVE": PARITY_NUMBERS,
        "GB_TTC_BUILD_NCH_LSB": "BUILD is formed inside the register block RTL",
        "GB_TTC_BUILD_NCH_MASK": "BUILD is formed inside the register block RTL",
        "GB_TTC_BUILD_WEAK_EN": "BUILD is formed inside the register block RTL",
        "GB_TTC_BUILD_REV_LSB": "BUILD is formed inside the register block RTL",
        "GB_TTC_BUILD_REV_MASK": "BUILD is formed inside the register block RTL",
        "GB_TTC_BUILD_REVISION": "BUILD is formed inside the register block RTL",
        "GB_TTC_BUILD_LARGE": "BUILD is formed inside the register block RTL",
        "GB_TTC_BUILD_SMALL": "BUILD is formed inside the register block RTL",
        "GB_TTC_CH_CTRL_MASK": REGS_LOCAL,
        "GB_TTC_CH_CTRL_RST": REGS_LOCAL,
        "GB_TTC_DMA_CTRL_MASK": REGS_LOCAL,
        "GB_TTC_IRQ_ENABLE_MASK": REGS_LOCAL,
        "GB_TTC_MEAS_RECORD_BYTES": "size of a record in memory, set by the DMA and not a register",
    },
    (SW_HEADER, TB_PACKAGE): {
        "GB_TTC_SEQ_IDLE": "the testbench environment names the states itself",
        "GB_TTC_SEQ_FREQ_ACQ": "as above",
        "GB_TTC_SEQ_CODE_SEARCH": "as above",
        "GB_TTC_SEQ_WEAK_SEARCH": "as above",
        "GB_TTC_SEQ_PULL_IN": "as above",
        "GB_TTC_SEQ_TRACK": "as above",
        "GB_TTC_SEQ_HOLDOFF": "as above",
    },
    (RTL_MAP, SW_HEADER): {},
    (TB_PACKAGE, SW_HEADER): {
        "PAR_RING_WORDS": "the header gives the stride inside PAR_RING_BASE(r)",
    },
}


class ParseError(Exception):
    pass


def verilog_value(text):
    """Value of a Verilog literal: 12'h040, 32'h4742_5454, 32'd12 or 7."""
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d+)?'([hdbo])([0-9a-fA-F]+)", text)
    if match:
        base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(2)]
        value = int(match.group(3), base)
        if match.group(1) and value >= 1 << int(match.group(1)):
            raise ParseError("value wider than its size")
        return value
    if re.fullmatch(r"\d+", text):
        return int(text)
    raise ParseError("not a literal")


def c_value(name, text):
    """Value of a header constant: 0x040u, 24, or a single bit (1u << 4).

    A single bit is returned as its bit number, which is how the RTL names a
    one-bit field, unless the name calls it a mask.
    """
    text = text.strip()
    match = re.fullmatch(r"\(1u << (\d+)\)", text)
    if match:
        return 1 << int(match.group(1)) if name.endswith("_MASK") else int(match.group(1))
    match = re.fullmatch(r"(0x[0-9a-fA-F]+|\d+)u?", text)
    if match:
        return int(match.group(1), 0)
    raise ParseError("not a constant")


def read_verilog(path, package, only=None):
    """Constants of a header of localparams; with only, just those names."""
    names = {}
    with open(os.path.join(ROOT, path)) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("//"):
                continue
            if only is not None:
                match = re.match(r"localparam\s+(\w+)", text)
                if not match or match.group(1) not in only:
                    continue
            if package and text in ("package gb_regs_pkg;", "endpackage"):
                continue
            match = re.fullmatch(r"localparam\s+([A-Z][A-Z0-9_]*)\s*=\s*([^;]+);(\s*//.*)?", text)
            if not match:
                raise ParseError("%s:%d: cannot parse: %s" % (path, number, text))
            try:
                value = verilog_value(match.group(2))
            except ParseError as error:
                raise ParseError("%s:%d: %s: %s" % (path, number, error, text))
            if match.group(1) in names:
                raise ParseError("%s:%d: %s defined twice" % (path, number, match.group(1)))
            names[match.group(1)] = value
    return names


def read_header(path):
    """Constants of the header, and its macros with their arguments and bodies."""
    names = {}
    macros = {}
    in_comment = False
    guard = "GB_TTC_REGS_H"
    plain = ("#ifdef __cplusplus", 'extern "C" {', "}", "#endif", "#ifndef " + guard, "#define " + guard)
    with open(os.path.join(ROOT, path)) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if in_comment:
                in_comment = "*/" not in text
                continue
            if not text or text in plain:
                continue
            if text.startswith("/*"):
                in_comment = "*/" not in text
                continue
            match = re.fullmatch(r"#define\s+([A-Z][A-Z0-9_]*)\(([a-z, ]+)\)\s+(.+)", text)
            if match:
                if match.group(1) not in HEADER_MACROS:
                    raise ParseError("%s:%d: macro %s is not in the list of derived macros" %
                                     (path, number, match.group(1)))
                macros[match.group(1)] = ([arg.strip() for arg in match.group(2).split(",")],
                                          match.group(3))
                continue
            match = re.fullmatch(r"#define\s+([A-Z][A-Z0-9_]*)\s+(.+)", text)
            if not match:
                raise ParseError("%s:%d: cannot parse: %s" % (path, number, text))
            try:
                value = c_value(match.group(1), match.group(2))
            except ParseError as error:
                raise ParseError("%s:%d: %s: %s" % (path, number, error, text))
            if match.group(1) in names:
                raise ParseError("%s:%d: %s defined twice" % (path, number, match.group(1)))
            names[match.group(1)] = value
    return names, macros


def macro_at_zero(name, header, macros):
    """Value of a one-argument header macro at 0, such as a base word number.

    The body may hold only numbers, operators and names of other constants.
    """
    args, body = macros[name]
    if len(args) != 1:
        return None
    text = re.sub(r"\b%s\b" % args[0], "0", body)
    text = re.sub(r"\b(0x[0-9a-fA-F]+|\d+)u\b", r"\1", text)

    def constant(match):
        if match.group(0) not in header:
            raise ParseError("%s: %s in the body of %s is not a constant" % (SW_HEADER, match.group(0), name))
        return str(header[match.group(0)])

    text = re.sub(r"\bGB_TTC_[A-Z0-9_]+\b", constant, text)
    if not re.fullmatch(r"[0-9xa-fA-F+*()<> -]+", text):
        raise ParseError("%s: cannot evaluate the body of %s" % (SW_HEADER, name))
    return eval(text)


def header_name(name):
    """Header name of an RTL or package name, by rule."""
    if name in RENAMED:
        return RENAMED[name]
    if name.startswith(RTL_PREFIX):
        name = name[len(RTL_PREFIX):]
    return SW_PREFIX + name


def field_mask(names, base):
    """Mask of a field from its _W and its _LSB (0 where the field has none)."""
    width = names.get(base + "_W")
    if width is None:
        return None
    return ((1 << width) - 1) << names.get(base + "_LSB", 0)


def compare(path, names, header, macros, errors):
    """Every name of a Verilog file in the header, with the same value, and back.

    A field given by _LSB and _W on one side may be a _MASK on the other. The
    header gives a field by its position, so a _W needs no partner there.
    """
    mapped = {header_name(name): name for name in names}
    allowed = ONLY_IN.get((path, SW_HEADER), {})
    for name, value in names.items():
        target = header_name(name)
        if target in header:
            if header[target] != value:
                errors.append("%s: %s = 0x%X, %s: %s = 0x%X" % (path, name, value, SW_HEADER, target,
                                                                 header[target]))
        elif target in macros:
            at_zero = macro_at_zero(target, header, macros)
            if at_zero != value:
                errors.append("%s: %s = 0x%X, %s: %s(0) = %s" % (path, name, value, SW_HEADER, target, at_zero))
        elif name.endswith("_W"):
            continue
        elif name.endswith("_MASK") and field_mask(header, target[:-5]) is not None:
            if field_mask(header, target[:-5]) != value:
                errors.append("%s: %s = 0x%X differs from the field in %s" % (path, name, value, SW_HEADER))
        elif name not in allowed:
            errors.append("%s: %s has no %s in %s" % (path, name, target, SW_HEADER))
    allowed = ONLY_IN.get((SW_HEADER, path), {})
    for target, value in header.items():
        if target in mapped or target in allowed:
            continue
        source = mapped.get(target[:-5] + "_W") if target.endswith("_MASK") else None
        if source is None:
            errors.append("%s: %s has no counterpart in %s" % (SW_HEADER, target, path))
        elif field_mask(names, source[:-2]) != value:
            errors.append("%s: %s = 0x%X, the field in %s gives 0x%X" % (SW_HEADER, target, value, path,
                                                                       field_mask(names, source[:-2])))


def stale_exceptions(rtl, package, header, errors):
    """An exception must name a constant of its file that the other file lacks."""
    files = {RTL_MAP: rtl, TB_PACKAGE: package, SW_HEADER: header}
    for (have, other), names in ONLY_IN.items():
        for name in names:
            if name not in files[have]:
                errors.append("exception %s: %s is not in %s" % (have, name, have))
            elif have == SW_HEADER and name in {header_name(n) for n in files[other]}:
                errors.append("exception %s: %s is in %s after all" % (have, name, other))
            elif have != SW_HEADER and header_name(name) in header:
                errors.append("exception %s: %s is in %s after all" % (have, name, SW_HEADER))


def main():
    errors = []
    try:
        rtl = read_verilog(RTL_MAP, package=False)
        shared = read_verilog(RTL_PARAMS, package=False, only=RTL_PARAMS_RENAMED)
        package = read_verilog(TB_PACKAGE, package=True)
        header, macros = read_header(SW_HEADER)
        if set(shared) != set(RTL_PARAMS_RENAMED):
            raise ParseError("%s lacks %s" % (RTL_PARAMS, ", ".join(sorted(set(RTL_PARAMS_RENAMED) - set(shared)))))
        for name, value in shared.items():
            rtl[RTL_PARAMS_RENAMED[name]] = value
        stale_exceptions(rtl, package, header, errors)
        compare(RTL_MAP, rtl, header, macros, errors)
        compare(TB_PACKAGE, package, header, macros, errors)
        for name in sorted(set(rtl) & set(package)):
            if rtl[name] != package[name]:
                errors.append("%s: %s = 0x%X, %s: 0x%X" % (RTL_MAP, name, rtl[name], TB_PACKAGE, package[name]))
    except (OSError, ParseError) as error:
        print("FAIL: %s" % error)
        return 1
    for error in errors:
        print(error)
    print("%d names in %s, %d in %s, %d in %s; %d mismatches" %
          (len(rtl), RTL_MAP, len(header), SW_HEADER, len(package), TB_PACKAGE, len(errors)))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
