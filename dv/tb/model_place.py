# Way placement check from the ports

import collections
import itertools

# Distinct masks in one set beyond which only single masks and their full union are tried
MAX_MASKS = 10


class Residency:
    """One stay of a line in its slice, from the fill or stash that placed it"""

    __slots__ = ("line", "key", "ways", "since", "proven", "what", "installed")

    def __init__(self, line, key, ways, since, what):
        self.line = line
        self.key = key
        self.ways = ways
        self.since = since
        self.proven = since
        self.what = what
        self.installed = True

    def __repr__(self):
        return f"line {self.line:#x} ({self.what} at cycle {self.since}, ways {self.ways:#06x})"


class PlacementCheck:
    """Flags a fill or stash that the ways of its mask could not have held

    A line is surely in its slice from the cycle in which the model sees it
    placed (a fill's first CompData beat, a stash's write) until the arrival
    of the last request that found it there. When a line is placed, every
    line of its set that was surely there from before the request arrived
    until after the line was placed held a way of its own mask at the same
    time. If more of these lines have masks within a union of masks than the
    union has ways, one of them is outside its mask. Lines that can leave the
    slice with no message (clean lines without holders) prove nothing until a
    later request finds them.
    """

    def __init__(self, amap, report):
        self.amap = amap
        self.report = report
        self.current = {}
        self.sets = collections.defaultdict(list)
        self.pending = []
        self.skipped = set()
        self.checks = 0
        self.tight = 0

    def placed(self, line, ways, arrival, cycle, what):
        key = (self.amap.slice_of(line), self.amap.set_of(line))
        stay = Residency(line, key, ways, cycle, what)
        self.current[line] = stay
        self.sets[key].append(stay)
        self.pending.append((stay, arrival))

    def found(self, line, arrival):
        """A request that arrived at this cycle found the line in the slice"""
        stay = self.current.get(line)
        if stay is not None and arrival > stay.proven:
            stay.proven = arrival

    def not_installed(self, line):
        """A fill that failed leaves its line out, and some failures choose no way"""
        stay = self.current.pop(line, None)
        if stay is not None:
            stay.installed = False

    def damaged(self, slice_index, set_index):
        """Sets with a way lost to a directory error are not checked"""
        self.skipped.add((slice_index, set_index))

    def run(self):
        """Judge every placement against what later requests proved"""
        for stay, arrival in self.pending:
            if stay.key in self.skipped or not stay.installed:
                continue
            others = [other for other in self.sets[stay.key] if other.line != stay.line and other.installed and
                      other.since <= arrival and other.proven >= stay.since]
            if not others:
                continue
            self.checks += 1
            self._judge(stay, others)
        self.pending = []
        for key in list(self.sets):
            self.sets[key] = [stay for stay in self.sets[key] if self.current.get(stay.line) is stay]

    def _judge(self, stay, others):
        group = [stay] + others
        masks = sorted({member.ways for member in group})
        if len(masks) > MAX_MASKS:
            unions = [[mask] for mask in masks] + [masks]
        else:
            unions = [chosen for size in range(1, len(masks) + 1) for chosen in itertools.combinations(masks, size)]
        full = False
        for chosen in unions:
            union = 0
            for mask in chosen:
                union |= mask
            inside = [member for member in group if member.ways & ~union == 0]
            room = bin(union).count("1")
            if len(inside) == room and stay in inside and not full:
                full = True
                self.tight += 1
            if len(inside) > room:
                self.report(f"{len(inside)} lines of slice {stay.key[0]} set {stay.key[1]} were in the slice "
                            f"together, all placed within ways {union:#06x}, which hold {room}:\n      "
                            + "\n      ".join(repr(member) for member in inside))
                return
