import bisect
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
# the engine knows a descriptor is done before its record's response reaches the memory port
RECORD_LAG = 600
# the specified bound from a release to its decision
RELEASE_DECISION = 4
# time base and doorbell registration may lag a write by a few cycles
TICK_SLACK = 4
# a better context ready this long has surely been fetched and decoded
STARVATION_CYCLES = 2000
# the specified bound from the end of the running tile to the preempting first tile
PREEMPT_BOUND = 64
# a tile already being issued when the preempting decision is taken
PREEMPT_SLACK = 2
# a register read is checked only when its context has not changed for this many cycles
SAMPLE_MARGIN = 40
# an ABORT write on its way from the register slave to the tile walk
ABORT_SLACK = 4
# trace events that can bound a span of decisions, and those whose lines name no context
SPAN_EVENTS = ("doorbell", "dispatch", "decision", "record_issue", "record", "tile_start", "tile_end")
SPAN_ANY_ONLY = ("tile_start", "tile_end")
# cycles that an overrun placed by a case keeps from each edge of the window it is written for
OVERRUN_MARGIN = 20
# The specification gives 318 to 720 cycles at 4-cycle latencies from the end of a GEMM's last
# tile to the first tile of the next GEMM of its context, which covers the drain and
# post-processing of that tile and the store of a block of up to 16 KiB. A suspended GEMM of
# such blocks is taken to be done that long after the end of its last tile.
SUSPEND_DONE_BOUND = 720

STATUS_OK = 0
STATUS_DECODE_ERROR = 1
STATUS_DMA_ERROR = 2
STATUS_BUDGET_ABORT = 3
STATUS_SW_ABORT = 4
STATUS_SKIPPED = 5
# statuses that a descriptor may get without reaching the array
UNSEEN_STATUS = (STATUS_DECODE_ERROR, STATUS_BUDGET_ABORT, STATUS_SW_ABORT, STATUS_SKIPPED)
STATE_SUSPENDED = 4
RESUME_VALID = 1 << 31
CONTROL_ENABLE = 1
CONTROL_PERIODIC = 2
CONTROL_OVERRUN_ABORT = 4
FLAG_END_OF_JOB = 1
DESC_GEMM = 1
DESC_SEM_SIGNAL = 2
DESC_SEM_WAIT = 3
LINE = 32
# MAR_REG_SEM(0), a macro that header_offsets does not read
SEM_REGS = 0x100
SHAPE_TILE = {0: (32, 32), 1: (16, 32), 2: (16, 16)}
SHAPE_QUADS = {0: 0b1111, 1: 0b0011, 2: 0b0001}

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


def signed_diff(a, b):
    d = (a - b) & TIME_MASK
    return d - (1 << TIME_W) if d >= (1 << (TIME_W - 1)) else d


def shift(interval, amount):
    return ((interval[0] + amount) & TIME_MASK, (interval[1] + amount) & TIME_MASK)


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
        elif hi_y < lo_x:
            return True
        exact = lo_x == hi_x == lo_y == hi_y
        return exact and ctx_y < ctx_x

    @staticmethod
    def surely_lower(key_x, key_y, wrap):
        """Key x is strictly lower than key y whatever values the intervals take."""
        return before(key_x[1], key_y[0]) if wrap else key_x[1] < key_y[0]

    @staticmethod
    def surely_not_lower(key_x, key_y, wrap):
        """Key x is at or above key y whatever values the intervals take."""
        return not before(key_x[0], key_y[1]) if wrap else key_x[0] >= key_y[1]

    @classmethod
    def candidates(cls, keys, wrap):
        """Contexts that no other ready context surely beats."""
        out = set()
        for x, key_x in keys.items():
            if not any(cls.worse(key_x, x, key_y, y, wrap) for y, key_y in keys.items() if y != x):
                out.add(x)
        return out


