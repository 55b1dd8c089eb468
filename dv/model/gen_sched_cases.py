import json
import os
import sys

import numpy as np

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
CASES_SMALL = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases_small")
EOJ = ["eoj"]
EOJ_IRQ = ["eoj", "irq"]

ENABLE = 1
PERIODIC = 2
OVERRUN_ABORT = 4

ST_OK = 0
ST_DECODE_ERROR = 1
ST_BUDGET_ABORT = 3
ST_SW_ABORT = 4
ST_SKIPPED = 5

CTX_BASE = 0x800
CTX_STRIDE = 0x40
CTX_PRIORITY = 0x14
CTX_PERIOD = 0x18
CTX_ABORT = 0x34
REG_DISCIPLINE = 0x00C
DISCIPLINE_CODES = {"fp": 0, "rm": 1}

# a budget counts from the job's first tile start, so within that tile the count is known from the
# trace alone; budget_preempt_same_tile_* pass it 800 cycles into a first tile of 1,024 k-steps
BOUNDARY_BUDGET = 800

# review_e6_overrun_at_resume suspends a job of three tiles of 4,096 k-steps in its first tile, so it
# saves the 4,096 cycles of that tile and the wait for the preemptor's first tile, which the
# specification does not bound and which took up to about 700 cycles on the engines run; the budget
# then passes well inside the first tile after the resumption
E6_BUDGET = 6000

# period of the standby context in pool_s1_standby_kept. Context 11 is rung at the record of the
# first job of context 5. On main's simulator with 300-cycle write latency the last tile of context
# 11 ended about 13,020 cycles after the first release of context 5, and its record followed about
# 1,650 cycles later, so the second release falls about 580 cycles after that tile end, while
# context 12 runs and context 11 still stores.
S1_PERIOD = 13600

# Relative deadlines of the pending_deadline_* cases. The second GEMM of the job is rung one cycle
# after the AW of the first GEMM's record, while the first is still pending, so the job keeps the
# deadline of its first doorbell. On main's simulator the second record came 1,231 ticks after the
# second doorbell and 2,467 after the first (695 and 1,395 on the small configuration), and the
# first record 1,232 ticks after the first doorbell (695), so each value lies well inside both.
PENDING_DEADLINE = 1850
PENDING_DEADLINE_SMALL = 1045

# Budgets of the small_budget_preempt_* cases. On main's simulator context 0 ran 556 cycles from its
# first tile to context 1's first tile, and its resumed tiles started 0, 40, 80, 300, 340 and 380
# cycles after the first of them, with its record issued 490 cycles after it. The count therefore
# passes PREEMPT_BUDGET 249 cycles into the resumed run, after three resumed tiles and well before the
# fourth. A count ended at context 0's suspended done instead stays below it up to the last tile
# start, because that done came at most 374 cycles after the first tile (BUDGET_ABORT came at 674 only
# after a seventh tile). PREEMPT_BUDGET_OK lies above the 1,046 cycles that the job can be charged and
# below the 1,868 cycles from its first tile to its last tile start.
PREEMPT_BUDGET = 805
PREEMPT_BUDGET_OK = 1450

# Budgets of the stopped_budget_cases, whose count must pass after context 0 has been stopped
# at the end of its third tile and before context 1's first tile, where the count ends. Each case
# checks its window from the trace (sched overrun_window). On main's simulator, counted from
# context 0's first tile, the third tile ended at 1,299 cycles and context 1's first tile came at
# 3,693 with 4-cycle write latency and at 5,214 with 1,000. The draining window is therefore 1,299
# to 2,299, before the store of the third block can have its response, and the suspended one 2,019
# to 3,693, from 720 cycles after that tile's end. On the small configuration the tile ended at
# 1,271 and context 1 started at 8,608, so the suspended window is 1,991 to 8,608.
DRAINING_BUDGET = 1800
SUSPENDED_BUDGET = 2850
SUSPENDED_BUDGET_SMALL = 5300

# Budgets of the retired_budget_cases. Context 0 is stopped after three tiles and retired while it
# drains or is suspended, long before context 1's first tile, which its reads at 300-cycle latency
# hold back, so that a count ended at the retirement stays below BUDGET and one that runs on to that
# tile passes it (sched within_budget). On the simulator of this release, counted from context 0's
# first tile, the ABORT placed 700 cycles after context 1's dispatch came at 2,291, the record AW at
# 2,305 and context 1's first tile at 3,693 (2,563, 2,579 and 8,608 on the small configuration).
# The ABORT placed 100 cycles after the third tile's end came at 1,406, inside the 200-cycle store of
# its block, and the record AW at 1,997. In the *_next_job cases the overrun retires context 0, its
# second job is rung 817 cycles before context 1's first tile (3,390 on the small configuration),
# and that job took 974 cycles from its first tile to its second and 1,198 to its record AW (6,140
# and 6,250). Its new BUDGET lies above its own count and below that doorbell's distance to context
# 1's first tile plus its first tile's run, so a job charged from its doorbell is stopped before its
# second tile. Each value lies near the middle of its range.
RETIRED_BUDGETS = {"full": {"suspended": 3000, "abort_delay": 700, "overrun": SUSPENDED_BUDGET,
                            "next_job": 1500, "draining": 2850, "drain_delay": 100},
                   "small": {"suspended": 5600, "abort_delay": 1000, "overrun": SUSPENDED_BUDGET_SMALL,
                             "next_job": 7900}}


def gemm(m, n, k, flags=EOJ, **options):
    return dict({"type": "gemm", "m": m, "n": n, "k": k, "flags": flags}, **options)


def context(ctx, descriptors, **fields):
    return dict({"ctx": ctx, "descriptors": descriptors}, **fields)


def case(name, seed, contexts, **extra):
    return dict({"name": name, "seed": seed, "contexts": contexts, "sched_check": True}, **extra)


def periodic_cases():
    out = []
    # four rates, deadlines equal to the periods, three hyperperiods of 12,000 ticks
    rates = ((2, 3000, 3, gemm(32, 32, 128, EOJ)),
             (7, 4000, 2, gemm(64, 32, 64, EOJ)),
             (12, 6000, 1, gemm(64, 64, 64, EOJ)),
             (25, 12000, 0, gemm(96, 64, 128, EOJ, trans_b=1)))
    for discipline in ("fp", "rm", "edf"):
        contexts = []
        for ctx, period, priority, job in rates:
            jobs = 3 * 12000 // period
            contexts.append(context(ctx, [dict(job) for _ in range(jobs)], priority=priority, period=period,
                                    deadline=period, control=ENABLE | PERIODIC, ring_log2=4))
        extra = {}
        if discipline == "fp":
            # under fixed priority against the rates, context 2 waits for 2,304 beats of the other
            # jobs' strips, more than its 3,000-tick deadline holds at the memory's stall rate, so
            # whether a deadline passes depends on the engine's speed, which the specification does
            # not bound; the discipline model checks DEADLINE_MISS against each record's time stamp
            extra = {"err_care": 0xD}
            for spec in contexts:
                spec["deadline_miss"] = "either"
        out.append(case(f"periodic_4ctx_{discipline}", 200 + len(out), contexts, discipline=discipline,
                        max_cycles=150000, **extra))
    return out


def long_job(flags=EOJ_IRQ, **options):
    # eight tiles of 1,024 k-steps
    return gemm(128, 64, 1024, flags, **options)


def preemption_cases():
    out = []

    # a periodic release with its first tile staged ahead by the lead time
    contexts = [context(5, [gemm(32, 32, 64, EOJ) for _ in range(3)], priority=0, period=4000, deadline=4000,
                        control=ENABLE | PERIODIC),
                context(11, [long_job()], priority=6)]
    out.append(case("preempt_release_k1024", 210, contexts, prologue=["reg LEAD_TIME 2000", "sched standby 5", "sched preemptions 2"],
                    max_cycles=100000))

    # a doorbell in the middle of the fourth tile
    contexts = [context(11, [long_job()], priority=6),
                context(5, [gemm(32, 32, 64, EOJ_IRQ)], priority=0)]
    out.append(case("preempt_doorbell_k1024", 211, contexts,
                    prologue=["defer_doorbell 5 tile_start any 4 300", "sched preemptions 1"], max_cycles=100000))

    # a doorbell during the last tile finds no tile left to stop
    contexts = [context(11, [gemm(64, 32, 1024, EOJ_IRQ)], priority=6),
                context(5, [gemm(32, 32, 64, EOJ_IRQ)], priority=0)]
    out.append(case("preempt_last_tile", 212, contexts,
                    prologue=["defer_doorbell 5 tile_start any 2 200", "sched expect_status 11 0 0",
                              "sched preemptions 0"],
                    max_cycles=100000))

    # review C1: an FP8 and a half-shape preemptor during a full-shape INT8 job
    contexts = [context(3, [gemm(32, 32, 64, EOJ, fmt_a="e4m3", fmt_b="e5m2", out="fp32") for _ in range(2)],
                        priority=0, period=4000, deadline=4000, control=ENABLE | PERIODIC),
                context(4, [gemm(32, 64, 96, EOJ, shape="half") for _ in range(2)],
                        priority=1, period=7000, deadline=7000, control=ENABLE | PERIODIC),
                context(20, [long_job()], priority=6)]
    out.append(case("review_c1_int8_by_fp8_and_half", 213, contexts,
                    prologue=["reg LEAD_TIME 2500", "sched standby 3", "sched standby 4", "sched preemptions 2"], max_cycles=100000))

    # review C1: FP8 preempting FP8
    contexts = [context(3, [gemm(32, 32, 64, EOJ, fmt_a="e5m2", fmt_b="e5m2", out="e4m3") for _ in range(2)],
                        priority=0, period=4000, deadline=4000, control=ENABLE | PERIODIC),
                context(20, [long_job(fmt_a="e4m3", fmt_b="e4m3", out="fp32")], priority=6)]
    out.append(case("review_c1_fp8_by_fp8", 214, contexts, prologue=["reg LEAD_TIME 2500", "sched standby 3", "sched preemptions 1"],
                    max_cycles=100000))

    # review C5: equal keys with K chunks, one suspended, resume in context order
    contexts = [context(1, [gemm(32, 32, 64, EOJ) for _ in range(2)], priority=0, period=3000, deadline=3000,
                        control=ENABLE | PERIODIC),
                context(3, [long_job(kc=256)], priority=5),
                context(6, [long_job(kc=256, out="int32")], priority=5)]
    out.append(case("review_c5_equal_keys_resume", 216, contexts, prologue=["reg LEAD_TIME 2000", "sched standby 1", "sched preemptions 1"],
                    max_cycles=150000))

    # review C6: two would-be preemptors inside a 7,000-tick lead time during the benchmark's first M block
    contexts = [context(1, [gemm(32, 32, 64, EOJ) for _ in range(2)], priority=0, period=5000, deadline=5000,
                        control=ENABLE | PERIODIC),
                context(2, [gemm(32, 32, 64, EOJ) for _ in range(2)], priority=1, period=8000, deadline=8000,
                        control=ENABLE | PERIODIC),
                context(0, [gemm(256, 256, 1024, EOJ_IRQ, trans_b=1, nb=4)], priority=6)]
    out.append(case("review_c6_two_preemptors", 215, contexts,
                    prologue=["reg LEAD_TIME 7000", "sched standby 1", "sched standby 2", "sched preemptions 2"],
                    memory={"read_latency": 200, "write_latency": 200, "backpressure": 0, "reorder": 1,
                            "interleave": 0},
                    max_cycles=400000))
    return out


