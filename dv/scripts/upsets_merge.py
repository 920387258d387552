#!/usr/bin/env python3
import argparse
import json
import sys
from pathlib import Path

from test_upsets import (CONDITIONS, COVERED, COVERED_TARGET, DEVIATION_LIMIT, EXTRA_TABLES, RETURN_BAND,
                         RETURN_LIMIT, SHARE_FILE, TARGET_SEED, UPSETS, deal, draw_upsets,
                         first_of_each_condition, summary)
from twins import list_flops

DRAW_FIELDS = ("index", "table", "register", "bit", "offset", "condition", "move", "delay", "direction")


def read_share(path, errors):
    """Header, upset lines and closing line of one share; every line must parse."""
    header, upsets, end = None, [], None
    if not path.is_file():
        errors.append(f"{path}: missing")
        return header, upsets, end
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        try:
            record = json.loads(line)
            kind = record.pop("kind")
        except (ValueError, AttributeError, KeyError):
            errors.append(f"{path}:{number}: unparsed line: {line[:120]}")
            continue
        if kind == "share" and header is None and number == 1:
            header = record
        elif kind == "upset" and header is not None and end is None:
            upsets.append(record)
        elif kind == "end" and header is not None and end is None:
            end = record
        else:
            errors.append(f"{path}:{number}: unexpected {kind} line")
    if header is None:
        errors.append(f"{path}: no header line")
    if end is None:
        errors.append(f"{path}: no closing line, the share stopped after {len(upsets)} upsets")
    return header, upsets, end


