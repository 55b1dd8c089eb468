import argparse
import re
import sys

# lines of a simulation log that report a failure
FAILURE = re.compile(r"^(%Error|%Fatal|%Warning|ERROR|FAIL|mismatch at |write outside output|driver: )")
# Verilator's time stamp in front of an assertion or $fatal report
STAMP = re.compile(r"^\[\d+\] ")
# what Verilator prints after any $fatal, $error or $stop, whose cause is reported above it
STOP = re.compile(r"^%Error: \S+: Verilog \$stop$")


class Listing:
    def __init__(self, name, reason):
        self.name = name
        self.reason = reason
        self.symptoms = []


def load(path):
    """Listed names of dv/xfail.txt, each with its reason and its symptoms."""
    known = {}
    last = None
    with open(path) as f:
        for number, line in enumerate(f, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            if line[0].isspace():
                keyword, _, pattern = text.partition(" ")
                if last is None or keyword != "symptom" or not pattern.strip():
                    raise ValueError(f"{path}:{number}: expected 'symptom <pattern>' below a listed name")
                try:
                    last.symptoms.append(re.compile(pattern.strip()))
                except re.error as error:
                    raise ValueError(f"{path}:{number}: {error}") from error
                continue
            name, _, reason = text.partition(" ")
            last = known[name] = Listing(name, reason.strip())
    return known


def log_failures(log, end, status):
    """Failure lines of a failed run. The lines that match end are the testbench's own closing
    verdict and are left out, and a run that does not close with them gets a failure line of its
    own, because it stopped on a time-out, an assertion or a crash."""
    failures = []
    closed = False
    for line in log.splitlines():
        line = STAMP.sub("", line.rstrip())
        if any(pattern.search(line) for pattern in end):
            closed = True
        elif FAILURE.search(line) and not STOP.search(line):
            failures.append(line)
    if not closed:
        failures.append(f"run ended without the testbench's failing verdict (exit code {status})")
    return failures


def verdict(name, passed, failures, known):
    """PASS, XPASS, XFAIL or FAIL, with the text that follows the name. A listed run fails
    exactly as listed when each of its failure lines matches one of its symptoms."""
    if isinstance(failures, str):
        failures = [failures]
    listing = known.get(name)
    if passed:
        return ("XPASS", "(listed in xfail)") if listing else ("PASS", "")
    if not failures:
        failures = ["failed without a failure line"]
    if listing is None:
        return "FAIL", "; ".join(failures[:4])
    if not listing.symptoms:
        return "FAIL", "listed without a symptom: " + "; ".join(failures[:4])
    other = [line for line in failures if not any(p.search(line) for p in listing.symptoms)]
    if other:
        return "FAIL", f"{len(other)} failures outside the listed symptom: " + "; ".join(other[:4])
    return "XFAIL", listing.reason


def report(word, name, text):
    if word == "XPASS":
        return f"XPASS {name} {text}"
    return f"{word} {name}" + (f": {text}" if text else "")


def main():
    parser = argparse.ArgumentParser(description="verdict of one run of a unit testbench against dv/xfail.txt")
    parser.add_argument("--list", required=True)
    parser.add_argument("--name", required=True)
    parser.add_argument("--status", type=int, required=True, help="exit code of the simulation")
    parser.add_argument("--end", action="append", default=[],
                        help="pattern of a line of the testbench's own failing verdict")
    parser.add_argument("log")
    args = parser.parse_args()

    with open(args.log) as f:
        log = f.read()
    passed = args.status == 0
    failures = [] if passed else log_failures(log, [re.compile(p) for p in args.end], args.status)
    word, text = verdict(args.name, passed, failures, load(args.list))
    print(report(word, args.name, text))
    return 1 if word == "FAIL" else 0


if __name__ == "__main__":
    sys.exit(main())