def scheduling_cases():
    out = []

    # deadline ties: pairs of contexts rung within one tick with equal relative deadlines
    contexts = []
    for ctx, deadline in ((6, 500), (2, 500), (9, 300), (4, 300), (13, 800), (1, 800)):
        contexts.append(context(ctx, [gemm(64, 64, 256, EOJ), gemm(32, 32, 32, EOJ_IRQ)], deadline=deadline))
    out.append(case("sched_edf_deadline_ties", 220, contexts, discipline="edf", prescaler=4095, max_cycles=150000))

    # time base and periodic deadlines across the 48-bit wrap; the aperiodic job's strips alone are
    # 4,096 beats, more than its 4,000-tick deadline, and a periodic job that preempts it first
    # waits for its strip load in progress, so deadlines depend on the engine's speed and
    # DEADLINE_MISS is left to the discipline model
    contexts = [context(3, [gemm(32, 32, 64, EOJ) for _ in range(4)], period=2500, deadline=2000,
                        control=ENABLE | PERIODIC, deadline_miss="either"),
                context(8, [gemm(64, 32, 64, EOJ) for _ in range(3)], period=3500, deadline=3500,
                        control=ENABLE | PERIODIC, deadline_miss="either"),
                context(21, [gemm(64, 64, 512, EOJ_IRQ)], deadline=4000, deadline_miss="either")]
    out.append(case("sched_edf_periodic_wrap", 221, contexts, discipline="edf", time=(1 << 48) - 5000,
                    err_care=0xD, max_cycles=100000))

    # discipline switches while one job runs and others are queued
    contexts = [context(10, [long_job()], priority=7, period=900, deadline=60000),
                context(12, [gemm(32, 32, 64, EOJ_IRQ)], priority=8, period=100, deadline=90000),
                context(14, [gemm(32, 32, 64, EOJ_IRQ)], priority=9, period=1000, deadline=20000)]
    out.append(case("sched_discipline_switch", 222, contexts, discipline="fp",
                    prologue=["after tile_start any 2 100 reg DISCIPLINE 0x1",
                              "after tile_start any 5 100 reg DISCIPLINE 0x2", "sched preemptions 2"],
                    max_cycles=100000))

    # budget overrun with abort, and a following job that runs
    contexts = [context(6, [long_job(flags=[]), gemm(32, 32, 32, EOJ), gemm(32, 32, 32, EOJ_IRQ)],
                        priority=2, budget=3000, control=ENABLE | OVERRUN_ABORT),
                context(9, [gemm(64, 64, 128, EOJ_IRQ)], priority=4)]
    out.append(case("budget_overrun_abort", 223, contexts,
                    prologue=["sched expect_status 6 0 3", "sched expect_status 6 1 5", "sched expect_status 6 2 0",
                              "after record 6 3 0 expect ERR_STATUS 0x1 0x1"],
                    max_cycles=100000))

    # software abort while the job's loads are in flight
    contexts = [context(7, [long_job(flags=[]), gemm(32, 32, 32, EOJ), gemm(32, 32, 32, EOJ_IRQ)], priority=1),
                context(15, [gemm(64, 64, 128, EOJ_IRQ)], priority=3),
                context(23, [gemm(40, 40, 96, EOJ_IRQ)], priority=5)]
    out.append(case("sw_abort_mid_dma", 224, contexts, aborts=[{"ctx": 7, "index": 0}],
                    prologue=["after dispatch 7 1 40 abort 7", "sched expect_status 7 0 4",
                              "sched expect_status 7 1 5", "sched expect_status 7 2 0"],
                    max_cycles=100000))
    return out


# read once every record is written: an aborted descriptor leaves no resume point
RESUME_CLEAR = ["sample_ctx 11 RESUME", "sample_ctx 11 STATUS"]
RESUME_CLEAR_0 = ["sample_ctx 0 RESUME", "sample_ctx 0 STATUS"]


def aborted_job(ctx, priority, first=None, **fields):
    """A long GEMM and a short one in a job that is aborted, then a job that must run normally."""
    descriptors = [first or long_job(flags=[]), gemm(32, 32, 32, EOJ), gemm(32, 32, 64, EOJ_IRQ)]
    return context(ctx, descriptors, priority=priority, **fields)


def abort_cases():
    out = []

    # a suspended context: read its resume point, abort it while the preemptor runs, read it again
    contexts = [aborted_job(11, 6), context(5, [gemm(64, 64, 512, EOJ_IRQ)], priority=0)]
    out.append(case("abort_suspended", 260, contexts, aborts=[{"ctx": 11, "index": 0}], epilogue=RESUME_CLEAR,
                    prologue=["defer_doorbell 5 tile_start any 2 300",
                              "after dispatch 5 1 150 sample_ctx 11 RESUME",
                              "after dispatch 5 1 250 sample_ctx 11 RESUME_TILE",
                              "after dispatch 5 1 350 sample_ctx 11 STATUS",
                              "after dispatch 5 1 600 abort 11",
                              "sched expect_status 11 0 4", "sched expect_status 11 1 5",
                              "sched expect_status 11 2 0"],
                    max_cycles=100000))

    # a context blocked on a SEM_WAIT that is never signalled; the semaphore keeps its value
    contexts = [context(4, [{"type": "wait", "sem": 6, "target": 1}, gemm(32, 32, 64, EOJ),
                            gemm(32, 32, 64, EOJ_IRQ)], priority=2),
                context(9, [gemm(64, 64, 256, EOJ_IRQ)], priority=3)]
    out.append(case("abort_blocked_wait", 261, contexts, aborts=[{"ctx": 4, "index": 0}], sems={"6": 0},
                    prologue=["after cycle any 0 3000 expect_ctx 4 STATUS 0x70 0x50",
                              "after cycle any 0 3500 abort 4",
                              "sched expect_status 4 0 4", "sched expect_status 4 1 5",
                              "sched expect_status 4 2 0"],
                    max_cycles=100000))

    # a pending context behind a better running job, aborted before it is ever dispatched
    contexts = [context(2, [long_job()], priority=1),
                context(8, [gemm(32, 32, 64, []), gemm(32, 32, 64, EOJ), gemm(32, 32, 64, EOJ_IRQ)], priority=5)]
    out.append(case("abort_pending", 262, contexts, aborts=[{"ctx": 8, "index": 0}],
                    prologue=["after dispatch 2 1 1000 expect_ctx 8 STATUS 0x70 0x20",
                              "after dispatch 2 1 2000 abort 8",
                              "sched expect_status 8 0 4", "sched expect_status 8 1 5",
                              "sched expect_status 8 2 0"],
                    max_cycles=100000))

    # ABORT written while a record write is open: the record stands and the abort moves on to the
    # next descriptor of the job (context 3). After an END_OF_JOB record it is ignored while the next
    # job waits for its release (context 6), and it hits the next job's GEMM once that has been
    # dispatched (context 10).
    contexts = [context(3, [gemm(32, 32, 64, []), gemm(32, 32, 64, EOJ), gemm(32, 32, 64, EOJ_IRQ)], priority=1),
                context(6, [gemm(32, 32, 64, EOJ), gemm(32, 32, 64, EOJ_IRQ)], priority=2, period=30000,
                        control=ENABLE | PERIODIC),
                context(10, [gemm(32, 32, 64, EOJ), gemm(32, 32, 64, EOJ), gemm(32, 32, 64, EOJ_IRQ)], priority=3)]
    out.append(case("abort_during_record", 263, contexts,
                    aborts=[{"ctx": 3, "index": 1}, {"ctx": 10, "index": 1}],
                    memory={"write_latency": 200},
                    prologue=["after record_issue 3 1 0 abort 3", "after record_issue 6 1 0 abort 6",
                              "after dispatch 10 2 0 abort 10",
                              "sched abort_in_record 3 0", "sched abort_in_record 6 0", "sched abort_in_record 10 0",
                              "sched expect_status 3 0 0", "sched expect_status 3 1 4",
                              "sched expect_status 3 2 0", "sched expect_status 6 0 0",
                              "sched expect_status 6 1 0", "sched expect_status 10 0 0",
                              "sched expect_status 10 1 4", "sched expect_status 10 2 0"],
                    max_cycles=100000))

    # ABORT against a preemption of the same context, swept across the preempting decision and
    # across the end of the tile at which the context is suspended; the abort wins every time
    for delay in (0, 2, 4, 6):
        contexts = [aborted_job(11, 6, gemm(64, 64, 1024, [])), context(5, [gemm(32, 32, 64, EOJ_IRQ)], priority=0)]
        out.append(case(f"abort_preempt_decision_d{delay}", 264, contexts, aborts=[{"ctx": 11, "index": 0}],
                        epilogue=RESUME_CLEAR,
                        prologue=["defer_doorbell 5 tile_start any 2 300",
                                  f"after tile_start any 2 {300 + delay} abort 11",
                                  "sched expect_status 11 0 4", "sched expect_status 11 2 0"],
                        max_cycles=100000))
    for delay in (0, 4, 16, 48):
        contexts = [aborted_job(11, 6, gemm(64, 64, 1024, [])), context(5, [gemm(32, 32, 64, EOJ_IRQ)], priority=0)]
        out.append(case(f"abort_preempt_tile_end_d{delay}", 265, contexts, aborts=[{"ctx": 11, "index": 0}],
                        epilogue=RESUME_CLEAR,
                        prologue=["defer_doorbell 5 tile_start any 2 300",
                                  f"after tile_end any 2 {delay} abort 11",
                                  "sched expect_status 11 0 4", "sched expect_status 11 2 0"],
                        max_cycles=100000))

    # the budget passes 800 cycles into the job's first tile, and a better context is rung in the
    # same tile 100 cycles before and 20 cycles after the overrun, so that the boundary at the end
    # of that tile meets both; the overrun wins, and no tile follows and nothing is resumed
    for label, delay in (("before", BOUNDARY_BUDGET - 100), ("after", BOUNDARY_BUDGET + 20)):
        contexts = [aborted_job(11, 6, gemm(64, 64, 1024, []), budget=BOUNDARY_BUDGET,
                                control=ENABLE | OVERRUN_ABORT),
                    context(5, [gemm(32, 32, 64, EOJ_IRQ)], priority=0)]
        out.append(case(f"budget_preempt_same_tile_{label}", 266, contexts, epilogue=RESUME_CLEAR,
                        prologue=[f"defer_doorbell 5 tile_start any 1 {delay}",
                                  "sched expect_status 11 0 3", "sched expect_status 11 1 5",
                                  "sched expect_status 11 2 0", "sched expect_tiles 11 0 1",
                                  "sched preemptions 0"],
                        max_cycles=100000))
    return out


# cycles between the first doorbells of the contexts of a sweep, each context one offset
SWEEP_SPACING = 1500
# Offsets of the ABORT after the head GEMM's doorbell. On main's simulator the head was dispatched
# 33 cycles after its doorbell's W handshake, and the placed ABORT's W handshake came 2 cycles after
# the offset, so the sweep runs from 13 cycles before that dispatch to 2 after it.
DISPATCH_SWEEP = range(18, 34)
# Offsets of the ABORT after the dispatch of a one-tile GEMM without END_OF_JOB. On main's simulator
# its record AW came 432 cycles after the dispatch and the next GEMM was dispatched 5 cycles after
# that AW. The ABORT's W handshake follows the offset by 2 to 5 cycles, so the sweep runs from the
# second cycle of the record write to past that dispatch, and the first offset is repeated because
# only some of its writes land in that second cycle.
RECORD_SWEEP = [432] * 4 + list(range(433, 443))
SWEEP_MEMORY = {"read_latency": 6, "write_latency": 24, "backpressure": 0, "reorder": 0, "interleave": 0}


def abort_sweep_cases():
    """ABORT swept cycle by cycle across the dispatch of a head GEMM and across a record write."""
    out = []
    short = gemm(32, 32, 32, EOJ)

    # One context per offset, each rung alone. The next job's doorbell follows the head's doorbell by
    # the offset, with the ABORT placed on the bus right before it, so that its W handshake is known
    # to the cycle.
    for label, head, statuses in (("gemm", [dict(short)], [ST_SW_ABORT]),
                                  ("job", [gemm(32, 32, 32, []), {"type": "nop"}, dict(short)],
                                   [ST_SW_ABORT, ST_SKIPPED, ST_SKIPPED])):
        contexts, prologue = [], []
        for ctx, delay in enumerate(DISPATCH_SWEEP):
            contexts.append(context(ctx, head + [gemm(32, 32, 32, EOJ_IRQ)], priority=1,
                                    doorbell_at=SWEEP_SPACING * (ctx + 1),
                                    late_doorbell={"from": len(head), "trigger": f"doorbell {ctx} 1 {delay}"}))
            abort = CTX_BASE + CTX_STRIDE * ctx + CTX_ABORT
            prologue.append(f"after doorbell {ctx} 1 0 write_before_doorbell {ctx} 0x{abort:x} 1 0")
            prologue += [f"sched expect_status {ctx} {index} {status}" for index, status in enumerate(statuses)]
            prologue.append(f"sched expect_status {ctx} {len(head)} {ST_OK}")
        out.append(case(f"abort_sweep_dispatch_{label}", 350, contexts,
                        aborts=[{"ctx": ctx, "index": 0} for ctx in range(len(DISPATCH_SWEEP))],
                        memory=SWEEP_MEMORY, prologue=prologue, max_cycles=100000))

    # the ABORT lands in the record write of a GEMM without END_OF_JOB and takes the one-tile GEMM
    # behind it, whatever the cycle of that GEMM's dispatch; the job's last GEMM is skipped
    contexts, prologue = [], []
    for ctx, delay in enumerate(RECORD_SWEEP):
        descriptors = [gemm(32, 32, 32, []), gemm(32, 32, 32, []), dict(short), gemm(32, 32, 32, EOJ_IRQ)]
        contexts.append(context(ctx, descriptors, priority=1, doorbell_at=2 * SWEEP_SPACING * (ctx + 1)))
        prologue += [f"after dispatch {ctx} 1 {delay} abort {ctx}", f"sched abort_in_record {ctx} 0",
                     f"sched expect_status {ctx} 0 {ST_OK}", f"sched expect_status {ctx} 1 {ST_SW_ABORT}",
                     f"sched expect_status {ctx} 2 {ST_SKIPPED}", f"sched expect_status {ctx} 3 {ST_OK}"]
    out.append(case("abort_sweep_record", 351, contexts,
                    aborts=[{"ctx": ctx, "index": 1} for ctx in range(len(RECORD_SWEEP))],
                    memory=SWEEP_MEMORY, prologue=prologue, max_cycles=100000))

    contexts, prologue, aborts, sems = local_issue_sweep()
    out.append(case("abort_sweep_local_issue", 354, contexts, aborts=aborts, sems=sems,
                    memory=SWEEP_MEMORY, prologue=prologue, poll_after=LOCAL_SPACING * (len(contexts) + 1),
                    max_cycles=100000))
    return out


