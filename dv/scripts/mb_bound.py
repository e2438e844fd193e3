#!/usr/bin/python3
"""Proof that a macroblock of weight 2R + B <= MB_LIMIT_SAFE never passes MB_LIMIT_BITS, and
with at most MB_RUN_SAFE outstanding bits in front of it never passes MB_FINAL_LIMIT."""
import decimal
import os
import re
import sys
from fractions import Fraction

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
MODEL = os.path.join(ROOT, "dv", "model")

MB_LIMIT_BITS = 3200
MB_LIMIT_SAFE = 1600
MB_FINAL_LIMIT = 16000
MB_RUN_SAFE = 12800
RANGE_LOW, RANGE_HIGH = 256, 510
LAST_STATE = 62
FLUSH_BITS = 3
GRID = 1 << 24

decimal.getcontext().prec = 60
MARGIN = decimal.Decimal(10) ** -40
LN2 = decimal.Decimal(2).ln()


class ProofFailure(Exception):
    pass


def c_table(source, name):
    text = open(os.path.join(MODEL, source)).read()
    match = re.search(r"\b" + name + r"\b[^=]*=\s*\{(.*?)\};", text, re.S)
    if not match:
        raise ProofFailure(f"table {name} not found in dv/model/{source}")
    body = re.sub(r"/\*.*?\*/", "", match.group(1), flags=re.S)
    return [int(v) for v in re.findall(r"-?\d+", body)]


def log2_up(numerator, denominator):
    """log2(numerator / denominator) rounded up to the grid, never below the true value."""
    value = (decimal.Decimal(numerator) / decimal.Decimal(denominator)).ln() / LN2 + MARGIN
    scaled = value * GRID
    whole = int(scaled.to_integral_value(rounding=decimal.ROUND_CEILING))
    return Fraction(whole, GRID)


def bucket(quarter):
    first = max(RANGE_LOW, 256 + 64 * quarter)
    last = min(RANGE_HIGH, 256 + 64 * quarter + 63)
    return first, last


def transition_costs(range_lps, next_lps):
    """Worst cost of each MPS and LPS transition of pStateIdx 0 to 62 over every codIRange."""
    edges = []
    for state in range(LAST_STATE + 1):
        mps_cost = lps_cost = None
        for quarter in range(4):
            lps = range_lps[4 * state + quarter]
            first, last = bucket(quarter)

            # the MPS sub-range is smallest against the range at the bottom of the bucket
            mps = log2_up(first, first - lps)
            lps_worst = log2_up(last, lps)
            mps_cost = mps if mps_cost is None else max(mps_cost, mps)
            lps_cost = lps_worst if lps_cost is None else max(lps_cost, lps_worst)
        edges.append((state, min(state + 1, LAST_STATE), mps_cost))
        edges.append((state, next_lps[state], lps_cost))
    return edges


def context_span(edges, credit):
    """Largest excess over credit bits per bin of any run of bins of one context, from any state.
    Longest paths by Bellman-Ford, and a further relaxation means a cycle that gains bits."""
    states = LAST_STATE + 1
    excess = [Fraction(0)] * states
    for _ in range(states + 1):
        changed = False
        for source, target, cost in edges:
            gain = cost - credit + excess[target]
            if gain > excess[source]:
                excess[source] = gain
                changed = True
        if not changed:
            return max(excess), excess
    raise ProofFailure("a cycle of the state machine gains bits against the credit")


