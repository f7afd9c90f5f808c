#!/usr/bin/env python3
"""RTL line and branch coverage from an lcov file, and cover points from the coverage data."""

import argparse
import glob
import os
import sys
from collections import defaultdict

TARGET = 90.0

# Corner cases of the requirements, as covergroup bins, each to be hit at least once
ENGINE_BINS = {
    "cg_tmq_book_shape.cp_shape.bid_only": "one-sided book (bid only)",
    "cg_tmq_book_shape.cp_shape.ask_only": "one-sided book (ask only)",
    "cg_tmq_book_shape.cp_shape.locked": "locked book",
    "cg_tmq_band_rounding.cp_rounding.into_next_band": "rounded price crosses a band edge",
    "cg_tmq_band_rounding.cp_rounding.onto_edge": "rounded price lands on a band edge",
    "cg_tmq_commit_update.cp_offset.same_cycle": "commit in the cycle of an update",
    "cg_tmq_fill_flip.cx_flip_replace.flips_sign_x_replace_in_flight":
        "fill flips the position with a replace in flight",
    "cg_tmq_kill_port.cp_port.stalled": "request stream backpressured during a kill",
}

# Cases of the builder's test plan
BOOK_BINS = {
    "cg_tmq_builder_replace_move.cp_best.moved": "replace that moves the best price",
    "cg_tmq_builder_replace_reference.cp_reference.unknown": "replace whose old reference is unknown",
    "cg_tmq_builder_table.cp_room.full": "add with the order table full",
    "cg_tmq_builder_unranked.cp_push.unranked_add": "increase pushed into the unranked quantity",
    "cg_tmq_builder_unranked.cp_push.evicted": "worst ranked level pushed into the unranked quantity",
    "cg_tmq_builder_degraded.cp_change.recovered_by_rank": "degraded side recovered by ranked levels",
    "cg_tmq_builder_degraded.cp_change.recovered_by_drain": "degraded side recovered by a drain",
    "cg_tmq_builder_clear_all.cp_feed.message_waiting": "clear-all with messages waiting",
    "cg_tmq_builder_command_credit.cp_fifo.fifo_full": "record FIFO full with a command waiting",
}

# Cases of the gate's test plan, every bin of its cover module
RISK_CASES = [
    ("cg_tmq_risk_decision.cp_reject", "reject", [
        "malformed", "in_flight", "live", "kill", "disabled", "quantity", "price", "notional",
        "self_cross", "long_limit", "short_limit", "credit", "rate"]),
    ("cg_tmq_risk_decision.cp_pass", "pass", ["new_request", "replace_request", "cancel_request"]),
    ("cg_tmq_risk_ack_flight.cp_status_flight", "ack against flight", [
        f"{status}_{flight}"
        for status in ("accepted", "reject_unknown", "reject_other", "reserved")
        for flight in ("none", "new", "replace", "cancel")]),
    ("cg_tmq_risk_fill_order.cp_order", "fill order", ["before_new_ack", "old_order_in_replace"]),
    ("cg_tmq_risk_fill_overflow.cp_overflow", "fill overflow", ["beyond_open", "position_saturated"]),
    ("cg_tmq_risk_interlock.cp_hold", "interlock", ["held"]),
    ("cg_tmq_risk_forwarding.cp_source", "forwarding", [
        "issued_two_before", "issued_three_before", "issued_four_before"]),
    ("cg_tmq_risk_same_cycle.cp_pair", "same-cycle handshakes", [
        "request_with_report", "command_with_request", "conversion_with_input"]),
    ("cg_tmq_risk_release_delay.cp_credit", "release delay", ["release_pending"]),
    ("cg_tmq_risk_kill_port.cp_head", "kill on a stalled port", [
        "offered_stalled", "cancel_under_kill", "conversion_busy"]),
    ("cg_tmq_risk_fifo_full.cp_fifo", "full FIFOs", ["request_credit_out", "ack_full"]),
    ("cg_tmq_risk_command.cp_command", "commands", ["refused", "entry_busy"]),
    ("cg_tmq_risk_bucket.cp_bucket", "bucket", ["clamped", "command"]),
    ("cg_tmq_risk_reset.cp_reset", "reset", ["mid_traffic", "first_cycle_access"]),
]
RISK_BINS = {
    f"{point}.{name}": f"{case}: {name.replace('_', ' ')}"
    for point, case, names in RISK_CASES
    for name in names
}