# Offset of the ABORT after the doorbell that makes a locally issued descriptor the head of its
# context, from which the ABORT finds the head issued. On the simulator of this release, with the bus
# left free by the polls, the ABORT's W handshake came 2 cycles after the offset, the head's record
# AW 40 cycles after the doorbell's W handshake, and a W handshake up to 32 cycles after it hit the
# head, for every kind of head and with or without a GEMM behind it. The sweep takes the last three
# offsets before this one and this one, so a change of the issue timing by a cycle fails the case.
LOCAL_ISSUE = 31
LOCAL_POINTS = range(LOCAL_ISSUE - 3, LOCAL_ISSUE + 1)
# cycles between the first doorbells of the contexts of the sweep
LOCAL_SPACING = 1000
# the failing descriptor of a skipped head is rung this long before it
LOCAL_FAIL_LEAD = 200


def local_issue_sweep():
    """Contexts of an ABORT swept across the issue of a locally issued head, one offset per context:
    a NOP, a SEM_SIGNAL, a reached SEM_WAIT, or a GEMM that an earlier failure of its job retires as
    SKIPPED. The head ends its job, or has a GEMM of its job behind it, and the next job is rung
    right after the ABORT."""
    contexts, prologue, aborts, sems = [], [], [], {"0": 1}
    ctx = 0
    for kind in ("nop", "signal", "wait", "skip"):
        for variant in ("eoj", "job"):
            for delay in LOCAL_POINTS:
                head = {"nop": {"type": "nop"}, "signal": {"type": "signal", "sem": ctx + 1},
                        "wait": {"type": "wait", "sem": 0, "target": 1},
                        "skip": gemm(32, 32, 32, [])}[kind]
                job = [dict(head, flags=EOJ)] if variant == "eoj" else [dict(head, flags=[]), gemm(32, 32, 32, EOJ)]
                failed = [{"type": "raw", "code": 7}] if kind == "skip" else []
                first = len(failed)
                late = [{"from": first + len(job), "trigger": f"doorbell {ctx} {first + 1} {delay}"}]
                if failed:
                    late.insert(0, {"from": first, "trigger": f"doorbell {ctx} 1 {LOCAL_FAIL_LEAD}"})
                contexts.append(context(ctx, failed + job + [gemm(32, 32, 32, EOJ_IRQ)], priority=1,
                                        doorbell_at=LOCAL_SPACING * (ctx + 1), late_doorbell=late))
                abort = CTX_BASE + CTX_STRIDE * ctx + CTX_ABORT
                prologue.append(f"after doorbell {ctx} {first + 1} 0 write_before_doorbell {ctx} 0x{abort:x} 1 0")

                # before the head issues the ABORT retires it and skips the rest of its job, and after
                # it the ABORT moves on to the GEMM behind it or is ignored at END_OF_JOB
                hit = delay < LOCAL_ISSUE
                done = ST_SKIPPED if failed else ST_OK
                statuses = [ST_DECODE_ERROR] * len(failed)
                if variant == "eoj":
                    statuses += [ST_SW_ABORT if hit else done]
                else:
                    statuses += [ST_SW_ABORT, ST_SKIPPED] if hit else [done, ST_SW_ABORT]
                statuses.append(ST_OK)
                prologue += [f"sched expect_status {ctx} {index} {status}" for index, status in enumerate(statuses)]
                aborts += [{"ctx": ctx, "index": index} for index, status in enumerate(statuses)
                           if status == ST_SW_ABORT]
                if kind == "signal":
                    sems[str(ctx + 1)] = 0
                ctx += 1
    return contexts, prologue, aborts, sems


def abort_queued_load_cases():
    """ABORT of a standby whose operand loads wait behind the running job's loads."""
    out = []
    memory = {"read_latency": 100, "backpressure": 0}
    statuses = [f"sched expect_status 0 0 {ST_SW_ABORT}", f"sched expect_status 0 1 {ST_SKIPPED}",
                f"sched expect_status 0 2 {ST_OK}", f"sched expect_status 1 0 {ST_OK}"]

    # Context 0 is suspended in its second tile by context 1, whose first-tile loads hold the DMA
    # for thousands of cycles, and is then the plain standby with its resume loads queued. The
    # ABORT comes while they wait, and context 0's next job must still run.
    contexts = [context(0, [gemm(96, 96, 24, []), gemm(32, 32, 32, EOJ), gemm(32, 32, 32, EOJ_IRQ)], priority=200),
                context(1, [gemm(96, 64, 1024, EOJ_IRQ)], priority=5)]
    out.append(case("abort_standby_resume", 352, contexts, aborts=[{"ctx": 0, "index": 0}], memory=memory,
                    prologue=["defer_doorbell 1 tile_start any 2 0", "after dispatch 1 1 900 abort 0"] + statuses,
                    max_cycles=100000))

    # a waiting GEMM of a worse context is the plain standby beside a long running job, and is
    # aborted while its first-tile loads wait behind that job's loads
    contexts = [context(1, [gemm(64, 64, 1024, EOJ_IRQ)], priority=5),
                context(0, [gemm(64, 64, 1024, []), gemm(32, 32, 32, EOJ), gemm(32, 32, 32, EOJ_IRQ)], priority=200)]
    out.append(case("abort_plain_standby", 353, contexts, aborts=[{"ctx": 0, "index": 0}], memory=memory,
                    prologue=["defer_doorbell 0 dispatch 1 1 50", "after dispatch 1 1 300 abort 0"] + statuses,
                    max_cycles=100000))
    return out


def review_abort_cases():
    """Top-level cases that the review of the preemption and abort plan asks for."""
    out = []

    # E5: a periodic one-GEMM job preempted 500 cycles in must resume and meet its deadline; the
    # job's strips alone are 8,192 beats, and a job left waiting for its next release would miss
    # the deadline by over 1,000 ticks
    contexts = [context(3, [gemm(64, 64, 1024, EOJ), gemm(64, 64, 1024, EOJ_IRQ)], priority=4, period=20000,
                        deadline=19000, control=ENABLE | PERIODIC),
                context(1, [gemm(64, 64, 256, EOJ_IRQ)], priority=1)]
    out.append(case("review_e5_periodic_resume", 300, contexts,
                    prologue=["defer_doorbell 1 dispatch 3 1 500", "sched preemptions 1"], max_cycles=100000))

    # E6: ABORT a few cycles after the dispatch, while the job is on its way to the sequencer
    for delay in (0, 2, 4):
        contexts = [aborted_job(7, 1, gemm(64, 64, 1024, []))]
        out.append(case(f"review_e6_abort_at_dispatch_d{delay}", 301, contexts, aborts=[{"ctx": 7, "index": 0}],
                        epilogue=["sample_ctx 7 RESUME"],
                        prologue=[f"after dispatch 7 1 {delay} abort 7", "sched expect_status 7 0 4",
                                  "sched expect_status 7 1 5", "sched expect_status 7 2 0"],
                        max_cycles=100000))

    # E14: the END_OF_JOB GEMM of an unreleased periodic job is aborted, and the job after it must
    # still be released two periods after the first
    contexts = [context(2, [gemm(32, 32, 64, EOJ), gemm(32, 32, 64, EOJ), gemm(32, 32, 64, EOJ_IRQ)],
                        period=6000, deadline=6000, control=ENABLE | PERIODIC)]
    out.append(case("review_e14_abort_unreleased", 302, contexts, aborts=[{"ctx": 2, "index": 1}],
                    prologue=["after record 2 1 1000 expect_ctx 2 STATUS 0x70 0x10", "after record 2 1 1500 abort 2",
                              "sched expect_status 2 1 4", "sched expect_status 2 2 0"],
                    max_cycles=100000))
    return out


def kchunk_preempt_cases():
    """K chunks with bias and scale, suspended between chunks of one output block and resumed."""
    out = []
    # chunk, and the tile start after which the preempting doorbell rings: inside the second block
    points = ((1, 150, 0), (32, 4, 0), (33, 4, 0), (95, 3, 10))
    modes = (("int8", {"out": "int32", "bias": [-(1 << 20), 1 << 20], "scale": [[-32768, 32767], [0, 12]]},
              {"fmt_a": "e4m3", "fmt_b": "e4m3", "out": "fp32"}),
             ("fp8", {"fmt_a": "e4m3", "fmt_b": "e5m2", "out": "fp32", "data": "random", "bias": [-50.0, 50.0],
                      "scale": [-4.0, 4.0]}, {}))
    for mode, options, preemptor in modes:
        for kc, tile, delay in points:
            contexts = [context(11, [gemm(64, 64, 96, EOJ_IRQ, kc=kc, **options)], priority=6),
                        context(5, [gemm(64, 64, 256, EOJ_IRQ, **preemptor)], priority=0)]
            out.append(case(f"kchunk_preempt_{mode}_kc{kc}", 270, contexts,
                            prologue=[f"defer_doorbell 5 tile_start any {tile} {delay}",
                                      "after dispatch 5 1 100 sample_ctx 11 RESUME",
                                      "after dispatch 5 1 200 sample_ctx 11 RESUME_TILE",
                                      "after dispatch 5 1 300 sample_ctx 11 STATUS",
                                      "sched preemptions 1"],
                            max_cycles=200000))
    return out


def semaphore_race_cases():
    """Semaphore writes swept across the fetch and first check of each blocked SEM_WAIT."""
    contexts = []
    prologue = []
    sems = {}
    for ctx in range(12):
        contexts.append(context(ctx, [{"type": "wait", "sem": ctx, "target": 1}, gemm(32, 32, 32, EOJ_IRQ)],
                                priority=ctx))
        prologue += [f"defer_doorbell {ctx} cycle any 0 {1000 * (ctx + 1)}", f"after doorbell {ctx} 1 {6 * ctx} sem {ctx} 1"]
        sems[str(ctx)] = 1
    # a SEM_SIGNAL of another context just after, and just before, the waiter's doorbell
    for waiter, signaller, first, second in ((12, 13, 12, 13), (14, 15, 15, 14)):
        contexts.append(context(waiter, [{"type": "wait", "sem": waiter, "target": 1}, gemm(32, 32, 32, EOJ_IRQ)],
                                priority=waiter))
        contexts.append(context(signaller, [{"type": "signal", "sem": waiter, "flags": EOJ_IRQ}], priority=signaller))
        prologue += [f"defer_doorbell {first} cycle any 0 {1000 * first + 2000}",
                     f"defer_doorbell {second} doorbell {first} 1 20"]
    return [case("sem_wake_race", 280, contexts, prologue=prologue, sem_writes=sems, max_cycles=100000)]


def idle_powered_cases():
    """Idle windows while work is still pending. A quadrant stays powered and clock-gated for
    4,096 idle cycles and is then reset and powered down, so one window lies before that point
    and one after it. The pending job is aborted after the window, because the simulator goes on
    dumping and must see no more array activity."""
    out = []
    # a periodic context between its first and second release, quadrants still powered
    contexts = [context(0, [gemm(64, 64, 128, EOJ), gemm(64, 64, 128, EOJ_IRQ)], period=30000, deadline=30000,
                        control=ENABLE | PERIODIC)]
    out.append(case("idle_between_periodic_jobs", 290, contexts, aborts=[{"ctx": 0, "index": 1}],
                    prologue=["after record 0 1 600 idle_window 2500 1", "after record 0 1 4000 abort 0",
                              "sched idle_powered 15"],
                    max_cycles=100000))

    # a context blocked on a semaphore after another context's job, once the quadrants are down
    contexts = [context(0, [gemm(64, 64, 128, EOJ_IRQ)]),
                context(1, [{"type": "wait", "sem": 3, "target": 1}, gemm(32, 32, 64, EOJ_IRQ)])]
    out.append(case("idle_blocked_wait", 291, contexts, aborts=[{"ctx": 1, "index": 0}],
                    prologue=["after record 0 1 6000 idle_window 10000 1", "after record 0 1 16500 abort 1",
                              "sched idle_powered 0"],
                    max_cycles=100000))
    return out


