import os
import re
import sys

TIME_W = 48
TIME_MASK = (1 << TIME_W) - 1
DISC_FP = 0
DISC_RM = 1
DISC_EDF = 2

# a decision reflects the ready set of at most this many cycles before it
DECISION_WINDOW = 8
# time base and doorbell registration may lag a write by a few cycles
TICK_SLACK = 4
# a better context ready this long has surely been fetched and decoded
STARVATION_CYCLES = 2000

HEADER = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "sw", "mar_regs.h")


def header_offsets(path=HEADER):
    offsets = {}
    with open(path) as f:
        for line in f:
            match = re.match(r"#define\s+(MAR_\w+)\s+(0x[0-9a-fA-F]+)u", line)
            if match:
                offsets[match.group(1)] = int(match.group(2), 16)
    return offsets


def before(a, b):
    """Wrap-safe: a is before b when (a - b) mod 2^48 is at or above 2^47."""
    return ((a - b) & TIME_MASK) >= (1 << (TIME_W - 1))


class Discipline:
    """Best ready context under a discipline, with keys known exactly or as an interval."""

    @staticmethod
    def worse(key_x, ctx_x, key_y, ctx_y, wrap):
        """True when x is surely worse than y; keys are (lo, hi) intervals."""
        lo_x, hi_x = key_x
        lo_y, hi_y = key_y
        if wrap:
            if before(hi_y, lo_x):
                return True
            exact = lo_x == hi_x == lo_y == hi_y
        else:
            if hi_y < lo_x:
                return True
            exact = lo_x == hi_x == lo_y == hi_y
        return exact and ctx_y < ctx_x

    @classmethod
    def candidates(cls, keys, wrap):
        """Contexts that no other ready context surely beats."""
        out = set()
        for x, key_x in keys.items():
            if not any(cls.worse(key_x, x, key_y, y, wrap) for y, key_y in keys.items() if y != x):
                out.add(x)
        return out


class State:
    def __init__(self, offsets):
        self.offsets = offsets
        self.reset(0)

    def reset(self, cycle):
        self.discipline = DISC_FP
        self.prescaler = 0
        self.time_hi_staged = 0
        self.time_set = (cycle, 0)
        self.priority = {}
        self.period = {}
        self.deadline = {}
        self.control = {}
        self.producer = {}
        self.completed = {}
        self.running = set()
        self.open = set()
        self.job_deadline = {}
        self.ready_since = {}

    def tick_range(self, cycle):
        start, value = self.time_set
        step = self.prescaler + 1
        lo = value + max(0, cycle - start - TICK_SLACK) // step
        hi = value + (cycle - start + TICK_SLACK) // step + 1
        return lo & TIME_MASK, hi & TIME_MASK

    def write(self, cycle, addr, data):
        o = self.offsets
        if addr == o["MAR_REG_DISCIPLINE"]:
            self.discipline = data & 3 if data & 3 != 3 else DISC_FP
        elif addr == o["MAR_REG_PRESCALER"]:
            self.prescaler = data & 0xFFFF
        elif addr == o["MAR_REG_TIME_HI"]:
            self.time_hi_staged = data & 0xFFFF
        elif addr == o["MAR_REG_TIME_LO"]:
            self.time_set = (cycle, (self.time_hi_staged << 32) | data)
        elif addr >= o["MAR_CTX_BASE"]:
            ctx, offset = divmod(addr - o["MAR_CTX_BASE"], o["MAR_CTX_STRIDE"])
            if offset == o["MAR_CTX_PRIORITY"]:
                self.priority[ctx] = data & 0xFF
            elif offset == o["MAR_CTX_PERIOD"]:
                self.period[ctx] = data
            elif offset == o["MAR_CTX_DEADLINE"]:
                self.deadline[ctx] = data
            elif offset == o["MAR_CTX_CONTROL"]:
                self.control[ctx] = data

    def pending(self, ctx):
        return (self.producer.get(ctx, 0) - self.completed.get(ctx, 0)) & 0xFFFF != 0

    def ready(self, included=None):
        """Ready set, counting the open contexts in included as ready."""
        included = self.open if included is None else included
        return {c for c in self.producer
                if self.control.get(c, 0) & 1 and self.pending(c) and (c not in self.open or c in included)}

    def key(self, ctx):
        if self.discipline == DISC_RM:
            value = self.period.get(ctx, 0)
            return (value, value)
        if self.discipline == DISC_EDF:
            return self.job_deadline[ctx]
        value = self.priority.get(ctx, 0)
        return (value, value)

    def variants(self):
        """Every assignment of ready or not to contexts dispatched since their last record."""
        members = sorted(self.open)
        if len(members) > 4:
            return [set(), set(members)]
        return [{c for i, c in enumerate(members) if mask >> i & 1} for mask in range(1 << len(members))]

    def acceptable(self):
        """Best ready contexts and whether some assignment has an empty ready set."""
        out = set()
        empty = False
        for included in self.variants():
            ready = self.ready(included)
            empty |= not ready
            keys = {c: self.key(c) for c in ready}
            out |= Discipline.candidates(keys, self.discipline == DISC_EDF)
        return out, empty

    def update_ready_since(self, cycle):
        ready = self.ready(set())
        for c in list(self.ready_since):
            if c not in ready:
                del self.ready_since[c]
        for c in ready:
            self.ready_since.setdefault(c, cycle)