class TimeBase:
    """Time base as an interval per cycle, from reset, TIME_LO and PRESCALER writes.

    Advances fall at an anchor plus whole steps. A PRESCALER write moves the anchor to the next
    advance, and a TIME_LO write may or may not restart the count, so both anchors are kept."""

    def __init__(self, cycle):
        self.start = cycle
        self.base = (0, 0)
        self.step = 1
        self.anchors = [(cycle - TICK_SLACK, cycle + TICK_SLACK, cycle)]

    def advances(self, cycle):
        """Fewest and most advances between the last write and the cycle."""
        fewest = None
        most = None
        for first, last, since in self.anchors:
            for anchor in range(first, last + 1):
                # the engine's count may run a few cycles either side of the testbench's
                early = max(0, (cycle - TICK_SLACK - anchor) // self.step - (since - anchor) // self.step)
                late = max(0, (cycle + TICK_SLACK - anchor) // self.step - (since - anchor) // self.step)
                fewest = early if fewest is None else min(fewest, early)
                most = late if most is None else max(most, late)
        return fewest, most

    def at(self, cycle):
        fewest, most = self.advances(cycle)
        return (self.base[0] + fewest) & TIME_MASK, (self.base[1] + most) & TIME_MASK

    def set_time(self, cycle, value):
        near = [(first, last, cycle) for first, last, _ in self.anchors[:1]]
        # a restarted count first advances one step after the write
        restart = (cycle - TICK_SLACK + self.step, cycle + TICK_SLACK + self.step, cycle + TICK_SLACK)
        self.anchors = near + [restart]
        self.start = cycle
        self.base = (value, value)

    def set_prescaler(self, cycle, value):
        # the new value takes effect at the next advance of the old one
        self.base = self.at(cycle)
        self.start = cycle
        self.anchors = [(cycle - TICK_SLACK, cycle + TICK_SLACK + self.step, cycle)]
        self.step = value + 1

    def first_cycle(self, value, sure):
        """First cycle at which the time base is surely (or possibly) not before value."""
        ticks = signed_diff(value, self.base[0] if sure else self.base[1])
        if ticks <= 0:
            return self.start - TICK_SLACK if not sure else self.start + TICK_SLACK
        low = self.start - TICK_SLACK
        high = self.start + TICK_SLACK + (ticks + 1) * self.step + 2 * TICK_SLACK
        # the count is monotonic in the cycle, so bisect for the first cycle that reaches it
        while low < high:
            middle = (low + high) // 2
            fewest, most = self.advances(middle)
            if (fewest if sure else most) >= ticks:
                high = middle
            else:
                low = middle + 1
        return low


def shape_tile(shape, dim):
    """Rows and columns of a tile of the shape on an array of the given dimension."""
    tm, tn = SHAPE_TILE.get(shape, (32, 32))
    return tm * dim // 32, tn * dim // 32


class Descriptor:
    def __init__(self, fields, dim=32):
        self.type = fields.get("type", 0)
        self.flags = fields.get("flags", 0)
        self.fields = fields
        self.dim = dim
        self.tiles = 0
        if self.type == DESC_GEMM:
            m, n, k = fields.get("m", 0), fields.get("n", 0), fields.get("k", 0)
            kc = fields.get("kc", 0)
            tm, tn = shape_tile(fields.get("shape", 0), dim)
            kc_eff = k if kc == 0 or kc >= k else kc
            if m and n and k and fields.get("shape", 0) in SHAPE_TILE:
                self.tiles = -(-m // tm) * -(-n // tn) * -(-k // kc_eff)

    @property
    def end_of_job(self):
        return bool(self.flags & FLAG_END_OF_JOB)

    def quads(self):
        return SHAPE_QUADS.get(self.fields.get("shape", 0), 0b1111)

    def first_tile_lines(self):
        """Memory lines holding the operands of the first tile, for 1-byte and INT4 formats."""
        f = self.fields
        m, n, k, kc = f.get("m", 0), f.get("n", 0), f.get("k", 0), f.get("kc", 0)
        tm, tn = shape_tile(f.get("shape", 0), self.dim)
        k1 = k if kc == 0 or kc >= k else kc
        m1, n1 = min(m, tm), min(n, tn)
        lines = set()

        def span(base, stride, rows, first, last, int4):
            for r in range(rows):
                lo = first // 2 if int4 else first
                hi = (last + 1) // 2 if int4 else last
                start = base + r * stride + lo
                end = base + r * stride + hi
                lines.update(range(start // LINE, (end - 1) // LINE + 1))

        a_int4 = f.get("fmt_a", 0) == 1
        b_int4 = f.get("fmt_b", 0) == 1
        if f.get("trans_a", 0):
            span(f.get("a", 0), f.get("a_stride", 0), k1, 0, m1, a_int4)
        else:
            span(f.get("a", 0), f.get("a_stride", 0), m1, 0, k1, a_int4)
        if f.get("trans_b", 0):
            span(f.get("b", 0), f.get("b_stride", 0), n1, 0, k1, b_int4)
        else:
            span(f.get("b", 0), f.get("b_stride", 0), k1, 0, n1, b_int4)
        return lines


def operand_lines(desc):
    """Memory lines of both operands of a GEMM, for a job resumed at a tile that is not its first."""
    f = desc.fields
    lines = set()
    for operand, rows_key, cols_key in (("a", "m", "k"), ("b", "k", "n")):
        rows, cols = f.get(rows_key, 0), f.get(cols_key, 0)
        if f.get(f"trans_{operand}", 0):
            rows, cols = cols, rows
        width = (cols + 1) // 2 if f.get(f"fmt_{operand}", 0) == 1 else cols
        base, stride = f.get(operand, 0), f.get(f"{operand}_stride", 0)
        for row in range(rows):
            start = base + row * stride
            lines.update(range(start // LINE, (start + max(width, 1) - 1) // LINE + 1))
    return lines


def parse_stimulus(path):
    """Descriptors, rings and model settings from the driver's stimulus file."""
    descriptors = {}
    rings = {}
    dim = 32
    settings = {"standby": set(), "expect_status": {}, "preemptions": None, "samples": None, "idle_powered": None,
                "expect_tiles": {}, "loads_in_flight": set(), "abort_in_record": set(), "named_at_doorbell": set(),
                "power_abort": set(), "start_bound_report": False, "standby_kept": set(), "overrun_budget": {},
                "decisions_name": [], "overrun_window": {}, "abort_window": {}, "within_budget": {}, "budget": {}}
    if not os.path.exists(path):
        return descriptors, rings, settings
    with open(path) as f:
        for line in f:
            parts = line.split()
            if not parts:
                continue
            if parts[0] == "desc":
                fields = {}
                for item in parts[3:]:
                    key, _, value = item.partition("=")
                    fields[key] = int(value, 0)
                descriptors[(int(parts[1]), int(parts[2]))] = Descriptor(fields, dim)
            elif parts[0] == "ctx":
                fields = dict(item.split("=") for item in parts[2:] if "=" in item)
                rings[int(parts[1])] = (int(fields["base"], 0), int(fields["log2"], 0))
                budget = int(fields.get("budget", "0"), 0)
                settings["budget"][int(parts[1])] = budget
                if budget and int(fields.get("control", "0"), 0) & CONTROL_OVERRUN_ABORT:
                    settings["overrun_budget"][int(parts[1])] = budget
            elif "sample_ctx" in parts:
                settings["samples"] = (settings["samples"] or 0) + 1
            elif parts[0] == "sched" and len(parts) >= 3:
                if parts[1] == "array_dim":
                    dim = int(parts[2])
                elif parts[1] == "standby":
                    settings["standby"].add(int(parts[2]))
                elif parts[1] == "standby_kept":
                    settings["standby_kept"].add(int(parts[2]))
                elif parts[1] == "preemptions":
                    settings["preemptions"] = int(parts[2])
                elif parts[1] == "power_abort" and len(parts) == 4:
                    settings["power_abort"].add((int(parts[2]), int(parts[3])))
                elif parts[1] == "named_at_doorbell":
                    settings["named_at_doorbell"].add(int(parts[2]))
                elif parts[1] == "idle_powered":
                    settings["idle_powered"] = int(parts[2], 0)
                elif parts[1] == "expect_status" and len(parts) == 5:
                    settings["expect_status"][(int(parts[2]), int(parts[3]))] = int(parts[4], 0)
                elif parts[1] == "expect_tiles" and len(parts) == 5:
                    settings["expect_tiles"][(int(parts[2]), int(parts[3]))] = int(parts[4], 0)
                elif parts[1] == "loads_in_flight" and len(parts) == 4:
                    settings["loads_in_flight"].add((int(parts[2]), int(parts[3])))
                elif parts[1] == "overrun_window" and len(parts) == 5:
                    settings["overrun_window"][(int(parts[2]), int(parts[3]))] = parts[4]
                elif parts[1] == "abort_window" and len(parts) == 5:
                    settings["abort_window"][(int(parts[2]), int(parts[3]))] = parts[4]
                elif parts[1] == "within_budget" and len(parts) == 5:
                    settings["within_budget"][(int(parts[2]), int(parts[3]))] = parts[4]
                elif parts[1] == "abort_in_record" and len(parts) == 4:
                    settings["abort_in_record"].add((int(parts[2]), int(parts[3])))
                elif parts[1] == "start_bound" and parts[2] == "report":
                    settings["start_bound_report"] = True
                elif parts[1] == "decisions_name":
                    settings["decisions_name"].append(decision_span(parts))
    return descriptors, rings, settings


def span_mark(words):
    """Event, context (None for any) and count of one end of a decision span, None when malformed."""
    if len(words) != 3 or words[0] not in SPAN_EVENTS or not words[2].isdigit() or int(words[2]) < 1:
        return None
    if words[1] == "any":
        return words[0], None, int(words[2])
    if not words[1].isdigit() or words[0] in SPAN_ANY_ONLY:
        return None
    return words[0], int(words[1]), int(words[2])


def decision_span(parts):
    """sched decisions_name <ctx> <event> <ctx|any> <count> <event> <ctx|any> <count>"""
    text = " ".join(parts)
    if len(parts) != 9 or not parts[2].isdigit():
        return None, None, None, text
    return int(parts[2]), span_mark(parts[3:6]), span_mark(parts[6:9]), text


def mark_text(mark):
    event, ctx, count = mark
    return f"{event} {'any' if ctx is None else ctx} {count}"


class State:
    def __init__(self, offsets, descriptors, final_status):
        self.offsets = offsets
        self.descriptors = descriptors
        self.final_status = final_status
        self.reset(0)

    def reset(self, cycle):
        self.discipline = DISC_FP
        self.time = TimeBase(cycle)
        self.time_hi_staged = 0
        self.priority = {}
        self.period = {}
        self.deadline = {}
        self.control = {}
        self.producer = {}
        self.completed = {}
        self.running = set()
        self.open = set()
        self.job_start = {}
        self.release = {}
        self.first_release = set()
        self.pending_time = {}
        self.ready_since = {}
        self.issue_time = {}

    def write(self, cycle, addr, data):
        o = self.offsets
        if addr == o["MAR_REG_DISCIPLINE"]:
            self.discipline = data & 3 if data & 3 != 3 else DISC_FP
        elif addr == o["MAR_REG_PRESCALER"]:
            self.time.set_prescaler(cycle, data & 0xFFFF)
        elif addr == o["MAR_REG_TIME_HI"]:
            self.time_hi_staged = data & 0xFFFF
        elif addr == o["MAR_REG_TIME_LO"]:
            self.time.set_time(cycle, (self.time_hi_staged << 32) | data)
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

    def periodic(self, ctx):
        return bool(self.control.get(ctx, 0) & CONTROL_PERIODIC)

    def head(self, ctx):
        return self.descriptors.get((ctx, self.completed.get(ctx, 0)))

    def doorbell(self, cycle, ctx, value):
        now = self.time.at(cycle)
        if not self.pending(ctx):
            self.job_start[ctx] = now
            if self.periodic(ctx) and ctx not in self.release:
                # the first job is released by its own doorbell
                self.release[ctx] = now
                self.first_release.add(ctx)
            elif self.periodic(ctx):
                self.restart_release(ctx, now)
        index = self.producer.get(ctx, 0)
        while index != value:
            self.pending_time.setdefault((ctx, index), now)
            index = (index + 1) & 0xFFFF
        self.producer[ctx] = value
        self.completed.setdefault(ctx, 0)

    def restart_release(self, ctx, pending):
        """A job that becomes pending a period or more after its release time is released when it
        becomes pending, and the chain goes on from there. Where the time base estimate cannot
        tell, the release may lie anywhere between the two."""
        r_lo, r_hi = self.release[ctx]
        period = self.period.get(ctx, 0)
        late_lo, late_hi = shift((r_lo, r_hi), period)
        if not before(pending[0], late_hi):
            self.release[ctx] = pending
            self.first_release.add(ctx)
        elif not before(pending[1], late_lo):
            self.release[ctx] = (r_lo, pending[1])

    def record_issue(self, cycle, ctx):
        self.issue_time[ctx] = self.time.at(cycle)

    def record(self, ctx, last, cycle=None):
        """Record of the descriptor at the consumer index; last when no later one was dispatched."""
        index = self.completed.get(ctx, 0)
        desc = self.descriptors.get((ctx, index))
        self.completed[ctx] = (index + 1) & 0xFFFF
        if last:
            self.running.discard(ctx)
            self.open.discard(ctx)
        if desc is None or desc.end_of_job:
            if self.periodic(ctx) and ctx in self.release:
                self.release[ctx] = shift(self.release[ctx], self.period.get(ctx, 0))
                self.first_release.discard(ctx)
                pending = self.pending_time.get((ctx, self.completed[ctx]))
                if self.pending(ctx) and pending is not None:
                    self.restart_release(ctx, pending)
            if self.pending(ctx):
                self.job_start[ctx] = self.head_start(ctx, cycle)
        elif not self.pending(ctx):
            # a job that runs dry restarts its deadline at the next doorbell
            self.job_start.pop(ctx, None)

    def head_start(self, ctx, cycle):
        """Deadline start of a job queued behind another: the time it becomes the context's head
        job, which lies between the issue and the response of the previous END_OF_JOB record, and
        never before its first descriptor became pending."""
        pending = self.pending_time.get((ctx, self.completed[ctx]), self.job_start.get(ctx))
        if cycle is None:
            return pending
        head = (self.issue_time.get(ctx, self.time.at(cycle))[0], self.time.at(cycle)[1])
        if pending is None:
            return head
        return (pending[0] if before(head[0], pending[0]) else head[0],
                pending[1] if before(head[1], pending[1]) else head[1])

    def held_deadline(self, ctx):
        relative = self.deadline.get(ctx, 0)
        if self.periodic(ctx) and ctx in self.release:
            return shift(self.release[ctx], relative)
        start = self.job_start.get(ctx, (0, 0))
        return shift(start, relative)

    def pending(self, ctx):
        return (self.producer.get(ctx, 0) - self.completed.get(ctx, 0)) & 0xFFFF != 0

    def released(self, ctx, cycle, sure):
        if not self.periodic(ctx) or ctx not in self.release or ctx in self.first_release:
            return True
        lo, hi = self.time.at(cycle)
        r_lo, r_hi = self.release[ctx]
        return not before(lo, r_hi) if sure else not before(hi, r_lo)

    def uncertain(self, cycle):
        """Contexts whose readiness is not known at this cycle."""
        out = set(self.open)
        for c in self.producer:
            if self.released(c, cycle, False) and not self.released(c, cycle, True):
                out.add(c)
            # a SEM_WAIT blocks once fetched, and descriptors that never reach the array finish
            # unseen before their records
            head = self.head(c)
            if head is not None and self.pending(c) and (
                    head.type != DESC_GEMM or self.final_status.get((c, self.completed.get(c, 0))) in
                    UNSEEN_STATUS):
                out.add(c)
        return out

    def ready(self, cycle, included=None):
        """Ready set, counting the uncertain contexts in included as ready."""
        unknown = self.uncertain(cycle)
        included = unknown if included is None else included
        out = set()
        for c in self.producer:
            if not (self.control.get(c, 0) & CONTROL_ENABLE and self.pending(c)):
                continue
            if c in unknown:
                if c in included:
                    out.add(c)
            elif self.released(c, cycle, True):
                out.add(c)
        return out

    def key(self, ctx):
        if self.discipline == DISC_RM:
            value = self.period.get(ctx, 0)
            return (value, value)
        if self.discipline == DISC_EDF:
            return self.held_deadline(ctx)
        value = self.priority.get(ctx, 0)
        return (value, value)

    def variants(self, cycle):
        """Assignments of ready or not to the contexts whose readiness is not known.

        Dispatched and blocked contexts are taken one by one. Releases that may or may not have come
        due are taken in release order, so an earlier release is never counted out while a later one
        is counted in."""
        unknown = self.uncertain(cycle)
        releasing = {c for c in unknown if c not in self.open and self.released(c, cycle, False)
                     and not self.released(c, cycle, True)}
        members = sorted(unknown - releasing)
        if len(members) > 4:
            # A context can be the best of some subset only if it is the best with no other uncertain
            # context ready, so the empty set and each single context give every choice that all
            # subsets give.
            singles = [set(), set(members)] + [{c} for c in members]
        else:
            singles = [{c for i, c in enumerate(members) if mask >> i & 1} for mask in range(1 << len(members))]
        now = self.time.at(cycle)[1]
        order = sorted(releasing, key=lambda c: (signed_diff(self.release[c][0], now), c))
        prefixes = {frozenset(order[:count]) for count in range(len(order) + 1)}
        return [single | extra for single in singles for extra in prefixes]

    def acceptable(self, cycle):
        """Best ready contexts and whether some assignment has an empty ready set."""
        out = set()
        empty = False
        for included in self.variants(cycle):
            ready = self.ready(cycle, included)
            empty |= not ready
            keys = {c: self.key(c) for c in ready}
            out |= Discipline.candidates(keys, self.discipline == DISC_EDF)
        return out, empty

    def update_ready_since(self, cycle):
        ready = self.ready(cycle, set())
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
    return in_write_order(events)


# AXI4-Lite writes, which the testbench writes to the trace when their B handshake returns
WRITE_EVENTS = ("write", "doorbell")


def in_write_order(events):
    """Register writes and doorbells are written to the trace at their B handshake but stamped with
    their W handshake, where the engine takes them, so each is moved back ahead of the first later
    event with a later cycle. The decision that a doorbell gives can come before the doorbell's B
    handshake, and the rung context's job, and with it its EDF key, starts at the doorbell."""
    out = []
    for parts in events:
        if parts[0] in WRITE_EVENTS and len(parts) > 1 and parts[1].isdigit():
            cycle = int(parts[1])
            moved = len(out)
            while moved > 0 and out[moved - 1][0] not in WRITE_EVENTS + ("reset",) and \
                    out[moved - 1][1].isdigit() and int(out[moved - 1][1]) > cycle:
                moved -= 1
            out.insert(moved, parts)
        else:
            out.append(parts)
    return out


class Checker:
    def __init__(self, path, offsets):
        directory = os.path.dirname(os.path.abspath(path))
        self.directory = directory
        self.descriptors, self.rings, self.settings = parse_stimulus(os.path.join(directory, "stim.txt"))
        self.final_status = {}
        self.state = State(offsets, self.descriptors, self.final_status)
        self.problems = []
        self.history = []
        self.decisions = 0
        self.decision_cycles = []
        self.releases = []
        self.summary = []
        # tiles and preemption
        self.current = None
        self.started = {}
        self.last_tile_end = None
        self.tile_open = False
        self.preempted = {}
        self.waiting_first = {}
        self.stop_after = None
        self.stop_by = None
        self.read_beats = {}
        self.pwr_rise = {}
        self.pwr_ack = 0
        self.last_decision = {}
        # per context, the first decision since the last dispatch that named it while its key was
        # strictly lower than the running context's, so that it would preempt
        self.preempt_decision = {}
        self.idle = []
        self.resumed = 0
        self.last_index = {}
        self.snapshots = []
        self.pending_decisions = []
        self.changed = {}
        self.samples = 0
        self.resume_held = {}
        self.abort_writes = {}
        # per context, (cycle, value) of every BUDGET write
        self.budget_writes = {}
        self.tile_starts = {}
        # every tile start with its descriptor, every tile end, and per descriptor the first
        # decision for a strictly better context while it ran, all in trace order
        self.tile_log = []
        self.tile_ends = []
        self.stops = {}
        self.dispatches = {}
        self.timed_aborts = []
        # per context, in trace order: (cycle, descriptor) of dispatches, record issues and responses,
        # and (cycle, producer index) of doorbells
        self.dispatched = {}
        self.issues = {}
        self.responses = {}
        self.producers = {}
        self.ended = {}
        self.placed_doorbells = []
        self.discipline_write = None
        self.last_any_decision = -1
        # the last context decided while a job ran whose key was strictly lower than the running one
        self.better_by = None
        # per run between resets: record issue cycle of each descriptor and dispatch cycles of each
        # context, taken from the whole trace
        self.run_index = 0
        self.record_issued = {}
        self.dispatch_cycles = {}
        # per run and semaphore, the earliest and latest cycle of each SEM_SIGNAL's add, and the
        # semaphores that software writes, whose counts are not known
        self.signals = {}
        self.sem_written = set()

    def problem(self, text):
        self.problems.append(text)

    def wait_satisfied(self, key):
        """Earliest and latest cycle at which a SEM_WAIT's counter reaches its target, from the
        SEM_SIGNAL adds of this run and a counter of 0 at reset, None when it is not known, and
        an empty interval when no add of the run satisfies it. A wait that completes without
        enough adds in the trace is not known."""
        desc = self.descriptors[key]
        sem, target = desc.fields.get("sem", 0), desc.fields.get("target", 0)
        if (self.run_index, sem) in self.sem_written or target >= 1 << 31:
            return None
        if target == 0:
            return (0, 0)
        adds = self.signals.get((self.run_index, sem), [])
        if len(adds) < target:
            return None if (self.run_index, *key) in self.record_issued else ()
        earliest = sorted(add[0] for add in adds)[target - 1]
        latest = sorted(add[1] for add in adds)[target - 1]
        return (earliest, latest)

    # releases due in the future get a window in which a decision must come
    def arm_releases(self, cycle):
        s = self.state
        armed = {(ctx, r) for ctx, r, *_ in self.releases}
        for ctx, r in s.release.items():
            if (ctx, r) in armed or not s.pending(ctx) or not s.control.get(ctx, 0) & CONTROL_ENABLE:
                continue
            if ctx in s.running or s.released(ctx, cycle, False):
                continue
            lo = s.time.first_cycle(r[0], False)
            hi = s.time.first_cycle(r[1], True)
            # A head SEM_WAIT blocks its context, whose release then leaves the ready set alone, so
            # the decision is owed only once the wait's counter reaches its target.
            head = s.head(ctx)
            satisfied = self.wait_satisfied((ctx, s.completed.get(ctx, 0))) \
                if head is not None and head.type == DESC_SEM_WAIT else None
            if satisfied == ():
                self.summary.append(f"release ctx {ctx} due {lo}..{hi} behind a SEM_WAIT that is never satisfied")
                self.releases.append((ctx, r, lo, None, True))
                continue
            if satisfied is not None:
                lo, hi = max(lo, satisfied[0]), max(hi, satisfied[1])
            self.releases.append((ctx, r, lo, hi + RELEASE_DECISION, False))

    def settle_releases(self, cycle, decision):
        keep = []
        for ctx, r, lo, hi, seen in self.releases:
            if hi is None:
                keep.append((ctx, r, lo, hi, seen))
                continue
            if decision and lo <= cycle <= hi:
                seen = True
            if cycle > hi:
                if not seen and self.state.pending(ctx):
                    self.problem(f"cycle {hi}: no decision within {RELEASE_DECISION} cycles of the release "
                                 f"of ctx {ctx} (due between cycles {lo} and {hi - RELEASE_DECISION})")
                if seen:
                    self.summary.append(f"release ctx {ctx} due {lo}..{hi - RELEASE_DECISION} decided")
                continue
            keep.append((ctx, r, lo, hi, seen))
        self.releases = keep

    def on_dispatch(self, cycle, ctx):
        s = self.state
        ready = s.ready(cycle)
        if ctx not in ready and ctx not in s.running:
            self.problem(f"cycle {cycle}: dispatch of ctx {ctx} that is not ready")
        # a DISCIPLINE write takes effect at the next decision, so a dispatch that still follows a
        # decision of the old discipline is not judged by the new one
        current = self.discipline_write is None or self.discipline_write <= self.last_any_decision
        for other, since in s.ready_since.items():
            if current and other != ctx and other not in s.open and cycle - since > STARVATION_CYCLES and \
                    ctx in ready:
                keys = {other: s.key(other), ctx: s.key(ctx)}
                if Discipline.candidates(keys, s.discipline == DISC_EDF) == {other}:
                    self.problem(f"cycle {cycle}: dispatch of ctx {ctx} while better ctx {other} "
                                 f"waited {cycle - since} cycles")
        # the running GEMM is suspended when it has tiles left, unless its own context is dispatched
        # again, which happens when the context that stopped it had nothing left to dispatch. A GEMM
        # that an ABORT hit after its dispatch is never dispatched again, so its context's next
        # dispatch takes the descriptor behind it, even before the aborted record is written. So
        # does a GEMM retired in this dispatch for another reason, such as an overrun, whose record
        # is issued before its context's next dispatch. An ABORT write or an overrun stops the GEMM
        # for good, so a dispatch of another context after it is no preemption either, even while
        # the GEMM's started loads finish.
        stopped = self.current is not None and (
            self.final_status.get(self.current) == STATUS_SW_ABORT and
            self.aborted_since_dispatch(self.current[0], self.current[1], cycle) or
            self.overrun_before(self.current, cycle))
        aborted = self.current is not None and self.current[0] == ctx and \
            (stopped or self.record_issued.get((self.run_index, ctx, self.current[1]), cycle + 1) <= cycle)
        redispatch = not aborted and self.current is not None and self.current[0] == ctx and \
            self.current in self.descriptors and self.started.get(self.current, 0) < self.descriptors[self.current].tiles \
            and s.completed.get(ctx, 0) == self.current[1]
        if redispatch:
            self.summary.append(f"dispatch ctx {ctx} descriptor {self.current[1]} again at cycle {cycle}")
            self.dispatched.setdefault(ctx, []).append((cycle, self.current[1]))
            self.stop_after = None
            s.running = {ctx}
            s.open.add(ctx)
            return
        if self.current is not None and not aborted and not stopped:
            running = self.current
            desc = self.descriptors.get(running)
            if desc is not None and desc.type == DESC_GEMM and 0 < desc.tiles and \
                    self.started.get(running, 0) < desc.tiles and s.completed.get(running[0], 0) == running[1] \
                    and not self.retired_before_dispatch(running, cycle):
                wrap = s.discipline == DISC_EDF
                # A decision for a strictly better context stopped the job. That context may have
                # run only local descriptors and never been dispatched, and the context dispatched
                # now is then merely the next one, which may have an equal key.
                by = self.better_by if self.better_by not in (None, running[0]) else ctx
                self.preempted[running] = {
                    "by": by, "cycle": cycle, "tile_end": self.last_tile_end,
                    "strict": Discipline.surely_lower(s.key(by), s.key(running[0]), wrap),
                    "not_lower": by == running[0] or Discipline.surely_not_lower(s.key(by), s.key(running[0]), wrap),
                    "decision": self.last_decision.get(by),
                }
                self.resume_held[running[0]] = running
                s.open.discard(running[0])
        index = self.dispatch_index(ctx, cycle)
        self.last_index[ctx] = index
        self.dispatched.setdefault(ctx, []).append((cycle, index))
        self.current = (ctx, index)
        if (ctx, index) in self.preempted:
            entry = self.preempted.pop((ctx, index))
            if entry["not_lower"]:
                self.problem(f"cycle {entry['cycle']}: ctx {ctx} descriptor {index} suspended for ctx "
                             f"{entry['by']}, whose key is not strictly lower")
            self.resumed += 1
            self.summary.append(f"resume ctx {ctx} descriptor {index} at cycle {cycle} after "
                                f"{self.started.get((ctx, index), 0)} tiles")
        preempting = any(entry["by"] == ctx and entry["cycle"] == cycle for entry in self.preempted.values())
        # A context named while it was worse than the running one was only its successor, and it
        # can preempt from the decision that found it better, for example after a DISCIPLINE write.
        decision = self.last_decision.get(ctx)
        if preempting and self.preempt_decision.get(ctx) is not None:
            decision = max(self.preempt_decision[ctx], decision if decision is not None else -1)
        if (ctx, index) not in self.started or preempting:
            self.waiting_first[(ctx, index)] = {"dispatch": cycle, "preempting": preempting,
                                                "tile_end": self.last_tile_end if preempting else None,
                                                "decision": decision}
        self.preempt_decision = {}
        self.stop_after = None
        self.better_by = None
        s.running = {ctx}
        s.open.add(ctx)

    def overrun_before(self, key, cycle):
        """The GEMM was retired as BUDGET_ABORT and its overrun, BUDGET cycles after its first tile
        in the dispatch that ran it, came by this cycle. A GEMM that ran before that dispatch has
        spent part of its budget, so its overrun is not known and it is left out."""
        budget = self.settings["overrun_budget"].get(key[0])
        if budget is None or self.final_status.get(key) != STATUS_BUDGET_ABORT:
            return False
        dispatches = [c for c, index in self.dispatched.get(key[0], []) if index == key[1] and c <= cycle]
        if len(dispatches) != 1:
            return False
        tiles = [t for t in self.tile_starts.get(key, []) if dispatches[0] <= t <= cycle]
        return bool(tiles) and len(tiles) == len(self.tile_starts.get(key, [])) and tiles[0] + budget <= cycle

    def retired_before_dispatch(self, key, cycle):
        """An overrun or a failed transfer retired the descriptor in the dispatch that ran it, and
        its record is issued before the next dispatch of its context after this cycle, so a stop
        that coincides with a preemption did not suspend it."""
        ctx = key[0]
        issue = self.record_issued.get((self.run_index, ctx, key[1]))
        if issue is None or self.final_status.get(key) not in (STATUS_BUDGET_ABORT, STATUS_DMA_ERROR):
            return False
        later = [d for d in self.dispatch_cycles.get((self.run_index, ctx), []) if d > cycle]
        return not later or issue < later[0]

    def dispatch_index(self, ctx, cycle=None):
        """Descriptor that a dispatch starts: a suspended one resumes, else the one after the last."""
        s = self.state
        completed = s.completed.get(ctx, 0)
        last = self.last_index.get(ctx)
        if last is None or (last - completed) & 0xFFFF >= 0x8000:
            return self.next_on_array(ctx, completed, cycle)
        desc = self.descriptors.get((ctx, last))
        same = self.current is not None and self.current[0] == ctx
        if not same and (ctx, last) in self.preempted:
            return last
        if not same and desc is not None and desc.type == DESC_GEMM and self.started.get((ctx, last), 0) == 0:
            return last
        return self.next_on_array(ctx, (last + 1) & 0xFFFF, cycle)

    def next_on_array(self, ctx, index, cycle=None):
        """Only GEMMs that are not retired at decode start on the array, and a GEMM aborted while it
        waited is retired without a dispatch."""
        producer = self.state.producer.get(ctx, 0)
        while index != producer:
            desc = self.descriptors.get((ctx, index))
            status = self.final_status.get((ctx, index))
            if desc is not None and desc.type == DESC_GEMM and status not in (STATUS_DECODE_ERROR, STATUS_SKIPPED) \
                    and not (status == STATUS_SW_ABORT and self.aborted_waiting(ctx, index, cycle)):
                break
            index = (index + 1) & 0xFFFF
        return index

    def aborted_waiting(self, ctx, index, cycle):
        """An ABORT write that the abort rule gives to this descriptor reached the context after its
        last dispatch and well before this one. A write after the last dispatch that hit the GEMM of
        that dispatch leaves the descriptors behind it to be dispatched."""
        if cycle is None:
            return False
        earlier = [d for d in self.dispatches.get(ctx, ()) if d < cycle]
        since = max(earlier, default=-1)
        for write in self.abort_writes.get(ctx, []):
            if since < write < cycle - ABORT_SLACK and \
                    index in {self.abort_target(ctx, write + delta) for delta in range(-1, ABORT_SLACK + 1)}:
                return True
        return False

    def aborted_since_dispatch(self, ctx, index, cycle):
        """An ABORT write that the abort rule gives to this descriptor came between its context's last
        dispatch, which the trace shows a few cycles late, and this one."""
        earlier = [d for d in self.dispatches.get(ctx, ()) if d < cycle]
        since = max(earlier, default=-1)
        for write in self.abort_writes.get(ctx, []):
            if since - ABORT_SLACK <= write < cycle and \
                    index in {self.abort_target(ctx, write + delta) for delta in range(-1, ABORT_SLACK + 1)}:
                return True
        return False

    def on_tile_start(self, cycle):
        if self.current is None:
            self.problem(f"cycle {cycle}: tile start with no descriptor dispatched")
            return
        if self.stop_after is not None and cycle > self.stop_after:
            self.problem(f"cycle {cycle}: tile of ctx {self.current[0]} started after the decision for "
                         f"ctx {self.stop_by} at cycle {self.stop_after - PREEMPT_SLACK}")
            self.stop_after = None
        key = self.current
        desc = self.descriptors.get(key)
        self.started[key] = self.started.get(key, 0) + 1
        self.tile_starts.setdefault(key, []).append(cycle)
        self.tile_log.append((cycle, key))
        if desc is not None and self.started[key] > desc.tiles:
            self.problem(f"cycle {cycle}: ctx {key[0]} descriptor {key[1]} started tile {self.started[key]} "
                         f"of {desc.tiles}")
        first = self.waiting_first.pop(key, None)
        if first is not None and first["preempting"]:
            self.check_preemption(cycle, key, desc, first)
        self.tile_open = True

    def check_preemption(self, cycle, key, desc, first):
        ctx, index = key
        # the running tile may end after the dispatch, but always before this start
        tile_end = self.last_tile_end if self.last_tile_end is not None else first["dispatch"]
        decision = first["decision"] if first["decision"] is not None else first["dispatch"]
        ready = max(tile_end, decision)
        from_tile = cycle - ready
        data = ready
        slot = None
        if ctx in self.rings:
            base, log2 = self.rings[ctx]
            slot = base + 128 * (index & ((1 << log2) - 1))
        lines = desc.first_tile_lines() if desc is not None else set()
        if slot is not None:
            lines |= set(range(slot // LINE, (slot + 128) // LINE))
        for line in lines:
            for beat in self.read_beats.get(line, []):
                if beat <= cycle:
                    data = max(data, beat)
        if desc is not None:
            for q in range(4):
                if desc.quads() >> q & 1 and self.pwr_rise.get(q, 0) <= cycle:
                    data = max(data, self.pwr_rise.get(q, 0))
        from_ready = cycle - data
        standby = ctx in self.settings["standby"]
        self.summary.append(f"preempt ctx {ctx} descriptor {index} first_tile {cycle} tile_end {tile_end} "
                            f"gap_from_tile_end {from_tile} gap_from_last_condition {from_ready} decision {decision}")
        if ctx in self.settings["standby_kept"] and desc is not None:
            # a kept standby reads each line of its first tile once, and the case's operands share
            # no line between rows or with another descriptor
            again = sorted(line for line in desc.first_tile_lines()
                           if sum(1 for beat in self.read_beats.get(line, []) if beat <= cycle) > 1)
            if again:
                first_again = min(sorted(self.read_beats[line])[1] for line in again)
                self.problem(f"cycle {cycle}: ctx {ctx} descriptor {index} read {len(again)} of its "
                             f"{len(desc.first_tile_lines())} first-tile lines again from cycle {first_again}, "
                             f"so its standby was not kept")
        if self.settings["start_bound_report"]:
            return
        if standby and from_tile > PREEMPT_BOUND:
            self.problem(f"cycle {cycle}: ctx {ctx} first tile {from_tile} cycles after the running tile's end, "
                         f"above {PREEMPT_BOUND}")
        elif from_ready > PREEMPT_BOUND:
            self.problem(f"cycle {cycle}: ctx {ctx} first tile {from_ready} cycles after its data, decode, power "
                         f"and the running tile's end, above {PREEMPT_BOUND}")

    def note_abort(self, cycle, addr, data):
        o = self.state.offsets
        if addr < o["MAR_CTX_BASE"] or not data & 1:
            return
        ctx, offset = divmod(addr - o["MAR_CTX_BASE"], o["MAR_CTX_STRIDE"])
        if offset == o.get("MAR_CTX_ABORT", 0x34):
            self.abort_writes.setdefault(ctx, []).append(cycle)

    def note_budget(self, cycle, addr, data):
        o = self.state.offsets
        if addr < o["MAR_CTX_BASE"]:
            return
        ctx, offset = divmod(addr - o["MAR_CTX_BASE"], o["MAR_CTX_STRIDE"])
        if offset == o.get("MAR_CTX_BUDGET", 0x20):
            self.budget_writes.setdefault(ctx, []).append((cycle, data))

    def on_sample(self, parts):
        """A context register read while the model knows whether the context is suspended."""
        o = self.state.offsets
        ar_cycle, addr, value = int(parts[1]), int(parts[3]), int(parts[4])
        if addr < o["MAR_CTX_BASE"]:
            return
        ctx, offset = divmod(addr - o["MAR_CTX_BASE"], o["MAR_CTX_STRIDE"])
        self.samples += 1
        if self.changed.get(ctx, -SAMPLE_MARGIN) > ar_cycle - SAMPLE_MARGIN:
            self.problem(f"cycle {ar_cycle}: read of ctx {ctx} offset {offset:#x} within {SAMPLE_MARGIN} cycles "
                         f"of a change of the context, so it cannot be checked")
            return
        # RESUME stays valid while a suspended descriptor runs again, until its record
        suspended = [key for key in self.preempted if key[0] == ctx]
        held = self.resume_held.get(ctx)
        if offset == o["MAR_CTX_RESUME"]:
            want = RESUME_VALID | held[1] if held else 0
            got = value & (RESUME_VALID | 0xFFFF) if held else value & RESUME_VALID
            self.summary.append(f"sample ctx {ctx} RESUME {value:#010x}")
            if got != want:
                self.problem(f"cycle {ar_cycle}: ctx {ctx} RESUME {value:#010x}, expected {want:#010x}")
        elif offset == o["MAR_CTX_RESUME_TILE"]:
            self.summary.append(f"sample ctx {ctx} RESUME_TILE {value}")
            if not held:
                self.problem(f"cycle {ar_cycle}: RESUME_TILE of ctx {ctx} read while nothing is suspended")
            elif suspended and value & 0xFFFF != self.started.get(suspended[0], 0) & 0xFFFF:
                self.problem(f"cycle {ar_cycle}: ctx {ctx} RESUME_TILE {value & 0xFFFF}, expected "
                             f"{self.started.get(suspended[0], 0)} started tiles")
        elif offset == o["MAR_CTX_STATUS"]:
            state = (value >> 4) & 7
            self.summary.append(f"sample ctx {ctx} STATUS {value:#010x}")
            if suspended and (state != STATE_SUSPENDED or value >> 16 != suspended[0][1]):
                self.problem(f"cycle {ar_cycle}: ctx {ctx} STATUS {value:#010x}, expected state "
                             f"{STATE_SUSPENDED} at descriptor {suspended[0][1]}")
            elif not held and state == STATE_SUSPENDED:
                self.problem(f"cycle {ar_cycle}: ctx {ctx} STATUS {value:#010x} is SUSPENDED with nothing saved")

    def on_decision(self, cycle, parts):
        s = self.state
        self.decisions += 1
        self.last_any_decision = cycle
        choice = None if parts[2] == "none" else int(parts[2])
        self.pending_decisions.append((cycle, choice, parts[2]))
        if choice is None:
            return
        self.check_release_window(cycle, choice)
        self.last_decision.setdefault(choice, cycle)
        # a strictly more urgent context stops the running GEMM at its tile boundary
        if self.current is not None and choice != self.current[0] and self.current[0] in s.running and \
                Discipline.surely_lower(s.key(choice), s.key(self.current[0]), s.discipline == DISC_EDF):
            self.better_by = choice
            self.preempt_decision.setdefault(choice, cycle)
            self.stops.setdefault(self.current, cycle)
        if self.current is not None and choice != self.current[0] and self.stop_after is None:
            running = self.current
            desc = self.descriptors.get(running)
            left = desc is not None and desc.type == DESC_GEMM and self.started.get(running, 0) < desc.tiles
            if left and running[0] in s.running and choice not in s.uncertain(cycle) and Discipline.surely_lower(
                    s.key(choice), s.key(running[0]), s.discipline == DISC_EDF):
                self.stop_after = cycle + PREEMPT_SLACK
                self.stop_by = choice

    def on_record_issue(self, cycle, ctx):
        """An END_OF_JOB record of a periodic context ends its job, so until the next job's release no
        decision may name the context. The check holds until the record's response, after which the
        ready set of the model itself has the context wait for its release."""
        s = self.state
        s.record_issue(cycle, ctx)
        index = s.completed.get(ctx, 0)
        self.issues.setdefault(ctx, []).append((cycle, index))
        # A GEMM that a dispatch of another context found with tiles left and that is then retired
        # without a resumption was not suspended. An overrun at the tile boundary of a preemption
        # wins over it, and a failed load retires the GEMM without a tile. Its context may count
        # as ready or not until the record, as for any GEMM that is finishing.
        if (ctx, index) in self.preempted and self.final_status.get((ctx, index)) in (STATUS_BUDGET_ABORT,
                                                                                     STATUS_DMA_ERROR):
            del self.preempted[(ctx, index)]
            if self.resume_held.get(ctx) == (ctx, index):
                del self.resume_held[ctx]
            s.open.add(ctx)
        desc = self.descriptors.get((ctx, index))
        after = (s.producer.get(ctx, 0) - index) & 0xFFFF > 1
        if desc is None or not desc.end_of_job or not s.periodic(ctx) or ctx not in s.release or not after:
            return
        self.ended[ctx] = (cycle, shift(s.release[ctx], s.period.get(ctx, 0)), index)

    def check_release_window(self, cycle, ctx):
        entry = self.ended.get(ctx)
        if entry is None or cycle <= entry[0]:
            return
        issue, release, index = entry
        if before(self.state.time.at(cycle)[1], release[0]):
            self.problem(f"cycle {cycle}: decision names ctx {ctx}, whose END_OF_JOB record of descriptor {index} "
                         f"was issued at cycle {issue} and whose next job is not released")

    def abort_target(self, ctx, cycle):
        """Descriptor that an ABORT write in this cycle hits under the abort rule, None when ignored.

        A dispatched GEMM without an issued record takes the abort. Otherwise a record write in
        progress passes it on to the next pending descriptor of its job, or drops it after an
        END_OF_JOB record, and else the descriptor at the consumer index takes it."""
        issued = {index for c, index in self.issues.get(ctx, []) if c <= cycle}
        running = [index for c, index in self.dispatched.get(ctx, []) if c <= cycle and index not in issued]
        if running:
            return running[-1]
        producer = max([value for c, value in self.producers.get(ctx, []) if c <= cycle], default=0)
        answered = [index for c, index in self.responses.get(ctx, []) if c <= cycle]
        consumer = (answered[-1] + 1) & 0xFFFF if answered else 0
        open_records = [index for c, index in self.issues.get(ctx, []) if c <= cycle and index not in answered]
        if open_records:
            desc = self.descriptors.get((ctx, open_records[-1]))
            if desc is None or desc.end_of_job:
                return None
            consumer = (open_records[-1] + 1) & 0xFFFF
        return consumer if (producer - consumer) & 0xFFFF else None

    def issued_ahead(self, ctx, target, cycle):
        """The target and the descriptors that the abort reaches past it. The trace shows a record
        write at its AW, which comes after the previous record's response, but a descriptor other
        than a GEMM, or one to be SKIPPED, issues while that record is still being written, so the
        abort then applies to the descriptor after it, or to none after an END_OF_JOB."""
        found = {target}
        producer = max([value for c, value in self.producers.get(ctx, []) if c <= cycle], default=0)
        while target is not None and (producer - target) & 0xFFFF:
            desc = self.descriptors.get((ctx, target))
            if desc is None or (desc.type == DESC_GEMM and not self.job_failed_before(ctx, target)):
                break
            target = None if desc.end_of_job else (target + 1) & 0xFFFF
            if target is not None and not (producer - target) & 0xFFFF:
                target = None
            found.add(target)
        return found

    def job_failed_before(self, ctx, index):
        """An earlier descriptor of the same job failed, so this one is retired as SKIPPED."""
        earlier = (index - 1) & 0xFFFF
        while (ctx, earlier) in self.final_status:
            desc = self.descriptors.get((ctx, earlier))
            if desc is None or desc.end_of_job:
                return False
            if self.final_status[(ctx, earlier)] != STATUS_OK:
                return True
            earlier = (earlier - 1) & 0xFFFF
        return False

    def check_abort_rule(self):
        """Every ABORT write hits the descriptor that the abort rule names, and every SW_ABORT record
        comes from such a write. The trace shows dispatches and record issues up to a few cycles after
        the engine sees them, so each write may take the target of any cycle in that margin."""
        explained = set()
        for ctx, writes in sorted(self.abort_writes.items()):
            for write in writes:
                targets = set()
                for delta in range(-1, ABORT_SLACK + 1):
                    targets |= self.issued_ahead(ctx, self.abort_target(ctx, write + delta), write + delta)
                explained |= {(ctx, t) for t in targets if t is not None}
                if None in targets:
                    self.summary.append(f"abort ctx {ctx} at cycle {write} may be ignored, targets "
                                        f"{sorted(t for t in targets if t is not None)}")
                    continue
                self.summary.append(f"abort ctx {ctx} at cycle {write} hits descriptor {sorted(targets)}")
                if not any(self.final_status.get((ctx, t)) == STATUS_SW_ABORT or
                           self.job_failed_before(ctx, t) for t in targets):
                    found = {t: self.final_status.get((ctx, t)) for t in sorted(targets)}
                    self.problem(f"cycle {write}: ABORT of ctx {ctx} hits descriptor {sorted(targets)} under the "
                                 f"abort rule, whose records have status {found}")
        for (ctx, index), status in sorted(self.final_status.items()):
            # a GEMM that needs a failed quadrant is also retired as SW_ABORT
            if status == STATUS_SW_ABORT and (ctx, index) not in explained | self.settings["power_abort"]:
                self.problem(f"ctx {ctx} descriptor {index} retired as SW_ABORT, which no ABORT write hits "
                             f"under the abort rule")

    def check_abort_in_record(self):
        """The case aborts while a record write of the descriptor is open, so that it cannot pass
        without reaching the record-write branch of the rule."""
        for ctx, index in sorted(self.settings["abort_in_record"]):
            writes = self.abort_writes.get(ctx, [])
            issue = [c for c, i in self.issues.get(ctx, []) if i == index]
            response = [c for c, i in self.responses.get(ctx, []) if i == index]
            if not writes or not issue or not response or not issue[0] < writes[0] < response[0]:
                self.problem(f"ABORT of ctx {ctx} at cycle {writes[0] if writes else None} does not fall within "
                             f"the record write of descriptor {index} (issue {issue[:1]}, response {response[:1]})")

    def check_decisions(self):
        """Each decision names a best ready context of a state shortly before it, or of one shortly
        after it whose only difference is a record still on its way."""
        snapshots = sorted(self.snapshots, key=lambda entry: entry[0])
        stamps = [stamp for stamp, _, _ in snapshots]
        for cycle, choice, text in self.pending_decisions:
            lo = bisect.bisect_left(stamps, cycle - DECISION_WINDOW)
            now = bisect.bisect_right(stamps, cycle)
            allowed = [entry for _, entry, _ in snapshots[max(0, lo - 1):now]]
            for stamp, entry, kind in snapshots[now:]:
                if stamp > cycle + RECORD_LAG or kind not in ("record", "record_issue", "decision", "tile_start", "tile_end"):
                    break
                allowed.append(entry)
            if not any((choice is None and empty) or (choice in accepted) for accepted, empty in allowed):
                options = sorted(set().union(*(a for a, _ in allowed))) if allowed else []
                self.problem(f"cycle {cycle}: decision {text}, best ready was one of {options or 'none'}")

    def check_decision_spans(self, events):
        """Every decision from the cycle of a span's start event up to the cycle of its end event names
        the span's context, and the span holds a decision, so that a context that drops out of the
        ready set for a few cycles is seen. Events are counted from the start of the trace."""
        for ctx, start, end, text in self.settings["decisions_name"]:
            if ctx is None or start is None or end is None:
                self.problem(f"cannot read '{text}'")
                continue
            first = self.span_cycle(events, start)
            last = self.span_cycle(events, end)
            if first is None or last is None:
                missing = [mark_text(m) for m, c in ((start, first), (end, last)) if c is None]
                self.problem(f"decisions naming ctx {ctx}: no {' and no '.join(missing)} in the trace")
                continue
            where = f"{mark_text(start)} at cycle {first} and {mark_text(end)} at cycle {last}"
            inside = [(cycle, choice, word) for cycle, choice, word in self.pending_decisions if first <= cycle < last]
            self.summary.append(f"decisions naming ctx {ctx} between {where}: {len(inside)}")
            if not inside:
                self.problem(f"cycle {first}: no decision between {where}, where each must name ctx {ctx}")
            for cycle, choice, word in inside:
                if choice != ctx:
                    self.problem(f"cycle {cycle}: decision {word} between {where}, where each must name ctx {ctx}")

    @staticmethod
    def span_cycle(events, mark):
        event, ctx, count = mark
        seen = 0
        for parts in events:
            if parts[0] != event or (ctx is not None and (len(parts) < 3 or parts[2] != str(ctx))):
                continue
            seen += 1
            if seen == count:
                return int(parts[1])
        return None

    def check_placed_doorbells(self):
        """A context whose doorbell follows a write of its key or of the discipline, and which the case
        makes the best ready context by that write, is named by a decision within the decision bound
        of the doorbell's W handshake."""
        for doorbell, ctx, idle, distance in self.placed_doorbells:
            self.summary.append(f"placed doorbell ctx {ctx} at cycle {doorbell} idle {idle} w_to_w {distance}")
            if ctx not in self.settings["named_at_doorbell"]:
                continue
            named = [cycle for cycle, choice, _ in self.pending_decisions
                     if choice == ctx and doorbell <= cycle <= doorbell + RELEASE_DECISION]
            if not named:
                seen = [(cycle, text) for cycle, _, text in self.pending_decisions
                        if doorbell <= cycle <= doorbell + 2 * RELEASE_DECISION]
                self.problem(f"cycle {doorbell}: doorbell of ctx {ctx}, {idle} idle cycles after the write before "
                             f"it, has no decision naming it within {RELEASE_DECISION} cycles (decisions {seen})")
        wanted = self.settings["named_at_doorbell"] - {ctx for _, ctx, _, _ in self.placed_doorbells}
        if wanted:
            self.problem(f"no placed doorbell of ctx {sorted(wanted)} in the trace")

    def on_record(self, cycle, parts):
        s = self.state
        ctx = int(parts[2])
        index = int(parts[3])
        status = int(parts[4])
        key = (ctx, index)
        desc = self.descriptors.get(key)
        wanted = self.settings["expect_status"].get(key)
        if wanted is not None and status != wanted:
            self.problem(f"cycle {cycle}: ctx {ctx} descriptor {index} status {status}, expected {wanted}")
        if desc is not None and desc.type == DESC_GEMM and status == STATUS_OK and desc.tiles and \
                self.started.get(key, 0) not in (0, desc.tiles):
            self.problem(f"cycle {cycle}: ctx {ctx} descriptor {index} completed after "
                         f"{self.started.get(key, 0)} of {desc.tiles} tiles")
        if status == STATUS_SW_ABORT:
            self.check_abort_tiles(cycle, key)
        if self.resume_held.get(ctx) == key:
            del self.resume_held[ctx]
        if key in self.preempted:
            entry = self.preempted.pop(key)
            if status == STATUS_OK:
                self.problem(f"cycle {cycle}: ctx {ctx} descriptor {index} completed without resuming after "
                             f"the dispatch of ctx {entry['by']} at cycle {entry['cycle']}")
        if len(parts) >= 6:
            self.check_miss(cycle, ctx, index, int(parts[5]), int(parts[6]) if len(parts) >= 7 else None)
        self.responses.setdefault(ctx, []).append((cycle, index))
        s.record(ctx, self.last_index.get(ctx, index) == index, cycle)
        if self.current == key:
            self.stop_after = None
        self.last_decision.pop(ctx, None)
        if self.ended.get(ctx, (None, None, None))[2] == index:
            del self.ended[ctx]

    def check_abort_tiles(self, cycle, key):
        """An aborted descriptor starts no tile after the ABORT write that retired it."""
        writes = [w for w in self.abort_writes.get(key[0], []) if w <= cycle]
        if not writes:
            return
        late = [t for t in self.tile_starts.get(key, []) if t > writes[-1] + ABORT_SLACK]
        if late:
            self.problem(f"cycle {late[0]}: ctx {key[0]} descriptor {key[1]} started {len(late)} tiles after "
                         f"the ABORT write at cycle {writes[-1]}, and was retired as SW_ABORT")

    def check_loads_in_flight(self, key):
        """The case aborts a descriptor while its first-tile loads are under way, so read beats of those
        lines must arrive on both sides of the ABORT write."""
        desc = self.descriptors.get(key)
        writes = self.abort_writes.get(key[0], [])
        if desc is None or not writes:
            self.problem(f"ctx {key[0]} descriptor {key[1]}: no ABORT write or no descriptor to check loads against")
            return
        beats = sorted(beat for line in desc.first_tile_lines() for beat in self.read_beats.get(line, []))
        abort = writes[0]
        early = sum(1 for beat in beats if beat <= abort)
        late = len(beats) - early
        self.summary.append(f"abort ctx {key[0]} descriptor {key[1]} at cycle {abort}: {early} first-tile beats "
                            f"before, {late} after")
        if not early or not late:
            self.problem(f"cycle {abort}: ABORT of ctx {key[0]} did not land while the first-tile loads of descriptor "
                         f"{key[1]} were under way ({early} beats before it, {late} after)")

    def memory_settings(self):
        """Settings of the testbench's memory from tb.cfg beside the trace, None when it is missing."""
        path = os.path.join(self.directory, "tb.cfg")
        if not os.path.exists(path):
            return None
        settings = {}
        with open(path) as f:
            for line in f:
                parts = line.split()
                if len(parts) == 2 and parts[1].lstrip("-").isdigit():
                    settings[parts[0]] = int(parts[1])
        return settings

    def job_members(self, key):
        """Descriptors of the job of a descriptor, in ring order, as far as the stimulus holds them."""
        ctx, index = key
        members = [key]
        earlier = (index - 1) & 0xFFFF
        while (ctx, earlier) in self.descriptors and not self.descriptors[(ctx, earlier)].end_of_job:
            members.insert(0, (ctx, earlier))
            earlier = (earlier - 1) & 0xFFFF
        later = index
        while (ctx, later) in self.descriptors and not self.descriptors[(ctx, later)].end_of_job and \
                (ctx, (later + 1) & 0xFFFF) in self.descriptors:
            later = (later + 1) & 0xFFFF
            members.append((ctx, later))
        return members

    def stop_window(self, key, phase, what):
        """Cycles in which a GEMM that a decision for a strictly better context has stopped is still
        draining its last started tile, or is surely suspended, as a dict with the cycles it is taken
        from, or None after a problem. Both windows open at the later of that decision and the end of
        the GEMM's last tile before the next job's first tile, and close at that first tile. The
        draining window closes no later than the write latency after that tile's end, before the
        store of the tile's block can have its response, so every tile must end a block (Mb = Nb = 1
        and no K chunks). The suspended window opens no earlier than SUSPEND_DONE_BOUND after that
        tile's end, with any write latency above 4 cycles added, and after the last read beat of the
        job's operands, and it needs a memory without stalls."""
        ctx, index = key
        memory = self.memory_settings()
        job = self.job_members(key)
        starts = [(cycle, position) for position, (cycle, owner) in enumerate(self.tile_log) if owner in job]
        if phase not in ("draining", "suspended") or not starts or memory is None or "write_latency" not in memory:
            self.problem(f"ctx {ctx} descriptor {index}: no tile, no write latency in tb.cfg or no phase '{phase}' "
                         f"to place the {what} in")
            return None
        fields = self.descriptors[key].fields
        chunked = fields.get("kc", 0) in range(1, fields.get("k", 0))
        if phase == "draining" and (chunked or fields.get("mb", 1) != 1 or fields.get("nb", 1) != 1):
            self.problem(f"ctx {ctx} descriptor {index}: a draining {what} is placed against the store of the "
                         f"last tile's block, and the GEMM does not store a block at every tile")
            return None
        if phase == "suspended" and memory.get("backpressure", 0):
            self.problem(f"ctx {ctx} descriptor {index}: a suspended {what} is placed against stores at a fixed "
                         f"write latency, and the memory stalls {memory['backpressure']} % of cycles")
            return None
        first = starts[0][0]
        after = [cycle for cycle, owner in self.tile_log if cycle > first and owner not in job]
        stop = self.stops.get(key)
        if not after or stop is None:
            self.problem(f"ctx {ctx} descriptor {index}: no decision for a better context "
                         f"({stop}) or no first tile of another job after its first tile")
            return None
        next_start = after[0]
        last_start, position = [start for start in starts if start[0] < next_start][-1]
        last_end = self.tile_ends[position] if position < len(self.tile_ends) else None
        if last_end is None or last_end > next_start:
            self.problem(f"ctx {ctx} descriptor {index}: its tile started at cycle {last_start} has no end "
                         f"before the next job's first tile at cycle {next_start}")
            return None
        if phase == "draining":
            low, high = max(last_end, stop), min(last_end + memory["write_latency"], next_start)
        else:
            slowest = max(memory["write_latency"], memory.get("write_latency_max", 0))
            lines = set()
            for member in job:
                lines |= operand_lines(self.descriptors[member])
            beats = [beat for line in lines for beat in self.read_beats.get(line, []) if beat <= next_start]
            low, high = max([last_end + SUSPEND_DONE_BOUND + max(0, slowest - 4), stop] + beats), next_start
        return {"low": low, "high": high, "first": first, "stop": stop, "last_start": last_start,
                "last_end": last_end, "next_start": next_start}

    def check_overrun_window(self, key, phase):
        """The budget of the GEMM's job, with OVERRUN_ABORT, passes inside a window of stop_window,
        where up to the next job's first tile the overrun is BUDGET cycles after the job's first
        tile."""
        ctx, index = key
        budget = self.settings["overrun_budget"].get(ctx)
        if budget is None:
            self.problem(f"ctx {ctx} descriptor {index}: no budget with OVERRUN_ABORT to place the overrun in")
            return
        window = self.stop_window(key, phase, "overrun")
        if window is None:
            return
        low, high = window["low"], window["high"]
        overrun = window["first"] + budget
        self.summary.append(f"overrun ctx {ctx} descriptor {index} at cycle {overrun}, {phase} from {low} to {high} "
                            f"(first tile {window['first']}, stop {window['stop']}, last tile {window['last_start']} "
                            f"to {window['last_end']}, next job {window['next_start']})")
        if not low + OVERRUN_MARGIN <= overrun <= high - OVERRUN_MARGIN:
            self.problem(f"cycle {overrun}: overrun of ctx {ctx} descriptor {index} outside its {phase} window "
                         f"from cycle {low} to {high} with a margin of {OVERRUN_MARGIN}")

    def check_abort_window(self, key, phase):
        """The first ABORT write to the context after the GEMM's first tile lands inside a window of
        stop_window, with the same margin as an overrun. A suspended GEMM is suspended by the
        dispatch of another context, so that window also opens no earlier than that dispatch."""
        ctx, index = key
        window = self.stop_window(key, phase, "ABORT")
        if window is None:
            return
        low, high = window["low"], window["high"]
        if phase == "suspended":
            suspending = [cycle for other, cycles in self.dispatches.items() if other != ctx for cycle in cycles
                          if window["stop"] <= cycle <= window["next_start"]]
            low = max([low, min(suspending, default=high)])
        writes = [write for write in self.abort_writes.get(ctx, []) if write > window["first"]]
        if not writes:
            self.problem(f"ctx {ctx} descriptor {index}: no ABORT write after its first tile at cycle "
                         f"{window['first']}")
            return
        abort = writes[0]
        self.summary.append(f"abort ctx {ctx} descriptor {index} at cycle {abort}, {phase} from {low} to {high} "
                            f"(first tile {window['first']}, stop {window['stop']}, last tile {window['last_start']} "
                            f"to {window['last_end']}, next job {window['next_start']})")
        if not low + OVERRUN_MARGIN <= abort <= high - OVERRUN_MARGIN:
            self.problem(f"cycle {abort}: ABORT of ctx {ctx} descriptor {index} outside its {phase} window "
                         f"from cycle {low} to {high} with a margin of {OVERRUN_MARGIN}")

    def job_charge(self, job, finish):
        """Cycles charged to a job by the budget rule when it finishes at the given cycle: each run
        of the job counts from its first tile to the first tile of the next job, or to the finish.
        Returns the charge, the number of runs, and the next job's first tile after the job's last
        tile, None when there is none."""
        charge, runs, run_start = 0, 0, None
        last = max(cycle for cycle, owner in self.tile_log if owner in job)
        for cycle, owner in self.tile_log:
            if owner in job:
                if run_start is None:
                    run_start, runs = cycle, runs + 1
            elif run_start is not None:
                charge += max(0, min(cycle, finish) - run_start)
                run_start = None
                if cycle > last:
                    return charge, runs, cycle
        if run_start is not None:
            charge += max(0, finish - run_start)
        return charge, runs, None

    def check_within_budget(self, key, point):
        """The job of the descriptor is charged below its BUDGET by at least OVERRUN_MARGIN. The job
        is taken to finish at the record AW of its last descriptor, the latest cycle at which it can
        have finished. BUDGET is the value written last before the doorbell that made the job
        pending, and a write while the job is pending cannot be placed, so it fails.

        The point names the wrong charge that the case is written to expose, which must pass BUDGET
        by the margin, so that the case cannot pass without reaching it. For 'retired' the job's
        record AW comes before the next job's first tile, and a count that ran on to that tile would
        pass. For 'arrival' the job is rung after the record AW of its context's previous job and
        before the next job's first tile after that job's last tile. A count that also charged the
        job from that doorbell to that first tile stays below BUDGET there, while the job waits, and
        passes it before the job's last tile starts, while the job runs."""
        ctx, index = key
        job = self.job_members(key)
        first_index, last_index = job[0][1], job[-1][1]
        starts = [cycle for cycle, owner in self.tile_log if owner in job]
        finish = [cycle for cycle, number in self.issues.get(ctx, []) if number == last_index]
        rung = [cycle for cycle, value in self.producers.get(ctx, []) if 0 < (value - first_index) & 0xFFFF < 0x8000]
        if point not in ("retired", "arrival") or not starts or not finish or not rung:
            self.problem(f"ctx {ctx} descriptor {index}: no point '{point}', no tile, no record issue of descriptor "
                         f"{last_index} or no doorbell to check its budget against")
            return
        finish, rung = finish[0], rung[0]
        writes = self.budget_writes.get(ctx, [])
        budget = ([value for cycle, value in writes if cycle <= rung] or [self.settings["budget"].get(ctx, 0)])[-1]
        moved = [cycle for cycle, _ in writes if rung < cycle <= finish]
        if moved or not budget:
            self.problem(f"ctx {ctx} descriptor {index}: BUDGET written at cycle {moved[:1]} while the job was "
                         f"pending, or no budget ({budget})")
            return
        charge, runs, next_start = self.job_charge(job, finish)
        self.summary.append(f"budget ctx {ctx} descriptor {index} charged {charge} of BUDGET {budget} over {runs} "
                            f"runs (first tile {starts[0]}, record issue {finish}, next job {next_start}, "
                            f"doorbell {rung})")
        if charge + OVERRUN_MARGIN > budget:
            self.problem(f"ctx {ctx} descriptor {index}: job charged {charge} cycles, not below BUDGET {budget} by "
                         f"{OVERRUN_MARGIN}")

        if point == "retired":
            later = [cycle for cycle, owner in self.tile_log if cycle > starts[-1] and owner not in job]
            wrong = self.job_charge(job, later[0])[0] if later and finish < later[0] else None
            reached = wrong is not None and wrong >= budget + OVERRUN_MARGIN
            text = (f"record AW at cycle {finish}, next job's first tile at cycle {later[:1]}, and a count "
                    f"up to that tile of {wrong}")
        else:
            previous = self.job_members((ctx, (first_index - 1) & 0xFFFF))
            issued = [cycle for cycle, number in self.issues.get(ctx, []) if number == previous[-1][1]]
            ends = [cycle for cycle, owner in self.tile_log if owner in previous]
            later = [cycle for cycle, owner in self.tile_log if ends and cycle > ends[-1] and owner not in previous]
            placed = bool(issued and later) and issued[0] < rung < later[0]
            waited = later[0] - rung if placed else None
            wrong = waited + self.job_charge(job, starts[-1])[0] if placed else None
            reached = placed and waited + OVERRUN_MARGIN <= budget <= wrong - OVERRUN_MARGIN
            text = (f"doorbell at cycle {rung}, previous record AW at cycle {issued[:1]}, next job's first tile "
                    f"at cycle {later[:1]}, and a count from the doorbell of {waited} there and {wrong} at the "
                    f"last tile start {starts[-1]}")
        self.summary.append(f"budget ctx {ctx} descriptor {index} {point}: {text}")
        if not reached:
            self.problem(f"ctx {ctx} descriptor {index}: {text}, against BUDGET {budget} with a margin of "
                         f"{OVERRUN_MARGIN}, so the case does not reach its point '{point}'")

    def check_timed_aborts(self):
        """A timed ABORT must have landed at its dispatch plus the offset, or the case missed its point."""
        for w_cycle, ctx, offset in self.timed_aborts:
            if w_cycle - offset not in self.dispatches.get(ctx, set()):
                self.problem(f"cycle {w_cycle}: ABORT of ctx {ctx} timed {offset} cycles after a dispatch, "
                             f"but no dispatch of ctx {ctx} is at cycle {w_cycle - offset}")
            else:
                self.summary.append(f"abort ctx {ctx} at cycle {w_cycle}, {offset} cycles after its dispatch")

    def check_miss(self, cycle, ctx, index, miss, stamp):
        s = self.state
        if ctx not in s.job_start and not (s.periodic(ctx) and ctx in s.release):
            return
        deadline = s.held_deadline(ctx)
        lo, hi = s.time.at(cycle)
        if stamp is not None:
            # the record holds the low half of the time base at issue
            full = (hi & ~0xFFFFFFFF) | stamp
            if before(hi, full):
                full = (full - (1 << 32)) & TIME_MASK
            lo = hi = full
        surely_late = before(deadline[1], lo)
        surely_on_time = not before(deadline[0], hi)
        if miss and surely_on_time:
            self.problem(f"cycle {cycle}: ctx {ctx} descriptor {index} has DEADLINE_MISS before its deadline")
        if not miss and surely_late:
            self.problem(f"cycle {cycle}: ctx {ctx} descriptor {index} completed after its deadline "
                         f"without DEADLINE_MISS")

    def on_idle(self, parts):
        start_ps, end_ps, quiet, powered = int(parts[3]), int(parts[4]), int(parts[5]), int(parts[6])
        dump = os.path.join(self.directory, "idle.vcd")
        changes, names, signals = count_changes(dump, start_ps, end_ps)
        # the simulator keeps dumping to the end of the run, so the file is not kept
        if os.path.exists(dump):
            os.remove(dump)
        self.summary.append(f"idle cycles {int(parts[2]) - int(parts[1])} powered {powered:04b} "
                            f"signals {signals} changes {changes}")
        if signals == 0:
            self.problem("idle window: no array or post-processing signal in the dump")
        elif quiet and changes:
            self.problem(f"idle window: {changes} value changes in the array and post-processing, "
                         f"first in {', '.join(names[:4])}")
        elif not quiet and not changes:
            self.problem("idle window: no activity seen in a window that overlaps a job")
        wanted = self.settings["idle_powered"]
        if wanted is not None and powered != wanted:
            self.problem(f"idle window: quadrants {powered:04b} powered throughout, expected {wanted:04b}")
        self.idle.append(quiet)

    def run(self, path):
        s = self.state
        events = parse(path)
        run_index = 0
        issued = {}
        answered = {}
        sem_regs = range(SEM_REGS, self.state.offsets["MAR_CTX_BASE"])
        for parts in events:
            if parts[0] == "reset":
                run_index += 1
                issued = {}
                answered = {}
            elif parts[0] == "write" and int(parts[2]) in sem_regs:
                self.sem_written.add((run_index, (int(parts[2]) - sem_regs.start) // 4))
            elif parts[0] == "record_issue":
                issued.setdefault(int(parts[2]), []).append(int(parts[1]))
            elif parts[0] == "dispatch":
                self.dispatch_cycles.setdefault((run_index, int(parts[2])), []).append(int(parts[1]))
            elif parts[0] == "record":
                ctx = int(parts[2])
                self.final_status[(ctx, int(parts[3]))] = int(parts[4])
                # records of a context are issued one at a time, in ring order
                if issued.get(ctx):
                    self.record_issued[(run_index, ctx, int(parts[3]))] = issued[ctx].pop(0)
                    # a SEM_SIGNAL, also a SKIPPED one, adds once the records before it are written
                    desc = self.descriptors.get((ctx, int(parts[3])))
                    if desc is not None and desc.type == DESC_SEM_SIGNAL:
                        self.signals.setdefault((run_index, desc.fields.get("sem", 0)), []).append(
                            (answered.get(ctx, 0), self.record_issued[(run_index, ctx, int(parts[3]))]))
                answered[ctx] = int(parts[1])
        for parts in events:
            kind, cycle = parts[0], int(parts[1])
            if kind not in ("rbeat", "ar"):
                self.settle_releases(cycle, kind == "decision")
            if kind == "reset":
                self.run_index += 1
                s.reset(cycle)
                self.history = []
                self.releases = []
                self.current = None
                self.preempted = {}
                self.resume_held = {}
                self.waiting_first = {}
                self.stop_after = None
                self.better_by = None
                self.ended = {}
                # a reset in traffic leaves tiles of the first run that the second run starts again
                self.last_tile_end = None
                self.last_decision = {}
                self.preempt_decision = {}
                for table in (self.dispatched, self.issues, self.responses, self.producers, self.started,
                              self.tile_starts, self.last_index, self.dispatches, self.abort_writes,
                              self.tile_log, self.tile_ends, self.stops, self.budget_writes):
                    table.clear()
            elif kind == "write":
                if int(parts[2]) == self.state.offsets["MAR_REG_DISCIPLINE"]:
                    self.discipline_write = cycle
                self.note_abort(cycle, int(parts[2]), int(parts[3]))
                self.note_budget(cycle, int(parts[2]), int(parts[3]))
                s.write(cycle, int(parts[2]), int(parts[3]))
                if int(parts[2]) in (self.state.offsets["MAR_REG_TIME_LO"], self.state.offsets["MAR_REG_PRESCALER"]):
                    self.releases = []
            elif kind == "doorbell":
                self.producers.setdefault(int(parts[2]), []).append((cycle, int(parts[3])))
                s.doorbell(cycle, int(parts[2]), int(parts[3]))
            elif kind == "record_issue":
                self.on_record_issue(cycle, int(parts[2]))
            elif kind == "record":
                self.changed[int(parts[2])] = cycle
                self.on_record(cycle, parts)
            elif kind == "abort_at_dispatch":
                self.timed_aborts.append((cycle, int(parts[2]), int(parts[3])))
                continue
            elif kind == "write_before_doorbell":
                self.placed_doorbells.append((cycle, int(parts[2]), int(parts[3]), int(parts[4])))
                continue
            elif kind == "dispatch":
                self.dispatches.setdefault(int(parts[2]), set()).add(cycle)
                if self.current is not None:
                    self.changed[self.current[0]] = cycle
                self.changed[int(parts[2])] = cycle
                self.on_dispatch(cycle, int(parts[2]))
            elif kind == "decision":
                self.on_decision(cycle, parts)
            elif kind == "tile_start":
                if self.current is not None:
                    self.changed[self.current[0]] = cycle
                self.on_tile_start(cycle)
            elif kind == "tile_end":
                self.last_tile_end = cycle
                self.tile_ends.append(cycle)
                self.tile_open = False
            elif kind == "rbeat":
                self.read_beats.setdefault(int(parts[2]), []).append(cycle)
                continue
            elif kind == "pwr":
                ack = int(parts[3])
                for q in range(4):
                    if ack >> q & 1 and not self.pwr_ack >> q & 1:
                        self.pwr_rise[q] = cycle
                self.pwr_ack = ack
                continue
            elif kind == "idle":
                self.on_idle(parts)
                continue
            elif kind == "regread":
                self.on_sample(parts)
                continue
            else:
                continue
            s.update_ready_since(cycle)
            self.arm_releases(cycle)
            self.snapshots.append((cycle, s.acceptable(cycle), kind))
        self.check_decisions()
        self.check_decision_spans(events)
        self.check_placed_doorbells()
        self.check_timed_aborts()
        self.check_abort_rule()
        self.check_abort_in_record()
        for key, wanted in sorted(self.settings["expect_tiles"].items()):
            if len(self.tile_starts.get(key, [])) != wanted:
                self.problem(f"ctx {key[0]} descriptor {key[1]} started {len(self.tile_starts.get(key, []))} tiles, "
                             f"the case expects {wanted}")
        for key in sorted(self.settings["loads_in_flight"]):
            self.check_loads_in_flight(key)
        for key, phase in sorted(self.settings["overrun_window"].items()):
            self.check_overrun_window(key, phase)
        for key, phase in sorted(self.settings["abort_window"].items()):
            self.check_abort_window(key, phase)
        for key, point in sorted(self.settings["within_budget"].items()):
            self.check_within_budget(key, point)
        wanted_samples = self.settings["samples"]
        if wanted_samples is not None and self.samples != wanted_samples:
            self.problem(f"{self.samples} register reads checked, the case makes {wanted_samples}")
        wanted = self.settings["preemptions"]
        if wanted is not None and self.resumed != wanted:
            self.problem(f"{self.resumed} preemptions resumed, the case expects {wanted}")
        return self.problems


def count_changes(path, start_ps, end_ps):
    """Value changes of the dumped signals in (start, end], ungated clock ports excluded."""
    if not os.path.exists(path):
        return 0, [], 0
    names = {}
    scope = []
    changes = 0
    changed = []
    clocks = set()
    time = 0
    with open(path) as f:
        for line in f:
            if line.startswith("$enddefinitions"):
                break
            parts = line.split()
            if not parts:
                continue
            if parts[0] == "$scope":
                scope.append(parts[2])
            elif parts[0] == "$upscope":
                scope.pop()
            elif parts[0] == "$var":
                code, name = parts[3], parts[4]
                path_name = ".".join(scope + [name])
                if "u_array" in scope or "u_post" in scope:
                    names.setdefault(code, path_name)
                    if name == "clk":
                        clocks.add(code)
        for line in f:
            if line.startswith("#"):
                time = int(line[1:])
                continue
            if time <= start_ps or time > end_ps:
                continue
            line = line.strip()
            if not line or line.startswith("$"):
                continue
            code = line.split()[1] if line[0] in "br" else line[1:]
            if code in names and code not in clocks:
                changes += 1
                if len(changed) < 8 and names[code] not in changed:
                    changed.append(names[code])
    return changes, changed, len(names) - len(clocks)


def check_trace(path, meta=None, offsets=None):
    """Check every decision, dispatch, tile and record of a trace; returns a list of problems."""
    checker = Checker(path, offsets or header_offsets())
    problems = checker.run(path)
    if meta is not None and meta.get("sched_check") and checker.decisions == 0:
        problems.append("no decisions in the trace")
    with open(os.path.join(checker.directory, "sched.txt"), "w") as f:
        f.write("\n".join(checker.summary + problems) + "\n")
    return problems


def main():
    problems = check_trace(sys.argv[1])
    for problem in problems:
        print(problem)
    print("FAIL schedule" if problems else "PASS schedule")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