def decision_cases():
    out = []
    rng = np.random.default_rng(230)
    priorities = rng.permutation(32)
    periods = 100 * (1 + rng.permutation(32))
    deadlines = 1000 * (1 + rng.permutation(32))
    for discipline in ("fp", "rm", "edf"):
        # doorbells back to back, every key distinct
        contexts = [context(ctx, [gemm(8, 8, 16, EOJ)], priority=int(priorities[ctx]), period=int(periods[ctx]),
                            deadline=100 * int(deadlines[ctx]), ring_log2=1) for ctx in range(32)]
        out.append(case(f"decision_32ctx_doorbells_{discipline}", 231, contexts, discipline=discipline,
                        max_cycles=200000))

        # second jobs of 32 periodic contexts released on one tick
        contexts = [context(ctx, [gemm(8, 8, 16, EOJ), gemm(8, 8, 16, EOJ)], priority=int(priorities[ctx]),
                            period=1, deadline=2 + int(deadlines[ctx]) // 1000, ring_log2=1,
                            control=ENABLE | PERIODIC) for ctx in range(32)]
        out.append(case(f"decision_32ctx_releases_{discipline}", 232, contexts, discipline=discipline,
                        prescaler=16383, time=1000, max_cycles=200000))

        # 16 releases and 16 doorbells on the same tick
        contexts = []
        prologue = []
        for ctx in range(32):
            if ctx % 2 == 0:
                contexts.append(context(ctx, [gemm(8, 8, 16, EOJ), gemm(8, 8, 16, EOJ)],
                                        priority=int(priorities[ctx]), period=1,
                                        deadline=2 + int(deadlines[ctx]) // 1000, ring_log2=1,
                                        control=ENABLE | PERIODIC))
            else:
                contexts.append(context(ctx, [gemm(8, 8, 16, EOJ)], priority=int(priorities[ctx]),
                                        period=int(periods[ctx]), deadline=1 + int(deadlines[ctx]) // 1000,
                                        ring_log2=1))
                prologue.append(f"defer_doorbell {ctx} time any 1001 0")
        out.append(case(f"decision_32ctx_both_{discipline}", 233, contexts, discipline=discipline,
                        prescaler=16383, time=1000, prologue=prologue, max_cycles=200000))
    return out


def ready_head_cases():
    """Decisions while a context must stay ready and the best, each checked over a span of the trace."""
    out = []

    # Context 0 runs nine tiles of K = 48. Context 2 is rung 20 cycles into the first tile and
    # context 1 right after it, with a head that runs without the array and a GEMM behind it.
    # SEM[0] holds 5 from the start, so the wait for 3 is reached. The span starts at the first
    # decision naming context 1, because the decision of context 2's doorbell may follow context
    # 1's doorbell, and it ends at the dispatch of context 1.
    wait = {"type": "wait", "sem": 0, "target": 3}
    heads = (("decision_reached_wait", [wait]),
             ("decision_wait_behind_nop", [{"type": "nop"}, dict(wait)]),
             ("decision_signal_head", [{"type": "signal", "sem": 1}]))
    for name, head in heads:
        contexts = [context(0, [gemm(96, 96, 48, EOJ_IRQ)], priority=5),
                    context(2, [gemm(32, 32, 32, EOJ_IRQ)], priority=9),
                    context(1, head + [gemm(32, 32, 32, EOJ_IRQ)], priority=7)]
        out.append(case(name, 380, contexts, sems={"0": 5, "1": 0},
                        memory={"read_latency": 4, "read_latency_max": 30},
                        prologue=["defer_doorbell 2 tile_start any 1 20", "defer_doorbell 1 doorbell 2 1 3",
                                  "sched decisions_name 1 decision 1 1 dispatch 1 1"],
                        max_cycles=50000))

    # Periodic context 0 (PERIOD 40) is rung with two jobs, six quarter-shape tiles of K = 24 and
    # then one tile of K = 8, and context 1 right after it. The second job is released about 40
    # cycles after the first, long before the first job's last tile starts, so from that start the
    # finishing context is ready and better than context 1 until its second job is dispatched.
    contexts = [context(0, [gemm(32, 48, 24, EOJ, shape="quarter"), gemm(16, 16, 8, EOJ_IRQ, shape="quarter")],
                        priority=3, period=40, control=ENABLE | PERIODIC),
                context(1, [gemm(32, 32, 32, EOJ_IRQ)], priority=8)]
    out.append(case("decision_periodic_eoj_released", 381, contexts,
                    memory={"read_latency": 4, "read_latency_max": 20, "write_latency": 4},
                    prologue=["sched decisions_name 0 tile_start any 6 dispatch 0 2"], max_cycles=50000))
    return out


def config_write_cases():
    """A key or discipline write a few idle bus cycles before the doorbell of the context it concerns,
    with every context active. Context 0 runs a job of two tiles of 1,024 k-steps, and contexts 1 to
    30 wait behind it with keys worse than its own under both static disciplines. Context 31 is rung
    300 cycles into the first tile. The write makes it, or leaves it, the best context, so the
    doorbell's decision names it and it preempts context 0."""
    out = []
    rng = np.random.default_rng(300)
    priorities = 20 + rng.permutation(30)
    periods = 2000 + 100 * rng.permutation(30)
    target = 31
    # name, discipline in force, register, value written, and the keys of context 31 before the write
    variants = (("prio_fp", "fp", CTX_PRIORITY, 1, 200, 5000),
                ("prio_rm", "rm", CTX_PRIORITY, 2, 200, 100),
                ("period_fp", "fp", CTX_PERIOD, 50, 1, 5000),
                ("period_rm", "rm", CTX_PERIOD, 100, 200, 5000),
                ("switch_fp_to_rm", "fp", None, DISCIPLINE_CODES["rm"], 200, 100),
                ("switch_rm_to_fp", "rm", None, DISCIPLINE_CODES["fp"], 1, 5000))
    for label, discipline, register, value, priority, period in variants:
        address = REG_DISCIPLINE if register is None else CTX_BASE + CTX_STRIDE * target + register
        for idle in range(4):
            contexts = [context(0, [gemm(64, 32, 1024, EOJ_IRQ)], priority=10, period=1000)]
            contexts += [context(ctx, [gemm(8, 8, 16, EOJ)], priority=int(priorities[ctx - 1]),
                                 period=int(periods[ctx - 1]), ring_log2=1) for ctx in range(1, 31)]
            contexts.append(context(target, [gemm(32, 32, 64, EOJ_IRQ)], priority=priority, period=period,
                                    ring_log2=1))
            prologue = [f"write_before_doorbell {target} {address:#x} {value} {idle}",
                        f"defer_doorbell {target} tile_start any 1 300",
                        f"sched named_at_doorbell {target}", "sched preemptions 1"]
            out.append(case(f"cfg_doorbell_{label}_idle{idle}", 300 + idle, contexts, discipline=discipline,
                            prologue=prologue, max_cycles=200000))
    return out


def power_cases():
    out = []
    unused_priority = CTX_BASE + CTX_STRIDE * 31 + CTX_PRIORITY

    # accept when idle, quadrants down while stopped, then the next job after the wake-up
    contexts = [context(0, [gemm(64, 64, 128, EOJ_IRQ)]),
                context(1, [gemm(64, 64, 128, EOJ_IRQ)])]
    out.append(case("q_accept_power_down_wake", 240, contexts,
                    prologue=["after record 0 1 300 qreq accept 3000", "defer_doorbell 1 record 0 1 6000"],
                    max_cycles=100000))

    # refused while a job runs and another is queued behind it
    contexts = [context(0, [long_job()], priority=1),
                context(1, [gemm(32, 32, 64, EOJ_IRQ)], priority=3)]
    out.append(case("q_deny_running_and_queued", 241, contexts,
                    prologue=["after tile_start any 2 100 qreq deny 0"], max_cycles=100000))

    # refused while the only job waits on a semaphore
    contexts = [context(0, [{"type": "wait", "sem": 0, "target": 1}, gemm(32, 32, 64, EOJ_IRQ)]),
                context(1, [{"type": "signal", "sem": 0, "flags": EOJ}])]
    out.append(case("q_deny_blocked_job", 242, contexts,
                    prologue=["after cycle any 0 3000 qreq deny 0", "defer_doorbell 1 cycle any 0 6000"],
                    max_cycles=100000))

    # a request while a write has AW without W, and while read data waits with RREADY low
    contexts = [context(0, [gemm(64, 64, 128, EOJ_IRQ)]),
                context(1, [gemm(64, 64, 128, EOJ_IRQ)])]
    out.append(case("q_split_write_held_read", 243, contexts,
                    prologue=[f"after record 0 1 200 q_split_write {unused_priority:#x} 0 24",
                              "after record 0 1 2500 q_held_read 0x0 24",
                              "defer_doorbell 1 record 0 1 6000"],
                    max_cycles=100000))

    # shapes up and down with slow power switches; quarter to full powers up during a drain
    shapes = ("full", "half", "quarter", "full", "quarter", "half", "full", "half", "quarter")
    contexts = [context(0, [gemm(48, 40, 96, EOJ, shape=s) for s in shapes[:-1]] +
                        [gemm(48, 40, 96, EOJ_IRQ, shape=shapes[-1])])]
    out.append(case("power_shape_sequence", 244, contexts,
                    memory={"pwr_delay_ps": 400000, "pwr_min_delay_ps": 1000}, max_cycles=200000))

    # no flop of the array or post-processing changes after the jobs end; the window closes the run,
    # because the simulator dumps from the window's start to its end
    contexts = [context(0, [gemm(64, 64, 128, EOJ), gemm(64, 64, 128, EOJ_IRQ)])]
    out.append(case("idle_after_jobs", 245, contexts,
                    prologue=["after record 0 2 600 idle_window 10000 1"], max_cycles=100000))

    # the same check on a window inside a running tile must see activity
    contexts = [context(0, [gemm(32, 32, 256, EOJ_IRQ)])]
    out.append(case("idle_check_sees_activity", 246, contexts,
                    prologue=["after tile_start any 1 20 idle_window 100 0"], max_cycles=100000))
    return out


def switch_failure_cases():
    """Quadrant 3's power switch stops answering, on its first power-up or on its first power-down.
    PWR_TIMEOUT is 0x40 (1,024 cycles). A Q-channel request with a register read offered while it waits
    comes during the stall, and is denied. ERR_STATUS[4] is read, cleared once and read again, and
    PWR_FAILED names the quadrant. Then half- and quarter-shape jobs run on the working quadrants, a
    full-shape job is retired as SW_ABORT without a tile, and a last request is denied because the
    quadrant stays failed."""
    out = []
    id_read = "0x0 0xffffffff 0x4d415231"
    failed_read = "0x90 0xf 0x8"
    after = [context(1, [gemm(48, 40, 96, EOJ, shape="half"), gemm(40, 24, 64, EOJ_IRQ, shape="quarter")]),
             context(2, [gemm(64, 64, 64, EOJ_IRQ)]),
             context(3, [gemm(32, 32, 64, EOJ_IRQ, shape="half")])]
    settings = ["sched power_abort 2 0", "sched expect_status 2 0 4", "sched expect_tiles 2 0 0",
                "sched expect_status 1 0 0", "sched expect_status 1 1 0", "sched expect_status 3 0 0"]

    def error_reported_once(trigger, delay):
        return [f"after {trigger} {delay} expect PWR_FAILED 0xf 0x8",
                f"after {trigger} {delay + 40} expect ERR_STATUS 0x1f 0x10",
                f"after {trigger} {delay + 80} reg ERR_STATUS 0x10",
                f"after {trigger} {delay + 120} expect ERR_STATUS 0x1f 0x0"] + \
               [f"defer_doorbell {ctx} {trigger} {delay + 200}" for ctx in (1, 2, 3)]

    # stuck low on power-up: the full-shape job that asked for the quadrant is retired without a tile
    contexts = [context(0, [gemm(64, 64, 128, EOJ_IRQ)])] + after
    prologue = ["reg PWR_TIMEOUT 0x40",
                f"after dispatch 0 1 300 q_read_during deny {id_read} 4",
                "after dispatch 0 1 500 expect PWR_FAILED 0xf 0x0",
                "sched power_abort 0 0", "sched expect_status 0 0 4", "sched expect_tiles 0 0 0"]
    prologue += error_reported_once("record 0 1", 20) + settings
    prologue += [f"after record 3 1 300 q_read_during deny {failed_read} 4"]
    out.append(case("pwr_stuck_low_power_up", 310, contexts, prologue=prologue, err_enable=0x1F,
                    err_care=0x1F, pwr_stuck=[["rise", 3, 1]],
                    aborts=[{"ctx": 0, "index": 0, "status": "quadrant_failed"},
                            {"ctx": 2, "index": 0, "status": "quadrant_failed"}],
                    max_cycles=100000))

    # stuck high on power-down after a full-shape job: the request waits for the power-down until the
    # timeout, and the read offered meanwhile is held until the denial
    contexts = [context(0, [gemm(64, 64, 128, EOJ_IRQ)])] + after
    prologue = ["reg PWR_TIMEOUT 0x40",
                f"after record 0 1 100 q_read_during deny {id_read} 8",
                "sched expect_status 0 0 0"]
    prologue += error_reported_once("record 0 1", 1600) + settings
    prologue += [f"after record 3 1 300 q_read_during deny {failed_read} 4"]
    out.append(case("pwr_stuck_high_power_down", 311, contexts, prologue=prologue, err_enable=0x1F,
                    err_care=0x1F, pwr_stuck=[["fall", 3, 1]],
                    aborts=[{"ctx": 2, "index": 0, "status": "quadrant_failed"}],
                    max_cycles=100000))
    return out