def parse(path):
    events = []
    with open(path) as f:
        for line in f:
            parts = line.split()
            if parts:
                events.append(parts)
    return events


def check_trace(path, meta=None, offsets=None):
    """Check every decision and dispatch of a trace; returns a list of problems."""
    offsets = offsets or header_offsets()
    state = State(offsets)
    problems = []
    history = []
    decisions = 0
    for parts in parse(path):
        kind, cycle = parts[0], int(parts[1])
        if kind == "reset":
            state.reset(cycle)
            history = []
        elif kind == "write":
            state.write(cycle, int(parts[2]), int(parts[3]))
        elif kind == "doorbell":
            ctx, value = int(parts[2]), int(parts[3])
            if not state.pending(ctx):
                lo, _ = state.tick_range(cycle)
                _, hi = state.tick_range(cycle + TICK_SLACK)
                relative = state.deadline.get(ctx, 0)
                state.job_deadline[ctx] = ((lo + relative) & TIME_MASK, (hi + relative) & TIME_MASK)
            state.producer[ctx] = value
            state.completed.setdefault(ctx, 0)
        elif kind == "record":
            ctx = int(parts[2])
            state.completed[ctx] = (state.completed.get(ctx, 0) + 1) & 0xFFFF
            state.running.discard(ctx)
            state.open.discard(ctx)
        elif kind == "dispatch":
            ctx = int(parts[2])
            ready = state.ready()
            if ctx not in ready and ctx not in state.running:
                problems.append(f"cycle {cycle}: dispatch of ctx {ctx} that is not ready")
            for other, since in state.ready_since.items():
                if other != ctx and other not in state.open and cycle - since > STARVATION_CYCLES and ctx in ready:
                    keys = {other: state.key(other), ctx: state.key(ctx)}
                    if Discipline.candidates(keys, state.discipline == DISC_EDF) == {other}:
                        problems.append(f"cycle {cycle}: dispatch of ctx {ctx} while better ctx {other} "
                                        f"waited {cycle - since} cycles")
            # a dispatch ends the previous descriptor's time on the array
            state.running = {ctx}
            state.open.add(ctx)
        elif kind == "decision":
            decisions += 1
            choice = None if parts[2] == "none" else int(parts[2])
            allowed = [entry for stamp, entry in history if stamp >= cycle - DECISION_WINDOW]
            earlier = [entry for stamp, entry in history if stamp < cycle - DECISION_WINDOW]
            if earlier:
                allowed.append(earlier[-1])
            allowed.append(state.acceptable())
            if not any((choice is None and empty) or (choice in accepted) for accepted, empty in allowed):
                options = sorted(set().union(*(a for a, _ in allowed)))
                problems.append(f"cycle {cycle}: decision {parts[2]}, best ready was one of {options or 'none'}")
        state.update_ready_since(cycle)
        history.append((cycle, state.acceptable()))
        if len(history) > 64:
            history = history[-64:]
    if meta is not None and meta.get("sched_check") and decisions == 0:
        problems.append("no decisions in the trace")
    return problems


def main():
    problems = check_trace(sys.argv[1])
    for problem in problems:
        print(problem)
    print("FAIL schedule" if problems else "PASS schedule")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