def main():
    parser = argparse.ArgumentParser(description="Merge the shares of one upset campaign.")
    parser.add_argument("--sim-dir", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--shares", type=int, required=True)
    parser.add_argument("--limit", type=int)
    parser.add_argument("--target", required=True, help="the make target, for the report")
    parser.add_argument("campaign")
    args = parser.parse_args()

    # the draws of the whole seed, as one run draws them
    widths, _, _ = list_flops()
    bits, extra_bits, drawn = draw_upsets(widths, args.seed)
    dealt = deal(drawn, args.shares)
    errors, results, ends = [], [], []
    print(f"{'share':<20}{'given':>7}{'ran':>6}{'wall s':>9}")
    for share in range(1, args.shares + 1):
        path = args.sim_dir / f"{args.campaign}.{share}" / SHARE_FILE
        header, upsets, end = read_share(path, errors)
        given = dealt[share - 1] if args.limit is None else first_of_each_condition(dealt[share - 1], args.limit)
        if header is not None:
            setting = (header.get("seed"), header.get("share"), header.get("shares"), header.get("limit"))
            if setting != (args.seed, share, args.shares, args.limit):
                errors.append(f"{path}: ran as seed, share, shares, limit {setting}")
            if header.get("drawn") != drawn:
                errors.append(f"{path}: its draws differ from those of seed {args.seed} on this design")
            if header.get("given") != [record["index"] for record in given]:
                errors.append(f"{path}: was given other upsets than its share")
        by_index = {record["index"]: record for record in given}
        for record in upsets:
            expected = by_index.pop(record.get("index"), None)
            if expected is None:
                errors.append(f"{path}: upset {record.get('index')} ran but is not in the share or ran twice")
            elif any(record.get(field) != expected.get(field) for field in DRAW_FIELDS):
                errors.append(f"{path}: upset {record['index']} ran other than it was drawn")
            else:
                results.append(record)
        if by_index:
            errors.append(f"{path}: ran {len(given) - len(by_index)} of the {len(given)} upsets given")
        if end is not None:
            ends.append(end)
            if end.get("unknown_reads"):
                errors.append(f"{path}: X or Z on {end['unknown_reads']} compared reads")
            if end.get("resync_failures"):
                errors.append(f"{path}: twins differed before an upset: {end['resync_failures'][:3]}")
        print(f"{args.campaign + '.' + str(share):<20}{len(given):>7}{len(upsets):>6}"
              f"{end['run_time_s'] if end else '-':>9}")

    # every draw of the seed is given to exactly one share
    indices = sorted(record["index"] for share in dealt for record in share)
    if indices != list(range(len(drawn))):
        errors.append("the shares do not hold every draw exactly once")

    results.sort(key=lambda record: record["index"])
    target = [record for record in results if record["table"] == "target"]
    held = args.seed == TARGET_SEED
    figures = {
        "make_target": args.target,
        "seed": args.seed,
        "held_to_target": held,
        "shares": args.shares,
        "limit_per_condition": args.limit,
        "flop_bits_drawn_from": len(bits),
        **(summary(target) if target else {"upsets": 0}),
        "masked_or_detected_target": COVERED_TARGET,
        "deviation_limit_mv": DEVIATION_LIMIT * 1e3,
        "return_limit_us": RETURN_LIMIT * 1e6,
        "return_band_mv": RETURN_BAND * 1e3,
        "by_condition": {name: summary(records) for name in CONDITIONS
                         if (records := [record for record in target if record["condition"] == name])},
        "extra_tables": {table: {"bits_drawn_from": extra_bits[table], **summary(records)}
                         for table in EXTRA_TABLES
                         if (records := [record for record in results if record["table"] == table])},
        "neither_masked_nor_detected": [
            {key: record[key] for key in ("table", "condition", "register", "bit", "outcome",
                                          "first_difference_by_net", "detect_clocks", "deviation_mv",
                                          "return_us", "warn", "fault")}
            for record in results if record["outcome"] not in COVERED],
        "survey_moves": [end["survey_moves"] for end in ends],
        "steady_error_mv": [end["steady_error_mv"] for end in ends],
        "control_windows_after_copy": sum(end["control_windows_after_copy"] for end in ends),
        "longest_share_s": max((end["run_time_s"] for end in ends), default=None),
        "errors": errors,
    }
    if target:
        print(f"seed {args.seed}: {len(target)} upsets, {figures['outcomes']}, "
              f"{figures['masked_or_detected_fraction']:.2%} masked or detected within two updates, "
              f"worst Vout move {figures['worst_deviation_mv']} mV, longest return {figures['longest_return_us']} us")
    for table, found in figures["extra_tables"].items():
        print(f"{table}: {found['upsets']} upsets, {found['outcomes']}, worst {found['worst_deviation_mv']} mV")
    if len(target) != UPSETS:
        errors.append(f"{len(target)} of the {UPSETS} upsets of the seed ran, so no figure of this run is a result"
                      + (f" (at most {args.limit} of each condition per share)" if args.limit is not None else ""))
    elif held:
        if figures["masked_or_detected_fraction"] < COVERED_TARGET:
            errors.append(f"{figures['masked_or_detected_fraction']:.2%} masked or detected within two updates "
                          f"against {COVERED_TARGET:.0%}")
        if figures["worst_deviation_mv"] > DEVIATION_LIMIT * 1e3:
            errors.append(f"{figures['worst_deviation_upset']} moved Vout {figures['worst_deviation_mv']} mV "
                          f"from the upset-free run against {DEVIATION_LIMIT * 1e3:g} mV")
        if figures["longest_return_us"] > RETURN_LIMIT * 1e6:
            errors.append(f"{figures['longest_return_upset']} kept Vout outside 1% for "
                          f"{figures['longest_return_us']} us against {RETURN_LIMIT * 1e6:g} us")
    else:
        print(f"seed {args.seed} is not the seed of the target, so its figures are not held to it")
    args.out.mkdir(parents=True, exist_ok=True)
    (args.out / f"upsets_seed{args.seed}.json").write_text(json.dumps(figures, indent=2) + "\n")
    (args.out / f"upsets_seed{args.seed}_each.json").write_text(json.dumps(results, indent=1) + "\n")
    for error in errors:
        print(f"error: {error}")
    print(f"{args.campaign}: {'FAILED' if errors else 'passed'}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