def standby_cases():
    """Standby loads of the would-be preemptor, and the next job while the previous one drains."""
    out = []
    short = gemm(32, 32, 64, EOJ)

    # E7: a standby load gets SLVERR; the running job completes, the standby job retires as DMA_ERROR
    failing = gemm(32, 32, 64, [], error={"operand": "a", "resp": "slverr"})
    contexts = [context(5, [dict(short), failing, dict(short), dict(short)], priority=0, period=3000,
                        deadline=3000, control=ENABLE | PERIODIC),
                context(11, [long_job()], priority=6)]
    out.append(case("review_e7_standby_slverr", 310, contexts,
                    prologue=["reg LEAD_TIME 2500", "sched standby 5", "sched expect_status 11 0 0",
                              "sched expect_status 5 1 2", "sched expect_status 5 2 5", "sched expect_status 5 3 0",
                              "sched preemptions 2"],
                    max_cycles=100000))

    # E9: ABORT of the standby context while its first-tile loads are in flight, then at once a new
    # job of that context, whose standby loads go to the same window lines; the lead time is longer
    # than two periods, so the new job is loaded as soon as the aborted one is retired
    contexts = [context(5, [dict(short), dict(short), dict(short)], priority=0, period=4000, deadline=12000,
                        control=ENABLE | PERIODIC, late_doorbell={"from": 2, "trigger": "record 5 1 601"}),
                context(11, [long_job()], priority=6)]
    out.append(case("review_e9_abort_standby", 311, contexts, aborts=[{"ctx": 5, "index": 1}],
                    memory={"read_latency": 400, "write_latency": 20, "backpressure": 0, "reorder": 1,
                            "interleave": 1},
                    prologue=["reg LEAD_TIME 10000", "after record 5 1 600 abort 5", "sched standby 5",
                              "sched loads_in_flight 5 1", "sched expect_status 5 0 0",
                              "sched expect_status 5 1 4", "sched expect_status 5 2 0",
                              "sched expect_status 11 0 0", "sched preemptions 1"],
                    max_cycles=150000))

    # E10: a half-shape job with Q2 and Q3 powered down, preempted by a full-shape periodic job whose
    # lead time covers the power-up as well as its loads
    contexts = [context(5, [dict(short) for _ in range(3)], priority=0, period=9000, deadline=9000,
                        control=ENABLE | PERIODIC),
                context(11, [gemm(192, 64, 1024, EOJ_IRQ, shape="half")], priority=6)]
    out.append(case("review_e10_half_to_full", 312, contexts,
                    memory={"pwr_delay_ps": 400000, "pwr_min_delay_ps": 200000},
                    prologue=["reg LEAD_TIME 3000", "sched standby 5", "sched preemptions 2"],
                    max_cycles=150000))

    # E15: context 3 holds the standby while context 5, whose job is rung just after its release
    # time, is dispatched by the doorbell's decision; the first doorbell of context 5 is held to a
    # known time, so that its release times are known
    contexts = [context(3, [dict(short), dict(short)], priority=1, period=7000, deadline=7000,
                        control=ENABLE | PERIODIC),
                context(5, [dict(short) for _ in range(3)], priority=0, period=3000, deadline=3000,
                        control=ENABLE | PERIODIC, late_doorbell={"from": 1, "trigger": "time any 5080 0"}),
                context(11, [long_job()], priority=6)]
    out.append(case("review_e15_standby_dispatched", 313, contexts,
                    prologue=["reg LEAD_TIME 6000", "defer_doorbell 5 time any 2000 0", "sched standby 3",
                              "sched preemptions 4"],
                    max_cycles=150000))

    # E6: an overrun after a resumption. The count does not advance between a dispatch and the
    # job's first tile start, so the budget can pass no earlier than in the first tile after the
    # resumption; it is placed well inside that tile, whose k-steps alone exceed any wait the count
    # saved, so the tile finishes and no further tile starts. A count reset at the dispatch would
    # let the third tile start, and a count that ran from the dispatch would stop the first tile.
    contexts = [aborted_job(11, 6, gemm(48, 32, 4096, [], shape="half"), budget=E6_BUDGET,
                            control=ENABLE | OVERRUN_ABORT),
                context(5, [gemm(32, 32, 64, EOJ_IRQ)], priority=0)]
    out.append(case("review_e6_overrun_at_resume", 303, contexts, epilogue=RESUME_CLEAR,
                    aborts=[{"ctx": 11, "index": 0, "status": "budget"}],
                    prologue=["defer_doorbell 5 tile_start any 1 300", "sched expect_status 11 0 3",
                              "sched expect_status 11 1 5", "sched expect_status 11 2 0",
                              "sched expect_tiles 11 0 2", "sched preemptions 1"],
                    max_cycles=150000))

    # ABORT whose W handshake lands in the cycle of the context's dispatch, and one and two cycles
    # after it, on three jobs in turn; a fourth job runs normally
    jobs = [gemm(64, 64, 1024, []), gemm(32, 32, 32, EOJ)] * 3 + [gemm(32, 32, 64, EOJ_IRQ)]
    contexts = [context(9, [gemm(64, 64, 256, EOJ_IRQ)], priority=3),
                context(7, jobs, priority=1)]
    prologue = ["after doorbell 7 1 0 abort_at_dispatch 7 1 0",
                "after dispatch 7 1 1 abort_at_dispatch 7 1 1",
                "after dispatch 7 2 1 abort_at_dispatch 7 1 2"]
    prologue += [f"sched expect_status 7 {index} {ST_SW_ABORT if index % 2 == 0 else ST_SKIPPED}"
                 for index in range(6)]
    prologue += ["sched expect_status 7 6 0", "sched expect_status 9 0 0"]
    prologue += [f"sched expect_tiles 7 {index} 0" for index in (0, 2, 4)]
    out.append(case("abort_in_dispatch_cycle", 304, contexts,
                    aborts=[{"ctx": 7, "index": index} for index in (0, 2, 4)],
                    prologue=prologue, max_cycles=100000))

    # two long GEMMs of other formats and shapes back to back, and a third; the gaps are reported
    contexts = [context(2, [gemm(128, 64, 1024, EOJ)], priority=1),
                context(3, [gemm(64, 64, 1024, EOJ, fmt_a="e4m3", fmt_b="e5m2", out="fp32", shape="half")],
                        priority=2),
                context(4, [gemm(64, 64, 512, EOJ_IRQ, fmt_a="int4", fmt_b="int4", out="int32",
                                 shape="quarter")], priority=3)]
    out.append(case("next_job_overlap", 320, contexts, report_tile_gap=True, max_cycles=100000))
    return out


def edf_arrival_cases():
    """Doorbells swept across the END_OF_JOB issues of periodic contexts released on one tick. The
    array is loaded close to its limit, so DEADLINE_MISS is left to the discipline model."""
    out = []
    tick = 128
    first = 24

    # two periodic contexts of one-NOP jobs released together, and two doorbells after every release
    period = 4
    contexts = [context(ctx, [{"type": "nop", "flags": EOJ} for _ in range(16)], period=period, deadline=period,
                        control=ENABLE | PERIODIC, deadline_miss="either") for ctx in (0, 1)]
    prologue = ["defer_doorbell 0 time any 24 0", "defer_doorbell 1 time any 24 0"]
    for release in range(1, 16):
        for slot in range(2):
            ctx = 2 * release + slot
            contexts.append(context(ctx, [gemm(8, 8, 16, EOJ)], deadline=release + 3 * slot, deadline_miss="either"))
            prologue.append(f"defer_doorbell {ctx} time any {first + period * release} {6 * (release - 1) + 3 * slot}")
    out.append(case("sched_edf_three_arrivals", 330, contexts, discipline="edf", prescaler=tick - 1, err_care=0xD,
                    prologue=prologue, max_cycles=200000))

    # random bursts: periodic contexts of NOP jobs and two of GEMM jobs on one tick, and doorbells of
    # the other contexts spread over the cycles after each release
    period = 8
    for number, seed in enumerate((331, 332, 333)):
        rng = np.random.default_rng(seed)
        periodic = [int(c) for c in rng.choice(32, size=8, replace=False)]
        contexts = []
        prologue = []
        rung = 0
        for ctx in range(32):
            if ctx in periodic:
                job = gemm(8, 8, 16, EOJ) if periodic.index(ctx) < 2 else {"type": "nop", "flags": EOJ}
                contexts.append(context(ctx, [dict(job) for _ in range(12)], period=period,
                                        deadline=int(rng.integers(1, period + 1)), control=ENABLE | PERIODIC,
                                        deadline_miss="either"))
                prologue.append(f"defer_doorbell {ctx} time any {first} 0")
            else:
                release = 1 + rung % 11
                rung += 1
                contexts.append(context(ctx, [gemm(8, 8, 16, EOJ)], deadline=int(rng.integers(0, 40)),
                                        deadline_miss="either"))
                prologue.append(f"defer_doorbell {ctx} time any {first + period * release} "
                                f"{int(rng.integers(0, 160))}")
        out.append(case(f"sched_edf_bursts_{number + 1}", seed, contexts, discipline="edf", prescaler=tick - 1,
                        err_care=0xD, prologue=prologue, max_cycles=200000))
    return out


