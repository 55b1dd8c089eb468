import copy
import os
from collections import Counter

import mar_case
import mar_model as mm
import sched_model

STATUS_NAMES = {mm.ST_OK: "ok", mm.ST_DECODE_ERROR: "decode_error", mm.ST_DMA_ERROR: "dma_error",
                mm.ST_BUDGET_ABORT: "budget_abort", mm.ST_SW_ABORT: "sw_abort", mm.ST_SKIPPED: "skipped"}
OBSERVED_ABORTS = {mm.ST_SW_ABORT: "sw", mm.ST_BUDGET_ABORT: "budget"}
# a deadline this far out is never reached in a run
FAR_DEADLINE = 1 << 30


def last_run(path):
    """Trace events from the last reset on, as (kind, fields)."""
    events = []
    with open(path) as f:
        for line in f:
            parts = line.split()
            if not parts:
                continue
            if parts[0] == "reset":
                events = []
            events.append((parts[0], parts[1:]))
    return events


def model_fields(spec):
    """Fields of a GEMM spec that the tile and k-step counts need."""
    return {"m": spec["m"], "n": spec["n"], "k": spec["k"], "kc": spec.get("kc", 0),
            "shape": mar_case.SHAPES[spec.get("shape", "full")],
            "fmt_a": mar_case.FORMATS[spec.get("fmt_a", "int8")],
            "fmt_b": mar_case.FORMATS[spec.get("fmt_b", "int8")]}


def budget_rules(case):
    """Per GEMM of a context with a budget: whether BUDGET_ABORT is permitted and whether it is
    required, and whether ERR_STATUS[0] must be set. Budget contexts run one GEMM per job."""
    permitted, required = set(), set()
    overrun = False
    for spec in case["contexts"]:
        budget = spec.get("budget", 0)
        if not budget:
            continue
        abort = spec.get("control", mm.CTX_CONTROL_ENABLE) & mm.CTX_CONTROL_OVERRUN_ABORT
        for index, d in enumerate(spec["descriptors"]):
            if d["type"] != "gemm" or "out_code" in d:
                continue
            f = model_fields(d)
            steps = mm.min_run_cycles(f)
            last = mm.ceil_div(mm.kc_effective(f), 2 if f["fmt_a"] == f["fmt_b"] == mm.FMT_INT4 else 1)
            overrun |= steps > budget
            if abort and mar_case.tile_count(dict(f, mb=1, nb=1)) > 1:
                permitted.add((spec["ctx"], index))
                if steps - last > budget:
                    required.add((spec["ctx"], index))
    return permitted, required, overrun


def record_bytes(out_dir, keys, status):
    """Line, data and byte mask of the status byte of each record slot named, for the either list."""
    bases = {}
    with open(os.path.join(out_dir, "stim.txt")) as f:
        for line in f:
            parts = line.split()
            if len(parts) > 3 and parts[0] == "ctx" and parts[2].startswith("base="):
                log2 = int(parts[3].split("=")[1])
                bases[int(parts[1])] = (int(parts[2].split("=")[1], 16), log2)
    out = {}
    for ctx, index in keys:
        base, log2 = bases[ctx]
        addr = base + 128 * (index & ((1 << log2) - 1)) + mm.RECORD_OFFSET
        line, byte = addr // mm.LINE_BYTES, addr % mm.LINE_BYTES
        data, mask = out.get(line, (0, 0))
        out[line] = (data | status << (8 * byte), mask | 1 << byte)
    return out