# Cases of the order-entry test plan, every bin of its cover module
OE_CASES = [
    ("cg_tmq_oe_verdict_timing.cp_timing", "verdict timing", [
        f"{timing}_{verdict}"
        for timing in ("early", "before_last_beat", "late")
        for verdict in ("pass", "reject")]),
    ("cg_tmq_oe_verdict_meet.cp_meet", "meeting a request", [
        "with_request", "slot_mismatch"]),
    ("cg_tmq_oe_speculation.cp_outcome", "speculative frame", [
        "committed", "reject_abort", "late_abort"]),
    ("cg_tmq_oe_orders_off.cp_orders_off", "orders-off", [
        "data_frame_on_wire", "messages_queued", "verdicts_waiting"]),
    ("cg_tmq_oe_loss.cp_loss", "session loss", [
        "messages_queued", "verdicts_waiting", "lost_reject"]),
    ("cg_tmq_oe_ack.cp_ack", "ack", [
        "accepted", "unknown_order", "exchange_reject", "malformed", "in_flight", "live",
        "disabled", "session_down", "session_lost"]),
    ("cg_tmq_oe_fill.cp_sign", "fill", ["positive", "negative"]),
    ("cg_tmq_oe_drop.cp_reason", "receive drop", [
        "not_ipv4", "ip_header", "not_tcp", "address", "ip_checksum", "tcp_checksum",
        "no_session", "mac_error", "length"]),
    ("cg_tmq_oe_tcp_event.cp_event", "TCP event", [
        "duplicate_ack", "timeout_retransmit", "fast_retransmit", "syn_retry", "probe",
        "window_update", "peer_window_opened", "rst_sent", "ack_during_frame"]),
    ("cg_tmq_oe_tcp_state.cp_state", "TCP state", [
        "closed", "syn_sent", "established", "fin_wait_1", "fin_wait_2", "closing", "time_wait",
        "close_wait", "last_ack"]),
    ("cg_tmq_oe_backpressure.cp_port", "back-pressure", [
        "ack_stalled", "fill_stalled", "mac_tx_stalled", "mac_tx_last_stalled"]),
    ("cg_tmq_oe_receive.cp_frames", "receive", ["back_to_back"]),
]
OE_BINS = {
    f"{point}.{name}": f"{case}: {name.replace('_', ' ')}"
    for point, case, names in OE_CASES
    for name in names
}

# Each block is judged on its own RTL files, named by their prefix, and bins. The engine has
# every file that no other block's prefix names.
BLOCKS = {
    "engine": {"prefix": None, "bins": ENGINE_BINS},
    "book": {"prefix": "tmq_book_", "bins": BOOK_BINS},
    "risk": {"prefix": "tmq_risk_", "bins": RISK_BINS},
    "oe": {"prefix": "tmq_oe_", "bins": OE_BINS},
}
PREFIXES = [block["prefix"] for block in BLOCKS.values() if block["prefix"]]

COVERGROUP_PAGE = "v_covergroup/"


def in_block(source, block):
    """Whether an RTL file belongs to a block."""
    name = os.path.basename(source)
    prefix = BLOCKS[block]["prefix"]
    if prefix:
        return name.startswith(prefix)
    return not any(name.startswith(other) for other in PREFIXES)