def correction_cases():
    out = []
    short = gemm(32, 32, 64, EOJ)

    # a periodic job rung a period and more after its release time restarts the chain from its
    # doorbell (context 5), and one rung less than a period late keeps its release (context 6)
    for discipline in ("fp", "edf"):
        contexts = [context(5, [dict(short) for _ in range(3)], priority=1, period=3000, deadline=3000,
                            control=ENABLE | PERIODIC, late_doorbell={"from": 1, "trigger": "time any 9500 0"}),
                    context(6, [dict(short) for _ in range(3)], priority=2, period=3000, deadline=3000,
                            control=ENABLE | PERIODIC, late_doorbell={"from": 1, "trigger": "time any 6600 0"}),
                    context(12, [gemm(64, 64, 256, EOJ_IRQ)], priority=6)]
        out.append(case(f"periodic_restart_{discipline}", 340, contexts, discipline=discipline,
                        prologue=["defer_doorbell 5 time any 2000 0", "defer_doorbell 6 time any 2100 0"],
                        max_cycles=100000))

    # Job 1 of context 0 (PERIOD 2,000, DEADLINE 600) is rung as soon as the context is programmed,
    # at about time 60, and stays the head job, blocked on SEM[1] until software writes it at
    # 5,344. Jobs 2 and 3 are rung at 4,144, more than a period after job 2's release time, so job
    # 2 restarts the release at 4,144 and job 3 is released at 6,144, although job 2 becomes the
    # head job only after 5,344. Jobs 1 and 2 miss their deadlines, and job 3 ends before its
    # deadline of 6,744. At time 6,100 the context must still wait at descriptor 3, with job 2
    # retired and job 3 not dispatched. Job 3 must end inside its deadline, which the specification
    # does not bound, so the memory has 4-cycle latencies and no stalls. On this release's simulator
    # a job then took about 360 cycles from its dispatch to its last record and job 3 ended 233
    # ticks before its deadline. With K = 64 at the default latencies and stalls it was one tick.
    def restart_job(miss):
        return [gemm(32, 32, 32, [], deadline_miss=miss), {"type": "nop", "flags": EOJ, "deadline_miss": miss}]

    sem = 1
    blocked = {"type": "wait", "sem": sem, "target": 1, "flags": EOJ, "deadline_miss": True}
    contexts = [context(0, [blocked] + restart_job(True) + restart_job(False), period=2000, deadline=600,
                        control=ENABLE | PERIODIC, late_doorbell={"from": 1, "trigger": "time any 4144 0"})]
    out.append(case("periodic_restart_behind_head", 349, contexts, sems={str(sem): 0}, sem_writes={str(sem): 1},
                    err_care=0xD, memory={"read_latency": 4, "write_latency": 4, "backpressure": 0},
                    prologue=[f"after time any 5344 0 sem {sem} 1",
                              "after time any 6100 0 expect_ctx 0 STATUS 0xffff0073 0x30010"],
                    max_cycles=50000))

    # The same restart with SEM[1] written at 8,344 and a job 3 of one NOP, which issues right
    # behind job 2's END_OF_JOB. Job 3 became pending at 4,144, before its release time of 6,144,
    # so it keeps that release and its deadline of 6,744, and its record at about 8,740 has
    # DEADLINE_MISS.
    late_nop = {"type": "nop", "flags": EOJ, "deadline_miss": True}
    contexts = [context(0, [blocked] + restart_job(True) + [late_nop], period=2000, deadline=600,
                        control=ENABLE | PERIODIC, late_doorbell={"from": 1, "trigger": "time any 4144 0"})]
    out.append(case("periodic_restart_behind_head_local", 349, contexts, sems={str(sem): 0},
                    sem_writes={str(sem): 1}, err_care=0xD,
                    memory={"read_latency": 4, "write_latency": 4, "backpressure": 0},
                    prologue=[f"after time any 8344 0 sem {sem} 1"], max_cycles=50000))

    # an aperiodic job queued behind a long one starts its deadline when it becomes the head job, so
    # it completes in time while the long job passes its own deadline; a third context's deadline
    # lies between the two readings
    contexts = [context(3, [long_job(flags=EOJ), gemm(32, 32, 64, EOJ_IRQ)], deadline=3000, deadline_miss="either"),
                context(8, [gemm(32, 32, 64, EOJ_IRQ)], deadline=5000, deadline_miss="either")]
    out.append(case("aperiodic_head_deadline", 341, contexts, discipline="edf", err_care=0xD,
                    prologue=["defer_doorbell 3 time any 1000 0", "defer_doorbell 8 time any 5000 0",
                              "sched expect_status 3 0 0", "sched expect_status 3 1 0"],
                    max_cycles=100000))

    # END_OF_JOB records of periodic contexts while an aperiodic context keeps the array busy; no
    # decision may name a periodic context between its END_OF_JOB and its next release
    for discipline in ("fp", "rm", "edf"):
        contexts = [context(2, [dict(short) for _ in range(6)], priority=0, period=2000, deadline=2000,
                            control=ENABLE | PERIODIC, ring_log2=3),
                    context(4, [gemm(32, 32, 32, EOJ) for _ in range(4)], priority=1, period=3100, deadline=3100,
                            control=ENABLE | PERIODIC, ring_log2=3),
                    context(9, [gemm(32, 32, 256, EOJ) for _ in range(15)] + [gemm(32, 32, 256, EOJ_IRQ)],
                            priority=7, period=60000)]
        out.append(case(f"release_window_{discipline}", 342, contexts, discipline=discipline,
                        memory={"backpressure": 0}, max_cycles=100000))

    # NOP, SEM_SIGNAL and SEM_WAIT of other contexts retire while a long GEMM of a more urgent
    # context runs, and the waiter on context 4 is released by context 2 before that GEMM ends.
    # The second case starts both reads of context 1 on the same record, so that the two background
    # reads are in flight together.
    contexts = [context(1, [long_job(flags=[]), {"type": "signal", "sem": 7, "flags": EOJ_IRQ}], priority=2),
                context(2, [{"type": "nop"}, {"type": "signal", "sem": 3}, {"type": "nop", "flags": EOJ_IRQ}],
                        priority=5),
                context(4, [{"type": "wait", "sem": 3, "target": 1}, {"type": "nop"},
                            {"type": "signal", "sem": 5, "flags": EOJ_IRQ}], priority=6)]
    for name, seed, consumer_delay in (("review_d7_d8_nongemm_order", 343, 17),
                                       ("review_d7_d8_reads_same_cycle", 347, 0)):
        out.append(case(name, seed, contexts, sems={"3": 0, "5": 0, "7": 0},
                        prologue=["defer_doorbell 2 dispatch 1 1 2000", "defer_doorbell 4 dispatch 1 1 1000",
                                  "after record 4 3 0 expect_ctx 1 STATUS 0x70 0x30",
                                  f"after record 4 3 {consumer_delay} expect_ctx 1 CONSUMER 0xffff 0x0",
                                  "after record 2 3 41 expect_ctx 1 STATUS 0x70 0x30",
                                  "sched expect_status 2 1 0", "sched expect_status 4 0 0"],
                        max_cycles=100000))

    # D8: a better context is rung 200 cycles into the last tile of a GEMM that has a SEM_SIGNAL
    # behind it. The GEMM finds no further tile and completes, and the SEM_SIGNAL then retires and
    # wakes the waiter of context 6 while the preempting job of eight long tiles still runs.
    contexts = [context(1, [gemm(64, 32, 1024, []), {"type": "signal", "sem": 7, "flags": EOJ_IRQ}], priority=4),
                context(6, [{"type": "wait", "sem": 7, "target": 1}, {"type": "nop", "flags": EOJ_IRQ}],
                        priority=7),
                context(5, [long_job()], priority=0)]
    out.append(case("review_d8_signal_after_last_tile", 344, contexts, sems={"7": 0},
                    prologue=["defer_doorbell 5 tile_start any 2 200",
                              "after record 6 2 0 expect_ctx 5 STATUS 0x70 0x30",
                              "sched expect_status 1 0 0", "sched expect_status 1 1 0",
                              "sched expect_tiles 1 0 2", "sched preemptions 0"],
                    max_cycles=100000))
    return out


def pool_cases():
    """Jobs in flight: a front job, up to two finishing jobs and a standby job at once."""
    out = []
    short = gemm(32, 32, 64, EOJ)

    # S1: context 5 is the standby would-be preemptor while context 11 runs. Context 12, better
    # than context 11 and worse than context 5, is rung just after the last tile of context 11
    # starts, so it is the best ready context while context 11 finishes and is dispatched then. It
    # must take the idle instance and not the one that holds context 5. The release of context 5
    # comes while context 12 runs and context 11 still stores.
    contexts = [context(5, [dict(short), dict(short)], priority=0, period=S1_PERIOD, deadline=S1_PERIOD,
                        control=ENABLE | PERIODIC),
                context(11, [gemm(64, 64, 1024, EOJ_IRQ)], priority=4),
                context(12, [gemm(256, 64, 128, EOJ_IRQ)], priority=3)]
    out.append(case("pool_s1_standby_kept", 330, contexts, memory={"write_latency": 300},
                    prologue=["reg LEAD_TIME 3000", "defer_doorbell 11 record 5 1 0",
                              "defer_doorbell 12 tile_start any 5 20", "sched standby 5", "sched standby_kept 5",
                              "sched preemptions 1",
                              "sched expect_status 11 0 0", "sched expect_status 12 0 0"],
                    max_cycles=100000))

    # S2: a better context rung while the next to last tile of a four-tile job of K = 1,024
    # computes, when its last tile is already issued; context 12 is ready and worse than both.
    # The job is of half shape with one B panel, so each tile loads a 16-row A strip in about
    # half a tile time and the last tile's strip has landed well before the doorbell.
    contexts = [context(11, [gemm(64, 32, 1024, EOJ_IRQ, shape="half")], priority=4),
                context(12, [gemm(64, 64, 256, EOJ_IRQ)], priority=6),
                context(5, [gemm(32, 32, 64, EOJ_IRQ)], priority=0)]
    out.append(case("pool_s2_release_before_last_start", 331, contexts,
                    prologue=["defer_doorbell 5 tile_start any 3 750", "sched preemptions 1",
                              "sched expect_status 11 0 0"],
                    max_cycles=100000))

    # S4: context 7, with a budget of 2,000 cycles and abort on overrun, is rung 20 cycles after the
    # only tile of context 9, of K = 4,096, starts. It is better than context 9, so it is dispatched
    # while that tile computes, and its first tile waits about 4,000 cycles for the tile's end.
    # Context 9 passes its own budget in that tile and completes, so ERR_STATUS[0] comes from context 9
    # alone. The tile is of half shape, because the strips of a full-shape tile of that K do not fit
    # in a window.
    contexts = [context(9, [gemm(16, 32, 4096, EOJ_IRQ, shape="half")], priority=1, budget=3000,
                        control=ENABLE | OVERRUN_ABORT),
                context(7, [gemm(32, 32, 256, EOJ_IRQ)], priority=0, budget=2000,
                        control=ENABLE | OVERRUN_ABORT)]
    out.append(case("pool_s4_budget_from_first_tile", 332, contexts,
                    prologue=["defer_doorbell 7 tile_start any 1 20", "sched expect_status 9 0 0",
                              "sched expect_status 7 0 0", "sched expect_tiles 9 0 1"],
                    max_cycles=100000))

    # S5: context 7 is preempted by context 5 in its third tile of K = 64 and aborted after it has
    # resumed, context 11 is preempted by the half-shape context 3, all while the feed holds tiles;
    # then the engine idles, every quadrant goes down and a Q-channel request is accepted
    contexts = [context(11, [gemm(128, 64, 64, EOJ_IRQ)], priority=6),
                context(7, [gemm(128, 64, 64, []), gemm(32, 32, 32, EOJ), gemm(32, 32, 64, EOJ_IRQ)],
                        priority=4),
                context(5, [gemm(32, 32, 64, EOJ_IRQ)], priority=0),
                context(3, [gemm(32, 64, 64, EOJ_IRQ, shape="half")], priority=1)]
    records = 1 + 3 + 1 + 1
    out.append(case("pool_s5_dropped_tiles_idle", 333, contexts, aborts=[{"ctx": 7, "index": 0}],
                    prologue=["defer_doorbell 5 tile_start any 3 30", "after tile_start any 8 20 abort 7",
                              "defer_doorbell 3 tile_start any 12 30",
                              f"after record any {records} 6000 idle_window 2000 1",
                              f"after record any {records} 9000 qreq accept 3000",
                              "sched idle_powered 0", "sched preemptions 2", "sched expect_status 7 0 4",
                              "sched expect_status 7 1 5", "sched expect_status 7 2 0"],
                    max_cycles=100000))

    # a third job preempts the second while the first still drains and stores its block. The second
    # job is better than the first and is rung 20 cycles after the first job's last tile starts, so
    # it is dispatched while that tile computes. The third is rung 150 cycles after that tile's end,
    # when the second job, whose tiles are 64 k-steps, has started some of them, and the first job's
    # store at 300-cycle write latency is still under way.
    contexts = [context(11, [gemm(64, 64, 1024, EOJ_IRQ)], priority=4),
                context(12, [gemm(256, 64, 64, EOJ_IRQ)], priority=3),
                context(5, [gemm(32, 32, 64, EOJ_IRQ)], priority=0)]
    out.append(case("pool_third_preempts_second", 334, contexts, memory={"write_latency": 300},
                    prologue=["defer_doorbell 12 tile_start any 4 20", "defer_doorbell 5 tile_end any 4 150",
                              "sched preemptions 1", "sched expect_status 11 0 0", "sched expect_status 12 0 0"],
                    max_cycles=100000))

    # a preemption during the running job's last tile, when the next job is already the standby
    contexts = [context(11, [gemm(64, 64, 1024, EOJ_IRQ)], priority=4),
                context(12, [gemm(64, 64, 256, EOJ_IRQ)], priority=6),
                context(5, [gemm(32, 32, 64, EOJ_IRQ)], priority=0)]
    out.append(case("pool_preempt_last_tile_standby", 335, contexts,
                    prologue=["defer_doorbell 5 tile_start any 4 300", "sched expect_status 11 0 0"],
                    max_cycles=100000))

    # context 5 is the standby and loads the first tile of its second job (release near 22,120)
    # while context 11 runs, when the second job of context 3, better and due sooner (release near
    # 19,500), is rung at time 13,000 inside the lead time and takes the standby over. Every B
    # operand is K-contiguous, so that loads at 400-cycle latency move whole rows per burst.
    # Context 5 becomes standby near time 10,120, may first wait for one strip load of context 11,
    # and then loads 4,096 lines in over 4,000 cycles, so its load is under way at 13,000 either
    # way. The 6,500 ticks left to context 3 cover its fetch, one strip load of context 11 and its
    # own loads at that latency.
    k_contiguous = {"trans_b": 1}
    contexts = [context(3, [gemm(32, 32, 64, EOJ, **k_contiguous) for _ in range(2)], priority=0,
                        period=19376, deadline=19376, control=ENABLE | PERIODIC,
                        late_doorbell={"from": 1, "trigger": "time any 13000 0"}),
                context(5, [gemm(32, 32, 2048, EOJ, **k_contiguous) for _ in range(2)], priority=2,
                        period=22000, deadline=22000, control=ENABLE | PERIODIC),
                context(11, [gemm(128, 64, 1024, EOJ_IRQ, **k_contiguous)], priority=6)]
    out.append(case("pool_standby_replaced", 336, contexts,
                    memory={"read_latency": 400, "write_latency": 20, "backpressure": 0, "reorder": 1,
                            "interleave": 1},
                    prologue=["reg LEAD_TIME 12000", "sched standby 3", "sched expect_status 11 0 0"],
                    max_cycles=150000))

    # an ABORT of the finishing job, whose block store is slow, while the next job runs: 100 cycles
    # after the last tile's end it meets the drain before the store issues, and 250 cycles after it
    # meets the store waiting for its response
    contexts = [context(7, [gemm(64, 64, 1024, []), gemm(32, 32, 32, EOJ), gemm(32, 32, 64, EOJ_IRQ)],
                        priority=2),
                context(9, [gemm(64, 64, 256, EOJ_IRQ)], priority=4)]
    for name, seed, delay in (("pool_abort_finishing", 337, 100), ("pool_abort_finishing_store", 348, 250)):
        out.append(case(name, seed, contexts, aborts=[{"ctx": 7, "index": 0}],
                        memory={"write_latency": 300},
                        prologue=[f"after tile_end any 4 {delay} abort 7", "sched expect_status 7 0 4",
                                  "sched expect_status 7 1 5", "sched expect_status 7 2 0",
                                  "sched expect_status 9 0 0"],
                        max_cycles=100000))

    # quarter shape to full shape with slow power switches, while the quarter job drains, and back
    contexts = [context(2, [gemm(64, 64, 256, EOJ_IRQ, shape="quarter")], priority=1),
                context(3, [gemm(64, 64, 256, EOJ_IRQ)], priority=2),
                context(4, [gemm(32, 32, 256, EOJ_IRQ, shape="quarter")], priority=3)]
    out.append(case("pool_quarter_to_full_drain", 338, contexts,
                    memory={"pwr_delay_ps": 400000, "pwr_min_delay_ps": 200000},
                    max_cycles=100000))

    # a K-chunk job preempted in its second output tile and resumed while the store of its first
    # output tile still waits for its response
    contexts = [context(11, [gemm(64, 64, 256, EOJ_IRQ, kc=64, out="int32")], priority=6),
                context(5, [gemm(32, 32, 64, EOJ_IRQ)], priority=0)]
    out.append(case("pool_kchunk_resume_storing", 339, contexts, memory={"write_latency": 1500},
                    prologue=["defer_doorbell 5 tile_start any 5 20",
                              "after dispatch 5 1 100 sample_ctx 11 RESUME",
                              "after dispatch 5 1 200 sample_ctx 11 RESUME_TILE",
                              "sched preemptions 1"],
                    max_cycles=100000))
    return out