def memory_problems(out_dir, check_dir, extra_either=None):
    """Final memory against the model's expectation for the outcome seen."""
    init = {}
    with open(os.path.join(out_dir, "init.hex")) as f:
        for line in f:
            addr, data = line.split()
            init[int(addr, 16)] = int(data, 16)
    dump = {}
    path = os.path.join(out_dir, "memdump.hex")
    if not os.path.exists(path):
        return ["memdump.hex was not written"]
    with open(path) as f:
        for line in f:
            if not line.strip():
                continue
            addr, data, mask = line.split()
            dump[int(addr, 16)] = (int(data, 16), int(mask, 16))
    either = {}
    with open(os.path.join(check_dir, "either.hex")) as f:
        for line in f:
            if not line.strip():
                continue
            addr, data, mask = line.split()
            either[int(addr, 16)] = (int(data, 16), int(mask, 16))
    for addr, (data, mask) in (extra_either or {}).items():
        earlier, kept = either.get(addr, (0, 0))
        if kept & mask:
            raise ValueError(f"line {addr:#x} has two alternatives for one byte")
        either[addr] = (earlier & kept_bytes(kept) | data, kept | mask)
    allowed = {}
    problems = []
    mismatches = 0
    with open(os.path.join(check_dir, "expect.hex")) as f:
        for line in f:
            addr, data, compare, writable = line.split()
            addr, data, compare = int(addr, 16), int(data, 16), int(compare, 16)
            allowed[addr] = int(writable, 16)
            # a line the engine never wrote keeps what the testbench placed there, descriptors
            # included, so only the bytes the engine should have written are compared
            if addr not in dump:
                compare &= allowed[addr]
            seen = dump[addr][0] if addr in dump else init.get(addr, 0)
            earlier, kept = either.get(addr, (0, 0))
            for b in range(mm.LINE_BYTES):
                if not compare >> b & 1:
                    continue
                got = seen >> (8 * b) & 0xFF
                if got == data >> (8 * b) & 0xFF or (kept >> b & 1 and got == earlier >> (8 * b) & 0xFF):
                    continue
                mismatches += 1
                if mismatches <= 4:
                    problems.append(f"byte {addr * mm.LINE_BYTES + b:#x} is {got:#04x}, the model gives "
                                    f"{data >> (8 * b) & 0xFF:#04x}")
    for addr, (_, mask) in sorted(dump.items()):
        stray = mask & ~allowed.get(addr, 0)
        if stray:
            mismatches += 1
            if len(problems) < 8:
                problems.append(f"write outside every output at line {addr * mm.LINE_BYTES:#x}, bytes {stray:#010x}")
    if mismatches > 4:
        problems.append(f"{mismatches} mismatching bytes or stray lines in all")
    return problems


def kept_bytes(mask):
    return sum(0xFF << (8 * b) for b in range(mm.LINE_BYTES) if mask >> b & 1)