def read_lcov(path, block_name):
    """Collect hit counts of the block's RTL files alone."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    with open(path, encoding="utf-8") as handle:
        for record in handle:
            record = record.strip()
            if record.startswith("SF:"):
                source = record[3:]
                source = source if source.startswith("rtl/") and in_block(source, block_name) else None
            elif source and record.startswith("DA:"):
                line, count = record[3:].split(",")[:2]
                lines[source][line] = max(lines[source].get(line, 0), int(count))
            elif source and record.startswith("BRDA:"):
                line, block, branch, count = record[5:].split(",")
                key = (line, block, branch)
                hits = 0 if count == "-" else int(count)
                branches[source][key] = max(branches[source].get(key, 0), hits)
    return lines, branches


def read_bins(paths):
    """Sum the covergroup bins over every data file.

    A data line reads C '<fields>' <count>, where fields are key and value pairs, each pair
    opened by \\x01 and split by \\x02. A bin's full name is its hierarchy field (h).
    """
    bins = defaultdict(int)
    for path in paths:
        with open(path, encoding="utf-8", errors="replace") as handle:
            for record in handle:
                if not record.startswith("C '"):
                    continue
                body, _, count = record.rstrip("\n").rpartition("' ")
                fields = {}
                for pair in body[3:].split("\x01"):
                    key, _, value = pair.partition("\x02")
                    fields[key] = value
                if not fields.get("page", "").startswith(COVERGROUP_PAGE):
                    continue
                bins[fields.get("h", "?")] += int(count)
    return bins


def report_lines(lines, branches):
    """Print each file and the total, and return the two shares."""
    totals = [0, 0, 0, 0]
    print(f"{'file':40} {'lines':>15} {'branches':>15}")
    for source in sorted(set(lines) | set(branches)):
        counts = [
            sum(hit > 0 for hit in lines[source].values()),
            len(lines[source]),
            sum(hit > 0 for hit in branches[source].values()),
            len(branches[source]),
        ]
        totals = [total + count for total, count in zip(totals, counts)]
        shares = [100.0 * counts[0] / max(counts[1], 1), 100.0 * counts[2] / max(counts[3], 1)]
        short = " <" if min(shares) < TARGET else ""
        print(f"{source:40} {counts[0]:>7}/{counts[1]:<7} {counts[2]:>7}/{counts[3]:<7} "
              f"{shares[0]:5.1f}% {shares[1]:5.1f}%{short}")
    line_share = 100.0 * totals[0] / max(totals[1], 1)
    branch_share = 100.0 * totals[2] / max(totals[3], 1)
    print(f"coverage: lines {totals[0]}/{totals[1]} {line_share:.1f}%, "
          f"branches {totals[2]}/{totals[3]} {branch_share:.1f}%, target {TARGET:.0f}%")
    return line_share, branch_share, totals[1] > 0 and totals[3] > 0


def report_bins(bins, required):
    """Print every bin, then the required ones, and return whether all required were hit."""
    print(f"cover points: {len(bins)} bins in the data")
    for name in sorted(bins):
        mark = "required" if name in required else ""
        print(f"  {name:70} {bins[name]:>9} {mark}")
    passed = bool(bins) and bool(required)
    if not bins:
        print("cover points: the data holds no covergroup bins")
    if not required:
        print("cover points: the block names no required bins")
    for name, label in required.items():
        hits = bins.get(name)
        if hits is None:
            print(f"cover points: {name} ({label}) missing from the data")
            passed = False
        elif hits == 0:
            print(f"cover points: {name} ({label}) never hit")
            passed = False
    hit = sum(bins.get(name, 0) > 0 for name in required)
    print(f"cover points: {hit} of {len(required)} required bins hit")
    return passed


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--block", choices=sorted(BLOCKS), default="engine")
    parser.add_argument("info", help="lcov file of the block's build")
    parser.add_argument("data", nargs="+", help="coverage data files of its runs")
    args = parser.parse_args()
    missing = [path for path in [args.info] + args.data if not os.path.isfile(path)]
    if missing:
        print(f"coverage: no such file {' '.join(missing)}")
        return 1
    print(f"coverage: {args.block}")
    lines, branches = read_lcov(args.info, args.block)
    bins = read_bins(args.data)

    line_share, branch_share, counted = report_lines(lines, branches)
    sources = {path for path in glob.glob("rtl/**/*.sv", recursive=True) if in_block(path, args.block)}
    uncounted = sorted(sources - set(lines) - set(branches))
    if uncounted:
        print(f"coverage: no points in {len(uncounted)} RTL files (packages, or not built in): "
              + " ".join(uncounted))
    bins_passed = report_bins(bins, BLOCKS[args.block]["bins"])

    passed = counted and min(line_share, branch_share) >= TARGET and bins_passed
    print(f"coverage: {args.block} {'passed' if passed else 'FAILED'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