def pool_reduced_cases():
    """Short cases of the misses of the sequencer pool, each of one sequence."""
    out = []
    short_k = gemm(32, 32, 64, EOJ, trans_b=1)
    slow = {"read_latency": 200, "write_latency": 20, "backpressure": 0, "reorder": 1, "interleave": 1}

    # The running job reads a B strip of 512 one-beat rows, about 7,000 cycles at 200-cycle latency,
    # when the next job of context 5 comes due. Its loads may start once the first job's stores are
    # done, near cycle 2,300, and the lead time covers the 3,800 cycles to its release, so its first
    # tile must start within 64 cycles of the release. The stored rows of context 11 are padded to
    # keep B from being read as packed rows.
    long_strip = gemm(32, 32, 512, EOJ_IRQ, stride_pad=32)
    contexts = [context(5, [dict(short_k), dict(short_k)], priority=0, period=6000, deadline=40000,
                        control=ENABLE | PERIODIC),
                context(11, [dict(long_strip)], priority=6)]
    out.append(case("pool_standby_load_behind_running_strip", 340, contexts, memory=dict(slow),
                    prologue=["reg LEAD_TIME 6000", "sched standby 5", "sched preemptions 1",
                              "sched expect_status 11 0 0"],
                    max_cycles=100000))

    # The second job of context 5 is the standby preemptor and its strips are read while context 4
    # runs four tiles. Context 11, a plain next job with a long B strip, is dispatched when context 4
    # has finished. The standby must be kept for its release, so its strips are not read again and
    # its first tile starts within 64 cycles of the release.
    contexts = [context(5, [dict(short_k), dict(short_k)], priority=0, period=8000, deadline=40000,
                        control=ENABLE | PERIODIC),
                context(4, [gemm(128, 32, 64, EOJ)], priority=1),
                context(11, [dict(long_strip)], priority=6)]
    out.append(case("pool_standby_kept_over_next_job", 341, contexts, memory=dict(slow),
                    prologue=["reg LEAD_TIME 5500", "sched standby 5", "sched standby_kept 5",
                              "sched expect_status 11 0 0", "sched expect_status 4 0 0"],
                    max_cycles=100000))

    # Context 1 finishes, context 2 is dispatched with its first-tile strips already read as the
    # standby, and the second job of context 1 comes due within the lead time. The first tile of
    # context 2 must start within 64 cycles of its dispatch, and its job ends long before its
    # deadline.
    contexts = [context(1, [gemm(32, 32, 64, EOJ), gemm(32, 32, 64, EOJ)], priority=0, period=5000,
                        deadline=5000, control=ENABLE | PERIODIC),
                context(2, [gemm(32, 32, 64, EOJ_IRQ)], priority=1, period=8000, deadline=8000,
                        control=ENABLE | PERIODIC)]
    out.append(case("pool_dispatched_standby_starts", 342, contexts,
                    memory={"read_latency": 200, "write_latency": 200, "backpressure": 0, "reorder": 1,
                            "interleave": 0},
                    prologue=["reg LEAD_TIME 7000", "sched standby 1", "sched expect_status 2 0 0"],
                    max_cycles=100000))

    # Three contexts rung together, in falling priority. The second is the standby while the first
    # runs, and once the first has finished it is dispatched with its strips in its window, so its
    # first tile starts within 64 cycles of the dispatch decision; the strips are counted from
    # their first read.
    contexts = [context(1, [gemm(64, 64, 64, EOJ)], priority=1),
                context(2, [gemm(32, 32, 64, EOJ)], priority=2),
                context(3, [gemm(32, 32, 64, EOJ_IRQ)], priority=3)]
    out.append(case("pool_next_job_uses_standby_strips", 343, contexts,
                    memory={"read_latency": 4, "write_latency": 4, "backpressure": 0},
                    start_operands="first_read", max_cycles=50000))
    return out


def pending_cases():
    """Descriptors stay pending until their records have their write responses."""
    out = []
    slow_records = {"read_latency": 4, "write_latency": 40, "backpressure": 0}

    # qactive stays high while a GEMM's record and then a NOP's record are written
    contexts = [context(0, [gemm(32, 32, 8, EOJ), {"type": "nop", "flags": EOJ}], ring_log2=3)]
    out.append(case("pending_qactive_record", 360, contexts, memory=slow_records,
                    prologue=["after record_issue 0 1 1 expect_qactive 30", "after record 0 1 1 expect_qactive 30"],
                    max_cycles=50000))

    # a disabled context with a pending GEMM is WAITING, keeps qactive high and makes the Q-channel deny
    contexts = [context(0, [gemm(4, 4, 4, EOJ_IRQ)], enable_after=disabled_checks())]
    out.append(case("pending_disabled_waiting", 361, contexts, max_cycles=50000))

    # the second GEMM of a job is rung while the first one's record is written, so the job keeps its deadline
    contexts = [context(0, [gemm(64, 64, 64, []), gemm(64, 64, 64, EOJ)], deadline=PENDING_DEADLINE,
                        deadline_miss="either", late_doorbell={"from": 1, "trigger": "record_issue 0 1 1"})]
    out.append(case("pending_deadline_record", 362, contexts, memory=slow_records, err_care=0xD, max_cycles=50000))
    return out


def disabled_checks():
    return ["wait 50", "expect_ctx 0 DOORBELL 0xffff 0x1", "expect_ctx 0 CONSUMER 0xffff 0x0",
            "expect_ctx 0 STATUS 0xffffffff 0x10", "expect_qactive 64", "qreq deny 0"]


def small_cases():
    """Cases of the small configuration (4x4 array, 4 contexts, 32 KiB scratchpad)."""
    out = []
    slow_records = {"read_latency": 4, "write_latency": 40, "backpressure": 0}

    # windows one line and 65 lines past the 512 lines of a half, beside a context whose window fits
    contexts = [context(0, [gemm(12, 12, 40, EOJ_IRQ)], window=[449, 64]),
                context(1, [gemm(12, 12, 40, EOJ_IRQ)], window=[0, 64]),
                context(2, [gemm(12, 12, 40, EOJ_IRQ)], window=[513, 64])]
    out.append(case("small_window_past_half", 370, contexts, config="small", max_cycles=50000))

    # Context 0 (nine tiles of K = 40) is preempted after its third tile by context 1. The budget
    # counts up to context 1's first tile and again from the resumed first tile, and passes while
    # tiles remain, so the job is retired as BUDGET_ABORT.
    def preempted(budget):
        return [context(0, [gemm(12, 12, 40, EOJ_IRQ)], priority=200, budget=budget,
                        control=ENABLE | OVERRUN_ABORT),
                context(1, [gemm(12, 12, 40, EOJ_IRQ)], priority=5)]
    fast = {"read_latency": 4, "write_latency": 4, "backpressure": 0}
    out.append(case("small_budget_preempt_abort", 371, preempted(PREEMPT_BUDGET), config="small", memory=fast,
                    aborts=[{"ctx": 0, "index": 0, "status": "budget"}],
                    prologue=["defer_doorbell 1 tile_start any 3 0", "sched preemptions 1",
                              "sched expect_status 0 0 3", "sched expect_tiles 0 0 6"], max_cycles=50000))
    # a budget above the charged cycles and below the wall time must not abort the job
    out.append(case("small_budget_preempt_ok", 372, preempted(PREEMPT_BUDGET_OK), config="small", memory=fast,
                    err_care=0xE, prologue=["defer_doorbell 1 tile_start any 3 0", "sched preemptions 1",
                              "sched expect_status 0 0 0", "sched expect_tiles 0 0 9"], max_cycles=50000))
    # the budget passes while context 0 is suspended, before the first tile of context 1, whose
    # reads at 300-cycle latency hold it back
    out.append(case("small_budget_suspended_abort", 376, preempted(SUSPENDED_BUDGET_SMALL), config="small",
                    memory={"read_latency": 300, "write_latency": 4, "backpressure": 0},
                    aborts=[{"ctx": 0, "index": 0, "status": "budget"}], epilogue=RESUME_CLEAR_0,
                    prologue=["defer_doorbell 1 tile_start any 3 0", "sched overrun_window 0 0 suspended",
                              "sched expect_status 0 0 3", "sched expect_status 1 0 0", "sched expect_tiles 0 0 3"],
                    max_cycles=100000))

    # the pending cases on the small configuration
    contexts = [context(0, [gemm(8, 8, 8, EOJ), {"type": "nop", "flags": EOJ}], ring_log2=3)]
    out.append(case("small_pending_qactive_record", 373, contexts, config="small", memory=slow_records,
                    prologue=["after record_issue 0 1 1 expect_qactive 30", "after record 0 1 1 expect_qactive 30"],
                    max_cycles=50000))
    contexts = [context(0, [gemm(4, 4, 4, EOJ_IRQ)], enable_after=disabled_checks())]
    out.append(case("small_pending_disabled_waiting", 374, contexts, config="small", max_cycles=50000))
    contexts = [context(0, [gemm(8, 8, 16, []), gemm(8, 8, 16, EOJ)], deadline=PENDING_DEADLINE_SMALL,
                        deadline_miss="either", late_doorbell={"from": 1, "trigger": "record_issue 0 1 1"})]
    out.append(case("small_pending_deadline_record", 375, contexts, config="small", memory=slow_records,
                    err_care=0xD, max_cycles=50000))
    return out


def stopped_budget_cases():
    """Overruns of a GEMM that a preemption has stopped after three of its nine tiles."""
    out = []
    slow_reads = {"read_latency": 300, "write_latency": 4, "backpressure": 0}

    def stopped(first, budget, rest=()):
        return [context(0, [first] + list(rest), priority=200, budget=budget, control=ENABLE | OVERRUN_ABORT),
                context(1, [gemm(96, 96, 40, EOJ_IRQ)], priority=5)]

    def checks(phase, statuses, tiles):
        lines = ["defer_doorbell 1 tile_start any 3 0", f"sched overrun_window 0 0 {phase}",
                 "sched expect_status 1 0 0"]
        lines += [f"sched expect_status 0 {index} {status}" for index, status in enumerate(statuses)]
        return lines + [f"sched expect_tiles 0 {index} {count}" for index, count in enumerate(tiles)]

    # The stopped GEMM stores the block of its third tile at 1,000-cycle write latency, and the
    # budget passes after that tile's end and before the store can have its response.
    out.append(case("budget_draining_abort", 380, stopped(gemm(96, 96, 40, EOJ_IRQ), DRAINING_BUDGET),
                    memory=dict(slow_reads, write_latency=1000), aborts=[{"ctx": 0, "index": 0, "status": "budget"}],
                    prologue=checks("draining", [ST_BUDGET_ABORT], [3]), epilogue=RESUME_CLEAR_0,
                    max_cycles=100000))

    # The preemptor's descriptor and strips are read at 300-cycle latency, so its first tile comes
    # long after the stopped GEMM is done, and the budget passes in between.
    out.append(case("budget_suspended_abort", 381, stopped(gemm(96, 96, 40, EOJ_IRQ), SUSPENDED_BUDGET),
                    memory=slow_reads, aborts=[{"ctx": 0, "index": 0, "status": "budget"}],
                    prologue=checks("suspended", [ST_BUDGET_ABORT], [3]), epilogue=RESUME_CLEAR_0,
                    max_cycles=100000))
    out.append(case("budget_suspended_job_skipped", 382,
                    stopped(gemm(96, 96, 40, []), SUSPENDED_BUDGET, [gemm(32, 32, 40, EOJ_IRQ)]),
                    memory=slow_reads, aborts=[{"ctx": 0, "index": 0, "status": "budget"}],
                    prologue=checks("suspended", [ST_BUDGET_ABORT, ST_SKIPPED], [3, 0]),
                    epilogue=RESUME_CLEAR_0, max_cycles=100000))
    return out