def check(case, out_dir, meta):
    """Check a run whose outcome timing may decide against the model run on the outcome seen.
    Returns the histogram line of what the run hit and a list of problems."""
    events = last_run(os.path.join(out_dir, "trace.txt"))
    records = {}
    for kind, fields in events:
        if kind == "record":
            records[(int(fields[1]), int(fields[2]))] = (int(fields[3]), int(fields[4]))
    problems = []

    # timing may retire a descriptor as SW_ABORT or BUDGET_ABORT, and the model is run again with
    # the aborts seen; the discipline model checks that every SW_ABORT has an ABORT write behind it
    aborts = [{"ctx": ctx, "index": index, "status": OBSERVED_ABORTS[status]}
              for (ctx, index), (status, _) in sorted(records.items()) if status in OBSERVED_ABORTS]
    permitted, required, overrun = budget_rules(case)
    aborted = {(a["ctx"], a["index"]) for a in aborts if a["status"] == "budget"}
    for key in sorted(aborted - permitted):
        problems.append(f"ctx {key[0]} descriptor {key[1]} retired as BUDGET_ABORT, which its budget, "
                        f"OVERRUN_ABORT and tile count do not allow")
    for key in sorted(required - aborted):
        problems.append(f"ctx {key[0]} descriptor {key[1]} passes its budget before its last tile and was not "
                        f"retired as BUDGET_ABORT")

    replay = copy.deepcopy(case)
    replay["aborts"] = aborts
    check_dir = os.path.join(out_dir, "check")
    expected = mar_case.expand(replay, check_dir)

    wanted = {(ctx, index): status for ctx, index, status in expected["records"]}
    # An ABORT write during the record write of an earlier descriptor of a job that has already
    # failed applies to the next pending descriptor of the job, which its failure retires as
    # SKIPPED. The specification gives both outcomes, so SW_ABORT is taken there as well, and the
    # discipline model checks that an ABORT write hits the descriptor.
    either_abort = {key for key, (status, _) in records.items()
                    if status == mm.ST_SW_ABORT and wanted.get(key) == mm.ST_SKIPPED}
    for key in either_abort:
        wanted[key] = mm.ST_SW_ABORT
    for key in sorted(set(wanted) | set(records)):
        if key not in records:
            problems.append(f"ctx {key[0]} descriptor {key[1]} has no record")
        elif key not in wanted:
            problems.append(f"ctx {key[0]} descriptor {key[1]} has a record the model does not give")
        elif records[key][0] != wanted[key]:
            problems.append(f"ctx {key[0]} descriptor {key[1]} status {records[key][0]}, the model gives "
                            f"{wanted[key]} for the aborts seen")

    offsets = sched_model.header_offsets()
    reads = {}
    for kind, fields in events:
        if kind == "regread":
            reads[int(fields[2])] = int(fields[3])
    base, stride = offsets["MAR_CTX_BASE"], offsets["MAR_CTX_STRIDE"]
    last_status = {int(ctx): status for ctx, status in expected["last_status"].items()}
    for ctx, index in either_abort:
        if max(i for c, i in records if c == ctx) == index:
            last_status[ctx] = mm.ST_SW_ABORT
    for spec in case["contexts"]:
        ctx = spec["ctx"]
        status = reads.get(base + stride * ctx + offsets["MAR_CTX_STATUS"])
        resume = reads.get(base + stride * ctx + offsets["MAR_CTX_RESUME"])
        if status is None or resume is None:
            problems.append(f"ctx {ctx} STATUS or RESUME was not read")
            continue
        if ctx in last_status and status >> 8 & 0xFF != last_status[ctx]:
            problems.append(f"ctx {ctx} STATUS[15:8] {status >> 8 & 0xFF}, last record status "
                            f"{last_status[ctx]}")
        if resume >> 31:
            problems.append(f"ctx {ctx} RESUME {resume:#010x} valid with nothing suspended")

    err = reads.get(offsets["MAR_REG_ERR_STATUS"])
    if err is None:
        problems.append("ERR_STATUS was not read")
    else:
        fixed = mm.ERR_DMA | mm.ERR_DECODE
        if err & fixed != expected["err_status"] & fixed:
            problems.append(f"ERR_STATUS[3:2] {err >> 2 & 3:#x}, the model gives {expected['err_status'] >> 2 & 3:#x}")
        may_overrun = any(spec.get("budget", 0) for spec in case["contexts"])
        must_overrun = overrun or bool(aborted)
        if err & mm.ERR_BUDGET_OVERRUN and not may_overrun:
            problems.append("ERR_STATUS[0] set with no budget in force")
        if not err & mm.ERR_BUDGET_OVERRUN and must_overrun:
            problems.append("ERR_STATUS[0] clear, but a job's k-steps alone pass its budget")
        may_miss = any(spec.get("deadline", FAR_DEADLINE) < FAR_DEADLINE for spec in case["contexts"])
        if err & mm.ERR_DEADLINE and not may_miss:
            problems.append("ERR_STATUS[1] set with no deadline that a run can reach")
    capture = reads.get(offsets["MAR_REG_ERR_CAPTURE"])
    if expected["capture"] is not None and capture is not None:
        mask, value = expected["capture"]
        if (capture ^ value) & mask:
            problems.append(f"ERR_CAPTURE {capture:#010x}, the model gives {value:#010x} under {mask:#010x}")
    address = reads.get(offsets["MAR_REG_ERR_ADDR_HI"])
    failed_dma = any(status == mm.ST_DMA_ERROR for status, _ in records.values())
    if address is not None and bool(address >> 31) != failed_dma:
        problems.append(f"ERR_ADDR_HI valid {address >> 31}, while {'a' if failed_dma else 'no'} descriptor "
                        f"failed with DMA_ERROR")

    problems += memory_problems(out_dir, check_dir, record_bytes(out_dir, either_abort, mm.ST_SW_ABORT))
    return histogram(case, out_dir, events, records), problems


def histogram(case, out_dir, events, records):
    """One line of counts of what the stimulus and the run hit."""
    hits = Counter()
    for spec in case["contexts"]:
        for d in spec["descriptors"]:
            hits[d["type"]] += 1
            if d["type"] != "gemm":
                continue
            hits[f"{d.get('fmt_a', 'int8')}x{d.get('fmt_b', 'int8')}"] += 1
            hits[f"out_{d.get('out', 'code')}"] += 1
            hits[d.get("shape", "full")] += 1
            hits["kchunk"] += 0 < d.get("kc", 0) < d["k"]
    for status, _ in records.values():
        hits[STATUS_NAMES.get(status, f"status{status}")] += 1
    hits["deadline_miss"] = sum(miss for _, miss in records.values())
    for kind, fields in events:
        if kind == "qanswer":
            hits[f"q_{fields[1]}"] += 1
        elif kind in ("dispatch", "tile_start"):
            hits[kind] += 1
    summary = os.path.join(out_dir, "sched.txt")
    if os.path.exists(summary):
        with open(summary) as f:
            for line in f:
                if line.startswith("preempt ctx"):
                    hits["preempt"] += 1
                elif line.startswith("resume ctx"):
                    hits["resume"] += 1
    hits["reset"] = int("reset_after" in case)
    return f"hits test={case['name']} " + " ".join(f"{key}={value}" for key, value in sorted(hits.items()))