def macroblock_contexts():
    """Largest number of distinct regular contexts one macroblock of the encoder can use."""
    significance8 = set(c_table("syntax.c", "significance8"))
    last8 = set(c_table("syntax.c", "last8"))

    def residual(category, coefficients, with_flag, flags):
        sig = {"cbf": 85, "sig": 105, "last": 166, "level": 227}
        cbf_offset = [0, 4, 8, 12, 16]
        offset = [0, 15, 29, 44, 47]
        level_offset = [0, 10, 20, 30, 39]
        parts = []
        if with_flag:
            parts.append((f"coded_block_flag cat {category}",
                          range(sig["cbf"] + cbf_offset[category],
                                sig["cbf"] + cbf_offset[category] + 4), flags))
        parts.append((f"significant_coeff_flag cat {category}",
                      range(sig["sig"] + offset[category],
                            sig["sig"] + offset[category] + coefficients - 1), None))
        parts.append((f"last_significant_coeff_flag cat {category}",
                      range(sig["last"] + offset[category],
                            sig["last"] + offset[category] + coefficients - 1), None))
        levels = 9 if category == 3 else 10
        parts.append((f"coeff_abs_level_minus1 cat {category}",
                      range(sig["level"] + level_offset[category],
                            sig["level"] + level_offset[category] + levels), None))
        return parts

    chroma = (residual(3, 4, True, 2) + residual(4, 15, True, None) +
              [("intra_chroma_pred_mode bin 0", range(64, 67), 1),
               ("intra_chroma_pred_mode bins 1, 2", [67], None),
               ("mb_qp_delta bin 0", range(60, 62), 1), ("mb_qp_delta bins 1, 2+", [62, 63], None)])
    layouts = {
        "Intra 16x16": [("mb_type bin 0", range(3, 6), 1), ("mb_type bins 2 to 6", range(6, 11),
                                                             None)] +
        residual(0, 16, True, 1) + residual(1, 15, True, None) + chroma,
        "Intra 8x8": [("mb_type bin 0", range(3, 6), 1),
                      ("transform_size_8x8_flag", range(399, 402), 1),
                      ("prev_intra8x8_pred_mode_flag", [68], None),
                      ("rem_intra8x8_pred_mode", [69], None),
                      ("coded_block_pattern luma", range(73, 77), 4),
                      ("coded_block_pattern chroma bin 0", range(77, 81), 1),
                      ("coded_block_pattern chroma bin 1", range(81, 85), 1),
                      ("significant_coeff_flag cat 5", [402 + v for v in significance8], None),
                      ("last_significant_coeff_flag cat 5", [417 + v for v in last8], None),
                      ("coeff_abs_level_minus1 cat 5", range(426, 436), None)] + chroma,
    }
    counts = {}
    for name, parts in layouts.items():
        seen = set()
        total = 0
        for element, contexts, distinct in parts:
            contexts = set(contexts)
            if contexts & seen:
                raise ProofFailure(f"{name}: {element} shares contexts with another element")
            seen |= contexts
            total += len(contexts) if distinct is None else min(distinct, len(contexts))
        counts[name] = total
    return counts


def main():
    range_lps = c_table("cabac.c", "range_lps")
    next_lps = c_table("cabac.c", "next_lps")
    if len(range_lps) != 64 * 4 or len(next_lps) != 64:
        raise ProofFailure("rangeTabLPS or transIdxLPS has the wrong size")

    credit = Fraction(2)
    edges = transition_costs(range_lps, next_lps)
    span, excess = context_span(edges, credit)
    worst_state = excess.index(span)

    # the range after the macroblock against the range before it
    range_term = log2_up(RANGE_HIGH, RANGE_LOW)

    # end_of_slice_flag 1: sub-range 2, then the flush puts three more bits
    terminate_one = log2_up(RANGE_HIGH, 2) + FLUSH_BITS - credit
    terminate_zero = log2_up(RANGE_LOW, RANGE_LOW - 2) - credit
    if terminate_zero > 0:
        raise ProofFailure("a terminate bin of value 0 costs more than its credit")
    constant = range_term + terminate_one

    counts = macroblock_contexts()
    contexts = max(counts.values())
    slack = span * contexts + constant
    bound = MB_LIMIT_SAFE + int(slack)

    print(f"cost grid 2^-{GRID.bit_length() - 1}, every cost rounded up")
    print(f"per-context span over {credit} bits per bin: {float(span):.6f} bits "
          f"(largest from pStateIdx {worst_state})")
    print(f"range term {float(range_term):.6f}, end_of_slice_flag 1 with flush "
          f"{float(terminate_one):.6f} above its credit, constant {float(constant):.6f}")
    for name, count in counts.items():
        print(f"contexts of one {name} macroblock: {count}")
    print(f"N <= 2R + B + {float(span):.4f} x {contexts} + {float(constant):.4f} "
          f"= 2R + B + {float(slack):.3f}")
    print(f"W <= {MB_LIMIT_SAFE} gives N <= {bound}, limit {MB_LIMIT_BITS}")

    # every final bit of the macroblock was outstanding in front of it or is one of its own N
    final_bound = MB_RUN_SAFE + bound
    print(f"a run of at most {MB_RUN_SAFE} in front gives F <= {final_bound}, "
          f"limit {MB_FINAL_LIMIT}")
    if bound > MB_LIMIT_BITS or final_bound > MB_FINAL_LIMIT:
        print("BOUND FAILED")
        return 1
    print("BOUND HOLDS")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ProofFailure, OSError, ValueError) as failure:
        print(f"BOUND FAILED: {failure}")
        sys.exit(1)