def retired_budget_cases(config):
    """A job of context 0 that context 1 stops and that is retired before context 1's first tile, so
    that its count ends at its retirement."""
    out = []
    small = config == "small"
    prefix = "small_" if small else ""
    dim = 4 if small else 32
    extra = {"config": "small"} if small else {}
    slow_reads = {"read_latency": 300, "write_latency": 4, "backpressure": 0}
    budgets = RETIRED_BUDGETS[config]

    def job(rows, cols, flags=EOJ_IRQ):
        return gemm(rows * dim, cols * dim, 40, flags)

    def stopped(budget, control, rest=(), **fields):
        return [context(0, [job(3, 3)] + list(rest), priority=200, budget=budget, control=control, **fields),
                context(1, [job(2, 2)], priority=5)]

    def checks(statuses, tiles):
        lines = ["defer_doorbell 1 tile_start any 3 0", "sched expect_status 1 0 0"]
        lines += [f"sched expect_status 0 {index} {status}" for index, status in enumerate(statuses)]
        return lines + [f"sched expect_tiles 0 {index} {count}" for index, count in enumerate(tiles)]

    # Context 0 is suspended after three tiles and aborted once it is done, after context 1's
    # dispatch and long before context 1's first tile, which its reads at 300-cycle latency hold
    # back. Its count ends at its retirement, below BUDGET, which a count up to that tile passes.
    out.append(case(f"{prefix}budget_abort_suspended_kept", 383 + 10 * small,
                    stopped(budgets["suspended"], ENABLE), memory=slow_reads, aborts=[{"ctx": 0, "index": 0}],
                    within_budget=[{"ctx": 0, "index": 0, "point": "retired"}], epilogue=RESUME_CLEAR_0,
                    prologue=checks([ST_SW_ABORT], [3]) + [f"after dispatch 1 1 {budgets['abort_delay']} abort 0",
                                                          "sched abort_window 0 0 suspended"],
                    max_cycles=100000, **extra))

    # The overrun retires context 0 while it is suspended, and its second job is rung right after
    # that record, with a new BUDGET, while context 1 has not yet started a tile. That job is
    # charged from its own first tile, after context 1 has finished, and completes.
    out.append(case(f"{prefix}budget_suspended_next_job", 384 + 10 * small,
                    stopped(budgets["overrun"], ENABLE | OVERRUN_ABORT, [job(1, 2)],
                            late_doorbell={"from": 1, "trigger": "record 0 1 0"},
                            budget_write={"from": 1, "value": budgets["next_job"]}),
                    memory=slow_reads, aborts=[{"ctx": 0, "index": 0, "status": "budget"}],
                    within_budget=[{"ctx": 0, "index": 1, "point": "arrival"}], epilogue=RESUME_CLEAR_0,
                    prologue=checks([ST_BUDGET_ABORT, ST_OK], [3, 2]) + ["sched overrun_window 0 0 suspended"],
                    max_cycles=100000, **extra))
    if small:
        return out

    # The ABORT meets context 0 while the block of its third tile is stored at 200-cycle write
    # latency, so it is retired at the end of that drain.
    out.append(case("budget_abort_draining_kept", 385, stopped(budgets["draining"], ENABLE),
                    memory=dict(slow_reads, write_latency=200), aborts=[{"ctx": 0, "index": 0}],
                    within_budget=[{"ctx": 0, "index": 0, "point": "retired"}], epilogue=RESUME_CLEAR_0,
                    prologue=checks([ST_SW_ABORT], [3]) + [f"after tile_end any 3 {budgets['drain_delay']} abort 0",
                                                          "sched abort_window 0 0 draining"],
                    max_cycles=100000))
    return out


# Relative deadline of the restart_behind_head cases. On the simulator of this release a one-tile
# job took up to 571 cycles from its release to its last record, so a job released at 6,144 met
# a deadline of 600 by 22 cycles only. With 900 every job that must meet its deadline has about
# 300 cycles to spare, and every other one still passes it by more than 700.
DEADLINE = 900


def restart_behind_head_cases():
    """A periodic job rung a period or more after its release while an earlier job of its context
    holds the head, blocked on a semaphore."""
    out = []
    wait = {"type": "wait", "sem": 0, "target": 1, "flags": EOJ}

    def job():
        return [gemm(32, 32, 32, []), {"type": "nop", "flags": EOJ}]

    def marked(descriptors, misses):
        # the descriptors whose records carry DEADLINE_MISS
        return [dict(d, deadline_miss=index in misses) for index, d in enumerate(descriptors)]

    def periodic(late, misses, period=2000, deadline=DEADLINE):
        return context(0, marked([dict(wait)] + job() + job(), misses), priority=1, period=period,
                       deadline=deadline, control=ENABLE | PERIODIC, late_doorbell=late)

    def waiting_at(time, consumer):
        # the next job is not dispatched before its release
        return [f"after time any {time} 0 expect_ctx 0 CONSUMER 0xffff 0x{consumer:x}",
                f"after time any {time} 0 expect_ctx 0 STATUS 0x73 0x10"]

    # Job 1 is rung near time 60 and issues at the SEM write near 5,344. Jobs 2 and 3 are rung
    # at 4,144, so job 2 restarts there (deadline 5,044) and job 3 is released at 6,144 (deadline
    # 7,044), against an aperiodic context 1 that is rung at 5,500 and still runs at 6,144. Under
    # rate monotonic and under EDF with a later deadline job 3 preempts context 1 at its release.
    # With context 1 due at 7,000 it keeps the array, and job 3 passes its deadline behind it.
    late = {"from": 1, "trigger": "time any 4144 0"}
    competing = (("rm", "rm", 0x40000000, 64, [0, 1, 2], False, 1),
                 ("edf_preempt", "edf", 5000, 64, [0, 1, 2], False, 1),
                 ("edf_kept", "edf", 1500, 128, [0, 1, 2, 3, 4], True, 0))
    for label, discipline, deadline, k, misses, aperiodic_miss, preemptions in competing:
        contexts = [periodic(late, misses),
                    context(1, [gemm(128, 128, k, EOJ_IRQ)], priority=2, period=60000, deadline=deadline,
                            deadline_miss=aperiodic_miss)]
        out.append(case(f"restart_behind_head_{label}", 400, contexts, discipline=discipline, sems={"0": 0},
                        sem_writes={"0": 1}, err_care=0xD,
                        prologue=["defer_doorbell 1 time any 5500 0", "after time any 5344 0 sem 0 1"]
                        + waiting_at(6100, 3)
                        + ["after time any 6100 0 expect_ctx 1 STATUS 0x1 0x1",
                           f"sched preemptions {preemptions}", "sched expect_status 1 0 0"],
                        max_cycles=50000))

    # One tick every 4 cycles, with PERIOD 500 and DEADLINE 200. Job 1 is released near tick 15,
    # and jobs 2 and 3 are rung at tick 1,100, about 85 ticks after job 2's late point, because the
    # time base estimate spans several ticks there. Job 2 restarts at 1,100 and job 3 is released
    # at 1,600 (deadline 1,800).
    late = {"from": 1, "trigger": "time any 1100 0"}
    out.append(case("restart_behind_head_prescaler", 401, [periodic(late, [0, 1, 2], period=500, deadline=200)],
                    prescaler=3, sems={"0": 0}, sem_writes={"0": 1}, err_care=0xD,
                    prologue=["after time any 1336 0 sem 0 1"] + waiting_at(1560, 3), max_cycles=50000))

    # Job 2's GEMM is rung at 4,144 and its NOP, with job 3, at 5,044. The restart is at the first
    # doorbell, so job 3 is released at 6,144 and has completed by 6,900, where a restart at the
    # second doorbell would hold it until 7,044.
    late = [{"from": 1, "trigger": "time any 4144 0"}, {"from": 2, "trigger": "time any 5044 0"}]
    out.append(case("restart_behind_head_split_doorbell", 402, [periodic(late, [0, 1, 2])], sems={"0": 0},
                    sem_writes={"0": 1}, err_care=0xD,
                    prologue=["after time any 5344 0 sem 0 1"] + waiting_at(6100, 3)
                    + ["after time any 6900 0 expect_ctx 0 CONSUMER 0xffff 0x5"],
                    max_cycles=50000))

    # Jobs 2 and 3 are rung at 4,000, less than a period after job 2's release near 2,044, so the
    # releases stay at 2,044 and 4,044. SEM[0] is written at 4,544, and job 3 runs right after job
    # 2, has completed by 5,900 and passes its deadline near 4,944. A restart at 4,000 would release
    # job 3 only at 6,000 with its deadline at 6,900.
    late = {"from": 1, "trigger": "time any 4000 0"}
    out.append(case("restart_behind_head_not_late", 403, [periodic(late, [0, 1, 2, 3, 4])], sems={"0": 0},
                    sem_writes={"0": 1}, err_care=0xD,
                    prologue=["after time any 4544 0 sem 0 1", "after time any 5900 0 expect_ctx 0 CONSUMER 0xffff 0x5"],
                    max_cycles=50000))

    # Job 2, a second SEM_WAIT, is rung at 4,144 behind job 1 and restarts there. Once job 1 has
    # issued near 5,351, job 2 is the head and blocked on SEM[1] when jobs 3 and 4 are rung at
    # 8,544, a period and 400 ticks after job 3's release at 6,144, so job 3 restarts at 8,544
    # (deadline 9,444) and job 4 is released at 10,544 (deadline 11,444). SEM[1] is written at 9,344.
    contexts = [context(0, marked([dict(wait), {"type": "wait", "sem": 1, "target": 1, "flags": EOJ}] + job() + job(),
                               [0, 1, 2, 3]),
                        priority=1, period=2000, deadline=DEADLINE, control=ENABLE | PERIODIC,
                        late_doorbell=[{"from": 1, "trigger": "time any 4144 0"},
                                       {"from": 2, "trigger": "time any 8544 0"}])]
    out.append(case("restart_behind_head_blocked_chain", 404, contexts, sems={"0": 0, "1": 0},
                    sem_writes={"0": 1, "1": 1}, err_care=0xD,
                    prologue=["after time any 5344 0 sem 0 1", "after time any 9344 0 sem 1 1"]
                    + waiting_at(10500, 4),
                    max_cycles=50000))

    # Beyond the pending marks of a context. Job 2 is rung by three doorbells before its release
    # near 2,044, while job 1 holds the head, and jobs 3 and 4 by a fifth doorbell at 6,500, more
    # than a period after job 3's release near 4,044. The rule restarts job 3 at 6,500 (deadline
    # 7,400) and releases job 4 at 8,500 (deadline 9,400), after SEM[0] is written near 7,344.
    contexts = [context(0, marked([dict(wait), gemm(32, 32, 32, []), {"type": "nop"}, {"type": "nop", "flags": EOJ}]
                               + job() + job(), [0, 1, 2, 3, 4, 5]),
                        priority=1, period=2000, deadline=DEADLINE, control=ENABLE | PERIODIC,
                        late_doorbell=[{"from": 1, "trigger": "time any 500 0"},
                                       {"from": 2, "trigger": "time any 800 0"},
                                       {"from": 3, "trigger": "time any 1100 0"},
                                       {"from": 4, "trigger": "time any 6500 0"}])]
    out.append(case("restart_behind_head_fifth_doorbell", 405, contexts, sems={"0": 0}, sem_writes={"0": 1},
                    err_care=0xD, prologue=["after time any 7344 0 sem 0 1"] + waiting_at(8450, 6),
                    max_cycles=50000))
    return out


def cases():
    return (periodic_cases() + preemption_cases() + scheduling_cases() + decision_cases() + ready_head_cases()
            + power_cases() + abort_cases() + stopped_budget_cases() + kchunk_preempt_cases() + semaphore_race_cases()
            + idle_powered_cases() + review_abort_cases() + abort_sweep_cases() + abort_queued_load_cases()
            + standby_cases() + edf_arrival_cases() + correction_cases() + pool_cases() + pool_reduced_cases()
            + config_write_cases() + switch_failure_cases() + pending_cases() + retired_budget_cases("full")
            + restart_behind_head_cases())


def main():
    for directory, written in ((CASES, cases()), (CASES_SMALL, small_cases() + retired_budget_cases("small"))):
        os.makedirs(directory, exist_ok=True)
        for c in written:
            with open(os.path.join(directory, c["name"] + ".json"), "w") as f:
                json.dump(c, f, indent=1)
                f.write("\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
