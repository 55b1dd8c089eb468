import argparse
import json
import re
import sys
from pathlib import Path

TARGET_REDUCTION = 25.0


def read_case(build, sim_dir, name):
    sim = (build / sim_dir / f"{name}.log").read_text()
    sta = (build / f"{name}.log").read_text()
    case = {"name": name}

    match = re.search(r"^window_cycles (\d+)$", sim, re.M)
    if not match or not re.search(r"^PASS", sim, re.M):
        sys.exit(f"{name}: the simulation did not pass")
    case["cycles"] = int(match.group(1))
    case["zero_fraction"] = float(re.search(r"^a_zero_fraction (\S+)$", sim, re.M).group(1))

    match = re.search(r"^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)", sta, re.M)
    if not match:
        sys.exit(f"{name}: no power total in the OpenSTA log")
    case["internal"], case["switching"], case["leakage"], _ = map(float, match.groups())
    case["dynamic"] = case["internal"] + case["switching"]

    # a dump annotates as vcd or saif, and set_power_activity as user or input
    annotated = re.findall(r"^(?:vcd|saif|user|input)\s+(\d+)\s*$", sta, re.M)
    unannotated = re.search(r"^unannotated\s+(\d+)\s*$", sta, re.M)
    if not annotated or not unannotated:
        sys.exit(f"{name}: no activity annotation counts in the OpenSTA log")
    case["annotated"] = sum(int(count) for count in annotated)
    case["pins"] = case["annotated"] + int(unannotated.group(1))

    # the json holds the array instance and every mar_cell instance, and OpenSTA writes the
    # brackets of generate scope names escaped, which json does not accept
    text = (build / f"{name}.json").read_text().replace("\\[", "[").replace("\\]", "]")
    instances = json.loads(text)
    cells = [i for i in instances if i["name"].endswith("u_cell")]
    if not cells:
        sys.exit(f"{name}: no mar_cell instances in the power report")
    case["cells"] = len(cells)
    case["cell_dynamic"] = sum(i["internal"] + i["switching"] for i in cells)
    return case


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", default="gate", help="folder of the simulation logs")
    parser.add_argument("--min-annotated", type=float, default=0.95,
                        help="fraction of pins that must be annotated from the dump")
    parser.add_argument("build", type=Path)
    parser.add_argument("dense")
    parser.add_argument("sparse")
    args = parser.parse_args()
    dense, sparse = (read_case(args.build, args.sim, name) for name in (args.dense, args.sparse))
    failures = []

    print(f"{'case':8} {'cycles':>7} {'zero A':>7} {'internal mW':>12} {'switching mW':>13} "
          f"{'dynamic mW':>11} {'cells mW':>9} {'leakage uW':>11} {'annotated':>16}")
    for case in (dense, sparse):
        print(f"{case['name']:8} {case['cycles']:7d} {case['zero_fraction']:7.3f} "
              f"{case['internal'] * 1e3:12.3f} {case['switching'] * 1e3:13.3f} "
              f"{case['dynamic'] * 1e3:11.3f} {case['cell_dynamic'] * 1e3:9.3f} "
              f"{case['leakage'] * 1e6:11.3f} {case['annotated']:8d}/{case['pins']:<7d} "
              f"({100.0 * case['annotated'] / case['pins']:.1f} percent)")
        if case["annotated"] < args.min_annotated * case["pins"]:
            failures.append(f"{case['name']}: only {case['annotated']} of {case['pins']} pins "
                            "annotated from the vcd")

    if dense["cycles"] != sparse["cycles"]:
        failures.append("the two runs cover different numbers of cycles")

    reduction = 100.0 * (1.0 - sparse["dynamic"] / dense["dynamic"])
    cell_reduction = 100.0 * (1.0 - sparse["cell_dynamic"] / dense["cell_dynamic"])
    print(f"array dynamic power reduction {reduction:.1f} percent "
          f"(mar_cell instances alone {cell_reduction:.1f} percent), target {TARGET_REDUCTION:.0f}")
    if reduction < TARGET_REDUCTION:
        failures.append(f"reduction {reduction:.1f} percent is below the target")

    for failure in failures:
        print(f"FAIL {failure}")
    if failures:
        sys.exit(1)
    print("PASS power")


if __name__ == "__main__":
    main()
