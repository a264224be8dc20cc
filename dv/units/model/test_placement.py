# Placement check of the reference model on hand-made placements

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))

from tb.model_place import PlacementCheck  # noqa: E402


class Map:
    """Two slices of 256 sets, the line's low bits picking both"""

    def slice_of(self, line):
        return line & 1

    def set_of(self, line):
        return (line >> 1) & 0xFF


def line_of(set_index, tag):
    return (tag << 9) | (set_index << 1)


def run(steps):
    """Feed placements and proofs in cycle order, and return the reports"""
    reports = []
    check = PlacementCheck(Map(), reports.append)
    for step in steps:
        if step[0] == "place":
            _, line, ways, arrival, cycle = step
            check.placed(line, ways, arrival, cycle, "fill")
        else:
            _, line, arrival = step
            check.found(line, arrival)
    check.run()
    return check, reports


def test_third_line_in_two_ways():
    """A third line placed within two ways while both others were proven there is reported"""
    a, b, c = (line_of(7, tag) for tag in (1, 2, 3))
    check, reports = run([("place", a, 0x0003, 10, 90), ("place", b, 0x0003, 100, 180),
                          ("place", c, 0x0003, 200, 280), ("found", a, 300), ("found", b, 310)])
    assert len(reports) == 1 and "0x0003" in reports[0]
    assert check.checks == 2


def test_victim_not_proven():
    """The same placements are accepted when a later request finds only one of the older lines"""
    a, b, c = (line_of(7, tag) for tag in (1, 2, 3))
    check, reports = run([("place", a, 0x0003, 10, 90), ("place", b, 0x0003, 100, 180),
                          ("place", c, 0x0003, 200, 280), ("found", b, 310)])
    assert not reports
    assert check.checks == 1 and check.tight == 1


def test_union_of_masks():
    """Five lines within the union of a two-way and a four-way mask, which holds four, are reported"""
    lines = [line_of(9, tag) for tag in range(1, 6)]
    masks = (0x0003, 0x000C, 0x0003, 0x000C, 0x000F)
    steps = [("place", line, mask, 100 * index, 100 * index + 80)
             for index, (line, mask) in enumerate(zip(lines, masks))]
    steps += [("found", line, 1000) for line in lines[:4]]
    _, reports = run(steps)
    assert len(reports) == 1 and "0x000f" in reports[0]


def test_other_set_and_slice():
    """Lines of other sets and of the other slice do not count"""
    a, b = line_of(7, 1), line_of(7, 2)
    other_set, other_slice = line_of(8, 3), line_of(7, 4) | 1
    _, reports = run([("place", a, 0x0003, 10, 90), ("place", b, 0x0003, 100, 180),
                      ("place", other_set, 0x0003, 110, 190), ("place", other_slice, 0x0003, 120, 195),
                      ("found", a, 300), ("found", b, 300), ("found", other_set, 300), ("found", other_slice, 300)])
    assert not reports


if __name__ == "__main__":
    failed = 0
    for name, test in sorted(globals().items()):
        if not name.startswith("test_"):
            continue
        try:
            test()
            print(f"{name} passed")
        except AssertionError as error:
            failed += 1
            print(f"{name} FAILED {error}")
    print(f"{failed} failed")
    sys.exit(1 if failed else 0)
