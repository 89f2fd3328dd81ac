# Builds of iol_top and the modes each one offers

import os
import re

from iol_model.config import DEFAULT_CFG, Cfg

DEFAULT = "default"
WRAPPER = "iol_top_build"

# A build other than the default is named after its parameters, for
# example l3-q10-t64-w5 for 3 lanes, 1024-QAM, 64 table points and 5-bit
# LLRs. The Makefile lists the same names for lint.
NAME = re.compile(r"l(\d+)-q(\d+)-t(\d+)-w(\d+)")

LANES = (1, 4)
MAX_QAM_LOG2 = (6, 12)
TABLE_DEPTH = (16, 256)
LLR_WIDTH = (4, 8)


def check(cfg):
    """Refuse a build outside the ranges of the interface."""
    problems = []
    if not LANES[0] <= cfg.lanes <= LANES[1]:
        problems.append(f"{cfg.lanes} lanes")
    if not MAX_QAM_LOG2[0] <= cfg.max_qam_log2 <= MAX_QAM_LOG2[1] or cfg.max_qam_log2 % 2:
        problems.append(f"MaxQamLog2 {cfg.max_qam_log2}")
    depth = cfg.table_depth
    if not TABLE_DEPTH[0] <= depth <= TABLE_DEPTH[1] or depth & (depth - 1):
        problems.append(f"TableDepth {depth}")
    if not LLR_WIDTH[0] <= cfg.llr_width <= LLR_WIDTH[1]:
        problems.append(f"LlrWidth {cfg.llr_width}")
    if problems:
        raise ValueError("build outside the specified ranges: " + ", ".join(problems))
    return cfg


def cfg_of(name):
    if name == DEFAULT:
        return DEFAULT_CFG
    match = NAME.fullmatch(name)
    if not match:
        raise ValueError(f"build name {name!r} is neither {DEFAULT!r} nor of the form l1-q6-t16-w4")
    lanes, max_qam_log2, table_depth, llr_width = (int(value) for value in match.groups())
    return check(Cfg(lanes, max_qam_log2, table_depth, llr_width))


def name_of(cfg):
    if cfg == DEFAULT_CFG:
        return DEFAULT
    return f"l{cfg.lanes}-q{cfg.max_qam_log2}-t{cfg.table_depth}-w{cfg.llr_width}"


def parameters(name):
    """Parameters of the wrapper, none for the default build of iol_top itself."""
    if name == DEFAULT:
        return {}
    cfg = cfg_of(name)
    return {
        "Lanes": cfg.lanes,
        "MaxQamLog2": cfg.max_qam_log2,
        "TableDepth": cfg.table_depth,
        "LlrWidth": cfg.llr_width,
    }


def toplevel(name):
    return "iol_top" if name == DEFAULT else WRAPPER


def current_name():
    return os.environ.get("IOL_BUILD", DEFAULT)


def current():
    """The build that the running simulation was made from."""
    return cfg_of(current_name())


# Modes of a build


def square_orders(cfg):
    return tuple(range(2, cfg.max_qam_log2 + 1, 2))


def table_orders(cfg):
    return tuple(range(1, cfg.table_log2 + 1))


def square_order(cfg, order):
    """order, or the largest square order of the build when order is above it."""
    return min(order, cfg.max_qam_log2)


def llr_limit(cfg):
    return (1 << (cfg.llr_width - 1)) - 1
