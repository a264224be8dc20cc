# Reference model of the registers, error reports and counters

# Cycles after its decode by which a clean with nothing ahead on its line has
# surely been served, so a write outstanding past them is one it waited for
SERVE_SLACK = 40

# Cycles between a decode and the lookup that finds the line's pending writes
DECODE_SLACK = 2


def alone_on_line(txn):
    """True when nothing ahead of the request holds its line at decode"""
    for op in txn.rec.ops:
        if op is txn:
            return True
        if op.status in ("done", "refused"):
            continue
        if op.status == "held" and op.inputs_done():
            continue
        return False
    return True


def clean_write_error(model, txn, seen):
    """Error flag expected on the Comp of a clean: 1, 0, or the seen value where both are allowed

    A clean reports a failed write only when it waited for it: a write that it
    issued itself, or a write of the line that was still without its response
    when the clean was served. A failed write answered before the clean was
    decoded was not waited for, nor was one owned by a clean ahead of it.
    """
    from . import flits

    since = txn.arrival if txn.decode is None else txn.decode - DECODE_SLACK
    must = False
    may = False
    for write in txn.rec.failed_writes:
        owner = write.owner
        if owner is txn:
            must = True
            continue
        if write.done_at is None or write.done_at < since:
            continue
        if owner is not None and getattr(owner, "op", None) in (flits.CLEAN_SHARED, flits.CLEAN_INVALID):
            continue
        may = True
        if txn.alone_at_decode and txn.decode is not None and write.cycle <= txn.decode and \
                write.done_at >= txn.decode + SERVE_SLACK:
            must = True
    if must:
        return 1
    if not may:
        return 0
    return seen
